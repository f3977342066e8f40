// Assertions of the RoE packetizer and its TX packet buffer

module cj_pkt_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         reg_tbl_re,
    input logic [ 31:0] pkt_tbl_rdata,
    input logic         axg_valid,
    input logic         pkt_axg_ready,
    input logic [  4:0] axg_flow,
    input logic         axg_last,
    input logic         cwd_cb_valid,
    input logic         pkt_cb_ready,
    input logic         hdi_valid,
    input logic         pkt_hdi_ready,
    input logic         hdi_last,
    input logic         fci_pk_valid,
    input logic         pkt_fci_ready,
    input logic         fci_pk_last,
    input logic         pkt_desc_valid,
    input logic         sch_desc_ready,
    input logic [  5:0] pkt_desc_flow,
    input logic [  7:0] pkt_desc_page,
    input logic [ 10:0] pkt_desc_len,
    input logic         pkt_desc_fcs,
    input logic [  1:0] sch_rd_req,
    input logic [ 23:0] sch_rd_addr,
    input logic [  1:0] pkt_rd_gnt,
    input logic [  1:0] pkt_rd_valid,
    input logic [  1:0] sch_free_valid,
    input logic [ 15:0] sch_free_page,
    input logic [  1:0] pkt_free_ready,
    input logic         pkt_fev_valid,
    input logic         reg_pkt_fev_ready,
    input logic [  5:0] pkt_fev_flow,
    input logic [  3:0] pkt_fev_code,
    input logic [  2:0] pkt_ev,
    // internal
    input logic         cb_op_valid,
    input logic         cb_op_ready,
    input logic [ 77:0] cb_op_word,
    input logic         op_valid,
    input logic         op_take,
    input logic [ 75:0] op_word,
    input logic         fq_push,
    input logic         fq_pop,
    input logic [  3:0] fq_cnt,
    input logic         wf_push,
    input logic         wf_full,
    input logic         wf_push_w,
    input logic         wf_push_c,
    input logic [  3:0] wf_cnt,
    input logic         bf_write,
    input logic         bf_read,
    input logic         bf_mark_pop,
    input logic [  2:0] dq_cnt,
    input logic         wr_lk_we,
    input logic         cl_lk_we,
    input logic         pg_alloc,
    input logic         pg_avail,
    input logic [  7:0] pg_page,
    input logic         wk_free,
    input logic         pg_run,
    input logic [  7:0] wk_page,
    input logic [  8:0] pg_free_cnt,
    input logic [  8:0] fl_cnt,
    input logic         fl_read,
    input logic [  1:0] pf_cnt,
    input logic         pf_inflight,
    input logic [323:0] pg_held,
    input logic         pg_none,
    input logic [  8:0] fl_fresh,
    input logic [  7:0] fl_wp,
    input logic [  7:0] fl_rp,
    input logic [  7:0] fl_mem           [256],
    input logic [  7:0] fl_rdata,
    input logic [  7:0] pf_page0,
    input logic [  7:0] pf_page1,
    input logic         dr_valid,
    input logic         dr_ready,
    input logic [  7:0] dr_page,
    input logic [  3:0] fev_cnt,
    input logic         cl_fev_valid,
    input logic         dq_sent,
    input logic [  5:0] pg_alloc_flow,
    input logic         lk_we,
    input logic [  7:0] lk_page,
    input logic [ 14:0] lk_word,
    input logic [  2:0] wk_req,
    input logic [  2:0] wk_gnt,
    input logic [  1:0] wk_rr,
    input logic [  7:0] wk_new_page,
    input logic         wk_ren,
    input logic [  7:0] wk_raddr,
    input logic         wk_busy,
    input logic [ 14:0] wk_rdata,
    input logic [  5:0] op_flow,
    input logic [ 71:0] ft_en,
    input logic [647:0] ft_cap,
    input logic [  1:0] st_mode          [ 36],
    input logic [ 35:0] st_bank,
    input logic [ 10:0] st_len           [ 36],
    input logic [  7:0] st_cur           [ 36],
    input logic [  1:0] look_mode,
    input logic         look_bank,
    input logic [ 10:0] look_len,
    input logic [  7:0] look_cur,
    input logic [  1:0] look_en,
    input logic [ 17:0] look_cap,
    input logic [  8:0] look_held
);

  localparam int PAGES = 256;
  localparam int FLOWS = 36;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // HANDSHAKES: valid and payload held until taken
  a_desc_hold :
  assert property (pkt_desc_valid && !sch_desc_ready |=> pkt_desc_valid && $stable(
      {pkt_desc_flow, pkt_desc_page, pkt_desc_len, pkt_desc_fcs}
  ));
  a_fev_hold :
  assert property (pkt_fev_valid && !reg_pkt_fev_ready |=> pkt_fev_valid && $stable(
      {pkt_fev_flow, pkt_fev_code}
  ));
  a_cb_op_hold :
  assert property (cb_op_valid && !cb_op_ready |=> cb_op_valid && $stable(cb_op_word));
  a_op_hold :
  assert property (op_valid && !op_take |=> op_valid && $stable(op_word));

  // Source side, checked so that a broken source is found here
  a_axg_hold :
  assert property (axg_valid && !pkt_axg_ready |=> axg_valid && $stable({axg_flow, axg_last}));
  a_cb_hold :
  assert property (cwd_cb_valid && !pkt_cb_ready |=> cwd_cb_valid);
  a_hdi_hold :
  assert property (hdi_valid && !pkt_hdi_ready |=> hdi_valid && $stable(hdi_last));
  a_fci_hold :
  assert property (fci_pk_valid && !pkt_fci_ready |=> fci_pk_valid && $stable(fci_pk_last));
  a_rd_req_hold :
  assert property (sch_rd_req[0] && !pkt_rd_gnt[0] |=> sch_rd_req[0] && $stable(sch_rd_addr[11:0]));
  a_rd_req_hold1 :
  assert property (sch_rd_req[1] && !pkt_rd_gnt[1] |=> sch_rd_req[1] && $stable(
      sch_rd_addr[23:12]
  ));
  a_free_hold0 :
  assert property (sch_free_valid[0] && !pkt_free_ready[0] |=> sch_free_valid[0] && $stable(
      sch_free_page[7:0]
  ));
  a_free_hold1 :
  assert property (sch_free_valid[1] && !pkt_free_ready[1] |=> sch_free_valid[1] && $stable(
      sch_free_page[15:8]
  ));

  // ENGINE READS
  // The grant is offered one cycle after a request and a read is taken where
  // both are high
  wire [1:0] rd_take = pkt_rd_gnt & sch_rd_req;

  a_gnt_req :
  assert property ((pkt_rd_gnt & ~$past(sch_rd_req)) == 2'b00);
  a_gnt_one :
  assert property (pkt_rd_gnt != 2'b11);
  a_rd_lat0 :
  assert property (rd_take[0] |-> ##2 pkt_rd_valid[0]);
  a_rd_lat1 :
  assert property (rd_take[1] |-> ##2 pkt_rd_valid[1]);
  a_rd_src0 :
  assert property (pkt_rd_valid[0] |-> $past(rd_take[0], 2));
  a_rd_src1 :
  assert property (pkt_rd_valid[1] |-> $past(rd_take[1], 2));
  // A lone request is offered the next cycle unless writes must drain
  a_rd_offer0 :
  assert property (sch_rd_req == 2'b01 && wf_cnt < 4'd4 && $past(rst_n) |=> pkt_rd_gnt[0]);
  a_rd_offer1 :
  assert property (sch_rd_req == 2'b10 && wf_cnt < 4'd4 && $past(rst_n) |=> pkt_rd_gnt[1]);
  a_port_one :
  assert property (!(bf_write && bf_read));
  // Frees wait in two-entry queues, so ready falls only after a taken free
  a_free_ready_fall0 :
  assert property ($fell(pkt_free_ready[0]) |-> $past(sch_free_valid[0]) || $past(!pg_run));
  a_free_ready_fall1 :
  assert property ($fell(pkt_free_ready[1]) |-> $past(sch_free_valid[1]) || $past(!pg_run));

  // QUEUES
  a_fq_over :
  assert property (!(fq_push && !fq_pop && fq_cnt == 4'd8));
  a_fq_under :
  assert property (fq_pop |-> fq_cnt != 4'd0);
  a_wf_over :
  assert property (wf_push |-> !wf_full);
  a_wf_bound :
  assert property (wf_cnt <= 4'd8);
  a_wf_one :
  assert property (!(wf_push_w && wf_push_c));
  a_dq_over :
  assert property (bf_mark_pop |-> dq_cnt != 3'd4);
  a_dq_under :
  assert property (dq_sent |-> dq_cnt != 3'd0);
  a_fev_over :
  assert property (fev_cnt + {3'd0, dq_sent} + {3'd0, cl_fev_valid} -
                   {3'd0, pkt_fev_valid && reg_pkt_fev_ready} <= 4'd8);
  a_fl_bound :
  assert property (fl_cnt <= 9'd256 && pg_free_cnt <= 9'd256);
  a_fl_under :
  assert property (fl_read |-> fl_cnt != 9'd0);
  a_pf_bound :
  assert property ({1'b0, pf_cnt} + {2'd0, pf_inflight} <= 3'd2);
  a_lk_one :
  assert property (!(wr_lk_we && cl_lk_we));
  a_dr_hold :
  assert property (dr_valid && !dr_ready |=> dr_valid && $stable(dr_page));

  // PAGE OWNERSHIP
  // Shadow map of allocated pages: a page is never taken twice or released twice.
  logic [PAGES-1:0] sv_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_taken <= '0;
    end else begin
      if (wk_free) sv_taken[wk_page] <= 1'b0;
      if (pg_alloc) sv_taken[pg_page] <= 1'b1;
    end
  end

  a_alloc_avail :
  assert property (pg_alloc |-> pg_avail);
  a_alloc_free :
  assert property (pg_alloc |-> !sv_taken[pg_page]);
  a_free_taken :
  assert property (wk_free |-> sv_taken[wk_page]);
  a_alloc_release :
  assert property (!(pg_alloc && wk_free && pg_page == wk_page));

  // Descriptors, engine reads and releases only name pages in use
  a_desc_taken :
  assert property (pkt_desc_valid |-> sv_taken[pkt_desc_page]);
  a_read_taken0 :
  assert property (rd_take[0] |-> sv_taken[sch_rd_addr[11:4]]);
  a_read_taken1 :
  assert property (rd_take[1] |-> sv_taken[sch_rd_addr[23:16]]);
  a_rel_taken0 :
  assert property (sch_free_valid[0] && pkt_free_ready[0] |-> sv_taken[sch_free_page[7:0]]);
  a_rel_taken1 :
  assert property (sch_free_valid[1] && pkt_free_ready[1] |-> sv_taken[sch_free_page[15:8]]);
  a_drop_taken :
  assert property (dr_valid |-> sv_taken[dr_page]);

  function automatic int held_sum(input logic [323:0] held);
    int total = 0;
    for (int f = 0; f < FLOWS; f++) total += int'(held[9*f+:9]);
    return total;
  endfunction

  a_pages_add :
  assert property (int'(pg_free_cnt) + held_sum(pg_held) == PAGES);
  a_pages_map :
  assert property (int'(pg_free_cnt) + $countones(sv_taken) == PAGES);

  // FREE LIST
  a_free_sum :
  assert property (int'(pg_free_cnt) == PAGES - int'(fl_fresh) + int'(fl_cnt) + int'(pf_cnt) +
                   int'(pf_inflight));
  a_fl_ptr :
  assert property (fl_fresh <= 9'(PAGES) && fl_wp - fl_rp == fl_cnt[7:0]);
  a_none_exact :
  assert property (pg_none == (pg_free_cnt == 9'd0));
  // While a page is free, pg_avail is low for at most two cycles in a row
  a_prefetch :
  assert property (!pg_avail && !pg_none ##1 !pg_avail && !pg_none |=> pg_avail || pg_none);

  // Every free page sits in exactly one place: the fresh range, one live list
  // slot, the list read in flight or a prefetch head
  logic [1:0] sv_list_hits [PAGES];
  logic [1:0] sv_places    [PAGES];
  logic       sv_places_ok;
  logic       sv_list_ok;

  always_comb begin
    for (int p = 0; p < PAGES; p++) begin
      sv_list_hits[p] = 2'd0;
      sv_places[p] = (fl_fresh <= 9'(p)) ? 2'd1 : 2'd0;
    end
    for (int s = 0; s < PAGES; s++) begin
      if ({1'b0, 8'(8'(s) - fl_rp)} < fl_cnt && sv_list_hits[fl_mem[s]] != 2'd2) begin
        sv_list_hits[fl_mem[s]] = sv_list_hits[fl_mem[s]] + 2'd1;
      end
    end
    if (pf_inflight && sv_places[fl_rdata] != 2'd3) sv_places[fl_rdata] += 2'd1;
    if (pf_cnt != 2'd0 && sv_places[pf_page0] != 2'd3) sv_places[pf_page0] += 2'd1;
    if (pf_cnt == 2'd2 && sv_places[pf_page1] != 2'd3) sv_places[pf_page1] += 2'd1;
    sv_places_ok = 1'b1;
    sv_list_ok = 1'b1;
    for (int p = 0; p < PAGES; p++) begin
      if (sv_list_hits[p] == 2'd2) sv_list_ok = 1'b0;
      if ({1'b0, sv_places[p]} + {1'b0, sv_list_hits[p]} != (sv_taken[p] ? 3'd0 : 3'd1)) begin
        sv_places_ok = 1'b0;
      end
    end
  end

  a_one_place :
  assert property (sv_places_ok);
  a_no_copy :
  assert property (sv_list_ok);

  // RELEASE WALK
  // Shadow link map: the walk follows it from the granted page to the chain
  // end and charges each freed page to the owner it names
  logic [14:0] sv_links      [PAGES];
  logic [PAGES-1:0] sv_written;
  logic [14:0] sv_link_read;
  logic [ 8:0] sv_held_flow  [FLOWS];
  logic [ 1:0] sv_waited     [3];
  logic        sv_held_ok;
  logic        sv_fair_ok;

  wire  [ 5:0] sv_owner = sv_link_read[14:9];
  wire         sv_last = sv_link_read[8];
  wire  [ 7:0] sv_next = sv_link_read[7:0];

  always_ff @(posedge clk) begin
    if (lk_we) sv_links[lk_page] <= lk_word;
    if (wk_ren) sv_link_read <= sv_links[wk_raddr];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_written <= '0;
      for (int f = 0; f < FLOWS; f++) sv_held_flow[f] <= 9'd0;
      for (int r = 0; r < 3; r++) sv_waited[r] <= 2'd0;
    end else begin
      if (lk_we) sv_written[lk_page] <= 1'b1;
      for (int f = 0; f < FLOWS; f++) begin
        sv_held_flow[f] <= sv_held_flow[f] + 9'(pg_alloc && pg_alloc_flow == 6'(f)) -
            9'(wk_free && sv_owner == 6'(f));
      end
      for (int r = 0; r < 3; r++) begin
        if (wk_gnt[r] || !wk_req[r]) sv_waited[r] <= 2'd0;
        else if (wk_gnt != 3'd0 && sv_waited[r] != 2'd3) sv_waited[r] <= sv_waited[r] + 2'd1;
      end
    end
  end

  // A waiting request sees at most two grants to others, and the
  // round-robin pointer shows how many it has seen
  always_comb begin
    sv_held_ok = 1'b1;
    for (int f = 0; f < FLOWS; f++) begin
      if (pg_held[9*f+:9] != sv_held_flow[f]) sv_held_ok = 1'b0;
    end
    sv_fair_ok = 1'b1;
    for (int r = 0; r < 3; r++) begin
      if (sv_waited[r] == 2'd3) sv_fair_ok = 1'b0;
      if (sv_waited[r] == 2'd2 && wk_rr != 2'(r)) sv_fair_ok = 1'b0;
      if (sv_waited[r] == 2'd1 && wk_rr == 2'((r + 1) % 3)) sv_fair_ok = 1'b0;
    end
  end

  a_walk_written :
  assert property (wk_ren |-> sv_written[wk_raddr]);
  a_walk_read :
  assert property (wk_busy |-> wk_rdata == sv_link_read);
  a_walk_first :
  assert property (wk_gnt != 3'd0 |=> wk_free && wk_page == $past(wk_new_page));
  a_walk_next :
  assert property (wk_free && !sv_last |=> wk_free && wk_page == $past(sv_next));
  a_walk_stop :
  assert property (wk_free && sv_last |=> !wk_free);
  a_walk_idle :
  assert property (wk_free |-> $past(wk_gnt != 3'd0) || $past(wk_free && !sv_last));
  a_rr_range :
  assert property (wk_rr != 2'd3);
  a_fair :
  assert property (sv_fair_ok);
  a_held_flow :
  assert property (sv_held_ok);

  // WRITER LOOKUP
  // The writer decides from copies of its word's flow fields, read one cycle
  // ahead. Each copy must equal the field it stands for whenever a word is in
  // the writer stage, also after a write of the same flow in the cycle before,
  // a page allocated or freed meanwhile, or a flow table write while it waits.
  a_look_mode :
  assert property (op_valid |-> look_mode == st_mode[op_flow]);
  a_look_bank :
  assert property (op_valid |-> look_bank == st_bank[op_flow]);
  a_look_len :
  assert property (op_valid |-> look_len == st_len[op_flow]);
  a_look_cur :
  assert property (op_valid |-> look_cur == st_cur[op_flow]);
  a_look_en :
  assert property (op_valid |-> look_en == {ft_en[36+op_flow], ft_en[op_flow]});
  a_look_cap :
  assert property (op_valid |-> look_cap == {ft_cap[9*(36+op_flow)+:9], ft_cap[9*op_flow+:9]});
  a_look_held :
  assert property (op_valid |-> look_held == pg_held[9*op_flow+:9]);

  // UNIT INVARIANTS
  a_tbl_slot :
  assert property (pkt_tbl_rdata != 32'd0 |-> $past(reg_tbl_re, 3));
  a_desc_len :
  assert property (pkt_desc_valid |-> pkt_desc_flow < 6'd36 && pkt_desc_len <= 11'd1536 &&
                   (!pkt_desc_fcs || pkt_desc_len >= 11'd60));
  a_desc_fcs :
  assert property (pkt_desc_valid |-> pkt_desc_fcs == (pkt_desc_flow != 6'd35));
  a_ev_one :
  assert property ($countones(pkt_ev) <= 1);
  a_fev_code :
  assert property (pkt_fev_valid |-> pkt_fev_code <= 4'd1 && pkt_fev_flow < 6'd36);
  a_reset_ready :
  assert property (!$past(
      rst_n
  ) |-> !pkt_axg_ready && !pkt_cb_ready && !pkt_hdi_ready && !pkt_fci_ready &&
      pkt_rd_gnt == 2'b00 && pkt_free_ready == 2'b00);

endmodule

bind cj_pkt cj_pkt_sva u_cj_pkt_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .reg_tbl_re       (reg_tbl_re),
    .pkt_tbl_rdata    (pkt_tbl_rdata),
    .axg_valid        (axg_valid),
    .pkt_axg_ready    (pkt_axg_ready),
    .axg_flow         (axg_flow),
    .axg_last         (axg_last),
    .cwd_cb_valid     (cwd_cb_valid),
    .pkt_cb_ready     (pkt_cb_ready),
    .hdi_valid        (hdi_valid),
    .pkt_hdi_ready    (pkt_hdi_ready),
    .hdi_last         (hdi_last),
    .fci_pk_valid     (fci_pk_valid),
    .pkt_fci_ready    (pkt_fci_ready),
    .fci_pk_last      (fci_pk_last),
    .pkt_desc_valid   (pkt_desc_valid),
    .sch_desc_ready   (sch_desc_ready),
    .pkt_desc_flow    (pkt_desc_flow),
    .pkt_desc_page    (pkt_desc_page),
    .pkt_desc_len     (pkt_desc_len),
    .pkt_desc_fcs     (pkt_desc_fcs),
    .sch_rd_req       (sch_rd_req),
    .sch_rd_addr      (sch_rd_addr),
    .pkt_rd_gnt       (pkt_rd_gnt),
    .pkt_rd_valid     (pkt_rd_valid),
    .sch_free_valid   (sch_free_valid),
    .sch_free_page    (sch_free_page),
    .pkt_free_ready   (pkt_free_ready),
    .pkt_fev_valid    (pkt_fev_valid),
    .reg_pkt_fev_ready(reg_pkt_fev_ready),
    .pkt_fev_flow     (pkt_fev_flow),
    .pkt_fev_code     (pkt_fev_code),
    .pkt_ev           (pkt_ev),
    .cb_op_valid      (cb_op_valid),
    .cb_op_ready      (cb_op_ready),
    .cb_op_word       ({cb_op_ctrl, cb_op_data, cb_op_count, cb_op_last, cb_op_seg}),
    .op_valid         (op_valid),
    .op_take          (op_take),
    .op_word          ({op_flow, op_data, op_count, op_last, op_discard}),
    .fq_push          (u_in.fq_push),
    .fq_pop           (u_in.fq_pop),
    .fq_cnt           (u_in.fq_cnt),
    .wf_push          (wf_push),
    .wf_full          (wf_full),
    .wf_push_w        (wf_push_w),
    .wf_push_c        (wf_push_c),
    .wf_cnt           (u_buf.wf_cnt),
    .bf_write         (u_buf.bf_write),
    .bf_read          (u_buf.bf_read),
    .bf_mark_pop      (u_buf.bf_mark_pop),
    .dq_cnt           (u_buf.dq_cnt),
    .wr_lk_we         (wr_lk_we),
    .cl_lk_we         (cl_lk_we),
    .pg_alloc         (pg_alloc),
    .pg_avail         (pg_avail),
    .pg_page          (pg_page),
    .wk_free          (u_page.wk_free),
    .pg_run           (u_page.pg_run),
    .wk_page          (u_page.wk_page),
    .pg_free_cnt      (u_page.pg_free_cnt),
    .fl_cnt           (u_page.fl_cnt),
    .fl_read          (u_page.fl_read),
    .pf_cnt           (u_page.pf_cnt),
    .pf_inflight      (u_page.pf_inflight),
    .pg_held          (pg_held),
    .pg_none          (pg_none),
    .fl_fresh         (u_page.fl_fresh),
    .fl_wp            (u_page.fl_wp),
    .fl_rp            (u_page.fl_rp),
    .fl_mem           (u_page.u_free_list.g_flop.mem),
    .fl_rdata         (u_page.fl_rdata),
    .pf_page0         (u_page.pf_page0),
    .pf_page1         (u_page.pf_page1),
    .dr_valid         (dr_valid),
    .dr_ready         (dr_ready),
    .dr_page          (dr_page),
    .fev_cnt          (fq_cnt),
    .cl_fev_valid     (cl_fev_valid),
    .dq_sent          (dq_sent),
    .pg_alloc_flow    (pg_alloc_flow),
    .lk_we            (lk_we),
    .lk_page          (lk_page),
    .lk_word          ({lk_owner, lk_end, lk_next}),
    .wk_req           (u_page.wk_req),
    .wk_gnt           (u_page.wk_gnt),
    .wk_rr            (u_page.wk_rr),
    .wk_new_page      (u_page.wk_new_page),
    .wk_ren           (u_page.wk_ren),
    .wk_raddr         (u_page.wk_raddr),
    .wk_busy          (u_page.wk_busy),
    .wk_rdata         (u_page.wk_rdata),
    .op_flow          (op_flow),
    .ft_en            (ft_en),
    .ft_cap           (ft_cap),
    .st_mode          (u_wr.st_mode),
    .st_bank          (u_wr.st_bank),
    .st_len           (u_wr.st_len),
    .st_cur           (u_wr.st_cur),
    .look_mode        (u_wr.wr_mode_s1),
    .look_bank        (u_wr.wr_bank_s1),
    .look_len         (u_wr.wr_len_s1),
    .look_cur         (u_wr.wr_cur_s1),
    .look_en          ({u_wr.wr_en1_s1, u_wr.wr_en0_s1}),
    .look_cap         ({u_wr.wr_cap1_s1, u_wr.wr_cap0_s1}),
    .look_held        (u_wr.wr_held_s1)
);
