// One CPRI link: both directions of its per-link units

module cj_link #(
    parameter LINK = 0
) (
    input wire clk,
    input wire rst_n,

    // FRAMER INGRESS
    input wire        fi_valid,
    input wire [63:0] fi_data,
    input wire [ 7:0] fi_hfn,
    input wire [ 7:0] fi_bf,
    input wire [ 8:0] fi_offset,

    // FRAMER EGRESS
    input  wire        fo_ready,
    output wire        fo_valid,
    output wire [63:0] fo_data,
    output wire [ 7:0] fo_hfn,
    output wire [ 7:0] fo_bf,
    output wire [ 8:0] fo_offset,

    // FAST C&M FRAMES
    input  wire       fci_valid,
    input  wire [7:0] fci_data,
    input  wire       fci_last,
    input  wire       fci_error,
    output wire       fco_valid,
    input  wire       fco_ready,
    output wire [7:0] fco_data,
    output wire       fco_last,
    output wire       fco_error,

    input wire [63:0] tod,

    // CONFIGURATION
    input  wire [1023:0] reg_lcfg_b0,
    input  wire [1023:0] reg_lcfg_b1,
    input  wire          reg_act_bank,
    input  wire          reg_cmt_busy,
    input  wire [  19:0] reg_cmt_hf,
    input  wire          reg_tbl_we,
    input  wire          reg_tbl_re,
    input  wire [   1:0] reg_tbl_link,
    input  wire [  11:0] reg_tbl_addr,
    input  wire [  31:0] reg_tbl_wdata,
    input  wire          reg_tbl_bank,
    output wire [  31:0] lnk_tbl_rdata,
    input  wire [  23:0] reg_reorder_wait,

    // STATUS AND EVENTS
    output wire [63:0] trk_tod_cap,
    output wire [19:0] trk_tod_hf,
    output wire [19:0] trk_ing_hf,
    output wire        trk_bank,
    output wire [19:0] bld_egr_hf,
    output wire        bld_bank,
    output wire        bld_run,
    output wire [23:0] lnk_ev,
    output wire        pkt_fev_valid,
    output wire [ 5:0] pkt_fev_flow,
    output wire [ 3:0] pkt_fev_code,
    input  wire        reg_pkt_fev_ready,
    output wire        pob_fev_valid,
    output wire [ 5:0] pob_fev_flow,
    output wire [ 3:0] pob_fev_code,
    output wire [ 7:0] pob_fev_amount,
    input  wire        reg_pob_fev_ready,

    // TO THE SCHEDULER
    output wire         pkt_desc_valid,
    input  wire         sch_desc_ready,
    output wire [  5:0] pkt_desc_flow,
    output wire [  7:0] pkt_desc_page,
    output wire [ 10:0] pkt_desc_len,
    output wire         pkt_desc_fcs,
    output wire [  8:0] axg_next_close,
    input  wire         sch_shed,
    input  wire         sch_shed_drop,
    input  wire [  1:0] sch_rd_req,
    input  wire [ 23:0] sch_rd_addr,
    output wire [  1:0] pkt_rd_gnt,
    output wire [  1:0] pkt_rd_valid,
    output wire [127:0] pkt_rd_data,
    output wire [  7:0] pkt_rd_next,
    input  wire [  1:0] sch_free_valid,
    input  wire [ 15:0] sch_free_page,
    output wire [  1:0] pkt_free_ready,

    // FROM THE PARSERS
    input  wire        prs_pb_valid,
    output wire        pob_pb_ready,
    input  wire [63:0] prs_pb_data,
    input  wire        prs_pb_first,
    input  wire        prs_pb_last,
    input  wire [ 5:0] prs_pb_flow,
    input  wire [27:0] prs_pb_pos,
    input  wire [ 7:0] prs_pb_seg,
    output wire [27:0] pob_rd_pos,
    input  wire        prs_cm_valid,
    output wire        hdo_cm_ready,
    input  wire [63:0] prs_cm_data,
    input  wire [ 3:0] prs_cm_count,
    input  wire        prs_cm_first,
    input  wire        prs_cm_last,
    input  wire [30:0] prs_cm_seq,
    input  wire        prs_cm_end,
    input  wire        prs_cm_abort,
    input  wire        prs_cm_fseg,
    input  wire [ 2:0] prs_cm_last_bits,
    input  wire        prs_cm_cut,
    input  wire [ 1:0] prs_cm_lost,
    input  wire        prs_cm_idle,
    input  wire        prs_fc_valid,
    output wire        fco_fc_ready,
    input  wire [63:0] prs_fc_data,
    input  wire [ 3:0] prs_fc_count,
    input  wire        prs_fc_last
);

  // Shared constants, most of which other units use
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // TRACKER TO DEMUX AND GATHER
  wire        trk_cw_valid;
  wire [63:0] trk_cw_data;
  wire [ 7:0] trk_cw_mask;
  wire [ 7:0] trk_cw_x;
  wire [ 4:0] trk_cw_y;
  wire [19:0] trk_cw_hf;
  wire        trk_cw_bank;
  wire        trk_iq_valid;
  wire [63:0] trk_iq_data;
  wire [ 7:0] trk_iq_mask;
  wire        trk_iq_sof;
  wire [ 2:0] trk_iq_sof_lane;
  wire [27:0] trk_iq_pos;
  wire        trk_iq_bank;
  wire        trk_resync;
  wire        trk_live;
  wire        trk_hf_start;
  wire [19:0] trk_hf_label;
  wire [ 3:0] trk_ev;

  // DEMUX
  wire        cwd_sw_valid;
  wire [ 3:0] cwd_sw_class;
  wire [ 7:0] cwd_sw_byte;
  wire [19:0] cwd_sw_hf;
  wire        cwd_cm_valid;
  wire [63:0] cwd_cm_data;
  wire [ 3:0] cwd_cm_count;
  wire        cwd_cm_bank;
  wire        cwd_cb_valid;
  wire        pkt_cb_ready;
  wire        cwd_cb_ctrl;
  wire [63:0] cwd_cb_data;
  wire [ 3:0] cwd_cb_count;
  wire        cwd_cb_hfs;
  wire [19:0] cwd_cb_hf;
  wire        cwd_cb_bank;
  wire [31:0] cwd_tbl_rdata;

  // HDLC RECEIVE
  wire        hdi_valid;
  wire        pkt_hdi_ready;
  wire [63:0] hdi_data;
  wire [ 3:0] hdi_count;
  wire        hdi_last;
  wire        hdi_drop;
  wire        hdi_end;
  wire        hdi_abort;
  wire [ 2:0] hdi_last_bits;
  wire        hdi_fseg;
  wire        hdi_bank;
  wire [ 3:0] hdi_ev;

  // FAST C&M INGRESS
  wire        fci_pk_valid;
  wire        pkt_fci_ready;
  wire [63:0] fci_pk_data;
  wire [ 3:0] fci_pk_count;
  wire        fci_pk_last;
  wire        fci_pk_drop;
  wire [ 2:0] fci_ev;

  // GATHER
  wire        axg_valid;
  wire        pkt_axg_ready;
  wire [ 4:0] axg_flow;
  wire [63:0] axg_data;
  wire [ 3:0] axg_count;
  wire        axg_last;
  wire        axg_drop;
  wire [27:0] axg_pos;
  wire        axg_bank;
  wire [31:0] axg_tbl_rdata;

  // PACKETIZER
  wire [ 2:0] pkt_ev;
  wire [31:0] pkt_tbl_rdata;

  // BUILDER, SCATTER, PLAYOUT BUFFER, HDLC TRANSMIT
  wire        bld_sc_valid;
  wire        axs_sc_ready;
  wire [27:0] bld_sc_pos;
  wire        bld_sc_bank;
  wire        axs_iq_valid;
  wire        bld_iq_ready;
  wire [63:0] axs_iq_data;
  wire        axs_iq_last;
  wire        axs_rd_valid;
  wire        pob_ax_ready;
  wire [ 4:0] axs_rd_flow;
  wire [27:0] axs_rd_pos;
  wire        axs_rd_bank;
  wire        pob_ax_valid;
  wire [63:0] pob_ax_data;
  wire        pob_ax_last;
  wire        pob_ax_hit;
  wire        bld_cr_valid;
  wire        pob_cr_ready;
  wire        bld_cr_ctrl;
  wire [27:0] bld_cr_pos;
  wire [12:0] bld_cr_boff;
  wire [ 4:0] bld_cr_nbytes;
  wire        bld_cr_bank;
  wire        pob_cr_valid;
  wire [63:0] pob_cr_data;
  wire        pob_cr_last;
  wire        pob_cr_hit;
  wire [ 7:0] hdo_byte;
  wire        bld_cm_take;
  wire [ 3:0] fco_ev;
  wire [ 2:0] hdo_ev;
  wire [ 1:0] bld_ev;
  wire        bld_org_valid;
  wire [27:0] bld_org_pos;

  // SHED COUNT
  // A close dropped by the packetizer and a frame drained by the scheduler can
  // meet in one cycle, so the second one waits in a count. The count stays
  // below the number of pages, because every drain frees at least one.
  localparam SHED_WAIT_W = 9;
  reg [SHED_WAIT_W-1:0] shed_wait;
  wire [SHED_WAIT_W-1:0] shed_total = shed_wait + {{(SHED_WAIT_W - 1) {1'b0}}, pkt_ev[2]} +
      {{(SHED_WAIT_W - 1) {1'b0}}, sch_shed_drop};
  wire shed_ev = (shed_total != {SHED_WAIT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shed_wait <= {SHED_WAIT_W{1'b0}};
    end else begin
      shed_wait <= shed_total - {{(SHED_WAIT_W - 1) {1'b0}}, shed_ev};
    end
  end

  // EVENTS
  assign lnk_ev[CJ_LEV_TRK_RESYNC]   = trk_ev[0];
  assign lnk_ev[CJ_LEV_TRK_HFN_ERR]  = trk_ev[1];
  assign lnk_ev[CJ_LEV_TRK_BFN_ERR]  = trk_ev[2];
  assign lnk_ev[CJ_LEV_TRK_HF]       = trk_ev[3];
  assign lnk_ev[CJ_LEV_HDI_FRAMES]   = hdi_ev[0];
  assign lnk_ev[CJ_LEV_HDI_CRC]      = hdi_ev[1];
  assign lnk_ev[CJ_LEV_HDI_ABORT]    = hdi_ev[2];
  assign lnk_ev[CJ_LEV_HDI_LONG]     = hdi_ev[3];
  assign lnk_ev[CJ_LEV_FCI_FRAMES]   = fci_ev[0];
  assign lnk_ev[CJ_LEV_FCI_ERROR]    = fci_ev[1];
  assign lnk_ev[CJ_LEV_FCI_POLICE]   = fci_ev[2];
  assign lnk_ev[CJ_LEV_PKT_NOPAGE]   = pkt_ev[0];
  assign lnk_ev[CJ_LEV_PKT_CAP]      = pkt_ev[1];
  assign lnk_ev[CJ_LEV_PKT_SHED]     = shed_ev;
  assign lnk_ev[CJ_LEV_FCO_FRAMES]   = fco_ev[0];
  assign lnk_ev[CJ_LEV_FCO_CRC]      = fco_ev[1];
  assign lnk_ev[CJ_LEV_FCO_POLICE]   = fco_ev[2];
  assign lnk_ev[CJ_LEV_FCO_OVERFLOW] = fco_ev[3];
  assign lnk_ev[CJ_LEV_HDO_FRAMES]   = hdo_ev[0];
  assign lnk_ev[CJ_LEV_HDO_REASM]    = hdo_ev[1];
  assign lnk_ev[CJ_LEV_HDO_DUP]      = hdo_ev[2];
  assign lnk_ev[CJ_LEV_BLD_UNDERRUN] = bld_ev[0];
  assign lnk_ev[CJ_LEV_BLD_HF]       = bld_ev[1];
  assign lnk_ev[CJ_LEV_CMT_REFUSED]  = 1'b0;

  assign lnk_tbl_rdata               = cwd_tbl_rdata | axg_tbl_rdata | pkt_tbl_rdata;

  // MAPPER DIRECTION

  cj_trk u_trk (
      .clk            (clk),
      .rst_n          (rst_n),
      .fi_valid       (fi_valid),
      .fi_data        (fi_data),
      .fi_hfn         (fi_hfn),
      .fi_bf          (fi_bf),
      .fi_offset      (fi_offset),
      .tod            (tod),
      .reg_lcfg_b0    (reg_lcfg_b0),
      .reg_lcfg_b1    (reg_lcfg_b1),
      .reg_act_bank   (reg_act_bank),
      .reg_cmt_busy   (reg_cmt_busy),
      .reg_cmt_hf     (reg_cmt_hf),
      .cwd_sw_valid   (cwd_sw_valid),
      .cwd_sw_class   (cwd_sw_class),
      .cwd_sw_byte    (cwd_sw_byte),
      .cwd_sw_hf      (cwd_sw_hf),
      .trk_cw_valid   (trk_cw_valid),
      .trk_cw_data    (trk_cw_data),
      .trk_cw_mask    (trk_cw_mask),
      .trk_cw_x       (trk_cw_x),
      .trk_cw_y       (trk_cw_y),
      .trk_cw_hf      (trk_cw_hf),
      .trk_cw_bank    (trk_cw_bank),
      .trk_iq_valid   (trk_iq_valid),
      .trk_iq_data    (trk_iq_data),
      .trk_iq_mask    (trk_iq_mask),
      .trk_iq_sof     (trk_iq_sof),
      .trk_iq_sof_lane(trk_iq_sof_lane),
      .trk_iq_pos     (trk_iq_pos),
      .trk_iq_bank    (trk_iq_bank),
      .trk_resync     (trk_resync),
      .trk_live       (trk_live),
      .trk_hf_start   (trk_hf_start),
      .trk_hf_label   (trk_hf_label),
      .trk_ing_hf     (trk_ing_hf),
      .trk_bank       (trk_bank),
      .trk_tod_cap    (trk_tod_cap),
      .trk_tod_hf     (trk_tod_hf),
      .trk_ev         (trk_ev)
  );

  cj_cwd #(
      .LINK(LINK)
  ) u_cwd (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_tbl_we   (reg_tbl_we),
      .reg_tbl_re   (reg_tbl_re),
      .reg_tbl_link (reg_tbl_link),
      .reg_tbl_addr (reg_tbl_addr),
      .reg_tbl_wdata(reg_tbl_wdata),
      .reg_tbl_bank (reg_tbl_bank),
      .cwd_tbl_rdata(cwd_tbl_rdata),
      .trk_cw_valid (trk_cw_valid),
      .trk_cw_data  (trk_cw_data),
      .trk_cw_mask  (trk_cw_mask),
      .trk_cw_x     (trk_cw_x),
      .trk_cw_y     (trk_cw_y),
      .trk_cw_hf    (trk_cw_hf),
      .trk_cw_bank  (trk_cw_bank),
      .trk_resync   (trk_resync),
      .trk_live     (trk_live),
      .cwd_sw_valid (cwd_sw_valid),
      .cwd_sw_class (cwd_sw_class),
      .cwd_sw_byte  (cwd_sw_byte),
      .cwd_sw_hf    (cwd_sw_hf),
      .cwd_cm_valid (cwd_cm_valid),
      .cwd_cm_data  (cwd_cm_data),
      .cwd_cm_count (cwd_cm_count),
      .cwd_cm_bank  (cwd_cm_bank),
      .cwd_cb_valid (cwd_cb_valid),
      .pkt_cb_ready (pkt_cb_ready),
      .cwd_cb_ctrl  (cwd_cb_ctrl),
      .cwd_cb_data  (cwd_cb_data),
      .cwd_cb_count (cwd_cb_count),
      .cwd_cb_hfs   (cwd_cb_hfs),
      .cwd_cb_hf    (cwd_cb_hf),
      .cwd_cb_bank  (cwd_cb_bank)
  );

  cj_hdlc_ing u_hdlc_ing (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_lcfg_b0  (reg_lcfg_b0),
      .reg_lcfg_b1  (reg_lcfg_b1),
      .trk_resync   (trk_resync),
      .cwd_cm_valid (cwd_cm_valid),
      .cwd_cm_data  (cwd_cm_data),
      .cwd_cm_count (cwd_cm_count),
      .cwd_cm_bank  (cwd_cm_bank),
      .hdi_valid    (hdi_valid),
      .pkt_hdi_ready(pkt_hdi_ready),
      .hdi_data     (hdi_data),
      .hdi_count    (hdi_count),
      .hdi_last     (hdi_last),
      .hdi_drop     (hdi_drop),
      .hdi_end      (hdi_end),
      .hdi_abort    (hdi_abort),
      .hdi_last_bits(hdi_last_bits),
      .hdi_fseg     (hdi_fseg),
      .hdi_bank     (hdi_bank),
      .hdi_ev       (hdi_ev)
  );

  cj_fcm_ing u_fcm_ing (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_lcfg_b0  (reg_lcfg_b0),
      .reg_lcfg_b1  (reg_lcfg_b1),
      .trk_bank     (trk_bank),
      .fci_valid    (fci_valid),
      .fci_data     (fci_data),
      .fci_last     (fci_last),
      .fci_error    (fci_error),
      .fci_pk_valid (fci_pk_valid),
      .pkt_fci_ready(pkt_fci_ready),
      .fci_pk_data  (fci_pk_data),
      .fci_pk_count (fci_pk_count),
      .fci_pk_last  (fci_pk_last),
      .fci_pk_drop  (fci_pk_drop),
      .fci_ev       (fci_ev)
  );

  cj_axc_gather #(
      .LINK(LINK)
  ) u_axc_gather (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_lcfg_b0    (reg_lcfg_b0),
      .reg_lcfg_b1    (reg_lcfg_b1),
      .reg_tbl_we     (reg_tbl_we),
      .reg_tbl_re     (reg_tbl_re),
      .reg_tbl_link   (reg_tbl_link),
      .reg_tbl_addr   (reg_tbl_addr),
      .reg_tbl_wdata  (reg_tbl_wdata),
      .reg_tbl_bank   (reg_tbl_bank),
      .axg_tbl_rdata  (axg_tbl_rdata),
      .trk_iq_valid   (trk_iq_valid),
      .trk_iq_data    (trk_iq_data),
      .trk_iq_mask    (trk_iq_mask),
      .trk_iq_sof     (trk_iq_sof),
      .trk_iq_sof_lane(trk_iq_sof_lane),
      .trk_iq_pos     (trk_iq_pos),
      .trk_iq_bank    (trk_iq_bank),
      .trk_resync     (trk_resync),
      .axg_valid      (axg_valid),
      .pkt_axg_ready  (pkt_axg_ready),
      .axg_flow       (axg_flow),
      .axg_data       (axg_data),
      .axg_count      (axg_count),
      .axg_last       (axg_last),
      .axg_drop       (axg_drop),
      .axg_pos        (axg_pos),
      .axg_bank       (axg_bank),
      .axg_next_close (axg_next_close)
  );

  cj_pkt #(
      .LINK(LINK)
  ) u_pkt (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_lcfg_b0      (reg_lcfg_b0),
      .reg_lcfg_b1      (reg_lcfg_b1),
      .reg_tbl_we       (reg_tbl_we),
      .reg_tbl_re       (reg_tbl_re),
      .reg_tbl_link     (reg_tbl_link),
      .reg_tbl_addr     (reg_tbl_addr),
      .reg_tbl_wdata    (reg_tbl_wdata),
      .reg_tbl_bank     (reg_tbl_bank),
      .pkt_tbl_rdata    (pkt_tbl_rdata),
      .axg_valid        (axg_valid),
      .pkt_axg_ready    (pkt_axg_ready),
      .axg_flow         (axg_flow),
      .axg_data         (axg_data),
      .axg_count        (axg_count),
      .axg_last         (axg_last),
      .axg_drop         (axg_drop),
      .axg_pos          (axg_pos),
      .axg_bank         (axg_bank),
      .cwd_cb_valid     (cwd_cb_valid),
      .pkt_cb_ready     (pkt_cb_ready),
      .cwd_cb_ctrl      (cwd_cb_ctrl),
      .cwd_cb_data      (cwd_cb_data),
      .cwd_cb_count     (cwd_cb_count),
      .cwd_cb_hfs       (cwd_cb_hfs),
      .cwd_cb_hf        (cwd_cb_hf),
      .cwd_cb_bank      (cwd_cb_bank),
      .hdi_valid        (hdi_valid),
      .pkt_hdi_ready    (pkt_hdi_ready),
      .hdi_data         (hdi_data),
      .hdi_count        (hdi_count),
      .hdi_last         (hdi_last),
      .hdi_drop         (hdi_drop),
      .hdi_end          (hdi_end),
      .hdi_abort        (hdi_abort),
      .hdi_last_bits    (hdi_last_bits),
      .hdi_fseg         (hdi_fseg),
      .hdi_bank         (hdi_bank),
      .fci_pk_valid     (fci_pk_valid),
      .pkt_fci_ready    (pkt_fci_ready),
      .fci_pk_data      (fci_pk_data),
      .fci_pk_count     (fci_pk_count),
      .fci_pk_last      (fci_pk_last),
      .fci_pk_drop      (fci_pk_drop),
      .trk_bank         (trk_bank),
      .sch_shed         (sch_shed),
      .pkt_desc_valid   (pkt_desc_valid),
      .sch_desc_ready   (sch_desc_ready),
      .pkt_desc_flow    (pkt_desc_flow),
      .pkt_desc_page    (pkt_desc_page),
      .pkt_desc_len     (pkt_desc_len),
      .pkt_desc_fcs     (pkt_desc_fcs),
      .sch_rd_req       (sch_rd_req),
      .sch_rd_addr      (sch_rd_addr),
      .pkt_rd_gnt       (pkt_rd_gnt),
      .pkt_rd_valid     (pkt_rd_valid),
      .pkt_rd_data      (pkt_rd_data),
      .pkt_rd_next      (pkt_rd_next),
      .sch_free_valid   (sch_free_valid),
      .sch_free_page    (sch_free_page),
      .pkt_free_ready   (pkt_free_ready),
      .pkt_fev_valid    (pkt_fev_valid),
      .pkt_fev_flow     (pkt_fev_flow),
      .pkt_fev_code     (pkt_fev_code),
      .reg_pkt_fev_ready(reg_pkt_fev_ready),
      .pkt_ev           (pkt_ev)
  );

  // DEMAPPER DIRECTION

  cj_pob #(
      .LINK(LINK)
  ) u_pob (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_lcfg_b0      (reg_lcfg_b0),
      .reg_lcfg_b1      (reg_lcfg_b1),
      .reg_act_bank     (reg_act_bank),
      .reg_cmt_busy     (reg_cmt_busy),
      .reg_cmt_hf       (reg_cmt_hf),
      .reg_tbl_we       (reg_tbl_we),
      .reg_tbl_link     (reg_tbl_link),
      .reg_tbl_addr     (reg_tbl_addr),
      .reg_tbl_wdata    (reg_tbl_wdata),
      .reg_tbl_bank     (reg_tbl_bank),
      .prs_pb_valid     (prs_pb_valid),
      .pob_pb_ready     (pob_pb_ready),
      .prs_pb_data      (prs_pb_data),
      .prs_pb_first     (prs_pb_first),
      .prs_pb_last      (prs_pb_last),
      .prs_pb_flow      (prs_pb_flow),
      .prs_pb_pos       (prs_pb_pos),
      .prs_pb_seg       (prs_pb_seg),
      .axs_rd_valid     (axs_rd_valid),
      .pob_ax_ready     (pob_ax_ready),
      .axs_rd_flow      (axs_rd_flow),
      .axs_rd_pos       (axs_rd_pos),
      .axs_rd_bank      (axs_rd_bank),
      .pob_ax_valid     (pob_ax_valid),
      .pob_ax_data      (pob_ax_data),
      .pob_ax_last      (pob_ax_last),
      .pob_ax_hit       (pob_ax_hit),
      .bld_cr_valid     (bld_cr_valid),
      .pob_cr_ready     (pob_cr_ready),
      .bld_cr_ctrl      (bld_cr_ctrl),
      .bld_cr_pos       (bld_cr_pos),
      .bld_cr_boff      (bld_cr_boff),
      .bld_cr_nbytes    (bld_cr_nbytes),
      .bld_cr_bank      (bld_cr_bank),
      .pob_cr_valid     (pob_cr_valid),
      .pob_cr_data      (pob_cr_data),
      .pob_cr_last      (pob_cr_last),
      .pob_cr_hit       (pob_cr_hit),
      .pob_rd_pos       (pob_rd_pos),
      .bld_org_valid    (bld_org_valid),
      .bld_org_pos      (bld_org_pos),
      .pob_fev_valid    (pob_fev_valid),
      .pob_fev_flow     (pob_fev_flow),
      .pob_fev_code     (pob_fev_code),
      .pob_fev_amount   (pob_fev_amount),
      .reg_pob_fev_ready(reg_pob_fev_ready)
  );

  cj_axc_scatter #(
      .LINK(LINK)
  ) u_axc_scatter (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_lcfg_b0  (reg_lcfg_b0),
      .reg_lcfg_b1  (reg_lcfg_b1),
      .reg_tbl_we   (reg_tbl_we),
      .reg_tbl_link (reg_tbl_link),
      .reg_tbl_addr (reg_tbl_addr),
      .reg_tbl_wdata(reg_tbl_wdata),
      .reg_tbl_bank (reg_tbl_bank),
      .bld_sc_valid (bld_sc_valid),
      .axs_sc_ready (axs_sc_ready),
      .bld_sc_pos   (bld_sc_pos),
      .bld_sc_bank  (bld_sc_bank),
      .axs_iq_valid (axs_iq_valid),
      .bld_iq_ready (bld_iq_ready),
      .axs_iq_data  (axs_iq_data),
      .axs_iq_last  (axs_iq_last),
      .axs_rd_valid (axs_rd_valid),
      .pob_ax_ready (pob_ax_ready),
      .axs_rd_flow  (axs_rd_flow),
      .axs_rd_pos   (axs_rd_pos),
      .axs_rd_bank  (axs_rd_bank),
      .pob_ax_valid (pob_ax_valid),
      .pob_ax_data  (pob_ax_data),
      .pob_ax_last  (pob_ax_last),
      .pob_ax_hit   (pob_ax_hit)
  );

  cj_hdlc_egr #(
      .LINK(LINK)
  ) u_hdlc_egr (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_lcfg_b0     (reg_lcfg_b0),
      .reg_lcfg_b1     (reg_lcfg_b1),
      .reg_reorder_wait(reg_reorder_wait),
      .bld_bank        (bld_bank),
      .prs_cm_valid    (prs_cm_valid),
      .hdo_cm_ready    (hdo_cm_ready),
      .prs_cm_data     (prs_cm_data),
      .prs_cm_count    (prs_cm_count),
      .prs_cm_first    (prs_cm_first),
      .prs_cm_last     (prs_cm_last),
      .prs_cm_seq      (prs_cm_seq),
      .prs_cm_end      (prs_cm_end),
      .prs_cm_abort    (prs_cm_abort),
      .prs_cm_fseg     (prs_cm_fseg),
      .prs_cm_last_bits(prs_cm_last_bits),
      .prs_cm_cut      (prs_cm_cut),
      .prs_cm_lost     (prs_cm_lost),
      .prs_cm_idle     (prs_cm_idle),
      .hdo_byte        (hdo_byte),
      .bld_cm_take     (bld_cm_take),
      .bld_run         (bld_run),
      .hdo_ev          (hdo_ev)
  );

  cj_fcm_egr u_fcm_egr (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_lcfg_b0 (reg_lcfg_b0),
      .reg_lcfg_b1 (reg_lcfg_b1),
      .bld_bank    (bld_bank),
      .prs_fc_valid(prs_fc_valid),
      .fco_fc_ready(fco_fc_ready),
      .prs_fc_data (prs_fc_data),
      .prs_fc_count(prs_fc_count),
      .prs_fc_last (prs_fc_last),
      .fco_valid   (fco_valid),
      .fco_ready   (fco_ready),
      .fco_data    (fco_data),
      .fco_last    (fco_last),
      .fco_error   (fco_error),
      .fco_ev      (fco_ev)
  );

  cj_bld #(
      .LINK  (LINK),
      .SLOT_W(CJ_BLD_SLOT_W)
  ) u_bld (
      .clk          (clk),
      .rst_n        (rst_n),
      .tod          (tod),
      .reg_lcfg_b0  (reg_lcfg_b0),
      .reg_lcfg_b1  (reg_lcfg_b1),
      .reg_act_bank (reg_act_bank),
      .reg_cmt_busy (reg_cmt_busy),
      .reg_cmt_hf   (reg_cmt_hf),
      .reg_tbl_we   (reg_tbl_we),
      .reg_tbl_link (reg_tbl_link),
      .reg_tbl_addr (reg_tbl_addr),
      .reg_tbl_wdata(reg_tbl_wdata),
      .reg_tbl_bank (reg_tbl_bank),
      .trk_hf_start (trk_hf_start),
      .trk_hf_label (trk_hf_label),
      .fo_ready     (fo_ready),
      .fo_valid     (fo_valid),
      .fo_data      (fo_data),
      .fo_hfn       (fo_hfn),
      .fo_bf        (fo_bf),
      .fo_offset    (fo_offset),
      .bld_sc_valid (bld_sc_valid),
      .axs_sc_ready (axs_sc_ready),
      .bld_sc_pos   (bld_sc_pos),
      .bld_sc_bank  (bld_sc_bank),
      .axs_iq_valid (axs_iq_valid),
      .bld_iq_ready (bld_iq_ready),
      .axs_iq_data  (axs_iq_data),
      .axs_iq_last  (axs_iq_last),
      .bld_cr_valid (bld_cr_valid),
      .pob_cr_ready (pob_cr_ready),
      .bld_cr_ctrl  (bld_cr_ctrl),
      .bld_cr_pos   (bld_cr_pos),
      .bld_cr_boff  (bld_cr_boff),
      .bld_cr_nbytes(bld_cr_nbytes),
      .bld_cr_bank  (bld_cr_bank),
      .pob_cr_valid (pob_cr_valid),
      .pob_cr_data  (pob_cr_data),
      .pob_cr_last  (pob_cr_last),
      .pob_cr_hit   (pob_cr_hit),
      .hdo_byte     (hdo_byte),
      .bld_cm_take  (bld_cm_take),
      .bld_egr_hf   (bld_egr_hf),
      .bld_bank     (bld_bank),
      .bld_run      (bld_run),
      .bld_org_valid(bld_org_valid),
      .bld_org_pos  (bld_org_pos),
      .bld_ev       (bld_ev)
  );

endmodule
