// Formal wrapper of the page allocator: page ownership and free count.

module cj_pkt_page_fv (
    input logic         clk,
    input logic         pg_alloc,
    input logic [  5:0] pg_alloc_flow,
    input logic         lk_we,
    input logic [  7:0] lk_page,
    input logic [  7:0] lk_next,
    input logic         lk_end,
    input logic [  5:0] lk_owner,
    input logic [  1:0] sch_free_valid,
    input logic [ 15:0] sch_free_page,
    input logic         dr_valid,
    input logic [  7:0] dr_page
);

  localparam int FLOWS = 36;

  // RESET
  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  // Registers without reset or initial value hold an arbitrary constant
  logic [7:0] page;  // tracked page

  always @(posedge clk) page <= page;

  logic         pg_avail;
  logic [  7:0] pg_page;
  logic         pg_none;
  logic [323:0] pg_held;
  logic [  7:0] nx_rdata;
  logic [  1:0] pkt_free_ready;
  logic         dr_ready;

  cj_pkt_page u_dut (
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
      .nx_raddr      (8'd0),
      .nx_rdata      (nx_rdata),
      .sch_free_valid(sch_free_valid),
      .sch_free_page (sch_free_page),
      .pkt_free_ready(pkt_free_ready),
      .dr_valid      (dr_valid),
      .dr_page       (dr_page),
      .dr_ready      (dr_ready)
  );

  // DUT STATE
  wire       wk_free = u_dut.wk_free;
  wire [7:0] wk_page = u_dut.wk_page;
  wire [8:0] fl_fresh = u_dut.fl_fresh;
  wire [7:0] fl_rp = u_dut.fl_rp;
  wire [7:0] fl_wp = u_dut.fl_wp;
  wire [8:0] fl_cnt = u_dut.fl_cnt;
  wire [8:0] free_cnt = u_dut.pg_free_cnt;
  wire [1:0] pf_cnt = u_dut.pf_cnt;
  wire       pf_inflight = u_dut.pf_inflight;
  wire [7:0] pf_page0 = u_dut.pf_page0;
  wire [7:0] pf_page1 = u_dut.pf_page1;
  wire [7:0] fl_rdata = u_dut.fl_rdata;
  wire [7:0] list_at_index;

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
  logic [255:0] held;  // allocated pages
  logic [7:0] index;  // free list slot of the tracked page
  logic [8:0] held_cnt;
  wire taken = held[page];

  always @(*) begin
    if (rst_n && wk_free) assume (held[wk_page]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held  <= '0;
      index <= 8'd0;
    end else begin
      if (wk_free) held[wk_page] <= 1'b0;
      if (pg_alloc) held[pg_page] <= 1'b1;
      if (wk_free && wk_page == page) index <= fl_wp;
    end
  end

  always @(*) begin
    held_cnt = 9'd0;
    for (int p = 0; p < 256; p++) held_cnt = held_cnt + {8'd0, held[p]};
  end

  // WHERE THE TRACKED PAGE IS
  assign list_at_index = u_dut.u_free_list.g_flop.mem[index];

  wire [7:0] index_off = index - fl_rp;
  wire       index_live = {1'b0, index_off} < fl_cnt;

  wire       at_fresh = !fl_fresh[8] && page >= fl_fresh[7:0];
  wire       at_list = index_live && list_at_index == page;
  wire       at_fly = pf_inflight && fl_rdata == page;
  wire       at_pf0 = pf_cnt != 2'd0 && pf_page0 == page;
  wire       at_pf1 = pf_cnt == 2'd2 && pf_page1 == page;
  wire [4:0] places = {at_fresh, at_list, at_fly, at_pf0, at_pf1};

  // Only the tracked slot of the free list holds the tracked page
  logic list_single;

  always @(*) begin
    list_single = 1'b1;
    for (int s = 0; s < 256; s++) begin
      if ({1'b0, 8'(s[7:0] - fl_rp)} < fl_cnt) begin
        if (u_dut.u_free_list.g_flop.mem[s] == page && !(at_list && s[7:0] == index))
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
      {1'b0, free_cnt} == 10'd256 - {1'b0, fl_fresh} + {1'b0, fl_cnt} + {8'd0, pf_cnt} +
      {9'd0, pf_inflight} && {1'b0, free_cnt} + {1'b0, held_cnt} == 10'd256;
  wire bounds_ok = fl_fresh <= 9'd256 && fl_cnt <= 9'd256 && fl_wp - fl_rp == fl_cnt[7:0] &&
      {1'b0, pf_cnt} + {2'd0, pf_inflight} <= 3'd2;

`ifdef PAGE_COUNT
  always @(*) if (rst_n) assume (alloc_free);

  always @(posedge clk) begin
    if (rst_n) begin
      a_count : assert (count_ok);
      a_bounds : assert (bounds_ok);
      a_none : assert (pg_none == (free_cnt == 9'd0));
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
