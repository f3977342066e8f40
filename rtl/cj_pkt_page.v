// Page allocator of the TX buffer: free list, chain links, chain release and per-flow page counts

module cj_pkt_page #(
    parameter PAGES  = 256,  // a power of two
    parameter PAGE_W = 8,    // page index, wide enough for PAGES - 1
    parameter FLOWS  = 36,
    parameter FLOW_W = 6
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        pg_alloc,
    input  wire [          FLOW_W-1:0] pg_alloc_flow,
    output wire                        pg_avail,
    output wire [          PAGE_W-1:0] pg_page,
    output wire                        pg_none,
    output wire [FLOWS*(PAGE_W+1)-1:0] pg_held,
    output wire                        pg_freed,
    output wire [          FLOW_W-1:0] pg_freed_flow,
    input  wire                        lk_we,
    input  wire [          PAGE_W-1:0] lk_page,
    input  wire [          PAGE_W-1:0] lk_next,
    input  wire                        lk_end,
    input  wire [          FLOW_W-1:0] lk_owner,
    input  wire                        nx_ren,
    input  wire [          PAGE_W-1:0] nx_raddr,
    output wire [          PAGE_W-1:0] nx_rdata,
    input  wire [                 1:0] sch_free_valid,
    input  wire [        2*PAGE_W-1:0] sch_free_page,
    output wire [                 1:0] pkt_free_ready,
    input  wire                        dr_valid,
    input  wire [          PAGE_W-1:0] dr_page,
    output wire                        dr_ready
);

  localparam LK_W = FLOW_W + 1 + PAGE_W;  // {owner, end, next}
  localparam PAGE_AW = $clog2(PAGES);
  localparam COUNT_W = PAGE_W + 1;
  localparam [COUNT_W-1:0] PAGE_COUNT = PAGES;
  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};
  localparam [PAGE_W-1:0] PAGE_ZERO = {PAGE_W{1'b0}};

  integer i;

  reg pg_run;

  // CHAIN LINKS, one copy for the release walk and one for the engines
  wire [LK_W-1:0] lk_wdata = {lk_owner, lk_end, lk_next};
  wire [LK_W-1:0] wk_rdata;
  wire wk_ren;
  wire [PAGE_W-1:0] wk_raddr;

  cj_ram_dp #(
      .DW(LK_W),
      .AW(PAGE_AW)
  ) u_link_walk (
      .clk  (clk),
      .wen  (lk_we),
      .waddr(lk_page[PAGE_AW-1:0]),
      .wdata(lk_wdata),
      .ren  (wk_ren),
      .raddr(wk_raddr[PAGE_AW-1:0]),
      .rdata(wk_rdata)
  );

  cj_ram_dp #(
      .DW(PAGE_W),
      .AW(PAGE_AW)
  ) u_link_read (
      .clk  (clk),
      .wen  (lk_we),
      .waddr(lk_page[PAGE_AW-1:0]),
      .wdata(lk_next),
      .ren  (nx_ren),
      .raddr(nx_raddr[PAGE_AW-1:0]),
      .rdata(nx_rdata)
  );

  // FREE REQUEST QUEUES
  // Two entries per engine give a ready from flops only, so the walk
  // arbitration never reaches back to the scheduler in the same cycle.
  wire [1:0] fq_empty;
  wire [1:0] fq_full;
  wire [2*PAGE_W-1:0] fq_page;
  wire [2:0] wk_gnt;

  genvar e;
  generate
    for (e = 0; e < 2; e = e + 1) begin : g_free_queue
      cj_fifo #(
          .DW(PAGE_W),
          .AW(1)
      ) u_queue (
          .clk  (clk),
          .rst_n(rst_n),
          .clr  (1'b0),
          .push (sch_free_valid[e] && pg_run),
          .din  (sch_free_page[PAGE_W*e+:PAGE_W]),
          .pop  (wk_gnt[e]),
          .dout (fq_page[PAGE_W*e+:PAGE_W]),
          .empty(fq_empty[e]),
          .full (fq_full[e]),
          /* verilator lint_off PINCONNECTEMPTY */
          .count()
          /* verilator lint_on PINCONNECTEMPTY */
      );
    end
  endgenerate

  assign pkt_free_ready = {2{pg_run}} & ~fq_full;

  // RELEASE WALK
  reg wk_busy;
  reg [PAGE_W-1:0] wk_page;
  reg [1:0] wk_rr;
  wire [FLOW_W-1:0] wk_owner = wk_rdata[LK_W-1:PAGE_W+1];
  wire wk_end = wk_rdata[PAGE_W];
  wire [PAGE_W-1:0] wk_next = wk_rdata[PAGE_W-1:0];
  wire [2:0] wk_req = {dr_valid, ~fq_empty};
  reg [1:0] wk_pick;

  always @(*) begin
    wk_pick = 2'd0;
    case (wk_rr)
      2'd0: wk_pick = wk_req[0] ? 2'd0 : (wk_req[1] ? 2'd1 : 2'd2);
      2'd1: wk_pick = wk_req[1] ? 2'd1 : (wk_req[2] ? 2'd2 : 2'd0);
      default: wk_pick = wk_req[2] ? 2'd2 : (wk_req[0] ? 2'd0 : 2'd1);
    endcase
  end

  wire wk_accept = pg_run && !wk_busy && (wk_req != 3'd0);
  assign wk_gnt = wk_accept ? (3'd1 << wk_pick) : 3'd0;
  reg [PAGE_W-1:0] wk_new_page;

  always @(*) begin
    case (wk_pick)
      2'd0: wk_new_page = fq_page[PAGE_W-1:0];
      2'd1: wk_new_page = fq_page[2*PAGE_W-1:PAGE_W];
      default: wk_new_page = dr_page;
    endcase
  end

  wire wk_free = wk_busy;
  wire wk_more = wk_busy && !wk_end;
  assign wk_ren = wk_accept || wk_more;
  assign wk_raddr = wk_more ? wk_next : wk_new_page;
  assign dr_ready = wk_gnt[2];
  assign pg_freed = wk_free;
  assign pg_freed_flow = wk_owner;

  // FREE LIST
  // Pages that were never used are handed out from a counter first, so the
  // list needs no filling after reset.
  reg [COUNT_W-1:0] fl_fresh;
  reg [PAGE_AW-1:0] fl_wp;
  reg [PAGE_AW-1:0] fl_rp;
  reg [COUNT_W-1:0] fl_cnt;
  reg [COUNT_W-1:0] pg_free_cnt;
  reg [PAGE_W-1:0] pf_page0;
  reg [PAGE_W-1:0] pf_page1;
  reg [1:0] pf_cnt;
  reg pf_inflight;
  wire [PAGE_W-1:0] fl_rdata;
  wire fl_fresh_avail = (fl_fresh < PAGE_COUNT);
  wire pf_pop = pg_alloc && !fl_fresh_avail;
  wire [2:0] pf_level = {1'b0, pf_cnt} + {2'd0, pf_inflight} - {2'd0, pf_pop};
  wire fl_read = (fl_cnt != COUNT_ZERO) && (pf_level <= 3'd1);

  cj_ram_dp #(
      .DW(PAGE_W),
      .AW(PAGE_AW)
  ) u_free_list (
      .clk  (clk),
      .wen  (wk_free),
      .waddr(fl_wp),
      .wdata(wk_page),
      .ren  (fl_read),
      .raddr(fl_rp),
      .rdata(fl_rdata)
  );

  assign pg_avail = fl_fresh_avail || (pf_cnt != 2'd0);
  assign pg_page  = fl_fresh_avail ? fl_fresh[PAGE_W-1:0] : pf_page0;
  assign pg_none  = (pg_free_cnt == COUNT_ZERO);

  wire [1:0] pf_cnt_pop = pf_cnt - {1'b0, pf_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pg_run <= 1'b0;
      wk_busy <= 1'b0;
      wk_page <= PAGE_ZERO;
      wk_rr <= 2'd0;
      fl_fresh <= COUNT_ZERO;
      fl_wp <= {PAGE_AW{1'b0}};
      fl_rp <= {PAGE_AW{1'b0}};
      fl_cnt <= COUNT_ZERO;
      pg_free_cnt <= PAGE_COUNT;
      pf_page0 <= PAGE_ZERO;
      pf_page1 <= PAGE_ZERO;
      pf_cnt <= 2'd0;
      pf_inflight <= 1'b0;
    end else begin
      pg_run <= 1'b1;

      // Walk
      if (wk_accept) begin
        wk_rr <= (wk_pick == 2'd2) ? 2'd0 : wk_pick + 2'd1;
      end
      wk_busy <= wk_accept || wk_more;
      if (wk_ren) begin
        wk_page <= wk_raddr;
      end

      // List
      if (pg_alloc && fl_fresh_avail) begin
        fl_fresh <= fl_fresh + 1'b1;
      end
      if (wk_free) begin
        fl_wp <= fl_wp + 1'b1;
      end
      if (fl_read) begin
        fl_rp <= fl_rp + 1'b1;
      end
      fl_cnt <= fl_cnt + {PAGE_ZERO, wk_free} - {PAGE_ZERO, fl_read};
      pg_free_cnt <= pg_free_cnt + {PAGE_ZERO, wk_free} - {PAGE_ZERO, pg_alloc};

      // Prefetched heads
      pf_inflight <= fl_read;
      if (pf_pop) begin
        pf_page0 <= pf_page1;
      end
      if (pf_inflight) begin
        if (pf_cnt_pop == 2'd0) begin
          pf_page0 <= fl_rdata;
        end else begin
          pf_page1 <= fl_rdata;
        end
      end
      pf_cnt <= pf_cnt_pop + {1'b0, pf_inflight};
    end
  end

  // PAGES HELD PER FLOW
  reg [COUNT_W-1:0] pg_held_q[0:FLOWS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < FLOWS; i = i + 1) begin
        pg_held_q[i] <= COUNT_ZERO;
      end
    end else begin
      for (i = 0; i < FLOWS; i = i + 1) begin
        pg_held_q[i] <= pg_held_q[i] + {PAGE_ZERO, pg_alloc && (pg_alloc_flow == i[FLOW_W-1:0])} -
            {PAGE_ZERO, wk_free && (wk_owner == i[FLOW_W-1:0])};
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < FLOWS; g = g + 1) begin : g_held
      assign pg_held[COUNT_W*g+:COUNT_W] = pg_held_q[g];
    end
  endgenerate

endmodule
