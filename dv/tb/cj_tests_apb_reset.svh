  // APB ACCESSES AND RESET EDGES

  // Reads of ID until the core has cleared its counters
  task automatic cut_wait_clear(string what);
    bit [31:0] value;
    bit err = 1;
    for (int i = 0; i < 2000 && err; i++) begin
      apb_read(R_ID, value, err);
      if (err && value != 0) fail($sformatf("%s: refused read during the counter clear returned 0x%08x", what, value));
      if (!err && value != ID_VALUE) fail($sformatf("%s: ID reads 0x%08x after the clear", what, value));
    end
    if (err) fail($sformatf("%s: core still refuses APB accesses after reset", what));
  endtask

  // One access from an aligned SETUP edge, with rst_n asserted offset core cycles later
  task automatic cut_access(bit write, int addr, bit [31:0] wdata, int offset, output bit [31:0] rdata, output bit err);
    int waits;
    pclk_align();
    fork
      apb_xfer(write, addr, wdata, write ? 4'hF : 4'h0, rdata, err, waits);
      begin
        repeat (offset) @(posedge clk);
        rst_n <= 1'b0;
      end
    join
    psel <= 1'b0;
    penable <= 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Core reset 1 to 60 core cycles after the SETUP edge of a read of ID or
  // SCRATCH, or of a write of SCRATCH
  task automatic test_apb_cut(string kind);
    /*verilator no_inline_task*/
    bit [31:0] data;
    bit [31:0] own;
    bit err;
    string refused = "";
    string answered = "";
    string wrong = "";
    int addr = (kind == "read_id") ? R_ID : R_SCRATCH;
    bit write = kind == "write";
    for (int offset = 1; offset <= 60; offset++) begin
      own = (kind == "read_id") ? ID_VALUE : 32'h5C00_0000 | (offset << 8) | 8'hA5;
      if (kind == "read_scratch") wr(R_SCRATCH, own);
      cut_access(write, addr, own, offset, data, err);
      if (err && data == 0) refused = {refused, $sformatf(" %0d", offset)};
      else if (!err && (write || data == own)) answered = {answered, $sformatf(" %0d", offset)};
      else begin
        wrong = {wrong, $sformatf(" %0d", offset)};
        fail($sformatf("%s cut %0d core cycles after SETUP: PSLVERR %0d, data 0x%08x, own value 0x%08x", kind, offset,
                       err, data, own));
      end

      // Nothing of the access survives the reset, and the next one is normal
      cut_wait_clear($sformatf("%s offset %0d", kind, offset));
      expect_reg(R_SCRATCH, 32'h0, $sformatf("SCRATCH after the reset at offset %0d", offset));
      wr(R_SCRATCH, ~own);
      expect_reg(R_SCRATCH, ~own, $sformatf("SCRATCH written after the reset at offset %0d", offset));
    end
    $display("%s: PSLVERR and zero at offsets%s", kind, refused);
    $display("%s: own %s at offsets%s", kind, write ? "completion" : "data", answered);
    if (wrong != "") $display("%s: wrong answer at offsets%s", kind, wrong);
  endtask

  // Accesses at the end of each reset
  task automatic test_apb_reset_edges();
    /*verilator no_inline_task*/
    bit [31:0] data;
    bit err;
    int waits;
    bit [31:0] current;
    longint released;
    longint done_at;

    // The first pclk cycles after the core reset ends, rst_n rising 0 to 13
    // core cycles after an aligned edge and the access starting two pclk
    // edges after it, so the release falls on both sides of the SETUP edge.
    // Reads take the even shifts and writes the odd ones.
    for (int shift = 0; shift < 14; shift++) begin
      bit pass;
      string what;
      pass = shift % 2;
      what = $sformatf("%s with rst_n rising %0d core cycles after the pclk edge two before SETUP", pass ? "write" : "read",
                       shift);
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (8) @(posedge clk);
      pclk_align();
      fork
        begin
          repeat (2) @(posedge pclk);
          apb_xfer(pass, pass ? R_SCRATCH : R_ID, 32'hC0DE_0000 | shift, pass ? 4'hF : 4'h0, data, err, waits);
        end
        begin
          repeat (shift) @(posedge clk);
          rst_n <= 1'b1;
        end
      join
      psel <= 1'b0;
      penable <= 1'b0;
      if (!err || data != 0) fail($sformatf("%s: PSLVERR %0d, data 0x%08x", what, err, data));
      cut_wait_clear(what);
      expect_reg(R_SCRATCH, 32'h0, $sformatf("SCRATCH after the %s", what));
    end

    // Reads of ID with the SETUP phase on the first to fourth pclk edge after
    // rst_n asserts, early and late in the pclk period. Ready reaches the APB
    // side through two flops, so a read on the first two edges still waits
    // for it to fall, two and one wait states.
    for (int setup_edge = 1; setup_edge <= 4; setup_edge++) begin
      for (int late = 0; late < 2; late++) begin
        string what;
        int delay_ps = late ? 7600 : 100;
        int expected = (setup_edge < 3) ? 3 - setup_edge : 0;
        what = $sformatf("read on pclk edge %0d after rst_n fell %0d ps after an edge", setup_edge, delay_ps);
        pclk_align();
        fork
          begin
            #(delay_ps);
            rst_n <= 1'b0;
          end
          begin
            repeat (setup_edge - 1) @(posedge pclk);
            apb_xfer(0, R_ID, 0, 4'h0, data, err, waits);
          end
        join
        psel <= 1'b0;
        penable <= 1'b0;
        if (!err || data != 0) fail($sformatf("%s: PSLVERR %0d, data 0x%08x", what, err, data));
        if (waits != expected) fail($sformatf("%s: %0d wait states, expected %0d", what, waits, expected));
        repeat (8) @(posedge clk);
        rst_n <= 1'b1;
        cut_wait_clear(what);
      end
    end

    // The first pclk cycles after the APB reset ends, with the core running
    current = 32'hC0DE_1000;
    wr(R_SCRATCH, current);
    for (int gap = 0; gap < 4; gap++) begin
      for (int pass = 0; pass < 2; pass++) begin
        string what;
        bit [31:0] value;
        what = $sformatf("%s %0d pclk cycles after the APB reset", pass ? "write" : "read", gap);
        value = 32'hC0DE_1000 | (gap << 4) | 1;
        @(posedge pclk);
        presetn <= 1'b0;
        repeat (3) @(posedge pclk);
        presetn <= 1'b1;
        repeat (gap) @(posedge pclk);
        apb_xfer(pass, R_SCRATCH, value, pass ? 4'hF : 4'h0, data, err, waits);
        psel <= 1'b0;
        penable <= 1'b0;
        if (err) fail($sformatf("%s refused", what));
        else if (!pass && data != current) fail($sformatf("%s: 0x%08x, expected 0x%08x", what, data, current));
        if (pass) begin
          current = value;
          expect_reg(R_SCRATCH, current, what);
        end
      end
    end

    // APB reset released while the core is in reset, and while it clears
    // its counters: the first access waits for the clear and is answered
    for (int during = 0; during < 2; during++) begin
      string what;
      what = during ? "APB reset ending during the counter clear" : "APB reset ending during the core reset";
      @(posedge pclk);
      presetn <= 1'b0;
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (20) @(posedge clk);
      if (during) begin
        rst_n <= 1'b1;
        released = longint'(cycle);
        repeat (200) @(posedge clk);
      end
      @(posedge pclk);
      presetn <= 1'b1;
      if (!during) begin
        repeat (20) @(posedge clk);
        rst_n <= 1'b1;
        released = longint'(cycle);
        @(posedge pclk);
      end
      apb_xfer(0, R_ID, 0, 4'h0, data, err, waits);
      done_at = longint'(cycle);
      psel <= 1'b0;
      penable <= 1'b0;
      $display("%s: answered %0d core cycles after rst_n rose, PSLVERR %0d, data 0x%08x", what, done_at - released, err,
               data);
      if (err || data != ID_VALUE) fail($sformatf("%s: PSLVERR %0d, data 0x%08x", what, err, data));
      if (done_at - released < 4096) fail($sformatf("%s: answered %0d core cycles after rst_n rose, before the clear ended",
                                                   what, done_at - released));
      cut_wait_clear(what);
      expect_reg(R_SCRATCH, 32'h0, $sformatf("SCRATCH after the %s", what));
    end
  endtask

  task automatic run_test_apb_reset(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "apb_cut_read_id": test_apb_cut("read_id");
      "apb_cut_read_scratch": test_apb_cut("read_scratch");
      "apb_cut_write": test_apb_cut("write");
      "apb_reset_edges": test_apb_reset_edges();
      default: found = 0;
    endcase
  endtask
