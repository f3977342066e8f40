// Cover points inside one link

module cj_cover_link (
    input logic          clk,
    input logic          rst_n,
    input logic          fi_valid,
    input logic [1023:0] reg_lcfg_b0,
    input logic [1023:0] reg_lcfg_b1,
    input logic          trk_bank,
    input logic [  19:0] trk_ing_hf,
    input logic [  19:0] bld_egr_hf,
    input logic          pob_ax_valid,
    input logic          pob_ax_hit,
    input logic          pob_cr_valid,
    input logic          pob_cr_hit,
    input logic          prs_pb_valid,
    input logic          pob_pb_ready,
    input logic          prs_pb_first,
    input logic [   5:0] prs_pb_flow,
    input logic          prs_cm_valid,
    input logic          hdo_cm_ready,
    input logic          prs_cm_first,
    input logic          prs_fc_valid,
    input logic          fco_fc_ready,
    input logic          prs_fc_last
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [19:0] HF_LAST = 20'd614399;

  // Beat width of the bank the tracker uses
  wire [1023:0] cfg = trk_bank ? reg_lcfg_b1 : reg_lcfg_b0;
  wire [2:0] beat_m1 = cfg[CJ_LC_BEAT_M1_LSB+:3];

  // INGRESS WORD WIDTH
  c_width_8 :
  cover property (fi_valid && beat_m1 == 3'd0);
  c_width_16 :
  cover property (fi_valid && beat_m1 == 3'd1);
  c_width_24 :
  cover property (fi_valid && beat_m1 == 3'd2);
  c_width_32 :
  cover property (fi_valid && beat_m1 == 3'd3);
  c_width_40 :
  cover property (fi_valid && beat_m1 == 3'd4);
  c_width_48 :
  cover property (fi_valid && beat_m1 == 3'd5);
  c_width_56 :
  cover property (fi_valid && beat_m1 == 3'd6);
  c_width_64 :
  cover property (fi_valid && beat_m1 == 3'd7);

  // BFN WRAP
  c_ing_bfn_wrap :
  cover property ($past(trk_ing_hf) == HF_LAST && trk_ing_hf == 20'd0);
  c_egr_bfn_wrap :
  cover property ($past(bld_egr_hf) == HF_LAST && bld_egr_hf == 20'd0);

  // ZERO FILL
  c_zero_fill_axc :
  cover property (pob_ax_valid && !pob_ax_hit);
  c_zero_fill_ctrl :
  cover property (pob_cr_valid && !pob_cr_hit);

  // RECEIVED FLOW CLASSES
  wire pb_first = prs_pb_valid && pob_pb_ready && prs_pb_first;

  c_rx_axc :
  cover property (pb_first && !prs_pb_flow[5]);
  c_rx_vsd :
  cover property (pb_first && prs_pb_flow == CJ_FLOW_VSD);
  c_rx_ctrl_axc :
  cover property (pb_first && prs_pb_flow == CJ_FLOW_CTRL);
  c_rx_scm :
  cover property (prs_cm_valid && hdo_cm_ready && prs_cm_first);
  c_rx_fcm :
  cover property (prs_fc_valid && fco_fc_ready && prs_fc_last);

endmodule

module cj_cover_axg (
    input logic clk,
    input logic rst_n,
    input logic axg_valid,
    input logic pkt_axg_ready,
    input logic axg_last,
    input logic axg_drop,
    input logic axg_method3,
    input logic axg_stuffed
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire packet_end = axg_valid && pkt_axg_ready && axg_last && !axg_drop;

  // MAPPING METHODS
  c_method1 :
  cover property (packet_end && !axg_method3);
  c_method1_stuffing :
  cover property (packet_end && !axg_method3 && axg_stuffed);
  c_method3 :
  cover property (packet_end && axg_method3);

endmodule

module cj_cover_hdo (
    input logic        clk,
    input logic        rst_n,
    input logic        in_start,
    input logic [30:0] prs_cm_seq,
    input logic        prs_cm_fseg,
    input logic        prs_cm_end,
    input logic        prs_cm_abort,
    input logic [ 2:0] prs_cm_last_bits
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Sequence number of the last first segment taken
  logic [30:0] first_seq;
  logic        first_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seq  <= 31'd0;
      first_seen <= 1'b0;
    end else if (in_start && prs_cm_fseg) begin
      first_seq  <= prs_cm_seq;
      first_seen <= 1'b1;
    end
  end

  wire [30:0] distance = prs_cm_seq - first_seq;
  wire odd_end = in_start && prs_cm_end && !prs_cm_abort && (prs_cm_last_bits != 3'd0);

  // SLOW C&M REASSEMBLY
  c_rx_scm_odd_end :
  cover property (odd_end);
  c_rx_scm_odd_end_split3 :
  cover property (odd_end && !prs_cm_fseg && first_seen && distance >= 31'd2 &&
                  distance < 31'd256);
  c_rx_scm_abort :
  cover property (in_start && prs_cm_end && prs_cm_abort);

endmodule

bind cj_link cj_cover_link u_cj_cover_link (
    .clk          (clk),
    .rst_n        (rst_n),
    .fi_valid     (fi_valid),
    .reg_lcfg_b0  (reg_lcfg_b0),
    .reg_lcfg_b1  (reg_lcfg_b1),
    .trk_bank     (trk_bank),
    .trk_ing_hf   (trk_ing_hf),
    .bld_egr_hf   (bld_egr_hf),
    .pob_ax_valid (pob_ax_valid),
    .pob_ax_hit   (pob_ax_hit),
    .pob_cr_valid (pob_cr_valid),
    .pob_cr_hit   (pob_cr_hit),
    .prs_pb_valid (prs_pb_valid),
    .pob_pb_ready (pob_pb_ready),
    .prs_pb_first (prs_pb_first),
    .prs_pb_flow  (prs_pb_flow),
    .prs_cm_valid (prs_cm_valid),
    .hdo_cm_ready (hdo_cm_ready),
    .prs_cm_first (prs_cm_first),
    .prs_fc_valid (prs_fc_valid),
    .fco_fc_ready (fco_fc_ready),
    .prs_fc_last  (prs_fc_last)
);

bind cj_axc_gather cj_cover_axg u_cj_cover_axg (
    .clk          (clk),
    .rst_n        (rst_n),
    .axg_valid    (axg_valid),
    .pkt_axg_ready(pkt_axg_ready),
    .axg_last     (axg_last),
    .axg_drop     (axg_drop),
    .axg_method3  (axg_cfg_m3[{axg_bank, axg_flow}]),
    .axg_stuffed  (u_cfg.axg_nst[{axg_bank, axg_flow}] != 12'd0)
);

bind cj_hdlc_egr cj_cover_hdo u_cj_cover_hdo (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_start        (in_start),
    .prs_cm_seq      (prs_cm_seq),
    .prs_cm_fseg     (prs_cm_fseg),
    .prs_cm_end      (prs_cm_end),
    .prs_cm_abort    (prs_cm_abort),
    .prs_cm_last_bits(prs_cm_last_bits)
);
