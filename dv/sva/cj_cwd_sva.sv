// Assertions of the control-word demultiplexer

module cj_cwd_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        reg_tbl_re,
    input logic [31:0] cwd_tbl_rdata,
    input logic        cwd_sw_valid,
    input logic [ 3:0] cwd_sw_class,
    input logic        cwd_cm_valid,
    input logic [ 3:0] cwd_cm_count,
    input logic        cwd_cb_valid,
    input logic        pkt_cb_ready,
    input logic        cwd_cb_ctrl,
    input logic [63:0] cwd_cb_data,
    input logic [ 3:0] cwd_cb_count,
    input logic        cwd_cb_hfs,
    input logic [19:0] cwd_cb_hf,
    input logic        cwd_cb_bank,
    input logic        cb_push,
    input logic [ 3:0] cb_wptr,
    input logic [ 3:0] cb_rptr
);

  localparam int CB_DEPTH = 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // VSD AND CTRL_AXC HANDSHAKE
  a_cb_hold :
  assert property (cwd_cb_valid && !pkt_cb_ready |=> cwd_cb_valid && $stable(
      {cwd_cb_ctrl, cwd_cb_data, cwd_cb_count, cwd_cb_hfs, cwd_cb_hf, cwd_cb_bank}
  ));
  a_cb_count :
  assert property (cwd_cb_valid |-> cwd_cb_count != 4'd0 && cwd_cb_count <= 4'd8);

  // FIFO
  a_cb_overflow :
  assert property (cb_push |-> 4'(cb_wptr - cb_rptr) < CB_DEPTH);
  a_cb_level :
  assert property (4'(cb_wptr - cb_rptr) <= CB_DEPTH);

  // OTHER OUTPUTS
  a_cm_count :
  assert property (cwd_cm_valid |-> cwd_cm_count != 4'd0 && cwd_cm_count <= 4'd8);
  a_sw_class :
  assert property (cwd_sw_valid |-> cwd_sw_class >= 4'd1 && cwd_sw_class <= 4'd4);
  a_tbl_zero :
  assert property (!$past(reg_tbl_re, 3) |-> cwd_tbl_rdata == 32'd0);

endmodule

bind cj_cwd cj_cwd_sva u_cwd_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .reg_tbl_re   (reg_tbl_re),
    .cwd_tbl_rdata(cwd_tbl_rdata),
    .cwd_sw_valid (cwd_sw_valid),
    .cwd_sw_class (cwd_sw_class),
    .cwd_cm_valid (cwd_cm_valid),
    .cwd_cm_count (cwd_cm_count),
    .cwd_cb_valid (cwd_cb_valid),
    .pkt_cb_ready (pkt_cb_ready),
    .cwd_cb_ctrl  (cwd_cb_ctrl),
    .cwd_cb_data  (cwd_cb_data),
    .cwd_cb_count (cwd_cb_count),
    .cwd_cb_hfs   (cwd_cb_hfs),
    .cwd_cb_hf    (cwd_cb_hf),
    .cwd_cb_bank  (cwd_cb_bank),
    .cb_push      (cwd_cb_push),
    .cb_wptr      (cwd_cb_wptr),
    .cb_rptr      (cwd_cb_rptr)
);
