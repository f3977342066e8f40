// Unit testbench of the APB side of the bridge against a model of its core side

`timescale 1ps / 1ps

module tb_apb;

  localparam int WORDS = 16;
  localparam int CLEAR_CYCLES = 300;  // core counter clear, shortened
  localparam int HANG_LIMIT = 4000;  // pclk cycles after which an access counts as hung
  localparam logic [17:0] ADDR_BAD = 18'h3FF00;  // unlisted, the core answers with an error
  localparam int BOTH_LAGS[4] = '{0, 1, 3, 6};  // core reset after the APB reset, clk periods

  // CLOCKS AND RESETS
  int unsigned pclk_ps = 10000;
  int unsigned clk_ps = 1740;

  logic pclk = 1'b0;
  logic clk = 1'b0;
  logic presetn = 1'b0;
  logic rst_n = 1'b0;
  wire  apb_rst_n;
  wire  core_rst_n;

  initial begin
    void'($value$plusargs("PCLK_PS=%d", pclk_ps));
    void'($value$plusargs("CLK_PS=%d", clk_ps));
  end

  // One bit of a synchronized pair captured an edge after the other
  string late_bit = "none";

  initial begin
    void'($value$plusargs("LATE=%s", late_bit));
    case (late_bit)
      "none": ;
      "ack": dut.u_core_sync.late = 2'b01;
      "ready": dut.u_core_sync.late = 2'b10;
      "req": u_req.late = 2'b01;
      "alive": u_req.late = 2'b10;
      default: begin
        $display("unknown LATE=%s", late_bit);
        $display("FAIL");
        $finish;
      end
    endcase
  end

  always #(pclk_ps / 2) pclk = ~pclk;
  always #(clk_ps / 2) clk = ~clk;

  cj_rst_sync u_apb_rst (
      .clk      (pclk),
      .arst_n   (presetn),
      .rst_n_out(apb_rst_n)
  );

  cj_rst_sync u_core_rst (
      .clk      (clk),
      .arst_n   (rst_n),
      .rst_n_out(core_rst_n)
  );

  // DUT
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [17:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  wire         pready;
  wire  [31:0] prdata;
  wire         pslverr;
  wire         req;
  wire         req_write;
  wire  [17:0] req_addr;
  wire  [31:0] req_wdata;
  logic        core_ack = 1'b0;
  wire         core_ready;
  logic [31:0] core_rdata = '0;
  logic        core_err = 1'b0;

  cj_reg_apb dut (
      .pclk         (pclk),
      .presetn      (apb_rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .apb_req      (req),
      .apb_req_write(req_write),
      .apb_req_addr (req_addr),
      .apb_req_wdata(req_wdata),
      .core_ack     (core_ack),
      .core_ready   (core_ready),
      .core_rdata   (core_rdata),
      .core_err     (core_err)
  );

  // CORE MODEL
  // The core side of the bridge as the implementation notes give it, with a
  // random execution time and an answer that no reset clears
  wire  alive_raw;
  wire  alive;
  wire  req_seen;
  wire  open_rst_n;
  logic core_up = 1'b0;
  int   clear_count = 0;
  logic core_armed = 1'b0;
  logic core_open = 1'b0;

  cj_sync #(
      .WIDTH(1)
  ) u_alive (
      .clk  (clk),
      .rst_n(apb_rst_n),
      .d    (1'b1),
      .q    (alive_raw)
  );

  cj_sync #(
      .WIDTH(2)
  ) u_req (
      .clk  (clk),
      .rst_n(core_rst_n),
      .d    ({alive_raw, req}),
      .q    ({alive, req_seen})
  );

  assign open_rst_n = core_rst_n && alive_raw;
  assign core_ready = core_open;

  always @(posedge clk or negedge open_rst_n) begin
    if (!open_rst_n) core_open <= 1'b0;
    else if (alive && core_up && core_armed && !req_seen) core_open <= 1'b1;
  end

  typedef struct {
    bit          write;
    logic [17:0] addr;
    logic [31:0] wdata;
  } op_t;

  logic [31:0] core_mem[WORDS];
  logic        core_busy = 1'b0;
  op_t         core_op;
  int          core_delay = 0;
  int          lat_min = 1;
  int          lat_max = 12;
  op_t         exec_q[$];  // every access the core carried out, in order

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_up     <= 1'b0;
      clear_count <= 0;
      core_armed  <= 1'b0;
      core_ack    <= 1'b0;
      core_busy   <= 1'b0;
      for (int i = 0; i < WORDS; i++) core_mem[i] <= '0;
    end else begin
      if (!core_up) begin
        clear_count <= clear_count + 1;
        if (clear_count == CLEAR_CYCLES - 1) core_up <= 1'b1;
      end

      if (core_busy) begin
        if (core_delay != 0) begin
          core_delay <= core_delay - 1;
        end else begin
          exec_q.push_back(core_op);
          if (core_op.addr == ADDR_BAD) begin
            core_err   <= 1'b1;
            core_rdata <= '0;
          end else begin
            core_err   <= 1'b0;
            core_rdata <= core_op.write ? 32'd0 : core_mem[core_op.addr[5:2]];
            if (core_op.write) core_mem[core_op.addr[5:2]] <= core_op.wdata;
          end
          core_ack  <= 1'b1;
          core_busy <= 1'b0;
        end
      end else if (core_ack) begin
        if (!req_seen) begin
          core_ack   <= 1'b0;
          core_armed <= 1'b1;
        end
      end else if (core_up && !req_seen) begin
        core_armed <= 1'b1;
      end else if (core_up && core_armed) begin
        core_armed <= 1'b0;
        core_busy  <= 1'b1;
        core_op    <= '{req_write, req_addr, req_wdata};
        core_delay <= $urandom_range(lat_max, lat_min);
      end
    end
  end

  // SCOREBOARD
  int          errors = 0;
  int          transfers = 0;
  int          refused = 0;
  int          worst_wait = 0;
  logic [31:0] shadow[WORDS];
  logic [31:0] wdata_next = 32'h1000_0001;
  bit          cut_pending = 1'b0;  // an access cut by an APB reset may still run in the core
  op_t         cut_op;

  task automatic fail(input string text);
    errors++;
    $display("ERROR at %0t ps: %s", $time, text);
  endtask

  function automatic bit same_op(op_t a, op_t b);
    return a.write == b.write && a.addr == b.addr && (!a.write || a.wdata == b.wdata);
  endfunction

  // Compare what the core carried out during one access with what was asked.
  // The access cut by an APB reset may appear once ahead of the next access.
  task automatic check_execs(input op_t op, input bit expect_exec);
    if (cut_pending && exec_q.size() > (expect_exec ? 1 : 0) && same_op(exec_q[0], cut_op)) begin
      if (cut_op.write) shadow[cut_op.addr[5:2]] = cut_op.wdata;
      void'(exec_q.pop_front());
    end
    cut_pending = 1'b0;
    if (expect_exec) begin
      if (exec_q.size() != 1) begin
        fail($sformatf("%0d core accesses for one APB access", exec_q.size()));
        foreach (exec_q[i]) $display("  core access %0d: write %0d addr 0x%05x", i, exec_q[i].write, exec_q[i].addr);
        $display("  asked: write %0d addr 0x%05x, cut %0d write %0d addr 0x%05x", op.write, op.addr, cut_pending, cut_op.write, cut_op.addr);
      end
      else if (!same_op(exec_q[0], op)) fail("core carried out a different access");
    end else if (exec_q.size() != 0) begin
      fail($sformatf("refused access reached the core %0d times", exec_q.size()));
    end
    exec_q.delete();
  endtask

  // APB MASTER
  // Called right after a pclk edge. With hold set, psel stays high and the
  // next SETUP phase follows in the next cycle.
  logic [31:0] last_rdata;
  bit          last_err;
  int          last_waits;
  bit          last_hung;

  task automatic apb_xfer(input bit write, input logic [17:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, input bit hold);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? data : 32'hDEAD_BEEF;
    pstrb   <= write ? strb : 4'h0;
    @(posedge pclk);
    penable    <= 1'b1;
    last_waits = 0;
    last_hung  = 1'b0;
    forever begin
      @(posedge pclk);
      if (pready) break;
      last_waits++;
      if (last_waits == HANG_LIMIT) begin
        last_hung = 1'b1;
        break;
      end
    end
    last_rdata = prdata;
    last_err   = pslverr;
    penable <= 1'b0;
    if (!hold || last_hung) psel <= 1'b0;
    transfers++;
    if (last_waits > worst_wait && !last_hung) worst_wait = last_waits;
  endtask

  task automatic idle(input int cycles);
    psel    <= 1'b0;
    penable <= 1'b0;
    repeat (cycles) @(posedge pclk);
  endtask

  // One checked access with the core up: a read returns the shadow word, a
  // write updates it, the unlisted address and a partial write fail.
  task automatic access(input bit write, input int word, input bit bad_addr, input bit bad_strb,
                        input bit hold);
    op_t         op;
    logic [17:0] addr = bad_addr ? ADDR_BAD : 18'(word * 4);
    logic [31:0] data = wdata_next;
    wdata_next = wdata_next + 32'h0001_0003;
    op = '{write, addr, data};
    apb_xfer(write, addr, data, bad_strb ? 4'h3 : 4'hF, hold);
    if (last_hung) begin
      fail($sformatf("%s of 0x%05x hung", write ? "write" : "read", addr));
      return;
    end
    check_execs(op, !bad_strb);
    if (bad_strb || bad_addr) begin
      if (!last_err) fail($sformatf("access to 0x%05x not refused", addr));
      if (last_rdata != 0) fail("refused access returned data");
      if (bad_strb) refused++;
    end else if (last_err) begin
      fail($sformatf("%s of 0x%05x refused", write ? "write" : "read", addr));
    end else if (write) begin
      shadow[word] = data;
    end else if (last_rdata != shadow[word]) begin
      fail($sformatf("read of word %0d gave 0x%08x, expected 0x%08x", word, last_rdata,
                     shadow[word]));
    end
  endtask

  task automatic random_traffic(input int count, input int gap_percent);
    for (int n = 0; n < count; n++) begin
      int kind = $urandom_range(99, 0);
      bit write = $urandom_range(1, 0);
      bit hold = $urandom_range(99, 0) >= gap_percent;
      access(write, $urandom_range(WORDS - 1, 0), kind < 8, write && kind >= 96, hold);
      if (!hold) idle($urandom_range(3, 1));
    end
    idle(1);
  endtask

  // With the core in reset or clearing, an access completes in its first
  // access cycle with an error and zero data.
  task automatic refused_at_once(input bit write, input int word, input bit hold);
    op_t op;
    op = '{write, 18'(word * 4), wdata_next};
    apb_xfer(write, op.addr, op.wdata, 4'hF, hold);
    check_execs(op, 1'b0);
    if (last_hung) fail("access hung with the core down");
    else if (!last_err || last_rdata != 0) fail("access not refused with the core down");
    else if (last_waits != 0) fail($sformatf("refusal took %0d wait states", last_waits));
    refused++;
  endtask

  task automatic wait_core_up();
    int guard = 0;
    while (!core_open && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (guard == 100000) fail("core model never came up");
    repeat (4) @(posedge pclk);
  endtask

  task automatic core_reset(input int cycles);
    rst_n <= 1'b0;
    for (int i = 0; i < WORDS; i++) shadow[i] = '0;
    repeat (cycles) @(posedge clk);
  endtask

  // Start an access and pull presetn while it waits for the core. The access
  // is left to the core and the next one starts in the first cycle after the
  // reset ends.
  task automatic apb_reset_in_access(input bit write, input int word, input int phase,
                                     input int low_cycles);
    cut_op = '{write, 18'(word * 4), wdata_next};
    wdata_next = wdata_next + 32'h0001_0003;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= cut_op.addr;
    pwdata  <= cut_op.wdata;
    pstrb   <= 4'hF;
    @(posedge pclk);
    if (phase > 0) begin
      penable <= 1'b1;
      repeat (phase) @(posedge pclk);
    end
    presetn <= 1'b0;
    psel    <= 1'b0;
    penable <= 1'b0;
    cut_pending = 1'b1;
    repeat (low_cycles) @(posedge pclk);
    presetn <= 1'b1;
  endtask

  // Drive one transfer and let a reset hit it after a given time. Returns
  // whether the transfer completed before the reset.
  task automatic xfer_until(input op_t op, input int unsigned cut_ps, output bit completed);
    time cut_at;
    completed = 1'b0;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= op.write;
    paddr   <= op.addr;
    pwdata  <= op.wdata;
    pstrb   <= 4'hF;
    @(posedge pclk);
    penable <= 1'b1;
    cut_at = $time + cut_ps;
    forever begin
      if ($time + pclk_ps > cut_at) begin
        if (cut_at > $time) #(cut_at - $time);
        break;
      end
      @(posedge pclk);
      if (pready) begin
        completed = 1'b1;
        last_rdata = prdata;
        last_err = pslverr;
        penable <= 1'b0;
        psel    <= 1'b0;
        break;
      end
    end
    transfers++;
  endtask

  // Core reset at every point of an access that follows a write back to back:
  // before the core takes it, while it runs, after the answer and while the
  // acknowledge crosses, and once the bridge is idle again. An access either
  // returns its own answer, which the core really gave, or fails with zero
  // data.
  int cut_answered = 0;  // accesses answered although a core reset followed
  int cut_failed = 0;

  task automatic core_reset_sweep(input bit write, input int steps);
    for (int step = 0; step < steps; step++) begin
      op_t op;
      bit  completed;
      logic [31:0] expected;
      access(1'b1, 9, 1'b0, 1'b0, 1'b1);
      expected = shadow[9];
      op = '{write, 18'(9 * 4), wdata_next};
      wdata_next = wdata_next + 32'h0001_0003;
      xfer_until(op, step * clk_ps + clk_ps / 3, completed);
      rst_n <= 1'b0;
      if (!completed) begin
        last_waits = 0;
        forever begin
          @(posedge pclk);
          if (pready) break;
          if (++last_waits == HANG_LIMIT) begin
            fail($sformatf("access hung at a core reset %0d clk cycles in", step));
            break;
          end
        end
        last_rdata = prdata;
        last_err = pslverr;
        penable <= 1'b0;
        psel    <= 1'b0;
      end
      if (last_err) begin
        cut_failed++;
        if (last_rdata != 0) fail("failed access at core reset returned data");
      end else begin
        cut_answered++;
        if (exec_q.size() != 1 || !same_op(exec_q[0], op))
          fail($sformatf("%s reported done at a core reset %0d clk cycles in, but not carried out",
                         write ? "write" : "read", step));
        if (!write && last_rdata != expected)
          fail($sformatf("read at a core reset %0d clk cycles in gave 0x%08x, expected 0x%08x", step,
                         last_rdata, expected));
      end
      exec_q.delete();
      repeat (3) @(posedge clk);
      for (int i = 0; i < WORDS; i++) shadow[i] = '0;
      rst_n <= 1'b1;
      idle(4);
      refused_at_once(1'b0, 9, 1'b0);
      wait_core_up();
    end
  endtask

  // APB reset at every point of an access, alone or followed core_lag clk
  // periods later by a core reset (core_lag -1 for none) while presetn is
  // still low. The cut access runs once or not at all. With the core reset
  // it can only run before the core reset, which cuts it if the core has
  // taken it, and the first access after both resets waits for the core and
  // returns its own data.
  int both_in_exec = 0;  // core resets that cut an access the core was executing at the APB reset

  task automatic apb_reset_sweep(input bit write, input int steps, input int core_lag);
    for (int step = 0; step < steps; step++) begin
      op_t op;
      bit  completed;
      bit  busy_at_apb_reset;
      op = '{write, 18'(10 * 4), wdata_next};
      wdata_next = wdata_next + 32'h0001_0003;
      xfer_until(op, step * clk_ps + clk_ps / 2, completed);
      presetn <= 1'b0;
      psel    <= 1'b0;
      penable <= 1'b0;
      busy_at_apb_reset = core_busy;
      if (completed) begin
        check_execs(op, 1'b1);
        if (last_err) fail("access refused before an APB reset");
        else if (write) shadow[10] = op.wdata;
        else if (last_rdata != shadow[10]) fail("read before an APB reset gave wrong data");
      end else begin
        cut_op = op;
        cut_pending = 1'b1;
      end

      if (core_lag >= 0) begin
        if (core_lag > 0) #(core_lag * clk_ps);
        rst_n <= 1'b0;
        if (busy_at_apb_reset && core_busy && core_lag > 0) both_in_exec++;
        if (exec_q.size() > (cut_pending ? 1 : 0) || (exec_q.size() == 1 && !same_op(exec_q[0], cut_op)))
          fail($sformatf("%0d core accesses between an APB reset and a core reset %0d clk periods later",
                         exec_q.size(), core_lag));
      end
      repeat (1 + step % 3) @(posedge pclk);

      if (core_lag >= 0) begin
        repeat (2) @(posedge clk);
        for (int i = 0; i < WORDS; i++) shadow[i] = '0;
        exec_q.delete();
        cut_pending = 1'b0;
        rst_n <= 1'b1;
      end
      presetn <= 1'b1;
      access(step[0], 10, 1'b0, 1'b0, 1'b1);
      access(1'b0, 10, 1'b0, 1'b0, 1'b0);
      idle(step % 2);
    end
  endtask

  // RESET ORDER SWEEP
  // Both resets in either order, the second one a distance after the first,
  // with the first placed at points of an access from the raised request to
  // the acknowledge crossing to pclk. Each reset is held until the other one
  // has asserted, so the first access afterwards always waits for the clear.
  localparam int DISTANCES[8] = '{0, 1, 3, 6, 20, 60, 200, 700};  // clk periods between the resets
  localparam int KIND_LATENCY[3] = '{3, 5, 620};  // read, write, long write like a COMMIT
  localparam int POINTS = 12;
  localparam int SWEEP_WORD = 11;
  localparam int SETTLE_PCLK = 8;  // an access waiting at a core reset has completed by then

  typedef enum int {
    UNTAKEN,
    EXECUTING,
    ANSWERED
  } engine_state_e;

  int req_rises = 0;
  int busy_rises = 0;
  int ack_rises = 0;

  always @(posedge req) req_rises++;
  always @(posedge core_busy) busy_rises++;
  always @(posedge core_ack) ack_rises++;

  bit            sweep_done;  // the transfer completed on APB
  bit            sweep_over;  // the master has let go of the transfer
  bit            open_at_first;  // the transfer was still waiting when the first reset asserted
  time           core_reset_at;
  int            runs_at_core_reset;
  engine_state_e state_at_core_reset;

  // Outcomes of cut accesses by order, distance and kind
  int tally_cut[2][8][3];
  int tally_untaken[2][8][3];
  int tally_executing[2][8][3];
  int tally_answered[2][8][3];
  int tally_ran[2][8][3];
  int tally_error[2][8][3];
  int tally_own[2][8][3];
  int tally_dropped[2][8][3];

  function automatic string kind_name(input int kind);
    return kind == 0 ? "read" : kind == 1 ? "write" : "long write";
  endfunction

  function automatic string order_name(input int order);
    return order == 0 ? "APB first" : "core first";
  endfunction

  // Like apb_xfer, but lets go of the transfer at an APB reset
  task automatic sweep_xfer(input op_t op);
    int waits = 0;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= op.write;
    paddr   <= op.addr;
    pwdata  <= op.write ? op.wdata : 32'hDEAD_BEEF;
    pstrb   <= op.write ? 4'hF : 4'h0;
    @(posedge pclk);
    penable <= 1'b1;
    forever begin
      @(posedge pclk);
      if (!presetn) break;
      if (pready) begin
        sweep_done = 1'b1;
        last_rdata = prdata;
        last_err   = pslverr;
        break;
      end
      if (++waits == HANG_LIMIT) begin
        fail("access hung in the reset order sweep");
        break;
      end
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    sweep_over = 1'b1;
    transfers++;
  endtask

  task automatic sweep_core_reset();
    if (core_busy) state_at_core_reset = EXECUTING;
    else if (exec_q.size() != 0) state_at_core_reset = ANSWERED;
    else state_at_core_reset = UNTAKEN;
    runs_at_core_reset = exec_q.size();
    core_reset_at = $time;
    rst_n = 1'b0;
    for (int i = 0; i < WORDS; i++) shadow[i] = '0;
  endtask

  // Points 0 to 3 follow the raised request, 4 to 6 the engine taking it and
  // 7 to 11 the acknowledge. Reset times are rounded to 10 ps plus 3, which
  // keeps them off every clock edge for half periods that are multiples of 5 ps.
  task automatic sweep_resets(input bit core_first, input int distance, input int point,
                              input int latency);
    int          count;
    int unsigned offset;

    if (point < 4) begin
      count = req_rises;
      wait (req_rises != count || sweep_over);
      if (req_rises == count) fail("no request in the reset order sweep");
    end else if (point < 7) begin
      count = busy_rises;
      wait (busy_rises != count || sweep_over);
      if (busy_rises == count) fail("access not taken in the reset order sweep");
    end else begin
      count = ack_rises;
      wait (ack_rises != count || sweep_over);
      if (ack_rises == count) fail("access not answered in the reset order sweep");
    end

    case (point)
      0: offset = clk_ps / 3;
      1: offset = clk_ps + clk_ps / 3;
      2: offset = 2 * clk_ps + clk_ps / 3;
      3: offset = 3 * clk_ps + clk_ps / 3;
      4: offset = clk_ps / 3;
      5: offset = latency / 2 * clk_ps + clk_ps / 3;
      6: offset = latency * clk_ps + clk_ps / 3;
      7: offset = clk_ps / 4;
      8: offset = pclk_ps / 2;
      9: offset = pclk_ps + clk_ps / 3;
      10: offset = 2 * pclk_ps + clk_ps / 3;
      default: offset = 3 * pclk_ps + clk_ps / 3;
    endcase
    #(offset - offset % 10 + 3);

    open_at_first = !sweep_done;
    if (core_first) sweep_core_reset();
    else presetn = 1'b0;

    if (distance > 0) #(distance * clk_ps);

    if (core_first) begin
      if (!sweep_done && !sweep_over && $time - core_reset_at > SETTLE_PCLK * pclk_ps)
        fail($sformatf("access still waiting %0d ps after a core reset", $time - core_reset_at));
      presetn = 1'b0;
    end else begin
      sweep_core_reset();
    end
  endtask

  task automatic sweep_case(input int order, input int distance_index, input int kind,
                            input int point);
    bit          core_first = order == 1;
    bit          write = kind != 0;
    op_t         op;
    logic [31:0] expected = shadow[SWEEP_WORD];
    string       where;

    where = $sformatf("%s, %0d clk apart, %s, point %0d", order_name(order),
                      DISTANCES[distance_index], kind_name(kind), point);
    op = '{write, 18'(SWEEP_WORD * 4), wdata_next};
    wdata_next = wdata_next + 32'h0001_0003;
    lat_min = KIND_LATENCY[kind];
    lat_max = KIND_LATENCY[kind];
    exec_q.delete();
    cut_pending = 1'b0;
    sweep_done = 1'b0;
    sweep_over = 1'b0;

    fork
      sweep_xfer(op);
      sweep_resets(core_first, DISTANCES[distance_index], point, KIND_LATENCY[kind]);
    join
    repeat (2) @(posedge clk);
    @(posedge pclk);

    // Runs in the core
    if (exec_q.size() > 1) fail($sformatf("access ran %0d times (%s)", exec_q.size(), where));
    else if (exec_q.size() == 1 && !same_op(exec_q[0], op))
      fail($sformatf("core ran a different access (%s)", where));
    if (exec_q.size() != runs_at_core_reset)
      fail($sformatf("access ran after the core reset (%s)", where));

    // Answer on APB
    if (!open_at_first) begin
      if (last_err) fail($sformatf("access refused before the resets (%s)", where));
      else if (!write && last_rdata != expected)
        fail($sformatf("read before the resets gave 0x%08x, expected 0x%08x (%s)", last_rdata,
                       expected, where));
    end else begin
      tally_cut[order][distance_index][kind]++;
      case (state_at_core_reset)
        UNTAKEN: tally_untaken[order][distance_index][kind]++;
        EXECUTING: tally_executing[order][distance_index][kind]++;
        default: tally_answered[order][distance_index][kind]++;
      endcase
      if (runs_at_core_reset != 0) tally_ran[order][distance_index][kind]++;
      if (!sweep_done) begin
        tally_dropped[order][distance_index][kind]++;
      end else if (last_err) begin
        tally_error[order][distance_index][kind]++;
        if (last_rdata != 0) fail($sformatf("PSLVERR with data 0x%08x (%s)", last_rdata, where));
      end else if (state_at_core_reset != ANSWERED) begin
        fail($sformatf("access answered without PSLVERR, but the core reset came before its answer (%s)",
                       where));
      end else begin
        tally_own[order][distance_index][kind]++;
        if (!write && last_rdata != expected)
          fail($sformatf("read answered across a core reset gave 0x%08x, expected 0x%08x (%s)",
                         last_rdata, expected, where));
      end
    end

    // First accesses after both resets
    exec_q.delete();
    lat_min = 1;
    lat_max = 6;
    if (point % 2 == 1) begin
      presetn = 1'b1;
      repeat (2) @(posedge clk);
      rst_n = 1'b1;
    end else begin
      rst_n = 1'b1;
      repeat (2) @(posedge clk);
      presetn = 1'b1;
    end
    access(1'b1, SWEEP_WORD, 1'b0, 1'b0, 1'b1);
    access(1'b0, SWEEP_WORD, 1'b0, 1'b0, 1'b0);
    idle(2);
    wait (!core_ack);
  endtask

  task automatic reset_order_sweep();
    int missing = 0;
    int seen_state[2][3];
    int seen_error = 0;
    int seen_own = 0;

    access(1'b1, SWEEP_WORD, 1'b0, 1'b0, 1'b0);
    idle(2);
    for (int order = 0; order < 2; order++)
      foreach (DISTANCES[d])
        for (int kind = 0; kind < 3; kind++)
          for (int point = 0; point < POINTS; point++) sweep_case(order, d, kind, point);

    $display("  order       clk  kind        cut  untaken executing answered  ran  pslverr own dropped");
    for (int order = 0; order < 2; order++)
      foreach (DISTANCES[d])
        for (int kind = 0; kind < 3; kind++) begin
          $display("  %-10s %4d  %-10s %2d/%0d %5d %7d %9d %6d %6d %5d %5d", order_name(order),
                   DISTANCES[d], kind_name(kind), tally_cut[order][d][kind], POINTS,
                   tally_untaken[order][d][kind], tally_executing[order][d][kind],
                   tally_answered[order][d][kind], tally_ran[order][d][kind],
                   tally_error[order][d][kind], tally_own[order][d][kind],
                   tally_dropped[order][d][kind]);
          if (tally_cut[order][d][kind] == 0) missing++;
          seen_state[order][0] += tally_untaken[order][d][kind];
          seen_state[order][1] += tally_executing[order][d][kind];
          seen_state[order][2] += tally_answered[order][d][kind];
          if (order == 1) begin
            seen_error += tally_error[order][d][kind];
            seen_own += tally_own[order][d][kind];
          end
        end

    if (missing != 0) fail($sformatf("%0d cases of the sweep never cut an access", missing));
    for (int order = 0; order < 2; order++)
      for (int state = 0; state < 3; state++)
        if (seen_state[order][state] == 0)
          fail($sformatf("%s: no cut access was %s at the core reset", order_name(order),
                         state == 0 ? "untaken" : state == 1 ? "executing" : "answered"));
    if (seen_error == 0 || seen_own == 0)
      fail("core first: a cut access never completed with PSLVERR or never with its own answer");
  endtask

  // TESTS
  task automatic run_all();
    int errors_at_start;

    // Power-up
    presetn <= 1'b0;
    rst_n   <= 1'b0;
    for (int i = 0; i < WORDS; i++) shadow[i] = '0;
    repeat (4) @(posedge pclk);
    repeat (4) @(posedge clk);
    presetn <= 1'b1;
    rst_n   <= 1'b1;
    @(posedge pclk);
    wait_core_up();
    @(posedge pclk);

    // Back-to-back, short and long core answers
    $display("back-to-back traffic");
    errors_at_start = errors;
    lat_min = 0;
    lat_max = 3;
    random_traffic(300, 0);
    lat_min = 5;
    lat_max = 40;
    random_traffic(200, 0);
    for (int rep = 0; rep < 20; rep++) begin
      access(1'b1, 5, 1'b0, 1'b0, 1'b1);
      access(1'b0, 5, 1'b0, 1'b0, 1'b1);
      access(1'b0, 6, 1'b1, 1'b0, 1'b1);
      access(1'b0, 0, 1'b0, 1'b0, 1'b1);
      access(1'b1, 2, 1'b0, 1'b0, 1'b1);
      access(1'b0, 2, 1'b0, 1'b0, 1'b1);
      access(1'b0, 6, 1'b1, 1'b0, 1'b1);
      access(1'b0, 0, 1'b0, 1'b0, 1'b1);
    end
    idle(2);
    $display("  %s", errors == errors_at_start ? "ok" : "errors");

    // Mixed gaps
    $display("traffic with gaps");
    errors_at_start = errors;
    lat_min = 0;
    lat_max = 20;
    random_traffic(300, 50);
    $display("  %s", errors == errors_at_start ? "ok" : "errors");

    // Core reset alone
    $display("core reset alone");
    errors_at_start = errors;
    lat_min = 60;
    lat_max = 60;
    access(1'b1, 3, 1'b0, 1'b0, 1'b0);
    fork
      begin
        op_t op;
        op = '{1'b1, 18'(3 * 4), wdata_next};
        apb_xfer(1'b1, op.addr, op.wdata, 4'hF, 1'b0);
        if (last_hung) fail("access in flight hung at core reset");
        else if (!last_err || last_rdata != 0) fail("access in flight at core reset not refused");
        exec_q.delete();
      end
      begin
        repeat (20) @(posedge clk);
        core_reset(10);
      end
    join
    idle(1);
    refused_at_once(1'b0, 0, 1'b1);
    refused_at_once(1'b1, 2, 1'b1);
    refused_at_once(1'b0, 2, 1'b0);
    idle(1);
    refused_at_once(1'b1, 2, 1'b0);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    @(posedge pclk);
    refused_at_once(1'b0, 2, 1'b1);
    refused_at_once(1'b1, 2, 1'b0);
    wait_core_up();
    lat_min = 0;
    lat_max = 8;
    access(1'b0, 2, 1'b0, 1'b0, 1'b1);
    access(1'b0, 3, 1'b0, 1'b0, 1'b1);
    random_traffic(100, 0);
    $display("  %s", errors == errors_at_start ? "ok" : "errors");

    // APB reset alone, cutting a long core access in its ACCESS phase, in its
    // SETUP phase and in its last cycle
    $display("APB reset alone");
    errors_at_start = errors;
    for (int rep = 0; rep < 24; rep++) begin
      bit write = rep[0];
      int phase = rep % 3;
      int low = (rep / 3) % 4 + 1;
      lat_min = rep < 12 ? 30 : 0;
      lat_max = rep < 12 ? 30 : 4;
      apb_reset_in_access(write, 7, phase, low);
      access(rep[1], 7, 1'b0, 1'b0, 1'b1);
      access(1'b0, 7, 1'b0, 1'b0, 1'b1);
      random_traffic(10, 0);
    end
    $display("  %s", errors == errors_at_start ? "ok" : "errors");

    // Resets swept over every point of an access
    $display("core reset swept over a read and a write");
    errors_at_start = errors;
    lat_min = 4;
    lat_max = 4;
    core_reset_sweep(1'b0, 48);
    core_reset_sweep(1'b1, 48);
    lat_min = 0;
    lat_max = 12;
    core_reset_sweep(1'b0, 24);
    $display("  %0d answered, %0d failed", cut_answered, cut_failed);
    if (cut_answered == 0 || cut_failed == 0) fail("the sweep missed one of the two outcomes");
    $display("  %s", errors == errors_at_start ? "ok" : "errors");

    $display("APB reset swept over a read and a write");
    errors_at_start = errors;
    lat_min = 4;
    lat_max = 4;
    apb_reset_sweep(1'b0, 48, -1);
    apb_reset_sweep(1'b1, 48, -1);
    lat_min = 0;
    lat_max = 12;
    apb_reset_sweep(1'b1, 24, -1);
    $display("  %s", errors == errors_at_start ? "ok" : "errors");

    $display("both resets swept over an access, the core reset 0 to 6 clk periods after the APB reset");
    errors_at_start = errors;
    lat_min = 4;
    lat_max = 4;
    foreach (BOTH_LAGS[i]) begin
      apb_reset_sweep(1'b0, 24, BOTH_LAGS[i]);
      apb_reset_sweep(1'b1, 24, BOTH_LAGS[i]);
    end
    $display("  %0d accesses executing at the APB reset and cut by the core reset", both_in_exec);
    if (both_in_exec == 0) fail("no core reset after an APB reset cut an executing access");
    $display("  %s", errors == errors_at_start ? "ok" : "errors");

    // The first access after the APB reset with the core idle
    $display("first access after APB reset");
    errors_at_start = errors;
    lat_min = 2;
    lat_max = 6;
    for (int rep = 0; rep < 6; rep++) begin
      presetn <= 1'b0;
      repeat (3) @(posedge pclk);
      presetn <= 1'b1;
      access(rep[0], 4, 1'b0, 1'b0, 1'b1);
      access(1'b0, 4, 1'b0, 1'b0, 1'b0);
      idle(2);
    end
    $display("  %s", errors == errors_at_start ? "ok" : "errors");

    // APB reset during a core reset: the first access waits for the core
    $display("APB reset during core reset");
    errors_at_start = errors;
    core_reset(5);
    presetn <= 1'b0;
    repeat (3) @(posedge pclk);
    presetn <= 1'b1;
    fork
      access(1'b0, 1, 1'b0, 1'b0, 1'b0);
      begin
        repeat (200) @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    idle(1);
    wait_core_up();
    random_traffic(50, 20);
    $display("  %s", errors == errors_at_start ? "ok" : "errors");

    $display("both resets in either order, 0 to 700 clk periods apart, over a read, a write and a long write");
    errors_at_start = errors;
    reset_order_sweep();
    $display("  %s", errors == errors_at_start ? "ok" : "errors");
  endtask

  initial begin
    $display("pclk %0d ps, clk %0d ps", pclk_ps, clk_ps);
    run_all();
    $display("%0d transfers, %0d refused, longest wait %0d pclk cycles", transfers, refused,
             worst_wait);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  initial begin
    #(64'd40_000_000_000);
    $display("time limit reached");
    $display("FAIL");
    $finish;
  end

endmodule
