// Formal wrapper of the page allocator: page ownership and free count.

module cj_pkt_page_fv #(
    parameter int PAGES  = 16,
    parameter int PAGE_W = 4,
    parameter int FLOWS  = 3,
    parameter int FLOW_W = 2
) (
    input logic                clk,
    input logic                pg_alloc,
    input logic [  FLOW_W-1:0] pg_alloc_flow,
    input logic                lk_we,
    input logic [  PAGE_W-1:0] lk_page,
    input logic [  PAGE_W-1:0] lk_next,
    input logic                lk_end,
    input logic [  FLOW_W-1:0] lk_owner,
    input logic [         1:0] sch_free_valid,
    input logic [2*PAGE_W-1:0] sch_free_page,
    input logic                dr_valid,
    input logic [  PAGE_W-1:0] dr_page
);

  localparam int COUNT_W = PAGE_W + 1;
  localparam int SUM_W = PAGE_W + 2;
  localparam logic [SUM_W-1:0] TOTAL = SUM_W'(PAGES);

  // RESET
  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  // Registers without reset or initial value hold an arbitrary constant
  logic [PAGE_W-1:0] page;  // tracked page

  always @(posedge clk) page <= page;

  logic                         pg_avail;
  logic [           PAGE_W-1:0] pg_page;
  logic                         pg_none;
  logic [FLOWS*COUNT_W-1:0] pg_held;
  logic [           PAGE_W-1:0] nx_rdata;
  logic [                  1:0] pkt_free_ready;
  logic                         dr_ready;

  cj_pkt_page #(
      .PAGES (PAGES),
      .PAGE_W(PAGE_W),
      .FLOWS (FLOWS),
      .FLOW_W(FLOW_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .pg_alloc      (pg_alloc),
      .pg_alloc_flow (pg_alloc_flow),
      .pg_avail      (pg_avail),
      .pg_page       (pg_page),
      .pg_none       (pg_none),
      .pg_held       (pg_held),
      .lk_we         (lk_we),
      .lk_page       (lk_page),
      .lk_next       (lk_next),
      .lk_end        (lk_end),
      .lk_owner      (lk_owner),
      .nx_ren        (1'b0),
      .nx_raddr      ('0),
      .nx_rdata      (nx_rdata),
      .sch_free_valid(sch_free_valid),
      .sch_free_page (sch_free_page),
      .pkt_free_ready(pkt_free_ready),
      .dr_valid      (dr_valid),
      .dr_page       (dr_page),
      .dr_ready      (dr_ready)
  );

  // DUT STATE
  wire               wk_free = u_dut.wk_free;
  wire [ PAGE_W-1:0] wk_page = u_dut.wk_page;
  wire [COUNT_W-1:0] fl_fresh = u_dut.fl_fresh;
  wire [ PAGE_W-1:0] fl_rp = u_dut.fl_rp;
  wire [ PAGE_W-1:0] fl_wp = u_dut.fl_wp;
  wire [COUNT_W-1:0] fl_cnt = u_dut.fl_cnt;
  wire [COUNT_W-1:0] free_cnt = u_dut.pg_free_cnt;
  wire [        1:0] pf_cnt = u_dut.pf_cnt;
  wire               pf_inflight = u_dut.pf_inflight;
  wire [ PAGE_W-1:0] pf_page0 = u_dut.pf_page0;
  wire [ PAGE_W-1:0] pf_page1 = u_dut.pf_page1;
  wire [ PAGE_W-1:0] fl_rdata = u_dut.fl_rdata;
  wire [ PAGE_W-1:0] list_at_index;

  // ENVIRONMENT
  always @(*) begin
    if (rst_n) begin
      assume (!pg_alloc || (pg_avail && pg_alloc_flow < FLOWS));
      assume (lk_owner < FLOWS);
    end
  end

  // The release walk follows chains written by the packetizer, whose own
  // checks keep every chain on pages it holds. Here the walk may release any
  // allocated page, so the allocator is judged alone.
  logic [ PAGES-1:0] held;  // allocated pages
  logic [PAGE_W-1:0] index;  // free list slot of the tracked page
  logic [ SUM_W-1:0] held_cnt;
  wire taken = held[page];

  always @(*) begin
    if (rst_n && wk_free) assume (held[wk_page]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held  <= '0;
      index <= '0;
    end else begin
      if (wk_free) held[wk_page] <= 1'b0;
      if (pg_alloc) held[pg_page] <= 1'b1;
      if (wk_free && wk_page == page) index <= fl_wp;
    end
  end

  always @(*) begin
    held_cnt = '0;
    for (int p = 0; p < PAGES; p++) held_cnt = held_cnt + SUM_W'(held[p]);
  end

  // WHERE THE TRACKED PAGE IS
  assign list_at_index = u_dut.u_free_list.g_flop.mem[index];

  wire [PAGE_W-1:0] index_off = index - fl_rp;
  wire              index_live = {1'b0, index_off} < fl_cnt;

  wire       at_fresh = !fl_fresh[PAGE_W] && page >= fl_fresh[PAGE_W-1:0];
  wire       at_list = index_live && list_at_index == page;
  wire       at_fly = pf_inflight && fl_rdata == page;
  wire       at_pf0 = pf_cnt != 2'd0 && pf_page0 == page;
  wire       at_pf1 = pf_cnt == 2'd2 && pf_page1 == page;
  wire [4:0] places = {at_fresh, at_list, at_fly, at_pf0, at_pf1};

  // Only the tracked slot of the free list holds the tracked page
  logic list_single;

  always @(*) begin
    list_single = 1'b1;
    for (int s = 0; s < PAGES; s++) begin
      if ({1'b0, PAGE_W'(PAGE_W'(s) - fl_rp)} < fl_cnt) begin
        if (u_dut.u_free_list.g_flop.mem[s] == page && !(at_list && PAGE_W'(s) == index))
          list_single = 1'b0;
      end
    end
  end

  // Cycles that a free page waits for the prefetch
  logic [2:0] starve;

  always @(posedge clk) begin
    if (!rst_n) starve <= 3'd0;
    else if (pg_avail || pg_none) starve <= 3'd0;
    else if (starve != 3'd7) starve <= starve + 3'd1;
  end

  // PROPERTIES
  // The two tasks lean on each other. The count task assumes that an
  // allocation takes a free page, the ownership task assumes the counts, and
  // each uses the other only through registered state, so together they hold.
  wire alloc_free = !(pg_alloc && held[pg_page]);
  wire count_ok =
      SUM_W'(free_cnt) == TOTAL - SUM_W'(fl_fresh) + SUM_W'(fl_cnt) + SUM_W'(pf_cnt) +
      SUM_W'(pf_inflight) && SUM_W'(free_cnt) + held_cnt == TOTAL;
  wire bounds_ok = SUM_W'(fl_fresh) <= TOTAL && SUM_W'(fl_cnt) <= TOTAL &&
      fl_wp - fl_rp == fl_cnt[PAGE_W-1:0] && {1'b0, pf_cnt} + {2'd0, pf_inflight} <= 3'd2;

`ifdef PAGE_COUNT
  always @(*) if (rst_n) assume (alloc_free);

  always @(posedge clk) begin
    if (rst_n) begin
      a_count : assert (count_ok);
      a_bounds : assert (bounds_ok);
      a_none : assert (pg_none == (free_cnt == '0));
      a_prefetch : assert (starve <= 3'd2);
    end
  end
`else
  always @(*) if (rst_n) assume (count_ok && bounds_ok);

  always @(posedge clk) begin
    if (rst_n) begin
      a_alloc_free : assert (!(pg_alloc && pg_page == page && taken));
      a_one_place :
      assert (taken ? places == 5'd0 : places != 5'd0 && (places & (places - 5'd1)) == 5'd0);
      a_no_copy : assert (list_single);
    end
  end
`endif

endmodule
