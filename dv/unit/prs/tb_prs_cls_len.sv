// Unit testbench of the classifier verdict on VSD and Ctrl_AxC payload lengths

`timescale 1ns / 1ps

module tb_prs_cls_len;

  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [47:0] LMAC = 48'h02_00_00_00_00_10;
  localparam logic [47:0] PEER = 48'h02_00_00_00_00_20;
  localparam logic [15:0] ETYPE = 16'hFC3D;
  localparam int RXMAP_WORD0 = 'h600;
  localparam int FLOW_WORD0 = 'h400;
  localparam int ID_VSD = 5;
  localparam int ID_CTRL = 6;
  localparam int ID_SCM = 7;
  localparam int H = 10;  // activation hyperframe of the commit

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         rxq_hdr_valid = 1'b0;
  logic [255:0] rxq_hdr_data = '0;
  logic [ 10:0] rxq_hdr_len = '0;
  logic [  3:0] cfg_egr_en = 4'b0001;
  logic [ 63:0] cfg_etype = {48'd0, ETYPE};
  logic [191:0] cfg_lmac = {144'd0, LMAC};
  logic [ 23:0] cfg_axc_pt = {18'd0, 6'h01};
  logic [191:0] cfg_fsa = '0;
  logic [191:0] cfg_fmask = '1;
  logic [ 31:0] cfg_nbf_m1_b0 = '0;
  logic [ 31:0] cfg_nbf_m1_b1 = '0;
  logic [  3:0] reg_act_bank = '0;
  logic [  3:0] reg_cmt_busy = '0;
  logic [ 79:0] reg_cmt_hf = {60'd0, 20'(H)};
  logic [111:0] rdb_pos = '0;
  logic [111:0] rdb_base = '0;
  logic         reg_tbl_we = 1'b0;
  logic [  1:0] reg_tbl_link = '0;
  logic [ 11:0] reg_tbl_addr = '0;
  logic [ 31:0] reg_tbl_wdata = '0;
  logic         reg_tbl_bank = 1'b0;
  logic         prs_clr_busy;
  logic [  8:0] prs_clr_addr;
  logic         cls_valid;
  logic [  1:0] cls_action;
  logic [  1:0] cls_link;
  logic [  5:0] cls_flow;
  logic [ 27:0] cls_pos;
  logic [  7:0] cls_seg;
  logic [ 30:0] cls_seq;
  logic         cls_ts;
  logic         cls_end;
  logic         cls_abort;
  logic [  2:0] cls_last_bits;
  logic [ 10:0] cls_pay_len;
  logic         cls_shift;
  logic         cls_align;
  logic         cls_ev_unknown;
  logic         cls_ev_bad_hdr;
  logic [  9:0] clr_cnt;

  always #1 clk = ~clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clr_cnt <= '0;
    else if (!clr_cnt[9]) clr_cnt <= clr_cnt + 10'd1;
  end

  assign prs_clr_busy = !clr_cnt[9];
  assign prs_clr_addr = clr_cnt[8:0];

  cj_prs_cls dut (.*);

  int errors = 0;
  int checked = 0;

  task automatic tbl_write(int bank, int addr, int data);
    @(posedge clk);
    reg_tbl_we    <= 1'b1;
    reg_tbl_link  <= 2'd0;
    reg_tbl_bank  <= 1'(bank);
    reg_tbl_addr  <= 12'(addr);
    reg_tbl_wdata <= 32'(data);
    @(posedge clk);
    reg_tbl_we <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  task automatic ctrl_words(int bank, int flow, int khf, int segb, int v);
    tbl_write(bank, FLOW_WORD0 + 8 * flow + 5, (segb << 16) | khf);
    tbl_write(bank, FLOW_WORD0 + 8 * flow + 6, (4 << 16) | v);
  endtask

  // One control header alone through the pipeline, then its verdict
  task automatic send(string name, int id, int sub, int hfn, int seg, int pay, bit taken);
    logic [7:0] hdr[32];
    int cycles = 0;
    foreach (hdr[i]) hdr[i] = 8'd0;
    for (int i = 0; i < 6; i++) begin
      hdr[i]   = LMAC[8*(5-i)+:8];
      hdr[6+i] = PEER[8*(5-i)+:8];
    end
    hdr[12] = ETYPE[15:8];
    hdr[13] = ETYPE[7:0];
    hdr[14] = {2'b00, CJ_PT_CTRL};
    hdr[15] = {(seg == 0), 1'b0, 6'(id)};
    hdr[19] = 8'd1;
    hdr[20] = 8'(hfn);
    hdr[21] = 8'(seg);
    hdr[24] = 8'(sub);
    @(posedge clk);
    rxq_hdr_valid <= 1'b1;
    foreach (hdr[i]) rxq_hdr_data[8*i+:8] <= hdr[i];
    rxq_hdr_len <= 11'(CJ_CTL_PAY_OFF + pay + CJ_FCS_BYTES);
    @(posedge clk);
    rxq_hdr_valid <= 1'b0;
    do begin
      @(posedge clk);
      #0.1;
      cycles++;
    end while (!cls_valid && cycles < 40);
    checked++;
    if (!cls_valid) begin
      errors++;
      $display("%s: no verdict", name);
    end else if ((cls_action != 2'd0) != taken || cls_ev_bad_hdr != !taken) begin
      errors++;
      $display("%s: action %0d bad header %0b, expected %s", name, cls_action, cls_ev_bad_hdr,
               taken ? "taken" : "a bad header");
    end
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // During the sweep every control packet is a bad header
    repeat (20) @(posedge clk);
    send("sweep", ID_VSD, CJ_SUB_VSD, 12, 0, 64, 1'b0);
    while (prs_clr_busy) @(posedge clk);

    // Received flow map in both banks, V 64 in bank 0 and V 100 and segments in bank 1
    for (int b = 0; b < 2; b++) begin
      tbl_write(b, RXMAP_WORD0 + ID_VSD, 'h100 | 32);
      tbl_write(b, RXMAP_WORD0 + ID_CTRL, 'h100 | 33);
      tbl_write(b, RXMAP_WORD0 + ID_SCM, 'h100 | 34);
    end
    ctrl_words(0, 32, 1, 1500, 64);
    ctrl_words(0, 33, 2, 1500, 64);
    ctrl_words(1, 32, 1, 1500, 100);
    ctrl_words(1, 33, 1, 1200, 2000);

    // Active bank 0, no commit under way
    send("idle VSD 64", ID_VSD, CJ_SUB_VSD, H + 2, 0, 64, 1'b1);
    send("idle VSD 16", ID_VSD, CJ_SUB_VSD, H + 2, 0, 16, 1'b0);
    send("idle VSD 100", ID_VSD, CJ_SUB_VSD, H + 2, 0, 100, 1'b0);
    send("idle VSD segment 1", ID_VSD, CJ_SUB_VSD, H + 2, 1, 64, 1'b0);
    send("idle Ctrl_AxC 128", ID_CTRL, CJ_SUB_CTRL, H + 2, 0, 128, 1'b1);
    send("idle Ctrl_AxC 64", ID_CTRL, CJ_SUB_CTRL, H + 2, 0, 64, 1'b0);
    send("slow C&M", ID_SCM, CJ_SUB_SCM, 0, 0, 333, 1'b1);

    // BUSY: bank 1 from hyperframe h on
    reg_cmt_busy <= 4'b0001;
    send("busy VSD 64 before h", ID_VSD, CJ_SUB_VSD, H - 1, 0, 64, 1'b1);
    send("busy VSD 100 before h", ID_VSD, CJ_SUB_VSD, H - 1, 0, 100, 1'b0);
    send("busy VSD 64 at h", ID_VSD, CJ_SUB_VSD, H, 0, 64, 1'b0);
    send("busy VSD 100 at h", ID_VSD, CJ_SUB_VSD, H, 0, 100, 1'b1);
    send("busy VSD 100 after h", ID_VSD, CJ_SUB_VSD, H + 1, 0, 100, 1'b1);
    send("busy Ctrl_AxC 128 before h", ID_CTRL, CJ_SUB_CTRL, H - 1, 0, 128, 1'b1);
    send("busy Ctrl_AxC segment 0", ID_CTRL, CJ_SUB_CTRL, H, 0, 1200, 1'b1);
    send("busy Ctrl_AxC segment 1", ID_CTRL, CJ_SUB_CTRL, H, 1, 800, 1'b1);
    send("busy Ctrl_AxC segment 1 long", ID_CTRL, CJ_SUB_CTRL, H, 1, 1200, 1'b0);
    send("busy Ctrl_AxC segment 2", ID_CTRL, CJ_SUB_CTRL, H, 2, 800, 1'b0);

    // Bank 1 active and a commit back to bank 0 under way
    reg_act_bank <= 4'b0001;
    send("busy back VSD 100 before h", ID_VSD, CJ_SUB_VSD, H - 1, 0, 100, 1'b1);
    send("busy back VSD 64 at h", ID_VSD, CJ_SUB_VSD, H, 0, 64, 1'b1);
    send("busy back VSD 100 at h", ID_VSD, CJ_SUB_VSD, H, 0, 100, 1'b0);

    // After the commit, bank 1 for every packet
    reg_cmt_busy <= 4'b0000;
    send("done VSD 64 at h", ID_VSD, CJ_SUB_VSD, H, 0, 64, 1'b0);
    send("done VSD 100 before h", ID_VSD, CJ_SUB_VSD, H - 1, 0, 100, 1'b1);

    $display("%0d packets, %0d errors", checked, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
