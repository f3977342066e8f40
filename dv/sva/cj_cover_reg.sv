// Cover points on the counter inputs of the register unit

module cj_cover_cnt (
    input logic        clk,
    input logic        rst_n,
    input logic [95:0] cnt_lev_in,
    input logic [23:0] cnt_pev_in
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Any link or either port
  wire [CJ_LEV_N-1:0] lev = cnt_lev_in[0+:CJ_LEV_N] | cnt_lev_in[CJ_LEV_N+:CJ_LEV_N] |
      cnt_lev_in[2*CJ_LEV_N+:CJ_LEV_N] | cnt_lev_in[3*CJ_LEV_N+:CJ_LEV_N];
  wire [CJ_PEV_N-1:0] pev = cnt_pev_in[0+:CJ_PEV_N] | cnt_pev_in[CJ_PEV_N+:CJ_PEV_N];

  // LINK EVENTS
  c_lev_trk_resync :
  cover property (lev[CJ_LEV_TRK_RESYNC]);
  c_lev_trk_hfn_err :
  cover property (lev[CJ_LEV_TRK_HFN_ERR]);
  c_lev_trk_bfn_err :
  cover property (lev[CJ_LEV_TRK_BFN_ERR]);
  c_lev_trk_hf :
  cover property (lev[CJ_LEV_TRK_HF]);
  c_lev_hdi_frames :
  cover property (lev[CJ_LEV_HDI_FRAMES]);
  c_lev_hdi_crc :
  cover property (lev[CJ_LEV_HDI_CRC]);
  c_lev_hdi_abort :
  cover property (lev[CJ_LEV_HDI_ABORT]);
  c_lev_hdi_long :
  cover property (lev[CJ_LEV_HDI_LONG]);
  c_lev_fci_frames :
  cover property (lev[CJ_LEV_FCI_FRAMES]);
  c_lev_fci_error :
  cover property (lev[CJ_LEV_FCI_ERROR]);
  c_lev_fci_police :
  cover property (lev[CJ_LEV_FCI_POLICE]);
  c_lev_pkt_nopage :
  cover property (lev[CJ_LEV_PKT_NOPAGE]);
  c_lev_pkt_cap :
  cover property (lev[CJ_LEV_PKT_CAP]);
  c_lev_pkt_shed :
  cover property (lev[CJ_LEV_PKT_SHED]);
  c_lev_fco_frames :
  cover property (lev[CJ_LEV_FCO_FRAMES]);
  c_lev_fco_crc :
  cover property (lev[CJ_LEV_FCO_CRC]);
  c_lev_fco_police :
  cover property (lev[CJ_LEV_FCO_POLICE]);
  c_lev_fco_overflow :
  cover property (lev[CJ_LEV_FCO_OVERFLOW]);
  c_lev_hdo_frames :
  cover property (lev[CJ_LEV_HDO_FRAMES]);
  c_lev_hdo_reasm :
  cover property (lev[CJ_LEV_HDO_REASM]);
  c_lev_hdo_dup :
  cover property (lev[CJ_LEV_HDO_DUP]);
  c_lev_bld_underrun :
  cover property (lev[CJ_LEV_BLD_UNDERRUN]);
  c_lev_bld_hf :
  cover property (lev[CJ_LEV_BLD_HF]);
  c_lev_cmt_refused :
  cover property (lev[CJ_LEV_CMT_REFUSED]);

  // PORT EVENTS
  c_pev_rx_frames :
  cover property (pev[CJ_PEV_RX_FRAMES]);
  c_pev_rx_crc :
  cover property (pev[CJ_PEV_RX_CRC]);
  c_pev_rx_mac_err :
  cover property (pev[CJ_PEV_RX_MAC_ERR]);
  c_pev_rx_unknown :
  cover property (pev[CJ_PEV_RX_UNKNOWN]);
  c_pev_rx_overflow :
  cover property (pev[CJ_PEV_RX_OVERFLOW]);
  c_pev_rx_bad_hdr :
  cover property (pev[CJ_PEV_RX_BAD_HDR]);
  c_pev_tx_frames :
  cover property (pev[CJ_PEV_TX_FRAMES]);
  c_pev_tx_abort :
  cover property (pev[CJ_PEV_TX_ABORT]);
  c_pev_failover :
  cover property (pev[CJ_PEV_FAILOVER]);
  c_pev_tx_held :
  cover property (pev[CJ_PEV_TX_HELD]);

endmodule

module cj_cover_fcnt (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] pkt_fev_valid,
    input logic [15:0] pkt_fev_code,
    input logic [ 3:0] reg_pkt_fev_ready,
    input logic [ 3:0] pob_fev_valid,
    input logic [15:0] pob_fev_code,
    input logic [ 3:0] reg_pob_fev_ready,
    input logic        prs_fev_valid,
    input logic [ 3:0] prs_fev_code,
    input logic        reg_prs_fev_ready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Taken events by code, from every source
  logic [CJ_FEV_N-1:0] fev;

  always_comb begin
    fev = '0;
    for (int l = 0; l < 4; l++) begin
      if (pkt_fev_valid[l] && reg_pkt_fev_ready[l]) fev[pkt_fev_code[4*l+:4]] = 1'b1;
      if (pob_fev_valid[l] && reg_pob_fev_ready[l]) fev[pob_fev_code[4*l+:4]] = 1'b1;
    end
    if (prs_fev_valid && reg_prs_fev_ready) fev[prs_fev_code] = 1'b1;
  end

  // FLOW EVENTS
  c_fev_tx_pkts :
  cover property (fev[CJ_FEV_TX_PKTS]);
  c_fev_tx_drop :
  cover property (fev[CJ_FEV_TX_DROP]);
  c_fev_rx_pkts :
  cover property (fev[CJ_FEV_RX_PKTS]);
  c_fev_seq_gap :
  cover property (fev[CJ_FEV_SEQ_GAP]);
  c_fev_ooo :
  cover property (fev[CJ_FEV_OOO]);
  c_fev_dup :
  cover property (fev[CJ_FEV_DUP]);
  c_fev_late :
  cover property (fev[CJ_FEV_LATE]);
  c_fev_early :
  cover property (fev[CJ_FEV_EARLY]);
  c_fev_lost :
  cover property (fev[CJ_FEV_LOST]);
  c_fev_align :
  cover property (fev[CJ_FEV_ALIGN]);

endmodule

bind cj_reg_cnt cj_cover_cnt u_cj_cover_cnt (
    .clk       (clk),
    .rst_n     (rst_n),
    .cnt_lev_in(cnt_lev_in),
    .cnt_pev_in(cnt_pev_in)
);

bind cj_reg_fcnt cj_cover_fcnt u_cj_cover_fcnt (
    .clk              (clk),
    .rst_n            (rst_n),
    .pkt_fev_valid    (pkt_fev_valid),
    .pkt_fev_code     (pkt_fev_code),
    .reg_pkt_fev_ready(reg_pkt_fev_ready),
    .pob_fev_valid    (pob_fev_valid),
    .pob_fev_code     (pob_fev_code),
    .reg_pob_fev_ready(reg_pob_fev_ready),
    .prs_fev_valid    (prs_fev_valid),
    .prs_fev_code     (prs_fev_code),
    .reg_prs_fev_ready(reg_prs_fev_ready)
);
