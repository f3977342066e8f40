// Assertions of the ingress position tracker

module cj_trk_sva (
    input logic          clk,
    input logic          rst_n,
    input logic          reg_cmt_busy,
    input logic          trk_cw_valid,
    input logic [   7:0] trk_cw_mask,
    input logic [   4:0] trk_cw_y,
    input logic [  19:0] trk_cw_hf,
    input logic          trk_iq_valid,
    input logic [   7:0] trk_iq_mask,
    input logic          trk_iq_sof,
    input logic [   2:0] trk_iq_sof_lane,
    input logic [  27:0] trk_iq_pos,
    input logic          trk_resync,
    input logic          trk_hf_start,
    input logic [  19:0] trk_ing_hf,
    input logic          trk_bank,
    input logic [   3:0] trk_ev,
    input logic          locked,
    input logic          bank_q,
    input logic          lock,
    input logic [  19:0] bfn150,
    input logic [  20:0] lock_base,
    input logic [  19:0] cmt_hf,
    input logic [   8:0] copy_b0,
    input logic [   8:0] copy_b1,
    input logic [1023:0] lcfg_b0,
    input logic [1023:0] lcfg_b1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [19:0] HF_MOD = 20'd614400;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // BEAT OUTPUTS
  a_cw_mask :
  assert property (trk_cw_valid |-> trk_cw_mask != 8'd0);
  a_iq_mask :
  assert property (trk_iq_valid |-> trk_iq_mask != 8'd0);
  a_disjoint :
  assert property (trk_cw_valid && trk_iq_valid |-> (trk_cw_mask & trk_iq_mask) == 8'd0);
  a_sof_lane :
  assert property (trk_iq_valid && trk_iq_sof |-> trk_iq_mask[trk_iq_sof_lane]);
  a_cw_y :
  assert property (trk_cw_valid |-> trk_cw_y < 5'd20);
  a_cw_hf :
  assert property (trk_cw_valid |-> trk_cw_hf < HF_MOD);
  a_iq_hf :
  assert property (trk_iq_valid |-> trk_iq_pos[27:8] < HF_MOD);
  a_ing_hf :
  assert property (trk_ing_hf < HF_MOD);

  // RESYNCHRONIZATION
  a_resync_quiet :
  assert property (trk_resync |-> !trk_cw_valid && !trk_iq_valid);
  a_jump_resync :
  assert property (trk_ev[0] |-> trk_resync);
  a_unlocked :
  assert property (trk_resync |-> !locked);
  a_hf_event :
  assert property (trk_hf_start == trk_ev[3]);

  // BANK
  a_bank_switch :
  assert property (reg_cmt_busy && $past(reg_cmt_busy) && $changed(trk_bank) |-> trk_hf_start);
  a_bank_once :
  assert property (reg_cmt_busy && $changed(trk_bank) |=> $stable(trk_bank) || !reg_cmt_busy);

  // A lock decides its bank from the BFN of its own label
  a_lock_base :
  assert property (lock |-> lock_base == {1'b0, bfn150} - {1'b0, $past(cmt_hf)});

  // The copy of the bank in force is never older than its field
  logic [1023:0] lcfg_used;
  logic [   8:0] field_used;

  assign lcfg_used = bank_q ? lcfg_b1 : lcfg_b0;
  assign field_used = {
    lcfg_used[CJ_LC_ING_EN], lcfg_used[CJ_LC_BEAT_M1_LSB+:3], lcfg_used[CJ_LC_CWB_LSB+:5]
  };

  a_cfg_copy :
  assert property ((bank_q ? copy_b1 : copy_b0) == field_used);

endmodule

bind cj_trk cj_trk_sva u_trk_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .reg_cmt_busy   (reg_cmt_busy),
    .trk_cw_valid   (trk_cw_valid),
    .trk_cw_mask    (trk_cw_mask),
    .trk_cw_y       (trk_cw_y),
    .trk_cw_hf      (trk_cw_hf),
    .trk_iq_valid   (trk_iq_valid),
    .trk_iq_mask    (trk_iq_mask),
    .trk_iq_sof     (trk_iq_sof),
    .trk_iq_sof_lane(trk_iq_sof_lane),
    .trk_iq_pos     (trk_iq_pos),
    .trk_resync     (trk_resync),
    .trk_hf_start   (trk_hf_start),
    .trk_ing_hf     (trk_ing_hf),
    .trk_bank       (trk_bank),
    .trk_ev         (trk_ev),
    .locked         (trk_locked),
    .bank_q         (trk_bank_q),
    .lock           (trk_lock),
    .bfn150         (trk_bfn150_q),
    .lock_base      (trk_lock_base_q),
    .cmt_hf         (reg_cmt_hf),
    .copy_b0        ({trk_en_b0, trk_beat_b0, trk_cwb_b0}),
    .copy_b1        ({trk_en_b1, trk_beat_b1, trk_cwb_b1}),
    .lcfg_b0        (reg_lcfg_b0),
    .lcfg_b1        (reg_lcfg_b1)
);
