// Assertions of the AxC gather

module cj_axg_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        reg_tbl_re,
    input logic [31:0] axg_tbl_rdata,
    input logic        axg_valid,
    input logic        pkt_axg_ready,
    input logic [ 4:0] axg_flow,
    input logic [63:0] axg_data,
    input logic [ 3:0] axg_count,
    input logic        axg_last,
    input logic        axg_drop,
    input logic [27:0] axg_pos,
    input logic        axg_bank,
    input logic [ 8:0] axg_next_close,
    input logic        g0_push,
    input logic        g1_push,
    input logic        gq_pop,
    input logic        gq_nonempty,
    input logic [ 7:0] gq_count,
    input logic        g_lost,
    input logic        w0_push,
    input logic        w1_push,
    input logic [ 4:0] wq_count,
    input logic          ld_restart,
    input logic          ld_resync,
    input logic          ld_origin,
    input logic [   7:0] ld_x,
    input logic          grid_busy,
    input logic [   1:0] grid_we,
    input logic [   3:0] grid_pair,
    input logic [  31:0] grid_hold,
    input logic          cut_upd,
    input logic          cut_in_restart,
    input logic          cut_flush,
    input logic [   4:0] cut_fpick,
    input logic [  63:0] cfg_en,
    input logic [  63:0] cfg_m3,
    input logic [ 767:0] cfg_nc,
    input logic [ 511:0] cfg_phase,
    input logic [ 959:0] cfg_kmask,
    input logic [1855:0] cfg_dinit,
    input logic        mask_clr_busy,
    input logic        mask_tbl_we,
    input logic        mask_tbl_re,
    input logic        mask_cut_re
);

  localparam int GQ_DEPTH = 128;
  localparam int WQ_DEPTH = 16;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // PAYLOAD HANDSHAKE
  a_out_hold :
  assert property (axg_valid && !pkt_axg_ready |=> axg_valid && $stable(
      {axg_flow, axg_data, axg_count, axg_last, axg_drop, axg_pos, axg_bank}
  ));
  a_out_count :
  assert property (axg_valid |-> axg_count != 4'd0 && axg_count <= 4'd8);
  a_out_full :
  assert property (axg_valid && !axg_last |-> axg_count == 4'd8);
  a_out_drop :
  assert property (axg_valid && axg_drop |-> axg_last);
  a_next_close :
  assert property (axg_next_close <= 9'd256);

  // GROUP QUEUE
  a_gq_overflow :
  assert property (32'(gq_count) + 32'(g0_push) + 32'(g1_push) - 32'(gq_pop && gq_nonempty) <=
                   GQ_DEPTH);
  a_gq_underflow :
  assert property (gq_pop |-> gq_nonempty);
  a_gq_third :
  assert property (!g_lost);
  a_gq_order :
  assert property (g1_push |-> g0_push);

  // WORD QUEUE
  a_wq_overflow :
  assert property (32'(wq_count) + 32'(w0_push) + 32'(w1_push) <= WQ_DEPTH + 32'(pkt_axg_ready && wq_count != 0));
  a_wq_order :
  assert property (w1_push |-> w0_push);

  // GRID KEEPER
  // Every restart frame starts at X 0, which the keeper's block product relies on
  a_grid_restart_x0 :
  assert property (ld_restart |-> ld_x == 8'd0);
  a_grid_write_held :
  assert property (grid_we != 2'd0 |-> cut_in_restart && !cut_upd);
  a_grid_busy_held :
  assert property (grid_busy |-> cut_in_restart);

  // KEPT CONTAINERS
  // Grid, method and method 1 block fields of container c equal in both
  // banks (with equal N_c and k, equal dinit means equal N_st)
  function automatic logic fields_same(int c);
    return cfg_en[c] == cfg_en[c+32] && cfg_m3[c] == cfg_m3[c+32] &&
        cfg_nc[12*c+:12] == cfg_nc[12*(c+32)+:12] &&
        cfg_phase[8*c+:8] == cfg_phase[8*(c+32)+:8] &&
        cfg_kmask[15*c+:15] == cfg_kmask[15*(c+32)+:15] &&
        cfg_dinit[29*c+:29] == cfg_dinit[29*(c+32)+:29];
  endfunction

  logic [31:0] same_now;
  always_comb begin
    for (int c = 0; c < 32; c++) same_now[c] = fields_same(c);
  end

  // Only a live bank change holds containers, and only those it keeps. A
  // held container is never flushed and never written by the walk.
  a_keep_live_only :
  assert property (ld_restart && (ld_resync || ld_origin) |=> grid_hold == 32'd0);
  a_keep_fields :
  assert property (cut_in_restart |-> (grid_hold & ~same_now) == 32'd0);
  a_keep_no_flush :
  assert property (cut_flush |-> !grid_hold[cut_fpick]);
  a_keep_no_write_0 :
  assert property (grid_we[0] |-> !grid_hold[{grid_pair, 1'b0}]);
  a_keep_no_write_1 :
  assert property (grid_we[1] |-> !grid_hold[{grid_pair, 1'b1}]);

  // TABLE READ DATA
  a_tbl_zero :
  assert property (!$past(reg_tbl_re, 3) |-> axg_tbl_rdata == 32'd0);

  // MASK CLEARING SWEEP
  // No table access meets the sweep, and the cutter reads no mask during it
  a_mask_clr_write :
  assert property (mask_clr_busy |-> !mask_tbl_we);
  a_mask_clr_read :
  assert property (mask_clr_busy |-> !mask_tbl_re && !mask_cut_re);

endmodule

bind cj_axc_gather cj_axg_sva u_axg_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .reg_tbl_re    (reg_tbl_re),
    .axg_tbl_rdata (axg_tbl_rdata),
    .axg_valid     (axg_valid),
    .pkt_axg_ready (pkt_axg_ready),
    .axg_flow      (axg_flow),
    .axg_data      (axg_data),
    .axg_count     (axg_count),
    .axg_last      (axg_last),
    .axg_drop      (axg_drop),
    .axg_pos       (axg_pos),
    .axg_bank      (axg_bank),
    .axg_next_close(axg_next_close),
    .g0_push       (axg_g0_push),
    .g1_push       (axg_g1_push),
    .gq_pop        (axg_gq_pop),
    .gq_nonempty   (axg_gq_nonempty),
    .gq_count      (axg_gq_count),
    .g_lost        (axg_g_lost),
    .w0_push       (axg_w0_push),
    .w1_push       (axg_w1_push),
    .wq_count      (axg_wq_count),
    .ld_restart    (axg_ld_restart),
    .ld_resync     (axg_gq_head[105]),
    .ld_origin     (axg_gq_head[106]),
    .ld_x          (axg_gq_head[82:75]),
    .grid_busy     (axg_grid_busy),
    .grid_we       (axg_grid_we),
    .grid_pair     (axg_grid_pair),
    .grid_hold     (axg_grid_hold),
    .cut_upd       (u_cut.axg_upd),
    .cut_in_restart(u_cut.axg_in_restart),
    .cut_flush     (u_cut.axg_do_flush),
    .cut_fpick     (u_cut.axg_fpick),
    .cfg_en        (axg_cfg_en),
    .cfg_m3        (axg_cfg_m3),
    .cfg_nc        (axg_cfg_nc),
    .cfg_phase     (axg_cfg_phase),
    .cfg_kmask     (axg_cfg_kmask),
    .cfg_dinit     (axg_cfg_dinit),
    .mask_clr_busy (u_cfg.axg_clr_busy),
    .mask_tbl_we   (u_cfg.tbl_we_q && u_cfg.axg_mask_hit),
    .mask_tbl_re   (u_cfg.axg_mask_tbl_re),
    .mask_cut_re   (axg_mask_re)
);
