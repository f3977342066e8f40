// Unit testbench of the tracker's bank decision across a resynchronization

module tb_trk;

  localparam int HF_MOD = 614400;

  logic          clk = 0;
  logic          rst_n = 0;
  logic          fi_valid = 0;
  logic [  63:0] fi_data = 0;
  logic [   7:0] fi_hfn = 0;
  logic [   7:0] fi_bf = 0;
  logic [   8:0] fi_offset = 0;
  logic [1023:0] lcfg_b0 = '0;
  logic [1023:0] lcfg_b1 = '0;
  logic          act_bank = 0;
  logic          cmt_busy = 0;
  logic [  19:0] cmt_hf = 0;
  logic          sw_valid = 0;
  logic [   3:0] sw_class = 0;
  logic [   7:0] sw_byte = 0;
  logic [  19:0] sw_hf = 0;
  wire           iq_valid;
  wire  [  63:0] iq_data;
  wire  [   7:0] iq_mask;
  wire           iq_sof;
  wire  [   2:0] iq_sof_lane;
  wire  [  27:0] iq_pos;
  wire           iq_bank;
  wire           resync;
  wire           live;
  wire           hf_start;
  wire  [  19:0] ing_hf;
  wire           bank;

  always #1 clk = ~clk;

  cj_trk dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .fi_valid       (fi_valid),
      .fi_data        (fi_data),
      .fi_hfn         (fi_hfn),
      .fi_bf          (fi_bf),
      .fi_offset      (fi_offset),
      .tod            (64'd0),
      .reg_lcfg_b0    (lcfg_b0),
      .reg_lcfg_b1    (lcfg_b1),
      .reg_act_bank   (act_bank),
      .reg_cmt_busy   (cmt_busy),
      .reg_cmt_hf     (cmt_hf),
      .cwd_sw_valid   (sw_valid),
      .cwd_sw_class   (sw_class),
      .cwd_sw_byte    (sw_byte),
      .cwd_sw_hf      (sw_hf),
      .trk_cw_valid   (),
      .trk_cw_data    (),
      .trk_cw_mask    (),
      .trk_cw_x       (),
      .trk_cw_y       (),
      .trk_cw_hf      (),
      .trk_cw_bank    (),
      .trk_iq_valid   (iq_valid),
      .trk_iq_data    (iq_data),
      .trk_iq_mask    (iq_mask),
      .trk_iq_sof     (iq_sof),
      .trk_iq_sof_lane(iq_sof_lane),
      .trk_iq_pos     (iq_pos),
      .trk_iq_bank    (iq_bank),
      .trk_resync     (resync),
      .trk_live       (live),
      .trk_hf_start   (hf_start),
      .trk_hf_label   (),
      .trk_ing_hf     (ing_hf),
      .trk_bank       (bank),
      .trk_tod_cap    (),
      .trk_tod_hf     (),
      .trk_ev         ()
  );

  int errors = 0;
  int checked = 0;

  // COMMIT COMPLETION
  // Completes four cycles after ING_HF reaches h, when the egress is taken
  // as past h + L already
  bit egress_past = 0;
  int finish_in = -1;

  function automatic bit at_or_after(input int x, input int t);
    return ((x - t + HF_MOD) % HF_MOD) < HF_MOD / 2;
  endfunction

  always @(posedge clk) begin
    if (cmt_busy && egress_past && at_or_after(int'(ing_hf), int'(cmt_hf))) begin
      if (finish_in < 0) begin
        finish_in = 4;
      end else if (finish_in == 0) begin
        cmt_busy <= 0;
        act_bank <= ~act_bank;
        finish_in = -1;
      end else begin
        finish_in--;
      end
    end
  end

  // BFN bytes, BFN 0, after basic frame 8 of each hyperframe has started
  bit sw_due = 0;
  int sw_step = 0;
  always @(posedge clk) begin
    sw_valid <= 0;
    if (sw_due) begin
      sw_valid <= 1;
      sw_class <= (sw_step == 0) ? 4'd3 : 4'd4;
      sw_byte  <= 8'd0;
      sw_hf    <= ing_hf;
      sw_step  <= sw_step + 1;
      if (sw_step == 1) begin
        sw_due  <= 0;
        sw_step <= 0;
      end
    end
  end

  // BANK CHECK
  // Every IQ beat after the resynchronization carries bank 1 before the
  // expected switch and bank 0, the committed one, from its position on
  bit checking = 0;
  int switch_pos = 0;

  always @(posedge clk) begin
    if (rst_n && checking && iq_valid) begin
      bit want;
      want = int'(iq_pos) < switch_pos;
      if (iq_bank !== want) begin
        if (errors < 10) begin
          $display("ERROR beat at hyperframe %0d X %0d: bank %0d, expected %0d", iq_pos[27:8],
                   iq_pos[7:0], iq_bank, want);
        end
        errors++;
      end
      checked++;
    end
  end

  // FRAMER
  longint byte_pos;
  int cwb;
  int bbytes;

  task automatic beat(input int gap);
    int bflen = 16 * cwb;
    longint bf = byte_pos / bflen;
    @(negedge clk);
    fi_valid  = 1;
    fi_hfn    = 8'((bf / 256) % 150);
    fi_bf     = 8'(bf % 256);
    fi_offset = 9'(byte_pos % bflen);
    fi_data   = {32'($urandom), 32'($urandom)};
    if (bf % 256 == 8 && byte_pos % bflen < bbytes) sw_due <= 1;
    byte_pos += bbytes;
    @(negedge clk);
    fi_valid = 0;
    repeat (gap) @(negedge clk);
  endtask

  // Runs past position 299, commits with label h, then moves the framer mid
  // basic frame so that the tracker takes data again at X 0 of hyperframe
  // resume_hf. The new bank is expected from X 0 of switch_hf on.
  task automatic lock_case(input int t_bytes, input int b_bytes, input int gap, input int h,
                           input int resume_hf, input bit past, input int switch_hf,
                           input string name);
    /*verilator no_inline_task*/
    int errors_in = errors;
    logic [1023:0] lcfg = '0;
    cwb = t_bytes;
    bbytes = b_bytes;
    rst_n = 0;
    cmt_busy <= 0;
    act_bank <= 0;
    checking = 0;
    finish_in = -1;
    lcfg_b0 = '0;
    lcfg_b1 = '0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (4) @(negedge clk);

    // First configuration in bank 1, then the same link words in bank 0,
    // which the commit below activates. Only the pending bank is written.
    lcfg[0] = 1;
    lcfg[34:32] = 3'(b_bytes - 1);
    lcfg[44:40] = 5'(t_bytes);
    lcfg_b1 = lcfg;
    repeat (2) @(negedge clk);
    act_bank <= 1;
    repeat (2) @(negedge clk);
    lcfg_b0 = lcfg;

    byte_pos = 0;
    while (byte_pos < 300 * 16 * cwb + 3) beat(gap);
    if (!live) begin
      $display("ERROR %s: link not live before the loss", name);
      errors++;
    end
    egress_past = past;
    cmt_hf = 20'(h);
    cmt_busy <= 1;
    switch_pos = 256 * switch_hf;
    checking = 1;

    byte_pos = longint'(resume_hf) * 256 * 16 * cwb - 20 * bbytes;
    while (byte_pos < longint'(switch_hf + 1) * 256 * 16 * cwb) beat(gap);
    checking = 0;
    $display("%s: %0d errors", name, errors - errors_in);
  endtask

  initial begin
    process::self().srandom(3);
    lock_case(1, 7, 8, 5, 5, 0, 5, "T=8 B=56 h at the resume hyperframe");
    lock_case(1, 7, 8, 5, 5, 1, 5, "T=8 B=56 h at the resume hyperframe, egress past");
    lock_case(1, 7, 8, 3, 5, 1, 5, "T=8 B=56 h passed in the wait");
    lock_case(1, 7, 8, 3, 5, 0, 5, "T=8 B=56 h passed in the wait, egress behind");
    lock_case(1, 7, 8, 6, 5, 0, 6, "T=8 B=56 h after the resume hyperframe");
    lock_case(8, 8, 7, 5, 5, 1, 5, "T=64 B=64 h at the resume hyperframe, egress past");
    lock_case(8, 8, 7, 4, 5, 0, 5, "T=64 B=64 h passed in the wait");
    if (errors == 0 && checked > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
