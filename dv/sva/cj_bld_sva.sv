// Assertions of the egress frame builder.

module cj_bld_sva (
    input logic          clk,
    input logic          rst_n,
    input logic          tl_active,
    input logic          tl_run,
    input logic [   2:0] cfg_beat_b0,
    input logic [   2:0] cfg_beat_b1,
    input logic [   4:0] cfg_cwb_b0,
    input logic [   4:0] cfg_cwb_b1,
    input logic          fo_ready,
    input logic          fo_valid,
    input logic [  63:0] fo_data,
    input logic [   7:0] fo_hfn,
    input logic [   7:0] fo_bf,
    input logic [   8:0] fo_offset,
    input logic          bld_bank,
    input logic          bld_sc_valid,
    input logic          axs_sc_ready,
    input logic [  27:0] bld_sc_pos,
    input logic          bld_sc_bank,
    input logic          bld_cr_valid,
    input logic          pob_cr_ready,
    input logic          bld_cr_ctrl,
    input logic [  27:0] bld_cr_pos,
    input logic [  12:0] bld_cr_boff,
    input logic [   4:0] bld_cr_nbytes,
    input logic          bld_cr_bank,
    input logic          pob_cr_valid,
    input logic          axs_iq_valid,
    input logic          bld_iq_ready,
    input logic          axs_iq_last,
    input logic          pf_alloc,
    input logic [   3:0] pf_alloc_tag,
    input logic [   3:0] pf_slot_free,
    input logic          pf_job_valid,
    input logic          asm_done,
    input logic [   3:0] sc_outstanding,
    input logic [  11:0] lead,
    input logic          job_full,
    input logic          cr_full,
    input logic          beat_full,
    input logic          beat_empty,
    input logic          beat_push,
    input logic          asm_iq_take,
    input logic          asm_iq_last_word,
    input logic [   2:0] asm_pk_count,
    input logic          gen_started,
    input logic          gen_bank,
    input logic [1023:0] lcfg_b0,
    input logic [1023:0] lcfg_b1,
    input logic          map_clr_busy,
    input logic          map_we,
    input logic          map_load
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // HANDSHAKES
  property p_hold_sc;
    @(posedge clk) disable iff (!rst_n) bld_sc_valid && !axs_sc_ready |=> bld_sc_valid && $stable(
        bld_sc_pos
    ) && $stable(
        bld_sc_bank
    );
  endproperty
  a_hold_sc :
  assert property (p_hold_sc);

  property p_hold_cr;
    @(posedge clk) disable iff (!rst_n) bld_cr_valid && !pob_cr_ready |=> bld_cr_valid && $stable(
        bld_cr_ctrl
    ) && $stable(
        bld_cr_pos
    ) && $stable(
        bld_cr_boff
    ) && $stable(
        bld_cr_nbytes
    ) && $stable(
        bld_cr_bank
    );
  endproperty
  a_hold_cr :
  assert property (p_hold_cr);

  property p_hold_fo;
    @(posedge clk) disable iff (!rst_n || !tl_active) fo_valid && !fo_ready |=> fo_valid && $stable(
        fo_data
    ) && $stable(
        fo_hfn
    ) && $stable(
        fo_bf
    ) && $stable(
        fo_offset
    );
  endproperty
  a_hold_fo :
  assert property (p_hold_fo);

  // Once started the framer always finds a beat
  a_fo_continuous :
  assert property (@(posedge clk) disable iff (!rst_n) fo_valid && tl_active |=> fo_valid || !tl_active);
  a_beat_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tl_run |-> !beat_empty);

  // QUEUES
  a_job_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) pf_job_valid |-> !job_full);
  a_cr_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) pob_cr_valid |-> !cr_full);
  a_beat_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> !beat_full);
  a_sc_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    axs_iq_valid && bld_iq_ready && axs_iq_last |-> sc_outstanding != 4'd0);

  // SLOTS AND PREFETCH
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) pf_alloc |-> pf_slot_free[pf_alloc_tag[1:0]]);
  a_lead_range :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      lead
  ) <= 12'sd6 && $signed(
      lead
  ) > -12'sd1024);
  a_frame_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) asm_done |-> asm_pk_count == 3'd0);
  a_iq_count :
  assert property (@(posedge clk) disable iff (!rst_n) asm_iq_take |-> axs_iq_last == asm_iq_last_word);

  // The running generator never reads a copy older than its field
  logic [1023:0] gen_lcfg;
  logic [   7:0] gen_copy;

  assign gen_lcfg = gen_bank ? lcfg_b1 : lcfg_b0;
  assign gen_copy = gen_bank ? {cfg_cwb_b1, cfg_beat_b1} : {cfg_cwb_b0, cfg_beat_b0};

  a_gen_cfg_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    gen_started |-> gen_copy == {gen_lcfg[CJ_LC_CWB_LSB+:5], gen_lcfg[CJ_LC_BEAT_M1_LSB+:3]});

  // BEATS
  logic [ 3:0] chk_bytes;
  logic [ 9:0] chk_frame;
  logic [ 9:0] chk_next_off;
  logic [63:0] chk_keep;

  assign chk_bytes = {1'b0, bld_bank ? cfg_beat_b1 : cfg_beat_b0} + 4'd1;
  assign chk_frame = {1'b0, (bld_bank ? cfg_cwb_b1 : cfg_cwb_b0), 4'd0};
  assign chk_next_off = {1'b0, fo_offset} + {6'd0, chk_bytes};
  always_comb begin
    for (int b = 0; b < 8; b++) begin
      chk_keep[8*b+:8] = (b < chk_bytes) ? 8'hff : 8'h00;
    end
  end

  a_upper_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n) fo_valid |-> (fo_data & ~chk_keep) == 64'd0);
  a_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n) fo_valid |-> {1'b0, fo_offset} < chk_frame);

  // The label of every beat is exactly the next one
  property p_next_label;
    logic [9:0] next_off
    ;
    logic [7:0] x;
    @(posedge clk) disable iff (!rst_n || !tl_active) (fo_valid && fo_ready,
    next_off = chk_next_off
    ,
    x = fo_bf
    ) ##1 tl_active |-> (next_off < chk_frame) ? (fo_offset == next_off[8:0] && fo_bf == x) :
        (fo_offset == next_off[8:0] - chk_frame[8:0] && fo_bf == x + 8'd1);
  endproperty
  a_next_label :
  assert property (p_next_label);

  // MAP CLEARING SWEEP
  // A table write during the sweep would be lost, and a lookup would see an
  // entry not yet cleared
  a_map_clr_write :
  assert property (@(posedge clk) disable iff (!rst_n) map_clr_busy |-> !map_we);
  a_map_clr_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) map_clr_busy |-> !map_load);

endmodule

bind cj_bld cj_bld_sva u_cj_bld_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .tl_active       (tl_active),
    .tl_run          (tl_run),
    .cfg_beat_b0     (cfg_beat_b0),
    .cfg_beat_b1     (cfg_beat_b1),
    .cfg_cwb_b0      (cfg_cwb_b0),
    .cfg_cwb_b1      (cfg_cwb_b1),
    .fo_ready        (fo_ready),
    .fo_valid        (fo_valid),
    .fo_data         (fo_data),
    .fo_hfn          (fo_hfn),
    .fo_bf           (fo_bf),
    .fo_offset       (fo_offset),
    .bld_bank        (bld_bank),
    .bld_sc_valid    (bld_sc_valid),
    .axs_sc_ready    (axs_sc_ready),
    .bld_sc_pos      (bld_sc_pos),
    .bld_sc_bank     (bld_sc_bank),
    .bld_cr_valid    (bld_cr_valid),
    .pob_cr_ready    (pob_cr_ready),
    .bld_cr_ctrl     (bld_cr_ctrl),
    .bld_cr_pos      (bld_cr_pos),
    .bld_cr_boff     (bld_cr_boff),
    .bld_cr_nbytes   (bld_cr_nbytes),
    .bld_cr_bank     (bld_cr_bank),
    .pob_cr_valid    (pob_cr_valid),
    .axs_iq_valid    (axs_iq_valid),
    .bld_iq_ready    (bld_iq_ready),
    .axs_iq_last     (axs_iq_last),
    .pf_alloc        (pf_alloc),
    .pf_alloc_tag    (pf_alloc_tag),
    .pf_slot_free    (pf_slot_free),
    .pf_job_valid    (pf_job_valid),
    .asm_done        (asm_done),
    .sc_outstanding  (sc_outstanding),
    .lead            (lead),
    .job_full        (u_asm.u_job_fifo.full),
    .cr_full         (u_asm.u_cr_fifo.full),
    .beat_full       (u_gen.u_beat_fifo.full),
    .beat_empty      (u_gen.beat_empty),
    .beat_push       (u_gen.g1_valid),
    .asm_iq_take     (u_asm.a_iq_take),
    .asm_iq_last_word(u_asm.a_iq_last_word),
    .asm_pk_count    (u_asm.pk_count),
    .gen_started     (u_gen.g_started),
    .gen_bank        (u_gen.g_bank),
    .lcfg_b0         (reg_lcfg_b0),
    .lcfg_b1         (reg_lcfg_b1),
    .map_clr_busy    (u_pf.clr_busy),
    .map_we          (u_pf.map_we),
    .map_load        (u_pf.m_load)
);
