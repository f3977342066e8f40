// Formal wrapper of the page allocator: free count, page ownership and release walk.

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

`ifndef PAGE_WALK
  always @(*) begin
    if (rst_n && wk_free) assume (held[wk_page]);
  end
`endif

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

`ifdef PAGE_WALK
  // RELEASE WALK
  // A shadow copy of the link map gives the chain that every walk must
  // follow and the flow that each freed page is charged to.
  localparam int LK_W = FLOW_W + 1 + PAGE_W;

  logic [   LK_W-1:0] links      [PAGES];
  logic [   LK_W-1:0] link_read;  // link word the walk reads this cycle
  logic [COUNT_W-1:0] held_flow  [FLOWS];
  logic [        1:0] waited     [    3];  // grants to others while a request waits
  logic [ PAGE_W-1:0] head;  // page of the last granted request
  logic               granted;
  logic               chain_on;  // last freed page had a successor
  logic [ PAGE_W-1:0] chain_next;
  logic               chain_end;
  logic               drop_wait;
  logic [ PAGE_W-1:0] drop_page;

  wire  [        2:0] gnt = u_dut.wk_gnt;
  wire  [        2:0] req = u_dut.wk_req;
  wire  [        1:0] rr = u_dut.wk_rr;
  wire  [ FLOW_W-1:0] owner = link_read[LK_W-1:PAGE_W+1];
  wire                last = link_read[PAGE_W];
  wire  [ PAGE_W-1:0] next = link_read[PAGE_W-1:0];
  logic               copy_ok;
  logic               fair_ok;
  logic               held_ok;

  // Drop requests hold their page until taken, and the walk is only sent to
  // pages whose link was written since reset
  logic [PAGES-1:0] written;

  always @(*) begin
    if (rst_n && drop_wait) assume (dr_valid && dr_page == drop_page);
    if (rst_n && u_dut.wk_ren) assume (written[u_dut.wk_raddr]);
  end

  always @(posedge clk) begin
    if (lk_we) links[lk_page] <= {lk_owner, lk_end, lk_next};
    if (u_dut.wk_ren) link_read <= links[u_dut.wk_raddr];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
      for (int f = 0; f < FLOWS; f++) held_flow[f] <= '0;
      for (int r = 0; r < 3; r++) waited[r] <= 2'd0;
      head       <= '0;
      granted    <= 1'b0;
      chain_on   <= 1'b0;
      chain_next <= '0;
      chain_end  <= 1'b0;
      drop_wait  <= 1'b0;
      drop_page  <= '0;
    end else begin
      if (lk_we) written[lk_page] <= 1'b1;
      for (int f = 0; f < FLOWS; f++) begin
        held_flow[f] <= held_flow[f] + COUNT_W'(pg_alloc && pg_alloc_flow == FLOW_W'(f)) -
            COUNT_W'(wk_free && owner == FLOW_W'(f));
      end
      for (int r = 0; r < 3; r++) begin
        if (gnt[r] || !req[r]) waited[r] <= 2'd0;
        else if (gnt != 3'd0 && waited[r] != 2'd3) waited[r] <= waited[r] + 2'd1;
      end
      granted <= gnt != 3'd0;
      if (gnt != 3'd0) head <= u_dut.wk_new_page;
      chain_on   <= wk_free && !last;
      chain_next <= next;
      chain_end  <= wk_free && last;
      drop_wait  <= dr_valid && !dr_ready;
      drop_page  <= dr_page;
    end
  end

  // A waiting request sees at most two grants to others, and the
  // round-robin pointer shows how many it has seen
  always @(*) begin
    copy_ok = 1'b1;
    for (int p = 0; p < PAGES; p++) begin
      if (written[p] && u_dut.u_link_walk.g_flop.mem[p] != links[p]) copy_ok = 1'b0;
    end
    fair_ok = 1'b1;
    for (int r = 0; r < 3; r++) begin
      if (waited[r] == 2'd3) fair_ok = 1'b0;
      if (waited[r] == 2'd2 && rr != 2'(r)) fair_ok = 1'b0;
      if (waited[r] == 2'd1 && rr == 2'((r + 1) % 3)) fair_ok = 1'b0;
    end
    held_ok = 1'b1;
    for (int f = 0; f < FLOWS; f++) begin
      if (pg_held[COUNT_W*f+:COUNT_W] != held_flow[f]) held_ok = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_link_copy : assert (copy_ok);
      a_walk_read : assert (!u_dut.wk_busy || u_dut.wk_rdata == link_read);
      a_rr_range : assert (rr != 2'd3);
      a_fair : assert (fair_ok);
      a_walk_first : assert (!granted || (wk_free && wk_page == head));
      a_walk_next : assert (!chain_on || (wk_free && wk_page == chain_next));
      a_walk_stop : assert (!chain_end || !wk_free);
      a_walk_idle : assert (wk_free == (granted || chain_on));
      a_held_flow : assert (held_ok);
    end
  end
`elsif PAGE_COUNT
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
