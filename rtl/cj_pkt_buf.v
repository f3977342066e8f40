// TX packet buffer RAM with its write queue, engine read port and descriptor queue

module cj_pkt_buf #(
    parameter PAGES = 256  // a power of two
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         wf_push,
    input  wire         wf_mark,
    input  wire [ 11:0] wf_addr,
    input  wire [127:0] wf_data,
    output wire         wf_full,
    input  wire [  1:0] sch_rd_req,
    input  wire [ 23:0] sch_rd_addr,
    output wire [  1:0] pkt_rd_gnt,
    output wire [  1:0] pkt_rd_valid,
    output wire [127:0] pkt_rd_data,
    output wire [  7:0] pkt_rd_next,
    output wire         nx_ren,
    output wire [  7:0] nx_raddr,
    input  wire [  7:0] nx_rdata,
    input  wire         mk_allow,
    output wire [  2:0] dq_level,
    output wire         pkt_desc_valid,
    input  wire         sch_desc_ready,
    output wire [  5:0] pkt_desc_flow,
    output wire [  7:0] pkt_desc_page,
    output wire [ 10:0] pkt_desc_len,
    output wire         pkt_desc_fcs,
    output wire         dq_sent
);

  // Shared constant file, most of its names serve other units
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WF_D = 8;
  localparam WF_W = 1 + CJ_TXB_AW + CJ_TXB_DW;
  localparam [3:0] WF_URGENT = 4'd4;
  localparam DQ_D = 4;
  localparam DQ_W = 26;
  localparam RAM_AW = $clog2(PAGES) + CJ_PWORD_W;

  // WRITE QUEUE
  reg [WF_W-1:0] wf_mem[0:WF_D-1];
  reg [2:0] wf_wp;
  reg [2:0] wf_rp;
  reg [3:0] wf_cnt;
  wire [WF_W-1:0] wf_head = wf_mem[wf_rp];
  wire wf_head_mark = wf_head[WF_W-1];
  wire wf_nonempty = (wf_cnt != 4'd0);

  assign wf_full = (wf_cnt == WF_D[3:0]);

  always @(posedge clk) begin
    if (wf_push && !wf_full) begin
      wf_mem[wf_wp] <= {wf_mark, wf_addr, wf_data};
    end
  end

  // DESCRIPTOR QUEUE
  reg [DQ_W-1:0] dq_mem[0:DQ_D-1];
  reg [1:0] dq_wp;
  reg [1:0] dq_rp;
  reg [2:0] dq_cnt;
  wire dq_full = (dq_cnt == DQ_D[2:0]);

  // PORT ARBITER
  // The grant is a registered offer of the next cycle to an engine that
  // requests in this one, and a read is taken where request and offer meet.
  // Offers stop while the write queue is half full so that writes drain.
  reg bf_run;
  reg bf_rr;
  reg [1:0] bf_offer;
  wire [1:0] bf_take = bf_offer & sch_rd_req;
  wire bf_read = (bf_take != 2'd0);
  wire bf_write = !bf_read && wf_nonempty && !wf_head_mark;
  wire bf_urgent = (wf_cnt >= WF_URGENT);
  wire [1:0] bf_offer_next = (!bf_run || bf_urgent || sch_rd_req == 2'd0) ? 2'b00 :
      (sch_rd_req == 2'b11) ? (bf_rr ? 2'b10 : 2'b01) : sch_rd_req;
  wire [11:0] bf_raddr = bf_offer[1] ? sch_rd_addr[23:12] : sch_rd_addr[11:0];
  wire bf_mark_pop = bf_run && wf_nonempty && wf_head_mark && !dq_full && mk_allow;
  wire wf_pop = bf_write || bf_mark_pop;

  assign pkt_rd_gnt = bf_offer;
  assign nx_ren = bf_read;
  assign nx_raddr = bf_raddr[11:4];

  wire [127:0] bf_rdata;

  cj_ram_sp #(
      .DW(CJ_TXB_DW),
      .AW(RAM_AW)
  ) u_ram (
      .clk  (clk),
      .en   (bf_write || bf_read),
      .we   (bf_write),
      .addr (bf_write ? wf_head[CJ_TXB_DW+:RAM_AW] : bf_raddr[RAM_AW-1:0]),
      .wdata(wf_head[CJ_TXB_DW-1:0]),
      .rdata(bf_rdata)
  );

  // READ RETURN, two cycles after the read is taken
  reg [  1:0] bf_rd_s1;
  reg [  1:0] bf_rd_s2;
  reg [127:0] bf_data_s2;
  reg [  7:0] bf_next_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_run <= 1'b0;
      bf_rr <= 1'b0;
      bf_offer <= 2'd0;
      bf_rd_s1 <= 2'd0;
      bf_rd_s2 <= 2'd0;
      wf_wp <= 3'd0;
      wf_rp <= 3'd0;
      wf_cnt <= 4'd0;
      dq_wp <= 2'd0;
      dq_rp <= 2'd0;
      dq_cnt <= 3'd0;
    end else begin
      bf_run   <= 1'b1;
      bf_offer <= bf_offer_next;
      if (sch_rd_req == 2'b11 && bf_offer_next != 2'd0) begin
        bf_rr <= !bf_rr;
      end
      bf_rd_s1 <= bf_take;
      bf_rd_s2 <= bf_rd_s1;
      if (wf_push && !wf_full) begin
        wf_wp <= wf_wp + 3'd1;
      end
      if (wf_pop) begin
        wf_rp <= wf_rp + 3'd1;
      end
      wf_cnt <= wf_cnt + {3'd0, wf_push && !wf_full} - {3'd0, wf_pop};
      if (bf_mark_pop) begin
        dq_wp <= dq_wp + 2'd1;
      end
      if (dq_sent) begin
        dq_rp <= dq_rp + 2'd1;
      end
      dq_cnt <= dq_cnt + {2'd0, bf_mark_pop} - {2'd0, dq_sent};
    end
  end

  always @(posedge clk) begin
    bf_data_s2 <= bf_rdata;
    bf_next_s2 <= nx_rdata;
    if (bf_mark_pop) begin
      dq_mem[dq_wp] <= wf_head[DQ_W-1:0];
    end
  end

  assign pkt_rd_valid = bf_rd_s2;
  assign pkt_rd_data  = bf_data_s2;
  assign pkt_rd_next  = bf_next_s2;

  // DESCRIPTOR OUT
  wire [DQ_W-1:0] dq_head = dq_mem[dq_rp];

  assign pkt_desc_valid = (dq_cnt != 3'd0);
  assign pkt_desc_flow = dq_head[5:0];
  assign pkt_desc_page = dq_head[13:6];
  assign pkt_desc_len = dq_head[24:14];
  assign pkt_desc_fcs = dq_head[25];
  assign dq_sent = pkt_desc_valid && sch_desc_ready;
  assign dq_level = dq_cnt;

endmodule
