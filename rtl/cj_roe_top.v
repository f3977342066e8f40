// Cheongju-RoE: four CPRI links over two RoE Ethernet ports

module cj_roe_top (
    input wire clk,
    input wire rst_n,

    // FRAMER INGRESS, link L in slice L
    input wire [  3:0] fi_valid,
    input wire [255:0] fi_data,
    input wire [ 31:0] fi_hfn,
    input wire [ 31:0] fi_bf,
    input wire [ 35:0] fi_offset,

    // FRAMER EGRESS
    input  wire [  3:0] fo_ready,
    output wire [  3:0] fo_valid,
    output wire [255:0] fo_data,
    output wire [ 31:0] fo_hfn,
    output wire [ 31:0] fo_bf,
    output wire [ 35:0] fo_offset,

    // FAST C&M FRAMES
    input  wire [ 3:0] fci_valid,
    input  wire [31:0] fci_data,
    input  wire [ 3:0] fci_last,
    input  wire [ 3:0] fci_error,
    output wire [ 3:0] fco_valid,
    input  wire [ 3:0] fco_ready,
    output wire [31:0] fco_data,
    output wire [ 3:0] fco_last,
    output wire [ 3:0] fco_error,

    // ETHERNET TX, port P in slice P
    output wire [127:0] tx_tdata,
    output wire [ 15:0] tx_tkeep,
    output wire [  1:0] tx_tlast,
    output wire [  1:0] tx_tuser,
    output wire [  1:0] tx_tvalid,
    input  wire [  1:0] tx_tready,

    // ETHERNET RX
    input  wire [127:0] rx_tdata,
    input  wire [ 15:0] rx_tkeep,
    input  wire [  1:0] rx_tlast,
    input  wire [  1:0] rx_tuser,
    input  wire [  1:0] rx_tvalid,
    output wire [  1:0] rx_tready,
    input  wire [  1:0] eth_link_up,

    input wire [63:0] tod,

    // APB
    input  wire        pclk,
    input  wire        presetn,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [17:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire        pready,
    output wire [31:0] prdata,
    output wire        pslverr,

    output wire irq
);

  // Shared constants, most of which other units use
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // RESETS
  wire          core_rst_n;
  wire          apb_rst_n;

  // CONFIGURATION
  wire [4095:0] reg_lcfg_b0;
  wire [4095:0] reg_lcfg_b1;
  wire [   3:0] reg_act_bank;
  wire [   3:0] reg_cmt_busy;
  wire [  79:0] reg_cmt_hf;
  wire [ 255:0] reg_gcfg;
  wire          reg_tbl_we;
  wire          reg_tbl_re;
  wire [   1:0] reg_tbl_link;
  wire [  11:0] reg_tbl_addr;
  wire [  31:0] reg_tbl_wdata;
  wire          reg_tbl_bank;
  wire [ 127:0] lnk_tbl_rdata;
  wire [  31:0] prs_tbl_rdata;

  // STATUS AND EVENTS
  wire [ 255:0] trk_tod_cap;
  wire [  79:0] trk_tod_hf;
  wire [  79:0] trk_ing_hf;
  wire [   3:0] trk_bank;
  wire [  79:0] bld_egr_hf;
  wire [   3:0] bld_bank;
  wire [   3:0] bld_run;
  wire [  95:0] lnk_ev;
  wire [   3:0] pkt_fev_valid;
  wire [  23:0] pkt_fev_flow;
  wire [  15:0] pkt_fev_code;
  wire [   3:0] reg_pkt_fev_ready;
  wire [   3:0] pob_fev_valid;
  wire [  23:0] pob_fev_flow;
  wire [  15:0] pob_fev_code;
  wire [  31:0] pob_fev_amount;
  wire [   3:0] reg_pob_fev_ready;
  wire          prs_fev_valid;
  wire [   7:0] prs_fev_flow;
  wire [   3:0] prs_fev_code;
  wire          reg_prs_fev_ready;
  wire [  23:0] prs_pev;
  wire [  21:0] prs_pev_len;
  wire [  23:0] sch_pev;
  wire [  21:0] sch_pev_len;
  wire [   3:0] sch_gap_bad;
  wire [   1:0] sch_port_failed;
  wire [   3:0] sch_link_port;

  // PACKETIZERS AND SCHEDULER
  wire [   3:0] pkt_desc_valid;
  wire [   3:0] sch_desc_ready;
  wire [  23:0] pkt_desc_flow;
  wire [  31:0] pkt_desc_page;
  wire [  43:0] pkt_desc_len;
  wire [   3:0] pkt_desc_fcs;
  wire [  35:0] axg_next_close;
  wire [   3:0] sch_shed;
  wire [   3:0] sch_shed_drop;
  wire [   7:0] sch_rd_req;
  wire [  95:0] sch_rd_addr;
  wire [   7:0] pkt_rd_gnt;
  wire [   7:0] pkt_rd_valid;
  wire [ 511:0] pkt_rd_data;
  wire [  31:0] pkt_rd_next;
  wire [   7:0] sch_free_valid;
  wire [  63:0] sch_free_page;
  wire [   7:0] pkt_free_ready;

  // PARSERS TO LINKS
  wire [   3:0] prs_pb_valid;
  wire [   3:0] pob_pb_ready;
  wire [ 255:0] prs_pb_data;
  wire [   3:0] prs_pb_first;
  wire [   3:0] prs_pb_last;
  wire [  23:0] prs_pb_flow;
  wire [ 111:0] prs_pb_pos;
  wire [  31:0] prs_pb_seg;
  wire [ 111:0] pob_rd_pos;
  wire [   3:0] prs_cm_valid;
  wire [   3:0] hdo_cm_ready;
  wire [ 255:0] prs_cm_data;
  wire [  15:0] prs_cm_count;
  wire [   3:0] prs_cm_first;
  wire [   3:0] prs_cm_last;
  wire [ 123:0] prs_cm_seq;
  wire [   3:0] prs_cm_end;
  wire [   3:0] prs_cm_abort;
  wire [   3:0] prs_cm_fseg;
  wire [  11:0] prs_cm_last_bits;
  wire [   3:0] prs_cm_cut;
  wire [   7:0] prs_cm_lost;
  wire [   3:0] prs_cm_idle;
  wire [   3:0] prs_fc_valid;
  wire [   3:0] fco_fc_ready;
  wire [ 255:0] prs_fc_data;
  wire [  15:0] prs_fc_count;
  wire [   3:0] prs_fc_last;

  cj_rst_sync u_core_rst_sync (
      .clk      (clk),
      .arst_n   (rst_n),
      .rst_n_out(core_rst_n)
  );

  cj_rst_sync u_apb_rst_sync (
      .clk      (pclk),
      .arst_n   (presetn),
      .rst_n_out(apb_rst_n)
  );

  // LINKS
  genvar l;
  generate
    for (l = 0; l < CJ_LINKS; l = l + 1) begin : g_link
      cj_link #(
          .LINK(l)
      ) u_link (
          .clk              (clk),
          .rst_n            (core_rst_n),
          .fi_valid         (fi_valid[l]),
          .fi_data          (fi_data[64*l+:64]),
          .fi_hfn           (fi_hfn[8*l+:8]),
          .fi_bf            (fi_bf[8*l+:8]),
          .fi_offset        (fi_offset[9*l+:9]),
          .fo_ready         (fo_ready[l]),
          .fo_valid         (fo_valid[l]),
          .fo_data          (fo_data[64*l+:64]),
          .fo_hfn           (fo_hfn[8*l+:8]),
          .fo_bf            (fo_bf[8*l+:8]),
          .fo_offset        (fo_offset[9*l+:9]),
          .fci_valid        (fci_valid[l]),
          .fci_data         (fci_data[8*l+:8]),
          .fci_last         (fci_last[l]),
          .fci_error        (fci_error[l]),
          .fco_valid        (fco_valid[l]),
          .fco_ready        (fco_ready[l]),
          .fco_data         (fco_data[8*l+:8]),
          .fco_last         (fco_last[l]),
          .fco_error        (fco_error[l]),
          .tod              (tod),
          .reg_lcfg_b0      (reg_lcfg_b0[1024*l+:1024]),
          .reg_lcfg_b1      (reg_lcfg_b1[1024*l+:1024]),
          .reg_act_bank     (reg_act_bank[l]),
          .reg_cmt_busy     (reg_cmt_busy[l]),
          .reg_cmt_hf       (reg_cmt_hf[20*l+:20]),
          .reg_tbl_we       (reg_tbl_we),
          .reg_tbl_re       (reg_tbl_re),
          .reg_tbl_link     (reg_tbl_link),
          .reg_tbl_addr     (reg_tbl_addr),
          .reg_tbl_wdata    (reg_tbl_wdata),
          .reg_tbl_bank     (reg_tbl_bank),
          .lnk_tbl_rdata    (lnk_tbl_rdata[32*l+:32]),
          .reg_reorder_wait (reg_gcfg[CJ_G_REORDER_LSB+:24]),
          .trk_tod_cap      (trk_tod_cap[64*l+:64]),
          .trk_tod_hf       (trk_tod_hf[20*l+:20]),
          .trk_ing_hf       (trk_ing_hf[20*l+:20]),
          .trk_bank         (trk_bank[l]),
          .bld_egr_hf       (bld_egr_hf[20*l+:20]),
          .bld_bank         (bld_bank[l]),
          .bld_run          (bld_run[l]),
          .lnk_ev           (lnk_ev[24*l+:24]),
          .pkt_fev_valid    (pkt_fev_valid[l]),
          .pkt_fev_flow     (pkt_fev_flow[6*l+:6]),
          .pkt_fev_code     (pkt_fev_code[4*l+:4]),
          .reg_pkt_fev_ready(reg_pkt_fev_ready[l]),
          .pob_fev_valid    (pob_fev_valid[l]),
          .pob_fev_flow     (pob_fev_flow[6*l+:6]),
          .pob_fev_code     (pob_fev_code[4*l+:4]),
          .pob_fev_amount   (pob_fev_amount[8*l+:8]),
          .reg_pob_fev_ready(reg_pob_fev_ready[l]),
          .pkt_desc_valid   (pkt_desc_valid[l]),
          .sch_desc_ready   (sch_desc_ready[l]),
          .pkt_desc_flow    (pkt_desc_flow[6*l+:6]),
          .pkt_desc_page    (pkt_desc_page[8*l+:8]),
          .pkt_desc_len     (pkt_desc_len[11*l+:11]),
          .pkt_desc_fcs     (pkt_desc_fcs[l]),
          .axg_next_close   (axg_next_close[9*l+:9]),
          .sch_shed         (sch_shed[l]),
          .sch_shed_drop    (sch_shed_drop[l]),
          .sch_rd_req       (sch_rd_req[2*l+:2]),
          .sch_rd_addr      (sch_rd_addr[24*l+:24]),
          .pkt_rd_gnt       (pkt_rd_gnt[2*l+:2]),
          .pkt_rd_valid     (pkt_rd_valid[2*l+:2]),
          .pkt_rd_data      (pkt_rd_data[128*l+:128]),
          .pkt_rd_next      (pkt_rd_next[8*l+:8]),
          .sch_free_valid   (sch_free_valid[2*l+:2]),
          .sch_free_page    (sch_free_page[16*l+:16]),
          .pkt_free_ready   (pkt_free_ready[2*l+:2]),
          .prs_pb_valid     (prs_pb_valid[l]),
          .pob_pb_ready     (pob_pb_ready[l]),
          .prs_pb_data      (prs_pb_data[64*l+:64]),
          .prs_pb_first     (prs_pb_first[l]),
          .prs_pb_last      (prs_pb_last[l]),
          .prs_pb_flow      (prs_pb_flow[6*l+:6]),
          .prs_pb_pos       (prs_pb_pos[28*l+:28]),
          .prs_pb_seg       (prs_pb_seg[8*l+:8]),
          .pob_rd_pos       (pob_rd_pos[28*l+:28]),
          .prs_cm_valid     (prs_cm_valid[l]),
          .hdo_cm_ready     (hdo_cm_ready[l]),
          .prs_cm_data      (prs_cm_data[64*l+:64]),
          .prs_cm_count     (prs_cm_count[4*l+:4]),
          .prs_cm_first     (prs_cm_first[l]),
          .prs_cm_last      (prs_cm_last[l]),
          .prs_cm_seq       (prs_cm_seq[31*l+:31]),
          .prs_cm_end       (prs_cm_end[l]),
          .prs_cm_abort     (prs_cm_abort[l]),
          .prs_cm_fseg      (prs_cm_fseg[l]),
          .prs_cm_last_bits (prs_cm_last_bits[3*l+:3]),
          .prs_cm_cut       (prs_cm_cut[l]),
          .prs_cm_lost      (prs_cm_lost[2*l+:2]),
          .prs_cm_idle      (prs_cm_idle[l]),
          .prs_fc_valid     (prs_fc_valid[l]),
          .fco_fc_ready     (fco_fc_ready[l]),
          .prs_fc_data      (prs_fc_data[64*l+:64]),
          .prs_fc_count     (prs_fc_count[4*l+:4]),
          .prs_fc_last      (prs_fc_last[l])
      );
    end
  endgenerate

  // INGRESS PARSERS AND SHARED FLOW STATE
  cj_prs u_prs (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .rx_tdata         (rx_tdata),
      .rx_tkeep         (rx_tkeep),
      .rx_tlast         (rx_tlast),
      .rx_tuser         (rx_tuser),
      .rx_tvalid        (rx_tvalid),
      .prs_rx_tready    (rx_tready),
      .reg_lcfg_b0      (reg_lcfg_b0),
      .reg_lcfg_b1      (reg_lcfg_b1),
      .reg_act_bank     (reg_act_bank),
      .reg_cmt_busy     (reg_cmt_busy),
      .reg_cmt_hf       (reg_cmt_hf),
      .reg_tbl_we       (reg_tbl_we),
      .reg_tbl_re       (reg_tbl_re),
      .reg_tbl_link     (reg_tbl_link),
      .reg_tbl_addr     (reg_tbl_addr),
      .reg_tbl_wdata    (reg_tbl_wdata),
      .reg_tbl_bank     (reg_tbl_bank),
      .prs_tbl_rdata    (prs_tbl_rdata),
      .pob_rd_pos       (pob_rd_pos),
      .prs_pb_valid     (prs_pb_valid),
      .pob_pb_ready     (pob_pb_ready),
      .prs_pb_data      (prs_pb_data),
      // The playout buffer takes slot lengths from its configuration, so only the
      // parser checker reads the beat byte count
      /* verilator lint_off PINCONNECTEMPTY */
      .prs_pb_count     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .prs_pb_first     (prs_pb_first),
      .prs_pb_last      (prs_pb_last),
      .prs_pb_flow      (prs_pb_flow),
      .prs_pb_pos       (prs_pb_pos),
      .prs_pb_seg       (prs_pb_seg),
      .prs_cm_valid     (prs_cm_valid),
      .hdo_cm_ready     (hdo_cm_ready),
      .prs_cm_data      (prs_cm_data),
      .prs_cm_count     (prs_cm_count),
      .prs_cm_first     (prs_cm_first),
      .prs_cm_last      (prs_cm_last),
      .prs_cm_seq       (prs_cm_seq),
      .prs_cm_end       (prs_cm_end),
      .prs_cm_abort     (prs_cm_abort),
      .prs_cm_fseg      (prs_cm_fseg),
      .prs_cm_last_bits (prs_cm_last_bits),
      .prs_cm_cut       (prs_cm_cut),
      .prs_cm_lost      (prs_cm_lost),
      .prs_cm_idle      (prs_cm_idle),
      .prs_fc_valid     (prs_fc_valid),
      .fco_fc_ready     (fco_fc_ready),
      .prs_fc_data      (prs_fc_data),
      .prs_fc_count     (prs_fc_count),
      .prs_fc_last      (prs_fc_last),
      .prs_fev_valid    (prs_fev_valid),
      .prs_fev_flow     (prs_fev_flow),
      .prs_fev_code     (prs_fev_code),
      .reg_prs_fev_ready(reg_prs_fev_ready),
      .prs_pev          (prs_pev),
      .prs_pev_len      (prs_pev_len)
  );

  // EGRESS SCHEDULER AND PORT ENGINES
  cj_sch u_sch (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .reg_lcfg_b0    (reg_lcfg_b0),
      .reg_lcfg_b1    (reg_lcfg_b1),
      .reg_gcfg       (reg_gcfg),
      .reg_tbl_we     (reg_tbl_we),
      .reg_tbl_link   (reg_tbl_link),
      .reg_tbl_addr   (reg_tbl_addr),
      .reg_tbl_wdata  (reg_tbl_wdata),
      .reg_tbl_bank   (reg_tbl_bank),
      .trk_bank       (trk_bank),
      .pkt_desc_valid (pkt_desc_valid),
      .sch_desc_ready (sch_desc_ready),
      .pkt_desc_flow  (pkt_desc_flow),
      .pkt_desc_page  (pkt_desc_page),
      .pkt_desc_len   (pkt_desc_len),
      .pkt_desc_fcs   (pkt_desc_fcs),
      .axg_next_close (axg_next_close),
      .sch_shed       (sch_shed),
      .sch_shed_drop  (sch_shed_drop),
      .sch_rd_req     (sch_rd_req),
      .sch_rd_addr    (sch_rd_addr),
      .pkt_rd_gnt     (pkt_rd_gnt),
      .pkt_rd_valid   (pkt_rd_valid),
      .pkt_rd_data    (pkt_rd_data),
      .pkt_rd_next    (pkt_rd_next),
      .sch_free_valid (sch_free_valid),
      .sch_free_page  (sch_free_page),
      .pkt_free_ready (pkt_free_ready),
      .tx_tdata       (tx_tdata),
      .tx_tkeep       (tx_tkeep),
      .tx_tlast       (tx_tlast),
      .tx_tuser       (tx_tuser),
      .tx_tvalid      (tx_tvalid),
      .tx_tready      (tx_tready),
      .eth_link_up    (eth_link_up),
      .sch_port_failed(sch_port_failed),
      .sch_link_port  (sch_link_port),
      .sch_pev        (sch_pev),
      .sch_pev_len    (sch_pev_len),
      .sch_gap_bad    (sch_gap_bad)
  );

  // REGISTERS, STATISTICS AND INTERRUPTS
  cj_reg #(
      .LINKS(CJ_LINKS)
  ) u_reg (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .pclk             (pclk),
      .presetn          (apb_rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .pready           (pready),
      .prdata           (prdata),
      .pslverr          (pslverr),
      .irq              (irq),
      .reg_lcfg_b0      (reg_lcfg_b0),
      .reg_lcfg_b1      (reg_lcfg_b1),
      .reg_act_bank     (reg_act_bank),
      .reg_cmt_busy     (reg_cmt_busy),
      .reg_cmt_hf       (reg_cmt_hf),
      .reg_gcfg         (reg_gcfg),
      .reg_tbl_we       (reg_tbl_we),
      .reg_tbl_re       (reg_tbl_re),
      .reg_tbl_link     (reg_tbl_link),
      .reg_tbl_addr     (reg_tbl_addr),
      .reg_tbl_wdata    (reg_tbl_wdata),
      .reg_tbl_bank     (reg_tbl_bank),
      .lnk_tbl_rdata    (lnk_tbl_rdata),
      .prs_tbl_rdata    (prs_tbl_rdata),
      .trk_tod_cap      (trk_tod_cap),
      .trk_tod_hf       (trk_tod_hf),
      .trk_ing_hf       (trk_ing_hf),
      .trk_bank         (trk_bank),
      .bld_egr_hf       (bld_egr_hf),
      .bld_bank         (bld_bank),
      .bld_run          (bld_run),
      .sch_port_failed  (sch_port_failed),
      .sch_link_port    (sch_link_port),
      .sch_gap_bad      (sch_gap_bad),
      .lnk_ev           (lnk_ev),
      .pkt_fev_valid    (pkt_fev_valid),
      .pkt_fev_flow     (pkt_fev_flow),
      .pkt_fev_code     (pkt_fev_code),
      .reg_pkt_fev_ready(reg_pkt_fev_ready),
      .pob_fev_valid    (pob_fev_valid),
      .pob_fev_flow     (pob_fev_flow),
      .pob_fev_code     (pob_fev_code),
      .pob_fev_amount   (pob_fev_amount),
      .reg_pob_fev_ready(reg_pob_fev_ready),
      .prs_fev_valid    (prs_fev_valid),
      .prs_fev_flow     (prs_fev_flow),
      .prs_fev_code     (prs_fev_code),
      .reg_prs_fev_ready(reg_prs_fev_ready),
      .prs_pev          (prs_pev),
      .prs_pev_len      (prs_pev_len),
      .sch_pev          (sch_pev),
      .sch_pev_len      (sch_pev_len)
  );

endmodule
