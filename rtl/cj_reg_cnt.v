// Link and port event counters with their error summaries.

module cj_reg_cnt #(
    parameter LINKS = 4  // links with counters, the others read as zero
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [95:0] lnk_ev,
    input  wire [ 3:0] cmt_refused,
    input  wire [23:0] prs_pev,
    input  wire [21:0] prs_pev_len,
    input  wire [23:0] sch_pev,
    input  wire [21:0] sch_pev_len,
    input  wire        cnt_rd_en,
    input  wire        cnt_rd_port,
    input  wire [ 1:0] cnt_rd_unit,
    input  wire [ 4:0] cnt_rd_index,
    output wire [31:0] cnt_rd_data,
    output wire [ 3:0] cnt_link_err,
    output wire [ 1:0] cnt_port_err,
    output wire [ 1:0] cnt_failover
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = 32;
  localparam LEN_W = 11;
  localparam LCNT_N = CJ_LINKS * CJ_LEV_N;
  localparam LCNT_USED = LINKS * CJ_LEV_N;
  localparam PCNT_N = CJ_PORTS * CJ_PEV_N;

  // Events that are not errors: frame and hyperframe counts, and refusals,
  // which have their own interrupt bit.
  localparam [CJ_LEV_N-1:0] LEV_INFO = (24'd1 << CJ_LEV_HDI_FRAMES) |
                                       (24'd1 << CJ_LEV_FCI_FRAMES) |
                                       (24'd1 << CJ_LEV_FCO_FRAMES) |
                                       (24'd1 << CJ_LEV_HDO_FRAMES) |
                                       (24'd1 << CJ_LEV_BLD_HF) |
                                       (24'd1 << CJ_LEV_TRK_HF) |
                                       (24'd1 << CJ_LEV_CMT_REFUSED);
  localparam [CJ_PEV_N-1:0] PEV_ERR = (12'd1 << CJ_PEV_RX_CRC) |
                                      (12'd1 << CJ_PEV_RX_MAC_ERR) |
                                      (12'd1 << CJ_PEV_RX_UNKNOWN) |
                                      (12'd1 << CJ_PEV_RX_OVERFLOW) |
                                      (12'd1 << CJ_PEV_RX_BAD_HDR) |
                                      (12'd1 << CJ_PEV_TX_ABORT);

  // EVENT REGISTERS
  reg  [        LCNT_N-1:0] cnt_lev_s1;
  reg  [        PCNT_N-1:0] cnt_pev_s1;
  reg  [CJ_PORTS*LEN_W-1:0] cnt_rx_len_s1;
  reg  [CJ_PORTS*LEN_W-1:0] cnt_tx_len_s1;
  reg  [      CJ_LINKS-1:0] cnt_link_err_q;
  reg  [      CJ_PORTS-1:0] cnt_port_err_q;
  reg  [      CJ_PORTS-1:0] cnt_failover_q;

  wire [        LCNT_N-1:0] cnt_lev_in;
  wire [        PCNT_N-1:0] cnt_pev_in;
  wire [  LCNT_N*CNT_W-1:0] cnt_link_all;
  wire [  PCNT_N*CNT_W-1:0] cnt_port_all;

  genvar l;
  genvar p;
  genvar k;
  generate
    for (l = 0; l < CJ_LINKS; l = l + 1) begin : g_lev
      assign cnt_lev_in[CJ_LEV_N*l+:CJ_LEV_N] = lnk_ev[CJ_LEV_N*l+:CJ_LEV_N] |
          ({{(CJ_LEV_N-1){1'b0}}, cmt_refused[l]} << CJ_LEV_CMT_REFUSED);
    end

    // Receive counters come from the parser, the rest from the scheduler
    for (p = 0; p < CJ_PORTS; p = p + 1) begin : g_pev
      for (k = 0; k < CJ_PEV_N; k = k + 1) begin : g_code
        if (k < CJ_PEV_TX_FRAMES) begin : g_rx
          assign cnt_pev_in[CJ_PEV_N*p+k] = prs_pev[CJ_PEV_N*p+k];
        end else begin : g_tx
          assign cnt_pev_in[CJ_PEV_N*p+k] = sch_pev[CJ_PEV_N*p+k];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_lev_s1 <= {LCNT_N{1'b0}};
      cnt_pev_s1 <= {PCNT_N{1'b0}};
    end else begin
      cnt_lev_s1 <= cnt_lev_in;
      cnt_pev_s1 <= cnt_pev_in;
    end
  end

  always @(posedge clk) begin
    cnt_rx_len_s1 <= prs_pev_len;
    cnt_tx_len_s1 <= sch_pev_len;
  end

  // LINK COUNTERS
  generate
    for (k = 0; k < LCNT_USED; k = k + 1) begin : g_lcnt
      reg [CNT_W-1:0] count;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count <= {CNT_W{1'b0}};
        end else if (cnt_lev_s1[k]) begin
          count <= count + 1'b1;
        end
      end
      assign cnt_link_all[CNT_W*k+:CNT_W] = count;
    end

    for (k = LCNT_USED; k < LCNT_N; k = k + 1) begin : g_lcnt_off
      assign cnt_link_all[CNT_W*k+:CNT_W] = {CNT_W{1'b0}};
    end
  endgenerate

  // PORT COUNTERS
  generate
    for (p = 0; p < CJ_PORTS; p = p + 1) begin : g_port
      for (k = 0; k < CJ_PEV_N; k = k + 1) begin : g_pcnt
        reg  [CNT_W-1:0] count;
        wire [CNT_W-1:0] step;
        if (k == CJ_PEV_RX_BYTES) begin : g_rx_bytes
          assign step = {{(CNT_W - LEN_W) {1'b0}}, cnt_rx_len_s1[LEN_W*p+:LEN_W]};
        end else if (k == CJ_PEV_TX_BYTES) begin : g_tx_bytes
          assign step = {{(CNT_W - LEN_W) {1'b0}}, cnt_tx_len_s1[LEN_W*p+:LEN_W]};
        end else begin : g_one
          assign step = {{(CNT_W - 1) {1'b0}}, 1'b1};
        end
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count <= {CNT_W{1'b0}};
          end else if (cnt_pev_s1[CJ_PEV_N*p+k]) begin
            count <= count + step;
          end
        end
        assign cnt_port_all[CNT_W*(CJ_PEV_N*p+k)+:CNT_W] = count;
      end
    end
  endgenerate

  // ERROR SUMMARIES
  reg [CJ_LINKS-1:0] cnt_link_err_d;
  reg [CJ_PORTS-1:0] cnt_port_err_d;
  reg [CJ_PORTS-1:0] cnt_failover_d;

  integer e;
  always @(*) begin
    for (e = 0; e < CJ_LINKS; e = e + 1) begin
      cnt_link_err_d[e] = |(cnt_lev_s1[CJ_LEV_N*e+:CJ_LEV_N] & ~LEV_INFO);
    end
    for (e = 0; e < CJ_PORTS; e = e + 1) begin
      cnt_port_err_d[e] = |(cnt_pev_s1[CJ_PEV_N*e+:CJ_PEV_N] & PEV_ERR);
      cnt_failover_d[e] = cnt_pev_s1[CJ_PEV_N*e+CJ_PEV_FAILOVER];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_link_err_q <= {CJ_LINKS{1'b0}};
      cnt_port_err_q <= {CJ_PORTS{1'b0}};
      cnt_failover_q <= {CJ_PORTS{1'b0}};
    end else begin
      cnt_link_err_q <= cnt_link_err_d;
      cnt_port_err_q <= cnt_port_err_d;
      cnt_failover_q <= cnt_failover_d;
    end
  end

  assign cnt_link_err = cnt_link_err_q;
  assign cnt_port_err = cnt_port_err_q;
  assign cnt_failover = cnt_failover_q;

  // READ PATH
  // Two stages: one counter per link and port, then the final pick.
  integer                      r;
  reg     [CJ_LINKS*CNT_W-1:0] cnt_rd_link_s1;
  reg     [         CNT_W-1:0] cnt_rd_port_s1;
  reg                          cnt_rd_is_port_s1;
  reg     [               1:0] cnt_rd_unit_s1;
  reg     [         CNT_W-1:0] cnt_rd_data_s2;

  always @(posedge clk) begin
    if (cnt_rd_en) begin
      for (r = 0; r < CJ_LINKS; r = r + 1) begin
        if (cnt_rd_index < CJ_LEV_N) begin
          cnt_rd_link_s1[CNT_W*r+:CNT_W] <= cnt_link_all[CNT_W*(CJ_LEV_N*r+{27'd0, cnt_rd_index})+:CNT_W];
        end else begin
          cnt_rd_link_s1[CNT_W*r+:CNT_W] <= {CNT_W{1'b0}};
        end
      end
      if (cnt_rd_index < CJ_PEV_N) begin
        cnt_rd_port_s1 <= cnt_port_all[CNT_W*(CJ_PEV_N*cnt_rd_unit[0]+cnt_rd_index)+:CNT_W];
      end else begin
        cnt_rd_port_s1 <= {CNT_W{1'b0}};
      end
      cnt_rd_is_port_s1 <= cnt_rd_port;
      cnt_rd_unit_s1    <= cnt_rd_unit;
    end
    cnt_rd_data_s2 <= cnt_rd_is_port_s1 ? cnt_rd_port_s1 : cnt_rd_link_s1[CNT_W*cnt_rd_unit_s1+:CNT_W];
  end

  assign cnt_rd_data = cnt_rd_data_s2;

endmodule
