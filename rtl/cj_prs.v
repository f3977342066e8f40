// Ingress parser and classifier: two port parsers, shared flow state and dispatch to the links

module cj_prs (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [ 127:0] rx_tdata,
    input  wire [  15:0] rx_tkeep,
    input  wire [   1:0] rx_tlast,
    input  wire [   1:0] rx_tuser,
    input  wire [   1:0] rx_tvalid,
    output wire [   1:0] prs_rx_tready,
    // Only the fields listed under CONFIGURATION are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [4095:0] reg_lcfg_b0,
    input  wire [4095:0] reg_lcfg_b1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   3:0] reg_act_bank,
    input  wire [   3:0] reg_cmt_busy,
    input  wire [  79:0] reg_cmt_hf,
    input  wire          reg_tbl_we,
    input  wire          reg_tbl_re,
    input  wire [   1:0] reg_tbl_link,
    input  wire [  11:0] reg_tbl_addr,
    input  wire [  31:0] reg_tbl_wdata,
    input  wire          reg_tbl_bank,
    output wire [  31:0] prs_tbl_rdata,
    input  wire [ 111:0] pob_rd_pos,
    output wire [   3:0] prs_pb_valid,
    input  wire [   3:0] pob_pb_ready,
    output wire [ 255:0] prs_pb_data,
    output wire [  15:0] prs_pb_count,
    output wire [   3:0] prs_pb_first,
    output wire [   3:0] prs_pb_last,
    output wire [  23:0] prs_pb_flow,
    output wire [ 111:0] prs_pb_pos,
    output wire [  31:0] prs_pb_seg,
    output wire [   3:0] prs_cm_valid,
    input  wire [   3:0] hdo_cm_ready,
    output wire [ 255:0] prs_cm_data,
    output wire [  15:0] prs_cm_count,
    output wire [   3:0] prs_cm_first,
    output wire [   3:0] prs_cm_last,
    output wire [ 123:0] prs_cm_seq,
    output wire [   3:0] prs_cm_end,
    output wire [   3:0] prs_cm_abort,
    output wire [   3:0] prs_cm_fseg,
    output wire [  11:0] prs_cm_last_bits,
    output wire [   3:0] prs_cm_cut,
    output wire [   7:0] prs_cm_lost,
    output wire [   3:0] prs_cm_idle,
    output wire [   3:0] prs_fc_valid,
    input  wire [   3:0] fco_fc_ready,
    output wire [ 255:0] prs_fc_data,
    output wire [  15:0] prs_fc_count,
    output wire [   3:0] prs_fc_last,
    output wire          prs_fev_valid,
    output wire [   7:0] prs_fev_flow,
    output wire [   3:0] prs_fev_code,
    input  wire          reg_prs_fev_ready,
    output wire [  23:0] prs_pev,
    output wire [  21:0] prs_pev_len
);

  // Shared constant files, most of their names are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] ACT_FC = 2'd1;
  localparam [1:0] ACT_PB = 2'd2;
  localparam [1:0] ACT_CM = 2'd3;
  localparam [5:0] RXMAP_PAGE = CJ_L_RXMAP[13:8];
  localparam PB_W = 64 + 4 + 1 + 1 + 6 + 28 + 8;
  localparam FC_W = 64 + 4 + 1;

  // CONFIGURATION, active bank fields for the link match and N_bf of both banks
  reg [  3:0] cfg_egr_en;
  reg [ 63:0] cfg_etype;
  reg [191:0] cfg_lmac;
  reg [ 23:0] cfg_axc_pt;
  reg [191:0] cfg_fsa;
  reg [191:0] cfg_fmask;
  reg [ 31:0] cfg_nbf_m1_b0;
  reg [ 31:0] cfg_nbf_m1_b1;

  // One block per link keeps loop variables out of the reset branch
  genvar link;
  generate
    for (link = 0; link < CJ_LINKS; link = link + 1) begin : g_cfg
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CJ_LCFG_W-1:0] lcfg_act = reg_act_bank[link] ?
          reg_lcfg_b1[CJ_LCFG_W*link+:CJ_LCFG_W] : reg_lcfg_b0[CJ_LCFG_W*link+:CJ_LCFG_W];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cfg_egr_en[link]         <= 1'b0;
          cfg_etype[16*link+:16]   <= 16'd0;
          cfg_lmac[48*link+:48]    <= 48'd0;
          cfg_axc_pt[6*link+:6]    <= 6'd0;
          cfg_fsa[48*link+:48]     <= 48'd0;
          cfg_fmask[48*link+:48]   <= 48'd0;
          cfg_nbf_m1_b0[8*link+:8] <= 8'd0;
          cfg_nbf_m1_b1[8*link+:8] <= 8'd0;
        end else begin
          cfg_egr_en[link]         <= lcfg_act[CJ_LC_EGR_EN];
          cfg_etype[16*link+:16]   <= lcfg_act[CJ_LC_ETYPE_LSB+:16];
          cfg_lmac[48*link+:48]    <= lcfg_act[CJ_LC_LMAC_LSB+:48];
          cfg_axc_pt[6*link+:6]    <= lcfg_act[CJ_LC_AXC_PT_LSB+:6];
          cfg_fsa[48*link+:48]     <= lcfg_act[CJ_LC_FSA_LSB+:48];
          cfg_fmask[48*link+:48]   <= lcfg_act[CJ_LC_FMASK_LSB+:48];
          cfg_nbf_m1_b0[8*link+:8] <= reg_lcfg_b0[CJ_LCFG_W*link+CJ_LC_NBF_M1_LSB+:8];
          cfg_nbf_m1_b1[8*link+:8] <= reg_lcfg_b1[CJ_LCFG_W*link+CJ_LC_NBF_M1_LSB+:8];
        end
      end
    end
  endgenerate

  // TABLE CLEARING SWEEP
  // Zeroes the received flow map and N_c copies after reset. APB accesses are
  // refused for 4096 cycles after a core reset, so no table write arrives
  // during the 512 cycles of the sweep.
  localparam CLR_AW = 9;

  reg  [  CLR_AW:0] clr_cnt;
  wire              prs_clr_busy = !clr_cnt[CLR_AW];
  wire [CLR_AW-1:0] prs_clr_addr = clr_cnt[CLR_AW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_cnt <= {(CLR_AW + 1) {1'b0}};
    end else if (prs_clr_busy) begin
      clr_cnt <= clr_cnt + 1'b1;
    end
  end

  // READER POSITION REFERENCE
  wire [111:0] rdb_pos;
  wire [111:0] rdb_base;

  genvar g;
  generate
    for (g = 0; g < CJ_LINKS; g = g + 1) begin : g_rdb
      cj_prs_rdbfn u_rdbfn (
          .clk       (clk),
          .rst_n     (rst_n),
          .pob_rd_pos(pob_rd_pos[28*g+:28]),
          .rdb_pos   (rdb_pos[28*g+:28]),
          .rdb_base  (rdb_base[28*g+:28])
      );
    end
  endgenerate

  // PORT PARSERS
  wire [  1:0] dsp_fl_valid;
  wire [  1:0] flw_fl_ready;
  wire [ 15:0] dsp_fl_gflow;
  wire [ 61:0] dsp_fl_seq;
  wire [  1:0] dsp_fl_ts;
  wire [  1:0] dsp_fl_align;
  wire [  1:0] dsp_out_valid;
  wire [  1:0] arb_out_ready;
  wire [  3:0] dsp_out_kind;
  wire [  3:0] dsp_out_link;
  wire [127:0] dsp_out_data;
  wire [  7:0] dsp_out_count;
  wire [  1:0] dsp_out_first;
  wire [  1:0] dsp_out_last;
  wire [ 11:0] dsp_out_flow;
  wire [ 55:0] dsp_out_pos;
  wire [ 15:0] dsp_out_seg;
  wire [ 61:0] dsp_out_seq;
  wire [  1:0] dsp_out_end;
  wire [  1:0] dsp_out_abort;
  wire [  5:0] dsp_out_last_bits;
  wire [ 21:0] dsp_out_len;

  generate
    for (g = 0; g < CJ_PORTS; g = g + 1) begin : g_port
      wire         rxq_ev_frame;
      wire         rxq_ev_crc;
      wire         rxq_ev_mac_err;
      wire         rxq_ev_overflow;
      wire [ 10:0] rxq_ev_len;
      wire         dsp_credit;
      wire         rxq_frame_start;
      wire         rxq_wq_valid;
      wire [ 63:0] rxq_wq_data;
      wire [  3:0] rxq_wq_count;
      wire         rxq_wq_last;
      wire         dsp_wq_pop;
      wire         rxq_hdr_valid;
      wire [255:0] rxq_hdr_data;
      wire [ 10:0] rxq_hdr_len;
      wire         cls_valid;
      wire [  1:0] cls_action;
      wire [  1:0] cls_link;
      wire [  5:0] cls_flow;
      wire [ 27:0] cls_pos;
      wire [  7:0] cls_seg;
      wire [ 30:0] cls_seq;
      wire         cls_ts;
      wire         cls_end;
      wire         cls_abort;
      wire [  2:0] cls_last_bits;
      wire [ 10:0] cls_pay_len;
      wire         cls_shift;
      wire         cls_align;
      wire         cls_ev_unknown;
      wire         cls_ev_bad_hdr;

      cj_prs_rxq u_rxq (
          .clk            (clk),
          .rst_n          (rst_n),
          .rx_tdata       (rx_tdata[64*g+:64]),
          .rx_tkeep       (rx_tkeep[8*g+:8]),
          .rx_tlast       (rx_tlast[g]),
          .rx_tuser       (rx_tuser[g]),
          .rx_tvalid      (rx_tvalid[g]),
          .rxq_tready     (prs_rx_tready[g]),
          .rxq_ev_frame   (rxq_ev_frame),
          .rxq_ev_crc     (rxq_ev_crc),
          .rxq_ev_mac_err (rxq_ev_mac_err),
          .rxq_ev_overflow(rxq_ev_overflow),
          .rxq_ev_len     (rxq_ev_len),
          .dsp_credit     (dsp_credit),
          .rxq_frame_start(rxq_frame_start),
          .rxq_wq_valid   (rxq_wq_valid),
          .rxq_wq_data    (rxq_wq_data),
          .rxq_wq_count   (rxq_wq_count),
          .rxq_wq_last    (rxq_wq_last),
          .dsp_wq_pop     (dsp_wq_pop),
          .rxq_hdr_valid  (rxq_hdr_valid),
          .rxq_hdr_data   (rxq_hdr_data),
          .rxq_hdr_len    (rxq_hdr_len)
      );

      cj_prs_cls u_cls (
          .clk           (clk),
          .rst_n         (rst_n),
          .rxq_hdr_valid (rxq_hdr_valid),
          .rxq_hdr_data  (rxq_hdr_data),
          .rxq_hdr_len   (rxq_hdr_len),
          .cfg_egr_en    (cfg_egr_en),
          .cfg_etype     (cfg_etype),
          .cfg_lmac      (cfg_lmac),
          .cfg_axc_pt    (cfg_axc_pt),
          .cfg_fsa       (cfg_fsa),
          .cfg_fmask     (cfg_fmask),
          .cfg_nbf_m1_b0 (cfg_nbf_m1_b0),
          .cfg_nbf_m1_b1 (cfg_nbf_m1_b1),
          .reg_act_bank  (reg_act_bank),
          .reg_cmt_busy  (reg_cmt_busy),
          .reg_cmt_hf    (reg_cmt_hf),
          .rdb_pos       (rdb_pos),
          .rdb_base      (rdb_base),
          .reg_tbl_we    (reg_tbl_we),
          .reg_tbl_link  (reg_tbl_link),
          .reg_tbl_addr  (reg_tbl_addr),
          .reg_tbl_wdata (reg_tbl_wdata),
          .reg_tbl_bank  (reg_tbl_bank),
          .prs_clr_busy  (prs_clr_busy),
          .prs_clr_addr  (prs_clr_addr),
          .cls_valid     (cls_valid),
          .cls_action    (cls_action),
          .cls_link      (cls_link),
          .cls_flow      (cls_flow),
          .cls_pos       (cls_pos),
          .cls_seg       (cls_seg),
          .cls_seq       (cls_seq),
          .cls_ts        (cls_ts),
          .cls_end       (cls_end),
          .cls_abort     (cls_abort),
          .cls_last_bits (cls_last_bits),
          .cls_pay_len   (cls_pay_len),
          .cls_shift     (cls_shift),
          .cls_align     (cls_align),
          .cls_ev_unknown(cls_ev_unknown),
          .cls_ev_bad_hdr(cls_ev_bad_hdr)
      );

      cj_prs_disp u_disp (
          .clk              (clk),
          .rst_n            (rst_n),
          .rxq_frame_start  (rxq_frame_start),
          .dsp_credit       (dsp_credit),
          .cls_valid        (cls_valid),
          .cls_action       (cls_action),
          .cls_link         (cls_link),
          .cls_flow         (cls_flow),
          .cls_pos          (cls_pos),
          .cls_seg          (cls_seg),
          .cls_seq          (cls_seq),
          .cls_ts           (cls_ts),
          .cls_end          (cls_end),
          .cls_abort        (cls_abort),
          .cls_last_bits    (cls_last_bits),
          .cls_pay_len      (cls_pay_len),
          .cls_shift        (cls_shift),
          .cls_align        (cls_align),
          .rxq_wq_valid     (rxq_wq_valid),
          .rxq_wq_data      (rxq_wq_data),
          .rxq_wq_count     (rxq_wq_count),
          .rxq_wq_last      (rxq_wq_last),
          .dsp_wq_pop       (dsp_wq_pop),
          .dsp_fl_valid     (dsp_fl_valid[g]),
          .flw_fl_ready     (flw_fl_ready[g]),
          .dsp_fl_gflow     (dsp_fl_gflow[8*g+:8]),
          .dsp_fl_seq       (dsp_fl_seq[31*g+:31]),
          .dsp_fl_ts        (dsp_fl_ts[g]),
          .dsp_fl_align     (dsp_fl_align[g]),
          .dsp_out_valid    (dsp_out_valid[g]),
          .arb_out_ready    (arb_out_ready[g]),
          .dsp_out_kind     (dsp_out_kind[2*g+:2]),
          .dsp_out_link     (dsp_out_link[2*g+:2]),
          .dsp_out_data     (dsp_out_data[64*g+:64]),
          .dsp_out_count    (dsp_out_count[4*g+:4]),
          .dsp_out_first    (dsp_out_first[g]),
          .dsp_out_last     (dsp_out_last[g]),
          .dsp_out_flow     (dsp_out_flow[6*g+:6]),
          .dsp_out_pos      (dsp_out_pos[28*g+:28]),
          .dsp_out_seg      (dsp_out_seg[8*g+:8]),
          .dsp_out_seq      (dsp_out_seq[31*g+:31]),
          .dsp_out_end      (dsp_out_end[g]),
          .dsp_out_abort    (dsp_out_abort[g]),
          .dsp_out_last_bits(dsp_out_last_bits[3*g+:3]),
          .dsp_out_len      (dsp_out_len[11*g+:11])
      );

      // PORT EVENTS
      assign prs_pev[12*g+CJ_PEV_RX_FRAMES]   = rxq_ev_frame;
      assign prs_pev[12*g+CJ_PEV_RX_BYTES]    = rxq_ev_frame;
      assign prs_pev[12*g+CJ_PEV_RX_CRC]      = rxq_ev_crc;
      assign prs_pev[12*g+CJ_PEV_RX_MAC_ERR]  = rxq_ev_mac_err;
      assign prs_pev[12*g+CJ_PEV_RX_UNKNOWN]  = cls_ev_unknown;
      assign prs_pev[12*g+CJ_PEV_RX_OVERFLOW] = rxq_ev_overflow;
      assign prs_pev[12*g+CJ_PEV_RX_BAD_HDR]  = cls_ev_bad_hdr;
      assign prs_pev[12*g+CJ_PEV_TX_FRAMES]   = 1'b0;
      assign prs_pev[12*g+CJ_PEV_TX_BYTES]    = 1'b0;
      assign prs_pev[12*g+CJ_PEV_TX_ABORT]    = 1'b0;
      assign prs_pev[12*g+CJ_PEV_FAILOVER]    = 1'b0;
      assign prs_pev[12*g+CJ_PEV_TX_HELD]     = 1'b0;
      assign prs_pev_len[11*g+:11]            = rxq_ev_len;
    end
  endgenerate

  // SHARED FLOW STATE
  cj_prs_flow u_flow (
      .clk              (clk),
      .rst_n            (rst_n),
      .dsp_fl_valid     (dsp_fl_valid),
      .flw_fl_ready     (flw_fl_ready),
      .dsp_fl_gflow     (dsp_fl_gflow),
      .dsp_fl_seq       (dsp_fl_seq),
      .dsp_fl_ts        (dsp_fl_ts),
      .dsp_fl_align     (dsp_fl_align),
      .prs_fev_valid    (prs_fev_valid),
      .prs_fev_flow     (prs_fev_flow),
      .prs_fev_code     (prs_fev_code),
      .reg_prs_fev_ready(reg_prs_fev_ready)
  );

  // DISPATCH TO LINKS, per link and stream
  wire [23:0] arb_ready_all;  // [6*link + 2*stream +: 2]

  generate
    for (g = 0; g < CJ_LINKS; g = g + 1) begin : g_link
      wire [1:0] to_link;
      wire [1:0] pb_req;
      wire [1:0] cm_req;
      wire [1:0] fc_req;

      assign to_link[0] = dsp_out_valid[0] && (dsp_out_link[1:0] == g);
      assign to_link[1] = dsp_out_valid[1] && (dsp_out_link[3:2] == g);
      assign pb_req = {
        to_link[1] && (dsp_out_kind[3:2] == ACT_PB), to_link[0] && (dsp_out_kind[1:0] == ACT_PB)
      };
      assign cm_req = {
        to_link[1] && (dsp_out_kind[3:2] == ACT_CM), to_link[0] && (dsp_out_kind[1:0] == ACT_CM)
      };
      assign fc_req = {
        to_link[1] && (dsp_out_kind[3:2] == ACT_FC), to_link[0] && (dsp_out_kind[1:0] == ACT_FC)
      };

      cj_prs_arb #(
          .W(PB_W)
      ) u_pb_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req_valid(pb_req),
          .req_last(dsp_out_last),
          .req_data({
            dsp_out_data[127:64],
            dsp_out_count[7:4],
            dsp_out_first[1],
            dsp_out_last[1],
            dsp_out_flow[11:6],
            dsp_out_pos[55:28],
            dsp_out_seg[15:8],
            dsp_out_data[63:0],
            dsp_out_count[3:0],
            dsp_out_first[0],
            dsp_out_last[0],
            dsp_out_flow[5:0],
            dsp_out_pos[27:0],
            dsp_out_seg[7:0]
          }),
          .arb_ready(arb_ready_all[6*g+:2]),
          .arb_valid(prs_pb_valid[g]),
          .arb_data({
            prs_pb_data[64*g+:64],
            prs_pb_count[4*g+:4],
            prs_pb_first[g],
            prs_pb_last[g],
            prs_pb_flow[6*g+:6],
            prs_pb_pos[28*g+:28],
            prs_pb_seg[8*g+:8]
          }),
          .out_ready(pob_pb_ready[g])
      );

      // Slow C&M words are always taken, so no link holds a port's parser
      cj_prs_cmq u_cmq (
          .clk             (clk),
          .rst_n           (rst_n),
          .dsp_cm_valid    (cm_req),
          .dsp_cm_data     (dsp_out_data),
          .dsp_cm_count    (dsp_out_count),
          .dsp_cm_first    (dsp_out_first),
          .dsp_cm_last     (dsp_out_last),
          .dsp_cm_len      (dsp_out_len),
          .dsp_cm_seq      (dsp_out_seq),
          .dsp_cm_fseg     ({dsp_out_seg[8], dsp_out_seg[0]}),
          .dsp_cm_end      (dsp_out_end),
          .dsp_cm_abort    (dsp_out_abort),
          .dsp_cm_last_bits(dsp_out_last_bits),
          .cmq_lost        (prs_cm_lost[2*g+:2]),
          .cmq_idle        (prs_cm_idle[g]),
          .cmq_valid       (prs_cm_valid[g]),
          .hdo_cm_ready    (hdo_cm_ready[g]),
          .cmq_data        (prs_cm_data[64*g+:64]),
          .cmq_count       (prs_cm_count[4*g+:4]),
          .cmq_first       (prs_cm_first[g]),
          .cmq_last        (prs_cm_last[g]),
          .cmq_seq         (prs_cm_seq[31*g+:31]),
          .cmq_fseg        (prs_cm_fseg[g]),
          .cmq_end         (prs_cm_end[g]),
          .cmq_abort       (prs_cm_abort[g]),
          .cmq_last_bits   (prs_cm_last_bits[3*g+:3]),
          .cmq_cut         (prs_cm_cut[g])
      );

      assign arb_ready_all[6*g+2+:2] = cm_req;

      cj_prs_arb #(
          .W(FC_W)
      ) u_fc_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req_valid(fc_req),
          .req_last(dsp_out_last),
          .req_data({
            dsp_out_data[127:64],
            dsp_out_count[7:4],
            dsp_out_last[1],
            dsp_out_data[63:0],
            dsp_out_count[3:0],
            dsp_out_last[0]
          }),
          .arb_ready(arb_ready_all[6*g+4+:2]),
          .arb_valid(prs_fc_valid[g]),
          .arb_data({prs_fc_data[64*g+:64], prs_fc_count[4*g+:4], prs_fc_last[g]}),
          .out_ready(fco_fc_ready[g])
      );
    end
  endgenerate

  reg [1:0] ready_or;
  integer i;
  always @(*) begin
    ready_or = 2'b00;
    for (i = 0; i < 12; i = i + 1) begin
      ready_or = ready_or | arb_ready_all[2*i+:2];
    end
  end
  assign arb_out_ready = ready_or;

  // RECEIVED FLOW MAP READBACK, own copy so lookups never wait
  wire        rb_we;
  wire        rb_re;
  wire [ 1:0] rb_link;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] rb_addr;  // map entry in bits 5:0
  /* verilator lint_on UNUSEDSIGNAL */
  wire        rb_bank;
  wire [ 8:0] rb_wdata;
  wire [ 8:0] rb_rdata;
  reg         rb_hit_s2;
  reg  [31:0] rb_out_s3;

  // Bits 7:6 of a map word are reserved and read as zero
  cj_tbl_in #(
      .ALL_LINKS(1),
      .DW       (9),
      .HIT_MASK (12'hfc0),
      .HIT_BASE ({RXMAP_PAGE, 6'd0})
  ) u_tbl_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_tbl_we   (reg_tbl_we),
      .reg_tbl_re   (reg_tbl_re),
      .reg_tbl_link (reg_tbl_link),
      .reg_tbl_addr (reg_tbl_addr),
      .reg_tbl_wdata({reg_tbl_wdata[8], 2'b00, reg_tbl_wdata[5:0]}),
      .reg_tbl_bank (reg_tbl_bank),
      .tbl_we_q     (rb_we),
      .tbl_re_q     (rb_re),
      .tbl_link_q   (rb_link),
      .tbl_addr_q   (rb_addr),
      .tbl_wdata_q  (rb_wdata),
      .tbl_bank_q   (rb_bank)
  );

  cj_ram_dp #(
      .DW(9),
      .AW(9)
  ) u_rxmap_rb (
      .clk  (clk),
      .wen  (prs_clr_busy || rb_we),
      .waddr(prs_clr_busy ? prs_clr_addr : {rb_link, rb_bank, rb_addr[5:0]}),
      .wdata(prs_clr_busy ? 9'd0 : rb_wdata),
      .ren  (rb_re),
      .raddr({rb_link, rb_bank, rb_addr[5:0]}),
      .rdata(rb_rdata)
  );

  // The input stage takes the first of the three cycles of read latency
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_hit_s2 <= 1'b0;
      rb_out_s3 <= 32'd0;
    end else begin
      rb_hit_s2 <= rb_re;
      rb_out_s3 <= rb_hit_s2 ? {23'd0, rb_rdata} : 32'd0;
    end
  end

  assign prs_tbl_rdata = rb_out_s3;

endmodule
