// Unit testbench of the whole bridge, the APB side and the access engine of cj_reg

`timescale 1ps / 1ps

module tb_apb_core;

  localparam logic [17:0] A_ID = 18'h00000;
  localparam logic [17:0] A_SCRATCH = 18'h00008;
  localparam logic [17:0] A_IRQ_ENABLE = 18'h00014;
  localparam logic [17:0] A_COMMIT = 18'h10080;  // link 0
  localparam logic [17:0] A_STATUS = 18'h10084;
  localparam logic [31:0] ID_VALUE = 32'h434A_5245;
  localparam logic [31:0] CMT_GO = 32'h8000_0000;
  localparam int STATUS_BUSY = 0;
  localparam int STATUS_ACT_BANK = 1;
  localparam int HANG_LIMIT = 20000;  // pclk cycles after which an access counts as hung

  // CLOCKS AND RESETS
  int unsigned pclk_ps = 10000;
  int unsigned clk_ps = 1740;

  logic pclk = 1'b0;
  logic clk = 1'b0;
  logic presetn = 1'b0;
  logic rst_n = 1'b0;
  wire  apb_rst_n;
  wire  core_rst_n;

  // Core reset this long after the clk edge that raises eng_ack, 0 for none
  int unsigned runt_ps = 0;

  // APB reset this long after the pclk edge that raises apb_req, 0 for none
  int unsigned req_runt_ps = 0;

  initial begin
    void'($value$plusargs("PCLK_PS=%d", pclk_ps));
    void'($value$plusargs("CLK_PS=%d", clk_ps));
    void'($value$plusargs("RUNT_PS=%d", runt_ps));
    void'($value$plusargs("REQ_RUNT_PS=%d", req_runt_ps));
  end

  // The runt test moves clk against pclk by lengthening one low phase
  longint clk_shift_ps = 0;
  longint clk_shifted_ps = 0;

  always #(pclk_ps / 2) pclk = ~pclk;

  always begin : clk_gen
    longint slip;
    slip = clk_shift_ps - clk_shifted_ps;
    clk_shifted_ps = clk_shift_ps;
    #(clk_ps / 2 + slip) clk = 1'b1;
    #(clk_ps / 2) clk = 1'b0;
  end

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

  // One bit of a synchronized pair captured an edge after the other
  string late_bit = "none";

  initial begin
    void'($value$plusargs("LATE=%s", late_bit));
    case (late_bit)
      "none": ;
      "ack": dut.u_apb.u_core_sync.late = 2'b01;
      "ready": dut.u_apb.u_core_sync.late = 2'b10;
      "req": dut.u_req_sync.late = 2'b01;
      "alive": dut.u_req_sync.late = 2'b10;
      default: begin
        $display("unknown LATE=%s", late_bit);
        $display("FAIL");
        $finish;
      end
    endcase
  end

  // DUT
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [17:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  wire         pready;
  wire  [31:0] prdata;
  wire         pslverr;
  wire irq;
  wire [4095:0] reg_lcfg_b0;
  wire [4095:0] reg_lcfg_b1;
  wire [3:0] reg_act_bank;
  wire [3:0] reg_cmt_busy;
  wire [79:0] reg_cmt_hf;
  wire [255:0] reg_gcfg;
  wire reg_tbl_we;
  wire reg_tbl_re;
  wire [1:0] reg_tbl_link;
  wire [11:0] reg_tbl_addr;
  wire [31:0] reg_tbl_wdata;
  wire reg_tbl_bank;
  wire [127:0] lnk_tbl_rdata = '0;
  wire [31:0] prs_tbl_rdata = '0;
  wire [255:0] trk_tod_cap = '0;
  wire [79:0] trk_tod_hf = '0;
  wire [79:0] trk_ing_hf = '0;
  wire [3:0] trk_bank = '0;
  wire [79:0] bld_egr_hf = '0;
  wire [3:0] bld_bank = '0;
  wire [3:0] bld_run = '0;
  wire [1:0] sch_port_failed = '0;
  wire [3:0] sch_link_port = '0;
  wire [3:0] sch_gap_bad = '0;
  wire [95:0] lnk_ev = '0;
  wire [3:0] pkt_fev_valid = '0;
  wire [23:0] pkt_fev_flow = '0;
  wire [15:0] pkt_fev_code = '0;
  wire [3:0] reg_pkt_fev_ready;
  wire [3:0] pob_fev_valid = '0;
  wire [23:0] pob_fev_flow = '0;
  wire [15:0] pob_fev_code = '0;
  wire [31:0] pob_fev_amount = '0;
  wire [3:0] reg_pob_fev_ready;
  wire prs_fev_valid = '0;
  wire [7:0] prs_fev_flow = '0;
  wire [3:0] prs_fev_code = '0;
  wire reg_prs_fev_ready;
  wire [23:0] prs_pev = '0;
  wire [21:0] prs_pev_len = '0;
  wire [23:0] sch_pev = '0;
  wire [21:0] sch_pev_len = '0;

  cj_reg dut (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .pclk             (pclk),
      .presetn          (apb_rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .pready           (pready),
      .prdata           (prdata),
      .pslverr          (pslverr),
      .irq              (irq),
      .reg_lcfg_b0      (reg_lcfg_b0),
      .reg_lcfg_b1      (reg_lcfg_b1),
      .reg_act_bank     (reg_act_bank),
      .reg_cmt_busy     (reg_cmt_busy),
      .reg_cmt_hf       (reg_cmt_hf),
      .reg_gcfg         (reg_gcfg),
      .reg_tbl_we       (reg_tbl_we),
      .reg_tbl_re       (reg_tbl_re),
      .reg_tbl_link     (reg_tbl_link),
      .reg_tbl_addr     (reg_tbl_addr),
      .reg_tbl_wdata    (reg_tbl_wdata),
      .reg_tbl_bank     (reg_tbl_bank),
      .lnk_tbl_rdata    (lnk_tbl_rdata),
      .prs_tbl_rdata    (prs_tbl_rdata),
      .trk_tod_cap      (trk_tod_cap),
      .trk_tod_hf       (trk_tod_hf),
      .trk_ing_hf       (trk_ing_hf),
      .trk_bank         (trk_bank),
      .bld_egr_hf       (bld_egr_hf),
      .bld_bank         (bld_bank),
      .bld_run          (bld_run),
      .sch_port_failed  (sch_port_failed),
      .sch_link_port    (sch_link_port),
      .sch_gap_bad      (sch_gap_bad),
      .lnk_ev           (lnk_ev),
      .pkt_fev_valid    (pkt_fev_valid),
      .pkt_fev_flow     (pkt_fev_flow),
      .pkt_fev_code     (pkt_fev_code),
      .reg_pkt_fev_ready(reg_pkt_fev_ready),
      .pob_fev_valid    (pob_fev_valid),
      .pob_fev_flow     (pob_fev_flow),
      .pob_fev_code     (pob_fev_code),
      .pob_fev_amount   (pob_fev_amount),
      .reg_pob_fev_ready(reg_pob_fev_ready),
      .prs_fev_valid    (prs_fev_valid),
      .prs_fev_flow     (prs_fev_flow),
      .prs_fev_code     (prs_fev_code),
      .reg_prs_fev_ready(reg_prs_fev_ready),
      .prs_pev          (prs_pev),
      .prs_pev_len      (prs_pev_len),
      .sch_pev          (sch_pev),
      .sch_pev_len      (sch_pev_len)
  );

  // Commits started by the engine on link 0
  int commits = 0;

  always @(posedge clk) begin
    if (dut.cm_go[0]) commits++;
  end

  // pclk edges on which the APB side saw the acknowledge while it waited
  int ack_edges = 0;

  always @(posedge pclk) begin
    if (dut.u_apb.apb_wait && dut.u_apb.apb_ack_p) ack_edges++;
  end

  // Requests taken by the engine (E_DEC lasts one cycle) and clk edges with
  // eng_req high
  int takes = 0;
  int req_edges = 0;

  always @(posedge clk) begin
    if (dut.eng_state == 3'd1) takes++;
    if (dut.eng_req) req_edges++;
  end

  // APB MASTER
  int          errors = 0;
  logic [31:0] last_rdata;
  bit          last_err;
  bit          last_done;
  int          last_waits;

  task automatic fail(input string text);
    errors++;
    $display("ERROR at %0t ps: %s", $time, text);
  endtask

  // The master drives on the falling edge of pclk
  task automatic setup(input bit write, input logic [17:0] addr, input logic [31:0] data);
    @(negedge pclk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : 32'hDEAD_BEEF;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge pclk);
    penable = 1'b1;
  endtask

  task automatic finish_xfer(input bit hold);
    int waits = 0;
    last_done = 1'b0;
    while (waits < HANG_LIMIT) begin
      @(posedge pclk);
      if (pready) begin
        last_done = 1'b1;
        break;
      end
      waits++;
    end
    if (!last_done) fail($sformatf("access to 0x%05x hung", paddr));
    last_rdata = prdata;
    last_err   = pslverr;
    last_waits = waits;
    if (!hold) begin
      @(negedge pclk);
      psel    = 1'b0;
      penable = 1'b0;
    end
  endtask

  task automatic xfer(input bit write, input logic [17:0] addr, input logic [31:0] data, input bit hold);
    setup(write, addr, data);
    finish_xfer(hold);
  endtask

  // Repeat an access until the core takes it, through a core clear
  task automatic xfer_core_up(input bit write, input logic [17:0] addr, input logic [31:0] data);
    int tries = 0;
    do begin
      @(posedge pclk);
      xfer(write, addr, data, 1'b0);
      tries++;
    end while (last_err && tries < 10000);
    if (last_err) fail("core never came up");
  endtask

  task automatic core_reset_after(input int cycles);
    fork
      begin
        repeat (cycles) @(posedge clk);
        rst_n <= 1'b0;
      end
    join_none
  endtask

  // Read of ID with the core reset a given number of core cycles after the
  // access starts. The read returns the ID or fails with zero data.
  task automatic read_id_core_reset(input int cycles, inout int answered, inout int failed);
    setup(1'b0, A_ID, 32'd0);
    core_reset_after(cycles);
    finish_xfer(1'b0);
    wait (!rst_n);
    if (!last_err && last_rdata != ID_VALUE)
      fail($sformatf("read of ID with a core reset %0d cycles in gave 0x%08x without error", cycles,
                     last_rdata));
    else if (last_err && last_rdata != 0) fail("failed read of ID returned data");
    if (last_err) failed++;
    else answered++;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    xfer_core_up(1'b0, A_ID, 32'd0);
  endtask

  // Write IRQ_ENABLE, then read it back to back with the core reset a given
  // number of core cycles into the read. An extra read ahead of the write
  // gives the other order of accesses since the last core reset.
  task automatic irq_enable_core_reset(input int cycles, input bit extra);
    if (extra) xfer(1'b0, A_SCRATCH, 32'd0, 1'b1);
    xfer(1'b1, A_IRQ_ENABLE, 32'h0000_0F0F, 1'b1);
    if (last_err) fail("IRQ_ENABLE write refused");
    setup(1'b0, A_IRQ_ENABLE, 32'd0);
    core_reset_after(cycles);
    finish_xfer(1'b0);
    wait (!rst_n);
    if (!last_err && last_rdata != 32'h0000_0F0F)
      fail($sformatf("read of IRQ_ENABLE with a core reset %0d cycles in gave 0x%08x without error",
                     cycles, last_rdata));
    else if (last_err && last_rdata != 0) fail("failed read of IRQ_ENABLE returned data");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    xfer_core_up(1'b0, A_ID, 32'd0);
  endtask

  function automatic longint gcd(longint a, longint b);
    return b == 0 ? a : gcd(b, a % b);
  endfunction

  // Next pclk edge that starts the common period of both clocks
  task automatic phase_align();
    longint period = longint'(pclk_ps) / gcd(pclk_ps, clk_ps) * clk_ps;
    do @(posedge pclk); while ($time % period != pclk_ps / 2);
  endtask

  // Read of ID whose SETUP phase is on the given pclk edge after rst_n
  // asserts. Ready crosses to pclk through u_core_sync, so an access on the
  // first edges still raises its request and waits for ready to fall. One
  // more wait state when the ready bit is captured an edge late.
  task automatic read_id_after_core_reset(input int unsigned delay_ps, input int setup_edge);
    int expected = (late_bit == "ready" ? 4 : 3) - setup_edge;
    if (expected < 0) expected = 0;
    phase_align();
    fork
      begin
        #(delay_ps);
        rst_n <= 1'b0;
      end
      begin
        repeat (setup_edge - 1) @(posedge pclk);
        setup(1'b0, A_ID, 32'd0);
        finish_xfer(1'b0);
      end
    join
    if (!last_err || last_rdata != 0)
      fail($sformatf("read of ID on pclk edge %0d after rst_n fell (%0d ps after an edge): PSLVERR %0d, data 0x%08x",
                     setup_edge, delay_ps, last_err, last_rdata));
    if (last_waits != expected)
      fail($sformatf("read of ID on pclk edge %0d after rst_n fell (%0d ps after an edge): %0d wait states, expected %0d",
                     setup_edge, delay_ps, last_waits, expected));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    xfer_core_up(1'b0, A_ID, 32'd0);
  endtask

  // Read of SCRATCH with the core reset runt_ps after the edge that raises
  // eng_ack. In a zero-delay simulation the answer registers capture the
  // whole new word, so the bench forces what a reset racing that edge can
  // leave there: the upper half of the new word over the lower half of the
  // last answer (ID). A register read is answered seven to eight clk periods
  // after its SETUP edge, so the runt can span a pclk edge only at a clock
  // ratio that puts one there, such as pclk 13000 ps with clk 1740 ps. Each
  // read first moves clk by RUNT_STEP_PS against pclk and starts on the first
  // pclk edge of the common period of both clocks, so the sweep visits every
  // phase once whatever the latency of the accesses before it.
  localparam int RUNT_STEP_PS = 20;

  logic [31:0] runt_word;

  task automatic read_with_ack_runt(input int phase, inout int runts, inout int answered, inout int failed);
    logic [31:0] own = 32'h5C00_0000 | (phase << 8) | 8'h3C;
    runt_word = {own[31:16], ID_VALUE[15:0]};
    xfer(1'b1, A_SCRATCH, own, 1'b1);
    xfer(1'b0, A_ID, 32'd0, 1'b0);
    clk_shift_ps += RUNT_STEP_PS;
    repeat (4) @(posedge pclk);
    phase_align();
    fork
      begin
        @(posedge dut.eng_ack);
        force dut.eng_rdata = runt_word;
        #(runt_ps);
        rst_n <= 1'b0;
      end
    join_none
    ack_edges = 0;
    setup(1'b0, A_SCRATCH, 32'd0);
    finish_xfer(1'b0);
    wait (!rst_n);
    repeat (2) @(posedge clk);
    release dut.eng_rdata;
    if (ack_edges == 1) runts++;
    else if (ack_edges > 1) fail($sformatf("phase %0d: runt seen on %0d pclk edges", phase, ack_edges));
    if (last_err) begin
      failed++;
      if (last_rdata != 0) fail($sformatf("phase %0d: failed read returned 0x%08x", phase, last_rdata));
    end else if (last_rdata == own) begin
      answered++;
    end else begin
      fail($sformatf({"phase %0d, acknowledge seen on %0d pclk edges: read of SCRATCH gave 0x%08x without ",
                      "PSLVERR, own value 0x%08x"}, phase, ack_edges, last_rdata, own));
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    xfer_core_up(1'b0, A_ID, 32'd0);
  endtask

  task automatic run_ack_runt();
    int phases = clk_ps / RUNT_STEP_PS;
    int runts = 0;
    int answered = 0;
    int failed = 0;
    $display("read of SCRATCH with a core reset %0d ps after the acknowledge rises, %0d clk phases", runt_ps, phases);
    for (int phase = 0; phase < phases; phase++) read_with_ack_runt(phase, runts, answered, failed);
    $display("  acknowledge seen on one pclk edge at %0d phases", runts);
    $display("  %0d answered, %0d failed", answered, failed);
    if (runts == 0) fail("no phase put the runt on a pclk edge");
  endtask

  // Write of SCRATCH with an APB reset req_runt_ps after the pclk edge that
  // raises apb_req. The payload registers capture the whole new word here, so
  // the bench forces what a reset racing that edge can leave there: the upper
  // half of the new word over the lower half of the old one. The phases are
  // swept as for the acknowledge runt, so a clk edge falls at every point of
  // the runt. The write must run not at all or with its own word.
  logic [31:0] mixed_word;

  task automatic write_with_req_runt(input int phase, inout int runts, inout int taken,
                                     inout int lost);
    logic [31:0] old_word = 32'hA5A5_0000 | phase;
    logic [31:0] new_word = 32'h5A5A_FF00 | phase;
    int takes_before;
    int req_edges_before;
    int cut_takes;
    int cut_req_edges;

    mixed_word = {new_word[31:16], old_word[15:0]};
    xfer(1'b1, A_SCRATCH, old_word, 1'b0);
    if (last_err) fail($sformatf("phase %0d: write of the old word refused", phase));
    clk_shift_ps += RUNT_STEP_PS;
    repeat (4) @(posedge pclk);
    phase_align();

    takes_before = takes;
    req_edges_before = req_edges;
    fork
      begin
        @(posedge dut.u_apb.apb_wait);
        force dut.u_apb.apb_wdata_q = mixed_word;
        #(req_runt_ps);
        presetn <= 1'b0;
      end
    join_none
    setup(1'b1, A_SCRATCH, new_word);
    wait (!presetn);
    @(negedge pclk);
    psel    = 1'b0;
    penable = 1'b0;

    // Long enough for a take on the last edge that can show the runt
    repeat (3) @(posedge pclk);
    repeat (8) @(posedge clk);
    cut_takes = takes - takes_before;
    cut_req_edges = req_edges - req_edges_before;
    release dut.u_apb.apb_wdata_q;
    presetn <= 1'b1;

    xfer(1'b0, A_SCRATCH, 32'd0, 1'b0);
    if (last_err) fail($sformatf("phase %0d: first read after the APB reset failed", phase));
    if (cut_req_edges == 1) runts++;
    else if (cut_req_edges > 1)
      fail($sformatf("phase %0d: request seen on %0d clk edges, not a runt", phase, cut_req_edges));
    if (cut_takes > 1) fail($sformatf("phase %0d: cut write taken %0d times", phase, cut_takes));
    if (cut_takes != 0) taken++;
    else lost++;
    if (last_rdata == mixed_word)
      fail($sformatf("phase %0d: cut write of 0x%08x ran with the mixed word 0x%08x", phase, new_word,
                     last_rdata));
    else if (last_rdata != (cut_takes != 0 ? new_word : old_word))
      fail($sformatf("phase %0d: SCRATCH 0x%08x after %0d takes of the cut write of 0x%08x (old 0x%08x)",
                     phase, last_rdata, cut_takes, new_word, old_word));
  endtask

  task automatic run_req_runt();
    int phases = clk_ps / RUNT_STEP_PS;
    int runts = 0;
    int taken = 0;
    int lost = 0;
    $display("write of SCRATCH with an APB reset %0d ps after the request rises, %0d clk phases", req_runt_ps,
             phases);
    for (int phase = 0; phase < phases; phase++) write_with_req_runt(phase, runts, taken, lost);
    $display("  request seen on one clk edge at %0d phases", runts);
    $display("  %0d taken, %0d not run", taken, lost);
    if (runts == 0) fail("no phase passed the runt to eng_req");
  endtask

  // Wait until the commit of link 0 is over and return its active bank
  task automatic act_bank(output bit bank);
    logic [31:0] status;
    int tries = 0;
    do begin
      xfer(1'b0, A_STATUS, 32'd0, 1'b0);
      status = last_rdata;
      tries++;
    end while ((last_err || status[STATUS_BUSY]) && tries < 1000);
    if (last_err || status[STATUS_BUSY]) fail("commit of link 0 never ended");
    bank = status[STATUS_ACT_BANK];
  endtask

  // COMMIT with GO completes, then an APB reset follows after a given number
  // of pclk cycles. The commit runs exactly once.
  task automatic commit_then_apb_reset(input int gap, input int low);
    bit bank_before;
    bit bank_after;
    int commits_before;
    act_bank(bank_before);
    commits_before = commits;
    xfer(1'b1, A_COMMIT, CMT_GO, 1'b0);
    if (last_err) fail("COMMIT refused");
    repeat (gap) @(posedge pclk);
    presetn <= 1'b0;
    repeat (low) @(posedge pclk);
    presetn <= 1'b1;
    act_bank(bank_after);
    if (commits != commits_before + 1)
      fail($sformatf("one COMMIT ran %0d times around an APB reset %0d cycles after it",
                     commits - commits_before, gap));
    if (bank_after == bank_before) fail("ACT_BANK did not move exactly once");
  endtask

  // COMMIT with GO cut by an APB reset at a given time. It runs once or not
  // at all.
  task automatic commit_cut_by_apb_reset(input int unsigned cut_ps);
    bit bank_before;
    bit bank_after;
    int commits_before;
    act_bank(bank_before);
    commits_before = commits;
    setup(1'b1, A_COMMIT, CMT_GO);
    #(cut_ps);
    presetn <= 1'b0;
    @(negedge pclk);
    psel    = 1'b0;
    penable = 1'b0;
    repeat (2) @(posedge pclk);
    presetn <= 1'b1;
    act_bank(bank_after);
    if (commits - commits_before > 1)
      fail($sformatf("COMMIT cut by an APB reset ran %0d times", commits - commits_before));
    if ((bank_after != bank_before) != (commits != commits_before))
      fail("ACT_BANK does not follow the commits");
  endtask

  // TESTS
  task automatic run_all();
    int answered = 0;
    int failed = 0;
    int errors_at_start;

    repeat (4) @(posedge pclk);
    presetn <= 1'b1;
    rst_n   <= 1'b1;
    xfer(1'b0, A_ID, 32'd0, 1'b0);
    if (last_err || last_rdata != ID_VALUE) fail("first read of ID after power-up");

    $display("read of ID cut by a core reset");
    errors_at_start = errors;
    for (int cycles = 0; cycles <= 44; cycles++) read_id_core_reset(cycles, answered, failed);
    if (answered == 0 || failed == 0) fail("the sweep missed one of the two outcomes");
    $display("  %0d answered, %0d failed", answered, failed);
    $display("  %s", errors == errors_at_start ? "ok" : "errors");

    $display("read of ID just after a core reset asserts");
    errors_at_start = errors;
    for (int quarter = 0; quarter < 4; quarter++) begin
      for (int setup_edge = 1; setup_edge <= 5; setup_edge++)
        read_id_after_core_reset(1 + quarter * pclk_ps / 4, setup_edge);
    end
    $display("  %s", errors == errors_at_start ? "ok" : "errors");

    $display("read of IRQ_ENABLE cut by a core reset");
    errors_at_start = errors;
    for (int cycles = 0; cycles <= 12; cycles++) begin
      irq_enable_core_reset(cycles, 1'b0);
      irq_enable_core_reset(cycles, 1'b1);
    end
    $display("  %s", errors == errors_at_start ? "ok" : "errors");

    $display("APB reset after a COMMIT");
    errors_at_start = errors;
    for (int gap = 0; gap < 24; gap++) commit_then_apb_reset(gap, 1 + gap % 3);
    $display("  %s", errors == errors_at_start ? "ok" : "errors");

    $display("COMMIT cut by an APB reset");
    errors_at_start = errors;
    for (int step = 0; step < 40; step++) commit_cut_by_apb_reset(step * clk_ps + clk_ps / 3);
    $display("  %s", errors == errors_at_start ? "ok" : "errors");

    $display("SCRATCH after both resets");
    errors_at_start = errors;
    xfer(1'b1, A_SCRATCH, 32'h1234_5678, 1'b1);
    xfer(1'b0, A_SCRATCH, 32'd0, 1'b0);
    if (last_err || last_rdata != 32'h1234_5678) fail("SCRATCH readback");
    presetn <= 1'b0;
    rst_n   <= 1'b0;
    repeat (3) @(posedge pclk);
    presetn <= 1'b1;
    rst_n   <= 1'b1;
    xfer(1'b0, A_SCRATCH, 32'd0, 1'b0);
    if (last_err || last_rdata != 0) fail("first access after both resets did not wait for the core");
    $display("  %s", errors == errors_at_start ? "ok" : "errors");
  endtask

  initial begin
    $display("pclk %0d ps, clk %0d ps, late bit %s", pclk_ps, clk_ps, late_bit);
    if (runt_ps != 0 || req_runt_ps != 0) begin
      repeat (4) @(posedge pclk);
      presetn <= 1'b1;
      rst_n   <= 1'b1;
      xfer(1'b0, A_ID, 32'd0, 1'b0);
      if (last_err || last_rdata != ID_VALUE) fail("first read of ID after power-up");
      if (runt_ps != 0) run_ack_runt();
      if (req_runt_ps != 0) run_req_runt();
    end else begin
      run_all();
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  initial begin
    #(64'd4_000_000_000);
    $display("time limit reached");
    $display("FAIL");
    $finish;
  end

endmodule
