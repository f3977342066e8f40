// Unit testbench of the fast C&M bridge toward the framer

`timescale 1ns / 1ps

module tb_fcm_egr;

  `include "cj_regmap.vh"

  localparam int RATE_FULL = 'hFFFF;  // just under one byte per cycle
  localparam int BURST_HIGH = 1518;
  localparam int BURST_LOW = 128;
  localparam int FILL_CYCLES = 2000;
  localparam int EV_FRAMES = 0;
  localparam int EV_POLICE = 2;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic [1023:0] reg_lcfg_b0 = '0;
  logic [1023:0] reg_lcfg_b1 = '0;
  logic          bld_bank = 1'b0;
  logic          prs_fc_valid = 1'b0;
  wire           fco_fc_ready;
  logic [  63:0] prs_fc_data = '0;
  logic [   3:0] prs_fc_count = '0;
  logic          prs_fc_last = 1'b0;
  wire           fco_valid;
  logic          fco_ready = 1'b1;
  wire  [   7:0] fco_data;
  wire           fco_last;
  wire           fco_error;
  wire  [   3:0] fco_ev;

  always #1 clk = ~clk;

  cj_fcm_egr dut (.*);

  int errors = 0;
  int ev_count[4];
  byte unsigned sent[$][$];
  byte unsigned got[$];
  int delivered = 0;

  // REFERENCE CRC-32
  function automatic bit [31:0] crc32(byte unsigned data[$]);
    bit [31:0] crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      crc ^= {24'd0, data[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // POLICER CONFIGURATION
  task automatic set_bank(int bank, int rate, int burst);
    if (bank == 0) begin
      reg_lcfg_b0[CJ_LC_FPE_RATE_LSB+:16]  = 16'(rate);
      reg_lcfg_b0[CJ_LC_FPE_BURST_LSB+:16] = 16'(burst);
    end else begin
      reg_lcfg_b1[CJ_LC_FPE_RATE_LSB+:16]  = 16'(rate);
      reg_lcfg_b1[CJ_LC_FPE_BURST_LSB+:16] = 16'(burst);
    end
  endtask

  // FRAME SOURCE
  // Sends n bytes with the FCS. When flip is set, the builder bank changes
  // in the cycle the last beat is taken.
  task automatic send_frame(int n, bit admit, int flip_to = -1);
    byte unsigned frame[$];
    bit [31:0] fcs;
    int beats = (n + 7) / 8;
    for (int i = 0; i < n - 4; i++) frame.push_back(8'($urandom));
    fcs = crc32(frame);
    for (int i = 0; i < 4; i++) frame.push_back(fcs[8*i+:8]);
    if (admit) sent.push_back(frame[0:n-5]);
    for (int w = 0; w < beats; w++) begin
      int count = (w == beats - 1) ? n - 8 * w : 8;
      @(posedge clk);
      if (!fco_fc_ready) begin
        $display("ERROR: input not ready");
        errors++;
      end
      prs_fc_valid <= 1'b1;
      prs_fc_last  <= (w == beats - 1);
      prs_fc_count <= 4'(count);
      for (int j = 0; j < 8; j++) prs_fc_data[8*j+:8] <= (j < count) ? frame[8*w+j] : 8'd0;
      if (w == beats - 1 && flip_to >= 0) bld_bank <= 1'(flip_to);
    end
    @(posedge clk);
    prs_fc_valid <= 1'b0;
    prs_fc_last  <= 1'b0;
  endtask

  // FRAMER SIDE
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < 4; e++) if (fco_ev[e]) ev_count[e]++;
      if (fco_valid && fco_ready) begin
        got.push_back(fco_data);
        if (fco_last) begin
          if (fco_error) begin
            $display("ERROR: frame %0d delivered with the error flag", delivered);
            errors++;
          end
          if (sent.size() == 0) begin
            $display("ERROR: frame of %0d bytes delivered, none expected", got.size());
            errors++;
          end else if (got != sent[0]) begin
            $display("ERROR: frame %0d delivered as %0d bytes, %0d expected or data differs", delivered, got.size(),
                     sent[0].size());
            errors++;
            void'(sent.pop_front());
          end else begin
            void'(sent.pop_front());
          end
          delivered++;
          got.delete();
        end
      end
    end
  end

  task automatic expect_events(string step, int frames, int police);
    repeat (1700) @(posedge clk);
    $display("%s: FCO_FRAMES %0d, FCO_POLICE %0d", step, ev_count[EV_FRAMES], ev_count[EV_POLICE]);
    if (ev_count[EV_FRAMES] != frames || ev_count[EV_POLICE] != police) begin
      $display("ERROR: %s: expected FCO_FRAMES %0d and FCO_POLICE %0d", step, frames, police);
      errors++;
    end
  endtask

  // SEQUENCE
  initial begin
    process::self().srandom(54);
    set_bank(0, RATE_FULL, BURST_HIGH);
    set_bank(1, RATE_FULL, BURST_LOW);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Full bucket, then a 600-byte frame judged in the cycle the burst drops
    repeat (FILL_CYCLES) @(posedge clk);
    send_frame(600, 0, 1);
    expect_events("600 bytes at the change to burst 128", 0, 1);

    // Under burst 128 with a full bucket
    repeat (FILL_CYCLES) @(posedge clk);
    send_frame(129, 0);
    expect_events("129 bytes at burst 128", 0, 2);
    repeat (FILL_CYCLES) @(posedge clk);
    send_frame(128, 1);
    expect_events("128 bytes at burst 128", 1, 2);

    // Back to burst 1518, judged in the cycle of the change with 128 tokens
    repeat (FILL_CYCLES) @(posedge clk);
    send_frame(120, 1, 0);
    expect_events("120 bytes at the change to burst 1518", 2, 2);
    repeat (FILL_CYCLES) @(posedge clk);
    send_frame(600, 1);
    expect_events("600 bytes at burst 1518", 3, 2);

    // A burst change in the last cycle of a bucket refill
    repeat (FILL_CYCLES) @(posedge clk);
    send_frame(1518, 0, 1);
    expect_events("1518 bytes at the change to burst 128", 3, 3);

    if (delivered != 3 || sent.size() != 0) begin
      $display("ERROR: %0d frames delivered, %0d still expected", delivered, sent.size());
      errors++;
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL: time-out");
    $finish;
  end

endmodule
