// Per-flow event counters in RAM, updated by a read-modify-write pipeline.

module cj_reg_fcnt #(
    parameter FLOW_AW = 8  // global flow index bits kept in the counter RAM
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fc_init,
    input  wire [11:0] fc_init_addr,
    input  wire [ 3:0] pkt_fev_valid,
    input  wire [23:0] pkt_fev_flow,
    input  wire [15:0] pkt_fev_code,
    output wire [ 3:0] reg_pkt_fev_ready,
    input  wire [ 3:0] pob_fev_valid,
    input  wire [23:0] pob_fev_flow,
    input  wire [15:0] pob_fev_code,
    input  wire [31:0] pob_fev_amount,
    output wire [ 3:0] reg_pob_fev_ready,
    input  wire        prs_fev_valid,
    input  wire [ 7:0] prs_fev_flow,
    input  wire [ 3:0] prs_fev_code,
    output wire        reg_prs_fev_ready,
    input  wire        fc_rd_req,
    input  wire [11:0] fc_rd_addr,
    output wire        fc_rd_valid,
    output wire [31:0] fc_rd_data,
    output wire [ 3:0] fc_flow_err
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = 32;
  localparam AMT_W = CJ_FEV_AMOUNT_W;
  localparam FC_AW = CJ_GFLOW_W + CJ_FEV_W;
  localparam RAM_AW = FLOW_AW + CJ_FEV_W;
  localparam SRC_N = 9;
  localparam SRC_W = 4;
  localparam SRC_PRS = 8;
  localparam [CJ_GFLOW_W-1:0] GFLOW_L1 = 8'd36;
  localparam [CJ_GFLOW_W-1:0] GFLOW_L2 = 8'd72;
  localparam [CJ_GFLOW_W-1:0] GFLOW_L3 = 8'd108;

  // SOURCES
  // Sources 0..3 are the packetizers, 4..7 the playout buffers, 8 the parser.
  wire [          SRC_N-1:0] fc_src_valid;
  wire [    SRC_N*FC_AW-1:0] fc_src_addr;
  wire [SRC_N*CJ_LINK_W-1:0] fc_src_link;
  wire [    SRC_N*AMT_W-1:0] fc_src_amount;
  wire [     CJ_GFLOW_W-1:0] fc_prs_gflow;
  reg  [      CJ_LINK_W-1:0] fc_prs_link;

  genvar l;
  generate
    for (l = 0; l < CJ_LINKS; l = l + 1) begin : g_src
      wire [CJ_GFLOW_W-1:0] link_base = l * CJ_FLOWS;
      wire [CJ_GFLOW_W-1:0] pkt_gflow = link_base + {2'b00, pkt_fev_flow[CJ_FLOW_W*l+:CJ_FLOW_W]};
      wire [CJ_GFLOW_W-1:0] pob_gflow = link_base + {2'b00, pob_fev_flow[CJ_FLOW_W*l+:CJ_FLOW_W]};
      assign fc_src_valid[l] = pkt_fev_valid[l];
      assign fc_src_valid[CJ_LINKS+l] = pob_fev_valid[l];
      assign fc_src_addr[FC_AW*l+:FC_AW] = {pkt_gflow, pkt_fev_code[CJ_FEV_W*l+:CJ_FEV_W]};
      assign fc_src_addr[FC_AW*(CJ_LINKS+l)+:FC_AW] = {
        pob_gflow, pob_fev_code[CJ_FEV_W*l+:CJ_FEV_W]
      };
      assign fc_src_link[CJ_LINK_W*l+:CJ_LINK_W] = l;
      assign fc_src_link[CJ_LINK_W*(CJ_LINKS+l)+:CJ_LINK_W] = l;
      assign fc_src_amount[AMT_W*l+:AMT_W] = {{(AMT_W - 1) {1'b0}}, 1'b1};
      assign fc_src_amount[AMT_W*(CJ_LINKS+l)+:AMT_W] = pob_fev_amount[AMT_W*l+:AMT_W];
    end
  endgenerate

  assign fc_prs_gflow = prs_fev_flow;

  always @(*) begin
    if (fc_prs_gflow < GFLOW_L1) begin
      fc_prs_link = 2'd0;
    end else if (fc_prs_gflow < GFLOW_L2) begin
      fc_prs_link = 2'd1;
    end else if (fc_prs_gflow < GFLOW_L3) begin
      fc_prs_link = 2'd2;
    end else begin
      fc_prs_link = 2'd3;
    end
  end

  assign fc_src_valid[SRC_PRS] = prs_fev_valid;
  assign fc_src_addr[FC_AW*SRC_PRS+:FC_AW] = {fc_prs_gflow, prs_fev_code};
  assign fc_src_link[CJ_LINK_W*SRC_PRS+:CJ_LINK_W] = fc_prs_link;
  assign fc_src_amount[AMT_W*SRC_PRS+:AMT_W] = {{(AMT_W - 1) {1'b0}}, 1'b1};

  // SOURCE QUEUES
  // Two entries per source give a ready that depends on flops only, so no
  // path runs from one source valid to another source ready, and a lone
  // source still moves one event per cycle.
  localparam SQ_W = AMT_W + FC_AW + CJ_LINK_W;

  wire [SRC_N-1:0] sq_full;
  wire [SRC_N-1:0] sq_empty;
  wire [SRC_N-1:0] sq_valid = ~sq_empty;
  wire [SRC_N*SQ_W-1:0] sq_head;
  reg [SRC_N-1:0] fc_grant;

  // Nothing is taken while the core is in reset
  reg fc_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_live <= 1'b0;
    end else begin
      fc_live <= 1'b1;
    end
  end

  wire [SRC_N-1:0] sq_ready = {SRC_N{fc_live}} & ~sq_full;

  genvar q;
  generate
    for (q = 0; q < SRC_N; q = q + 1) begin : g_queue
      wire [SQ_W-1:0] sq_din = {
        fc_src_amount[AMT_W*q+:AMT_W],
        fc_src_link[CJ_LINK_W*q+:CJ_LINK_W],
        fc_src_addr[FC_AW*q+:FC_AW]
      };

      cj_fifo #(
          .DW(SQ_W),
          .AW(1)
      ) u_skid (
          .clk  (clk),
          .rst_n(rst_n),
          .clr  (1'b0),
          .push (fc_src_valid[q] && sq_ready[q]),
          .din  (sq_din),
          .pop  (fc_grant[q]),
          .dout (sq_head[SQ_W*q+:SQ_W]),
          .empty(sq_empty[q]),
          .full (sq_full[q]),
          /* verilator lint_off PINCONNECTEMPTY */
          .count()
          /* verilator lint_on PINCONNECTEMPTY */
      );
    end
  endgenerate

  assign reg_pkt_fev_ready = sq_ready[CJ_LINKS-1:0];
  assign reg_pob_fev_ready = sq_ready[2*CJ_LINKS-1:CJ_LINKS];
  assign reg_prs_fev_ready = sq_ready[SRC_PRS];

  // ROUND ROBIN
  // The APB read and the clearing sweep take the slot outright, and the
  // queued events wait.
  reg     [SRC_W-1:0] fc_rr;
  reg     [SRC_W-1:0] fc_pick;
  reg                 fc_found;
  reg     [SRC_W-1:0] fc_probe;
  reg     [  SRC_W:0] fc_sum;  // one bit wider, fc_rr + o reaches 16
  wire                fc_hold;
  integer             o;

  assign fc_hold = fc_init || fc_rd_req;

  always @(*) begin
    fc_found = 1'b0;
    fc_pick  = {SRC_W{1'b0}};
    for (o = 0; o < SRC_N; o = o + 1) begin
      fc_sum = {1'b0, fc_rr} + o[SRC_W:0];
      if (fc_sum >= SRC_N) begin
        fc_sum = fc_sum - SRC_N[SRC_W:0];
      end
      fc_probe = fc_sum[SRC_W-1:0];
      if (!fc_found && sq_valid[fc_probe]) begin
        fc_found = 1'b1;
        fc_pick  = fc_probe;
      end
    end
    fc_grant = (fc_found && !fc_hold) ? ({{(SRC_N - 1) {1'b0}}, 1'b1} << fc_pick) : {SRC_N{1'b0}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_rr <= {SRC_W{1'b0}};
    end else if (fc_found && !fc_hold) begin
      fc_rr <= (fc_pick == SRC_N - 1) ? {SRC_W{1'b0}} : fc_pick + 1'b1;
    end
  end

  // PIPELINE
  // s1 issues the RAM read, s2 adds, s3 writes back, s4 keeps the last write
  // one more cycle because the RAM returns the old word on a same-cycle read.
  reg                  fc_valid_s1;
  reg                  fc_read_s1;
  reg  [    FC_AW-1:0] fc_addr_s1;
  reg  [    AMT_W-1:0] fc_amount_s1;  // zero for a read
  reg                  fc_valid_s2;
  reg                  fc_read_s2;
  reg  [    FC_AW-1:0] fc_addr_s2;
  reg  [    AMT_W-1:0] fc_amount_s2;
  reg                  fc_hit3_s2;
  reg                  fc_hit4_s2;
  reg                  fc_valid_s3;
  reg                  fc_read_s3;
  reg  [    FC_AW-1:0] fc_addr_s3;
  reg  [    CNT_W-1:0] fc_sum_s3;
  reg  [    CNT_W-1:0] fc_sum_s4;
  reg  [ CJ_LINKS-1:0] fc_err_s1;
  reg  [ CJ_LINKS-1:0] fc_err_s2;

  wire [    CNT_W-1:0] fc_ram_rdata;
  wire [    CNT_W-1:0] fc_base_s2;
  wire [    FC_AW-1:0] fc_pick_addr;
  wire [ CJ_FEV_W-1:0] fc_pick_code;
  wire [CJ_LINK_W-1:0] fc_pick_link;
  wire [    AMT_W-1:0] fc_pick_amount;
  wire                 fc_pick_err;

  assign fc_pick_addr = sq_head[SQ_W*fc_pick+:FC_AW];
  assign fc_pick_code = fc_pick_addr[CJ_FEV_W-1:0];
  assign fc_pick_link = sq_head[SQ_W*fc_pick+FC_AW+:CJ_LINK_W];
  assign fc_pick_amount = sq_head[SQ_W*fc_pick+FC_AW+CJ_LINK_W+:AMT_W];
  assign fc_pick_err = (fc_pick_code != CJ_FEV_TX_PKTS) && (fc_pick_code != CJ_FEV_RX_PKTS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_valid_s1 <= 1'b0;
      fc_read_s1  <= 1'b0;
      fc_valid_s2 <= 1'b0;
      fc_read_s2  <= 1'b0;
      fc_hit3_s2  <= 1'b0;
      fc_hit4_s2  <= 1'b0;
      fc_valid_s3 <= 1'b0;
      fc_read_s3  <= 1'b0;
      fc_err_s1   <= {CJ_LINKS{1'b0}};
      fc_err_s2   <= {CJ_LINKS{1'b0}};
    end else begin
      fc_valid_s1 <= !fc_init && (fc_rd_req || fc_found);
      fc_read_s1 <= !fc_init && fc_rd_req;
      fc_err_s1   <= (fc_found && !fc_hold && fc_pick_err) ? ({{(CJ_LINKS - 1) {1'b0}}, 1'b1} << fc_pick_link) :
          {CJ_LINKS{1'b0}};
      fc_err_s2 <= fc_err_s1;

      fc_valid_s2 <= fc_valid_s1;
      fc_read_s2 <= fc_read_s1;
      fc_hit3_s2 <= fc_valid_s2 && (fc_addr_s2 == fc_addr_s1);
      fc_hit4_s2 <= fc_valid_s3 && (fc_addr_s3 == fc_addr_s1);

      fc_valid_s3 <= fc_valid_s2;
      fc_read_s3 <= fc_read_s2;
    end
  end

  always @(posedge clk) begin
    fc_addr_s1   <= fc_rd_req ? fc_rd_addr : fc_pick_addr;
    fc_amount_s1 <= fc_rd_req ? {AMT_W{1'b0}} : fc_pick_amount;
    fc_addr_s2   <= fc_addr_s1;
    fc_amount_s2 <= fc_amount_s1;
    fc_addr_s3   <= fc_addr_s2;
    fc_sum_s3    <= fc_base_s2 + {{(CNT_W - AMT_W) {1'b0}}, fc_amount_s2};
    fc_sum_s4  <= fc_sum_s3;
  end

  assign fc_base_s2 = fc_hit3_s2 ? fc_sum_s3 : (fc_hit4_s2 ? fc_sum_s4 : fc_ram_rdata);

  // COUNTER RAM
  // A read passes through unchanged and is written back with its own value.
  // Flows past the RAM are neither written nor read back, so they cannot
  // alias onto a kept flow.
  wire fc_kept_s3;

  generate
    if (RAM_AW < FC_AW) begin : g_part
      assign fc_kept_s3 = (fc_addr_s3[FC_AW-1:RAM_AW] == {(FC_AW - RAM_AW) {1'b0}});
    end else begin : g_whole
      assign fc_kept_s3 = 1'b1;
    end
  endgenerate

  cj_ram_dp #(
      .DW(CNT_W),
      .AW(RAM_AW)
  ) u_ram (
      .clk  (clk),
      .wen  (fc_init || (fc_valid_s3 && fc_kept_s3)),
      .waddr(fc_init ? fc_init_addr[RAM_AW-1:0] : fc_addr_s3[RAM_AW-1:0]),
      .wdata(fc_init ? {CNT_W{1'b0}} : fc_sum_s3),
      .ren  (fc_valid_s1),
      .raddr(fc_addr_s1[RAM_AW-1:0]),
      .rdata(fc_ram_rdata)
  );

  assign fc_rd_valid = fc_valid_s3 && fc_read_s3;
  assign fc_rd_data  = fc_kept_s3 ? fc_sum_s3 : {CNT_W{1'b0}};
  assign fc_flow_err = fc_err_s2;

endmodule
