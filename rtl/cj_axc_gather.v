// AxC container mapper, gather half: IQ bytes to per-container payload words

module cj_axc_gather #(
    parameter LINK  = 0,
    parameter AXC_N = 32  // containers per link, a power of two
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [1023:0] reg_lcfg_b0,
    input  wire [1023:0] reg_lcfg_b1,
    input  wire          reg_tbl_we,
    input  wire          reg_tbl_re,
    input  wire [   1:0] reg_tbl_link,
    input  wire [  11:0] reg_tbl_addr,
    input  wire [  31:0] reg_tbl_wdata,
    input  wire          reg_tbl_bank,
    output wire [  31:0] axg_tbl_rdata,
    input  wire          trk_iq_valid,
    input  wire [  63:0] trk_iq_data,
    input  wire [   7:0] trk_iq_mask,
    input  wire          trk_iq_sof,
    input  wire [   2:0] trk_iq_sof_lane,
    input  wire [  27:0] trk_iq_pos,
    input  wire          trk_iq_bank,
    input  wire          trk_resync,
    output wire          axg_valid,
    input  wire          pkt_axg_ready,
    output wire [   4:0] axg_flow,
    output wire [  63:0] axg_data,
    output wire [   3:0] axg_count,
    output wire          axg_last,
    output wire          axg_drop,
    output wire [  27:0] axg_pos,
    output wire          axg_bank,
    output wire [   8:0] axg_next_close
);

  // The shared include files define constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GQ_AW = 7;  // group queue, 128 entries
  localparam WQ_AW = 4;  // payload word queue, 16 entries
  localparam WQ_DEPTH = 1 << WQ_AW;
  localparam G_W = 107;
  localparam W_W = 104;

  // LINK CONFIGURATION
  // Only the ingress enable, T and N_bf of the link words are used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1023:0] axg_lcfg_b0 = reg_lcfg_b0;
  wire [1023:0] axg_lcfg_b1 = reg_lcfg_b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   4:0] axg_cwb_b0 = axg_lcfg_b0[CJ_LC_CWB_LSB+:5];
  wire [   4:0] axg_cwb_b1 = axg_lcfg_b1[CJ_LC_CWB_LSB+:5];

  // Both banks are copied into flops, because the IQ byte count reached the
  // group queue in the same cycle as the port and missed 575 MHz. Each beat
  // still selects its bank in its own cycle.
  reg  [   8:0] axg_iqb_b0;
  reg  [   8:0] axg_iqb_b1;
  reg  [   7:0] axg_nbf_m1_b0;
  reg  [   7:0] axg_nbf_m1_b1;
  reg           axg_ing_b0;
  reg           axg_ing_b1;
  reg           axg_link_keep;  // a bank change keeps the origin

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_iqb_b0    <= 9'd0;
      axg_iqb_b1    <= 9'd0;
      axg_nbf_m1_b0 <= 8'd0;
      axg_nbf_m1_b1 <= 8'd0;
      axg_ing_b0    <= 1'b0;
      axg_ing_b1    <= 1'b0;
      axg_link_keep <= 1'b0;
    end else begin
      axg_iqb_b0    <= {axg_cwb_b0, 4'd0} - {4'd0, axg_cwb_b0};
      axg_iqb_b1    <= {axg_cwb_b1, 4'd0} - {4'd0, axg_cwb_b1};
      axg_nbf_m1_b0 <= axg_lcfg_b0[CJ_LC_NBF_M1_LSB+:8];
      axg_nbf_m1_b1 <= axg_lcfg_b1[CJ_LC_NBF_M1_LSB+:8];
      axg_ing_b0    <= axg_lcfg_b0[CJ_LC_ING_EN];
      axg_ing_b1    <= axg_lcfg_b1[CJ_LC_ING_EN];
      axg_link_keep <= (axg_nbf_m1_b0 == axg_nbf_m1_b1) && axg_ing_b0 && axg_ing_b1;
    end
  end

  // TABLES
  wire                axg_mask_re;
  wire [         8:0] axg_mask_raddr;
  wire [        31:0] axg_mask_rdata;
  wire                axg_mask_busy;
  wire [ 2*AXC_N-1:0] axg_cfg_en;
  wire [ 2*AXC_N-1:0] axg_cfg_m3;
  wire [24*AXC_N-1:0] axg_cfg_first;
  wire [24*AXC_N-1:0] axg_cfg_nc;
  wire [26*AXC_N-1:0] axg_cfg_end;
  wire [16*AXC_N-1:0] axg_cfg_phase;
  wire [30*AXC_N-1:0] axg_cfg_kmask;
  wire [58*AXC_N-1:0] axg_cfg_dinit;
  wire [12*AXC_N-1:0] axg_cfg_sample;
  wire [   AXC_N-1:0] axg_cfg_same;

  cj_axg_cfg #(
      .LINK (LINK),
      .AXC_N(AXC_N)
  ) u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_tbl_we    (reg_tbl_we),
      .reg_tbl_re    (reg_tbl_re),
      .reg_tbl_link  (reg_tbl_link),
      .reg_tbl_addr  (reg_tbl_addr),
      .reg_tbl_wdata (reg_tbl_wdata),
      .reg_tbl_bank  (reg_tbl_bank),
      .axg_tbl_rdata (axg_tbl_rdata),
      .axg_mask_re   (axg_mask_re),
      .axg_mask_raddr(axg_mask_raddr),
      .axg_mask_rdata(axg_mask_rdata),
      .axg_mask_busy (axg_mask_busy),
      .axg_cfg_en    (axg_cfg_en),
      .axg_cfg_m3    (axg_cfg_m3),
      .axg_cfg_first (axg_cfg_first),
      .axg_cfg_nc    (axg_cfg_nc),
      .axg_cfg_end   (axg_cfg_end),
      .axg_cfg_phase (axg_cfg_phase),
      .axg_cfg_kmask (axg_cfg_kmask),
      .axg_cfg_dinit (axg_cfg_dinit),
      .axg_cfg_sample(axg_cfg_sample),
      .axg_cfg_same  (axg_cfg_same)
  );

  // GROUP PACKING
  wire           axg_g0_push;
  wire [G_W-1:0] axg_g0_entry;
  wire           axg_g1_push;
  wire [G_W-1:0] axg_g1_entry;
  // read only by the assertion checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire           axg_g_lost;
  /* verilator lint_on UNUSEDSIGNAL */

  cj_axg_pack u_pack (
      .clk            (clk),
      .rst_n          (rst_n),
      .axg_iqb_b0     (axg_iqb_b0),
      .axg_iqb_b1     (axg_iqb_b1),
      .axg_ing_b0     (axg_ing_b0),
      .axg_ing_b1     (axg_ing_b1),
      .trk_iq_valid   (trk_iq_valid),
      .trk_iq_data    (trk_iq_data),
      .trk_iq_mask    (trk_iq_mask),
      .trk_iq_sof     (trk_iq_sof),
      .trk_iq_sof_lane(trk_iq_sof_lane),
      .trk_iq_pos     (trk_iq_pos),
      .trk_iq_bank    (trk_iq_bank),
      .trk_resync     (trk_resync),
      .axg_g0_push    (axg_g0_push),
      .axg_g0_entry   (axg_g0_entry),
      .axg_g1_push    (axg_g1_push),
      .axg_g1_entry   (axg_g1_entry),
      .axg_g_lost     (axg_g_lost)
  );

  wire           axg_gq_pop;
  wire [G_W-1:0] axg_gq_head;
  wire           axg_gq_nonempty;
  // read only by the assertion checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GQ_AW:0] axg_gq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cj_axg_fifo2w #(
      .DW(G_W),
      .AW(GQ_AW)
  ) u_gq (
      .clk     (clk),
      .rst_n   (rst_n),
      .push0   (axg_g0_push),
      .data0   (axg_g0_entry),
      .push1   (axg_g1_push),
      .data1   (axg_g1_entry),
      .pop     (axg_gq_pop),
      .head    (axg_gq_head),
      .nonempty(axg_gq_nonempty),
      .count   (axg_gq_count)
  );

  // GRID KEEPER
  localparam G_BANK = 74;
  localparam G_POS_LSB = 75;
  localparam G_RESTART = 103;
  localparam G_FIRST = 104;
  localparam G_RESYNC = 105;
  localparam G_ORIGIN = 106;

  wire             axg_grid_busy;
  wire             axg_grid_keep;
  wire [AXC_N-1:0] axg_grid_hold;
  wire [      1:0] axg_grid_we;
  wire [      3:0] axg_grid_pair;
  wire [     15:0] axg_grid_cnt;
  wire [     29:0] axg_grid_blk;
  wire [     57:0] axg_grid_dist;
  wire             axg_ld_frame = axg_gq_pop && axg_gq_head[G_FIRST] && !axg_gq_head[G_RESTART];
  wire             axg_ld_restart = axg_gq_pop && axg_gq_head[G_RESTART];

  cj_axg_grid #(
      .AXC_N(AXC_N)
  ) u_grid (
      .clk          (clk),
      .rst_n        (rst_n),
      .axg_nbf_m1_b0(axg_nbf_m1_b0),
      .axg_nbf_m1_b1(axg_nbf_m1_b1),
      .axg_cfg_nc   (axg_cfg_nc),
      .axg_cfg_phase(axg_cfg_phase),
      .axg_cfg_kmask(axg_cfg_kmask),
      .axg_cfg_dinit(axg_cfg_dinit),
      .axg_cfg_same (axg_cfg_same),
      .axg_link_keep(axg_link_keep),
      .axg_frame    (axg_ld_frame),
      .axg_restart  (axg_ld_restart),
      .axg_resync   (axg_gq_head[G_RESYNC]),
      .axg_origin   (axg_gq_head[G_ORIGIN]),
      .axg_pos      (axg_gq_head[G_POS_LSB+:28]),
      .axg_bank     (axg_gq_head[G_BANK]),
      .axg_grid_busy(axg_grid_busy),
      .axg_grid_keep(axg_grid_keep),
      .axg_grid_hold(axg_grid_hold),
      .axg_grid_we  (axg_grid_we),
      .axg_grid_pair(axg_grid_pair),
      .axg_grid_cnt (axg_grid_cnt),
      .axg_grid_blk (axg_grid_blk),
      .axg_grid_dist(axg_grid_dist)
  );

  // CUTTING
  wire        axg_room;
  wire [ 2:0] axg_cut_inflight;
  wire        axg_acc_inflight;
  wire        axg_pc_valid;
  wire [ 4:0] axg_pc_flow;
  wire [63:0] axg_pc_data;
  wire [ 6:0] axg_pc_nbits;
  wire        axg_pc_first;
  wire        axg_pc_last;
  wire        axg_pc_drop;
  wire [27:0] axg_pc_pos;
  wire        axg_pc_bank;

  cj_axg_cut #(
      .AXC_N(AXC_N)
  ) u_cut (
      .clk           (clk),
      .rst_n         (rst_n),
      .axg_nbf_m1_b0 (axg_nbf_m1_b0),
      .axg_nbf_m1_b1 (axg_nbf_m1_b1),
      .axg_cfg_en    (axg_cfg_en),
      .axg_cfg_m3    (axg_cfg_m3),
      .axg_cfg_first (axg_cfg_first),
      .axg_cfg_nc    (axg_cfg_nc),
      .axg_cfg_end   (axg_cfg_end),
      .axg_cfg_phase (axg_cfg_phase),
      .axg_cfg_kmask (axg_cfg_kmask),
      .axg_cfg_dinit (axg_cfg_dinit),
      .axg_cfg_sample(axg_cfg_sample),
      .axg_q_nonempty(axg_gq_nonempty),
      .axg_q_head    (axg_gq_head),
      .axg_q_pop     (axg_gq_pop),
      .axg_room      (axg_room),
      .axg_grid_busy (axg_grid_busy),
      .axg_grid_keep (axg_grid_keep),
      .axg_grid_hold (axg_grid_hold),
      .axg_grid_we   (axg_grid_we),
      .axg_grid_pair (axg_grid_pair),
      .axg_grid_cnt  (axg_grid_cnt),
      .axg_grid_blk  (axg_grid_blk),
      .axg_grid_dist (axg_grid_dist),
      .axg_mask_re   (axg_mask_re),
      .axg_mask_raddr(axg_mask_raddr),
      .axg_mask_rdata(axg_mask_rdata),
      .axg_mask_busy (axg_mask_busy),
      .axg_inflight  (axg_cut_inflight),
      .axg_pc_valid  (axg_pc_valid),
      .axg_pc_flow   (axg_pc_flow),
      .axg_pc_data   (axg_pc_data),
      .axg_pc_nbits  (axg_pc_nbits),
      .axg_pc_first  (axg_pc_first),
      .axg_pc_last   (axg_pc_last),
      .axg_pc_drop   (axg_pc_drop),
      .axg_pc_pos    (axg_pc_pos),
      .axg_pc_bank   (axg_pc_bank),
      .axg_next_close(axg_next_close)
  );

  // ACCUMULATION
  wire           axg_w0_push;
  wire [W_W-1:0] axg_w0_entry;
  wire           axg_w1_push;
  wire [W_W-1:0] axg_w1_entry;

  cj_axg_acc #(
      .AXC_N(AXC_N)
  ) u_acc (
      .clk         (clk),
      .rst_n       (rst_n),
      .axg_pc_valid(axg_pc_valid),
      .axg_pc_flow (axg_pc_flow),
      .axg_pc_data (axg_pc_data),
      .axg_pc_nbits(axg_pc_nbits),
      .axg_pc_first(axg_pc_first),
      .axg_pc_last (axg_pc_last),
      .axg_pc_drop (axg_pc_drop),
      .axg_pc_pos  (axg_pc_pos),
      .axg_pc_bank (axg_pc_bank),
      .axg_inflight(axg_acc_inflight),
      .axg_w0_push (axg_w0_push),
      .axg_w0_entry(axg_w0_entry),
      .axg_w1_push (axg_w1_push),
      .axg_w1_entry(axg_w1_entry)
  );

  // PAYLOAD WORD QUEUE
  wire [W_W-1:0] axg_wq_head;
  wire           axg_wq_nonempty;
  wire [WQ_AW:0] axg_wq_count;

  cj_axg_fifo2w #(
      .DW(W_W),
      .AW(WQ_AW)
  ) u_wq (
      .clk     (clk),
      .rst_n   (rst_n),
      .push0   (axg_w0_push),
      .data0   (axg_w0_entry),
      .push1   (axg_w1_push),
      .data1   (axg_w1_entry),
      .pop     (pkt_axg_ready),
      .head    (axg_wq_head),
      .nonempty(axg_wq_nonempty),
      .count   (axg_wq_count)
  );

  // Every piece in flight may still add two words, and the one issued now
  // two more.
  wire [3:0] axg_flight = {1'b0, axg_cut_inflight} + {3'd0, axg_acc_inflight};
  wire [5:0] axg_need = {1'b0, axg_wq_count} + {1'b0, axg_flight, 1'b0} + 6'd2;

  assign axg_room  = axg_need <= WQ_DEPTH[5:0];

  assign axg_valid = axg_wq_nonempty;
  assign axg_data  = axg_wq_head[63:0];
  assign axg_count = axg_wq_head[67:64];
  assign axg_last  = axg_wq_head[68];
  assign axg_bank  = axg_wq_head[69];
  assign axg_pos   = axg_wq_head[97:70];
  assign axg_flow  = axg_wq_head[102:98];
  assign axg_drop  = axg_wq_head[103];

endmodule
