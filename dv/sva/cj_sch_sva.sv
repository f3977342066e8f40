// Bound checkers of the egress scheduler and its port engines.

module cj_sch_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         reg_tbl_we,
    input logic         clr_busy,
    input logic [  3:0] pkt_desc_valid,
    input logic [  3:0] sch_desc_ready,
    input logic [ 23:0] pkt_desc_flow,
    input logic [ 31:0] pkt_desc_page,
    input logic [ 43:0] pkt_desc_len,
    input logic [  3:0] pkt_desc_fcs,
    input logic [  7:0] sch_rd_req,
    input logic [ 95:0] sch_rd_addr,
    input logic [  7:0] pkt_rd_gnt,
    input logic [  7:0] sch_free_valid,
    input logic [ 63:0] sch_free_page,
    input logic [  7:0] pkt_free_ready,
    input logic [127:0] tx_tdata,
    input logic [ 15:0] tx_tkeep,
    input logic [  1:0] tx_tlast,
    input logic [  1:0] tx_tuser,
    input logic [  1:0] tx_tvalid,
    input logic [  1:0] tx_tready,
    input logic [  3:0] sch_shed,
    input logic [  3:0] sch_link_port,
    input logic [  1:0] take,
    input logic [  3:0] cand_link,
    input logic [ 11:0] cand_flow,
    input logic [ 15:0] hold,
    input logic [  7:0] eng_held_links,
    input logic [  3:0] q_dq_valid,
    input logic [  3:0] q_dq_ready
);

  // FRAMES IN FLIGHT, by link and first page
  logic [255:0] in_flight [4];
  logic [  3:0] desc_fire;
  logic [  7:0] free_fire;

  assign desc_fire = pkt_desc_valid & sch_desc_ready;
  assign free_fire = sch_free_valid & pkt_free_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < 4; l++) in_flight[l] <= '0;
    end else begin
      for (int l = 0; l < 4; l++) begin
        logic [255:0] next;
        next = in_flight[l];
        if (desc_fire[l]) next[pkt_desc_page[8*l+:8]] = 1'b1;
        for (int e = 0; e < 2; e++) begin
          if (free_fire[2*l+e]) next[sch_free_page[16*l+8*e+:8]] = 1'b0;
        end
        in_flight[l] <= next;
      end
    end
  end

  // RESET
  a_tvalid_reset :
  assert property (@(posedge clk) !rst_n |-> tx_tvalid == 2'b00);
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> sch_desc_ready == 4'd0);

  // RATE TABLE CLEARING, the clear would overwrite a rate word written meanwhile
  a_tbl_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clr_busy |-> !reg_tbl_we);

  genvar l;
  genvar p;
  genvar i;
  generate
    for (p = 0; p < 2; p++) begin : g_port
      // AXIS held until taken
      a_axis_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
        tx_tvalid[p] && !tx_tready[p] |=> tx_tvalid[p] &&
          $stable(
          tx_tdata[64*p+:64]
      ) && $stable(
          tx_tkeep[8*p+:8]
      ) && $stable(
          tx_tlast[p]
      ) && $stable(
          tx_tuser[p]
      ));

      // lanes filled from lane 0, full beats inside a frame
      a_keep_full :
      assert property (@(posedge clk) disable iff (!rst_n)
        tx_tvalid[p] && !tx_tlast[p] |-> tx_tkeep[8*p+:8] == 8'hFF);
      a_keep_contiguous :
      assert property (@(posedge clk) disable iff (!rst_n)
        tx_tvalid[p] |-> tx_tkeep[8*p] &&
          ((({1'b0, tx_tkeep[8*p+:8]} + 9'd1) & {1'b0, tx_tkeep[8*p+:8]}) == 9'd0));

      // closing beat built from registers
      a_close_beat :
      assert property (@(posedge clk) disable iff (!rst_n)
        tx_tvalid[p] && tx_tuser[p] |-> tx_tlast[p] && tx_tkeep[8*p+:8] == 8'h01 &&
          tx_tdata[64*p+:64] == 64'd0);
    end

    for (i = 0; i < 8; i++) begin : g_lane
      // read request held until granted
      a_rd_req_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
        sch_rd_req[i] && !pkt_rd_gnt[i] |=> sch_rd_req[i] &&
          $stable(
          sch_rd_addr[12*i+:12]
      ));
      // the grant is a registered offer to a lane that requested the cycle before
      a_gnt_with_req :
      assume property (@(posedge clk) disable iff (!rst_n) pkt_rd_gnt[i] |-> $past(sch_rd_req[i]));

      // free held until taken, and only for a frame in flight
      a_free_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
        sch_free_valid[i] && !pkt_free_ready[i] |=> sch_free_valid[i] &&
          $stable(
          sch_free_page[8*i+:8]
      ));
      a_free_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        free_fire[i] |-> in_flight[i/2][sch_free_page[8*i+:8]]);
    end

    for (l = 0; l < 4; l++) begin : g_link
      a_desc_stable :
      assume property (@(posedge clk) disable iff (!rst_n)
        pkt_desc_valid[l] && !sch_desc_ready[l] |=> pkt_desc_valid[l] &&
          $stable(
          pkt_desc_flow[6*l+:6]
      ) && $stable(
          pkt_desc_page[8*l+:8]
      ) && $stable(
          pkt_desc_len[11*l+:11]
      ) && $stable(
          pkt_desc_fcs[l]
      ));
      a_desc_length :
      assume property (@(posedge clk) disable iff (!rst_n)
        pkt_desc_valid[l] |-> pkt_desc_len[11*l+:11] >= 11'd60 &&
          pkt_desc_len[11*l+:11] <= 11'd1530);
      a_desc_new_page :
      assert property (@(posedge clk) disable iff (!rst_n)
        desc_fire[l] |-> !in_flight[l][pkt_desc_page[8*l+:8]]);
      a_one_free_per_link :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(free_fire[2*l] && free_fire[2*l+1] &&
          sch_free_page[16*l+:8] == sch_free_page[16*l+8+:8]));
    end
  endgenerate

  // a non-AxC frame starts only when the guard lets it go
  a_take_ctl_guard0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    take[0] && cand_flow[5:0] >= 6'd32 |-> !hold[4*cand_link[1:0]+cand_flow[1:0]]);
  a_take_ctl_guard1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    take[1] && cand_flow[11:6] >= 6'd32 |-> !hold[4*cand_link[3:2]+cand_flow[7:6]]);

  // a take on the registered link state never finds the queue busy, and
  // never takes a link whose frames the other engine still holds
  generate
    for (l = 0; l < 4; l++) begin : g_dequeue
      a_dequeue_ready :
      assert property (@(posedge clk) disable iff (!rst_n) q_dq_valid[l] |-> q_dq_ready[l]);
    end
  endgenerate
  a_take_one_engine0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    take[0] |-> !eng_held_links[4+cand_link[1:0]]);
  a_take_one_engine1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    take[1] |-> !eng_held_links[cand_link[3:2]]);

  // one port per link
  a_take_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    take == 2'b11 |-> cand_link[1:0] != cand_link[3:2]);
  a_take_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    take[0] |-> sch_link_port[cand_link[1:0]] == 1'b0 && !sch_shed[cand_link[1:0]]);
  a_take_port1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    take[1] |-> sch_link_port[cand_link[3:2]] == 1'b1 && !sch_shed[cand_link[3:2]]);

endmodule

module cj_sch_eng_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       failed,
    input logic       fail_start,
    input logic       take,
    input logic       ret_keep,
    input logic       word_pop,
    input logic [2:0] wfifo_cnt,
    input logic [2:0] inflight,
    input logic       free_push,
    input logic       drain_push,
    input logic [2:0] free_cnt,
    input logic       complete,
    input logic       bus_load,
    input logic       front_valid,
    input logic       back_valid,
    input logic       rq_valid,
    input logic       rq_ready
);

  // WORD AND FREE FIFOS
  a_wfifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ret_keep |-> wfifo_cnt < 3'd4);
  a_wfifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) word_pop |-> wfifo_cnt != 3'd0);
  a_wfifo_credit :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, wfifo_cnt} + {1'b0, inflight} <= 4'd4);
  a_drain_failed :
  assert property (@(posedge clk) disable iff (!rst_n) drain_push |-> failed && !complete);
  a_free_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> free_cnt < 3'd4);

  // FAILED PORT
  a_no_take_failed :
  assert property (@(posedge clk) disable iff (!rst_n) failed |-> !take);
  a_no_load_failed :
  assert property (@(posedge clk) disable iff (!rst_n) failed |-> !bus_load);
  a_no_complete_failed :
  assert property (@(posedge clk) disable iff (!rst_n) failed && !fail_start |-> !complete);
  a_requeue_no_take :
  assert property (@(posedge clk) disable iff (!rst_n) rq_valid |-> !take);

  // requeue held until accepted
  a_requeue_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rq_valid && !rq_ready |=> rq_valid);

  // the slot state is registered, so takes are at least two cycles apart
  a_take_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> !take);
  a_take_back_free :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !back_valid);

  // back slot only behind a front slot
  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) back_valid |-> front_valid);

endmodule

module cj_sch_queue_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        dq_valid,
    input logic        dq_ready,
    input logic        do_dq,
    input logic [ 5:0] dq_flow,
    input logic [35:0] valid,
    input logic [35:0] single,
    input logic        charge_valid,
    input logic [ 5:0] charge_flow,
    input logic        charge_full,
    input logic        desc_valid,
    input logic        desc_ready,
    input logic        in_valid,
    input logic        do_enq,
    input logic        rq_valid,
    input logic        rq_ready,
    input logic        bk_refill_q,
    input logic        bk_charge_q,
    input logic        clearing,
    input logic        do_rq,
    input logic [ 5:0] rq_flow,
    input logic [ 7:0] rq_page,
    input logic [10:0] rq_len,
    input logic        rq_fcs,
    input logic [ 5:0] in_flow,
    input logic [ 7:0] in_page,
    input logic [10:0] in_len,
    input logic        in_fcs,
    input logic [ 7:0] dq_page,
    input logic [10:0] dq_len,
    input logic        dq_fcs
);

  localparam int FLOWS = 36;
  localparam int DEPTH = 256;  // a flow never holds more descriptors than the link has pages

  // MODEL OF THE FLOW QUEUES
  // Each flow is a ring of {page, length, FCS flag} with its front at model_head. A requeue
  // goes in ahead of the front, an enqueue behind the back, as the unit is specified.
  logic [19:0] model_desc [FLOWS][DEPTH];
  logic [ 7:0] model_head [FLOWS];
  logic [ 8:0] model_count[FLOWS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FLOWS; f++) begin
        model_head[f]  <= '0;
        model_count[f] <= '0;
      end
    end else begin
      if (do_rq && rq_flow < 6'(FLOWS)) begin
        model_desc[rq_flow][8'(model_head[rq_flow] - 8'd1)] <= {rq_page, rq_len, rq_fcs};
        model_head[rq_flow] <= model_head[rq_flow] - 8'd1;
        model_count[rq_flow] <= model_count[rq_flow] + 9'd1;
      end else if (do_dq && dq_flow < 6'(FLOWS)) begin
        model_head[dq_flow] <= model_head[dq_flow] + 8'd1;
        model_count[dq_flow] <= model_count[dq_flow] - 9'd1;
      end else if (do_enq && in_flow < 6'(FLOWS)) begin
        model_desc[in_flow][8'(model_head[in_flow] + model_count[in_flow][7:0])] <=
            {in_page, in_len, in_fcs};
        model_count[in_flow] <= model_count[in_flow] + 9'd1;
      end
    end
  end

  logic [19:0] model_front;
  logic [35:0] model_nonempty;

  always_comb begin
    model_front = model_desc[dq_flow < 6'(FLOWS) ? dq_flow : 6'd0]
        [model_head[dq_flow < 6'(FLOWS) ? dq_flow : 6'd0]];
    for (int f = 0; f < FLOWS; f++) model_nonempty[f] = model_count[f] != 9'd0;
  end

  a_dequeue_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) dq_valid |-> dq_ready);
  a_dequeue_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) do_dq |-> dq_flow < 6'd36 && valid[dq_flow]);
  a_single_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (single & ~valid) == 36'd0);
  a_charge_kept :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid |-> !charge_full);
  // Only the control flows own a bucket
  a_charge_control :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid |-> charge_flow >= 6'(FLOWS - 4));
  a_bucket_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(bk_refill_q && bk_charge_q) &&
    !(clearing && (bk_refill_q || bk_charge_q)));
  a_input_register :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid && desc_ready |=> in_valid);
  a_requeue_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) rq_valid && rq_ready |-> !do_dq && !do_enq);

  // ORDER AND NO LOSS
  // A dequeue takes the front of the model, so descriptors leave in FIFO order with their own
  // length and FCS flag and a requeued one leaves first. A descriptor in the input register
  // is not yet queued.
  a_dequeue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    do_dq |-> model_count[dq_flow] != 9'd0 && {dq_page, dq_len, dq_fcs} == model_front);
  a_queue_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) valid == model_nonempty);

endmodule

module cj_sch_guard_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] link_port,
    input logic [ 3:0] shed,
    input logic [ 3:0] axc_queued,
    input logic [ 1:0] axc_port_g3,
    input logic [15:0] hold_g3,
    input logic [15:0] hold,
    input logic [15:0] settle_flag,
    input logic [15:0] ctl_nonempty,
    input logic [49:0] slack_g3,
    input logic [383:0] fin_g2,
    input logic [99:0] due_g2,
    input logic [199:0] port_due_g2,
    input logic [35:0] close_g0,
    input logic [27:0] close_hold_g0
);

  genvar l;
  genvar c;
  generate
    for (l = 0; l < 4; l++) begin : g_link
      // a queued AxC descriptor marks its port
      a_axc_port :
      assert property (@(posedge clk) disable iff (!rst_n)
        axc_queued[l] && !shed[l] |=> axc_port_g3[$past(link_port[l])]);

      // each port copy is the due of a link that the port carries
      for (c = 0; c < 2; c++) begin : g_port
        a_port_due :
        assert property (@(posedge clk) disable iff (!rst_n)
          port_due_g2[25*(4*c+l)+:25] ==
            ((link_port[l] == c && !shed[l]) ? due_g2[25*l+:25] : {25{1'b1}}));
      end

      // a close just seen counts as due at once
      a_close_due_now :
      assert property (@(posedge clk) disable iff (!rst_n)
        close_hold_g0[7*l+:7] != 7'd0 |=> ##1
          due_g2[25*l+:25] == 25'd0);

      for (c = 0; c < 4; c++) begin : g_flow
        // an AxC descriptor queued on the port holds every non-AxC frame
        a_axc_holds :
        assert property (@(posedge clk) disable iff (!rst_n)
          axc_port_g3[link_port[l]] |=> hold_g3[4*l+c]);

        // a frame that would run past the slack of the nearest close is held
        a_due_holds :
        assert property (@(posedge clk) disable iff (!rst_n)
          {1'b0, fin_g2[24*(4*l+c)+:24]} > slack_g3[25*link_port[l]+:25] |=> hold_g3[4*l+c]);

        // only the maximum wait releases a held frame
        a_hold_follows :
        assert property (@(posedge clk) disable iff (!rst_n)
          hold[4*l+c] |-> hold_g3[4*l+c] || settle_flag[4*l+c]);

        // a frame new at the head of its flow waits for its own port time
        a_head_settles :
        assert property (@(posedge clk) disable iff (!rst_n)
          ctl_nonempty[4*l+c] && !$past(ctl_nonempty[4*l+c]) |->
            hold[4*l+c] ##1 hold[4*l+c] ##1 hold[4*l+c] ##1 hold[4*l+c]);
      end
    end
  endgenerate

endmodule

bind cj_sch cj_sch_sva u_cj_sch_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .reg_tbl_we    (reg_tbl_we),
    .clr_busy      (clr_busy),
    .pkt_desc_valid(pkt_desc_valid),
    .sch_desc_ready(sch_desc_ready),
    .pkt_desc_flow (pkt_desc_flow),
    .pkt_desc_page (pkt_desc_page),
    .pkt_desc_len  (pkt_desc_len),
    .pkt_desc_fcs  (pkt_desc_fcs),
    .sch_rd_req    (sch_rd_req),
    .sch_rd_addr   (sch_rd_addr),
    .pkt_rd_gnt    (pkt_rd_gnt),
    .sch_free_valid(sch_free_valid),
    .sch_free_page (sch_free_page),
    .pkt_free_ready(pkt_free_ready),
    .tx_tdata      (tx_tdata),
    .tx_tkeep      (tx_tkeep),
    .tx_tlast      (tx_tlast),
    .tx_tuser      (tx_tuser),
    .tx_tvalid     (tx_tvalid),
    .tx_tready     (tx_tready),
    .sch_shed      (sch_shed),
    .sch_link_port (sch_link_port),
    .take          (take),
    .cand_link     (cand_link),
    .cand_flow     (cand_flow),
    .hold          (hold),
    .eng_held_links(eng_held_links),
    .q_dq_valid    (q_dq_valid),
    .q_dq_ready    (q_dq_ready)
);

bind cj_sch_eng cj_sch_eng_sva u_cj_sch_eng_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .failed     (failed),
    .fail_start (fail_start),
    .take       (take),
    .ret_keep   (ret_keep),
    .word_pop   (word_pop),
    .wfifo_cnt  (wfifo_cnt),
    .inflight   (inflight),
    .free_push  (free_push),
    .drain_push (drain_push),
    .free_cnt   (free_cnt),
    .complete   (complete),
    .bus_load   (bus_load),
    .front_valid(front_valid),
    .back_valid (back_valid),
    .rq_valid   (rq_valid),
    .rq_ready   (rq_ready)
);

bind cj_sch_queue cj_sch_queue_sva u_cj_sch_queue_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .dq_valid    (dq_valid),
    .dq_ready    (dq_ready),
    .do_dq       (do_dq),
    .dq_flow     (dq_flow),
    .valid       (valid),
    .single      (single),
    .charge_valid(charge_valid),
    .charge_flow (charge_flow),
    .charge_full (charge_full),
    .desc_valid  (desc_valid),
    .desc_ready  (desc_ready),
    .in_valid    (in_valid),
    .do_enq      (do_enq),
    .rq_valid    (rq_valid),
    .rq_ready    (rq_ready),
    .bk_refill_q (bk_refill_q),
    .bk_charge_q (bk_charge_q),
    .clearing    (clearing),
    .do_rq       (do_rq),
    .rq_flow     (rq_flow),
    .rq_page     (rq_page),
    .rq_len      (rq_len),
    .rq_fcs      (rq_fcs),
    .in_flow     (in_flow),
    .in_page     (in_page),
    .in_len      (in_len),
    .in_fcs      (in_fcs),
    .dq_page     (dq_page),
    .dq_len      (dq_len),
    .dq_fcs      (dq_fcs)
);

bind cj_sch_guard cj_sch_guard_sva u_cj_sch_guard_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_port    (link_port),
    .shed         (shed),
    .axc_queued   (axc_queued),
    .axc_port_g3  (axc_port_g3),
    .hold_g3      (hold_g3),
    .hold         (hold),
    .settle_flag  (settle_flag),
    .ctl_nonempty (ctl_nonempty),
    .slack_g3     ({slack_g3[1], slack_g3[0]}),
    .fin_g2       ({fin_g2[15], fin_g2[14], fin_g2[13], fin_g2[12], fin_g2[11], fin_g2[10],
                    fin_g2[9], fin_g2[8], fin_g2[7], fin_g2[6], fin_g2[5], fin_g2[4],
                    fin_g2[3], fin_g2[2], fin_g2[1], fin_g2[0]}),
    .due_g2       ({due_g2[3], due_g2[2], due_g2[1], due_g2[0]}),
    .port_due_g2  ({port_due_g2[7], port_due_g2[6], port_due_g2[5], port_due_g2[4],
                    port_due_g2[3], port_due_g2[2], port_due_g2[1], port_due_g2[0]}),
    .close_g0     ({close_g0[3], close_g0[2], close_g0[1], close_g0[0]}),
    .close_hold_g0({close_hold_g0[3], close_hold_g0[2], close_hold_g0[1], close_hold_g0[0]})
);

module cj_sch_order_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] q_enq_done,
    input logic [23:0] q_enq_flow,
    input logic [ 3:0] q_dq_done,
    input logic [23:0] q_dq_flow,
    input logic [ 3:0] q_rq_done,
    input logic [23:0] q_rq_flow,
    input logic [63:0] q_rq_stamp,
    input logic [63:0] close_stamp_q,
    input logic [143:0] q_nonempty,
    input logic [ 3:0] ord_head_valid,
    input logic [19:0] ord_head_flow,
    input logic [63:0] ord_head_stamp,
    input logic [ 3:0] ord_head_busy,
    input logic [35:0] ord_count,
    input logic [ 3:0] link_port_q,
    input logic [ 3:0] shed_q,
    input logic [ 1:0] take,
    input logic [ 3:0] cand_link,
    input logic [11:0] cand_flow
);

  localparam int DEPTH = 256;
  localparam int PICK_DEPTH = 3;

  // MIRROR OF THE ORDER QUEUES
  // Built from the strobes of the flow queues alone, so it holds one entry
  // for every queued AxC descriptor, oldest first.
  logic [ 4:0] m_flow [4][DEPTH];
  logic [15:0] m_stamp[4][DEPTH];
  int          m_head [4];
  int          m_size [4];
  int          m_per_flow[4][32];

  // Entries popped by takes, newest on top. A failed port hands back the
  // newest frames of a link first, so a requeue takes the top entry back.
  logic [ 4:0] t_flow [4][8];
  logic [15:0] t_stamp[4][8];
  int          t_top  [4];
  logic [ 3:0] rq_match;

  always_comb begin
    for (int l = 0; l < 4; l++) begin
      rq_match[l] = t_flow[l][(t_top[l]+7)%8] == q_rq_flow[6*l+:5];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < 4; l++) begin
        m_head[l] <= 0;
        m_size[l] <= 0;
        t_top[l]  <= 0;
        for (int f = 0; f < 32; f++) m_per_flow[l][f] <= 0;
      end
    end else begin
      for (int l = 0; l < 4; l++) begin
        if (q_enq_done[l] && q_enq_flow[6*l+5] == 1'b0) begin
          m_flow[l][(m_head[l]+m_size[l])%DEPTH]  <= q_enq_flow[6*l+:5];
          m_stamp[l][(m_head[l]+m_size[l])%DEPTH] <= close_stamp_q[16*l+:16];
          m_size[l] <= m_size[l] + 1;
          m_per_flow[l][q_enq_flow[6*l+:5]] <= m_per_flow[l][q_enq_flow[6*l+:5]] + 1;
        end
        if (q_dq_done[l] && q_dq_flow[6*l+5] == 1'b0) begin
          m_head[l] <= (m_head[l] + 1) % DEPTH;
          m_size[l] <= m_size[l] - 1;
          t_flow[l][t_top[l]] <= m_flow[l][m_head[l]];
          t_stamp[l][t_top[l]] <= m_stamp[l][m_head[l]];
          t_top[l] <= (t_top[l] + 1) % 8;
          m_per_flow[l][q_dq_flow[6*l+:5]] <= m_per_flow[l][q_dq_flow[6*l+:5]] - 1;
        end
        if (q_rq_done[l] && q_rq_flow[6*l+5] == 1'b0) begin
          m_flow[l][(m_head[l]+DEPTH-1)%DEPTH]  <= q_rq_flow[6*l+:5];
          m_stamp[l][(m_head[l]+DEPTH-1)%DEPTH] <= t_stamp[l][(t_top[l]+7)%8];
          m_head[l] <= (m_head[l] + DEPTH - 1) % DEPTH;
          t_top[l] <= (t_top[l] + 7) % 8;
          m_size[l] <= m_size[l] + 1;
          m_per_flow[l][q_rq_flow[6*l+:5]] <= m_per_flow[l][q_rq_flow[6*l+:5]] + 1;
        end
      end
    end
  end

  // PICK HISTORY, the head state the candidate of this cycle was picked from
  logic [ 3:0] h_valid[PICK_DEPTH+1];
  logic [63:0] h_stamp[PICK_DEPTH+1];
  logic [ 3:0] h_port [PICK_DEPTH+1];
  logic [ 3:0] h_shed [PICK_DEPTH+1];

  always_comb begin
    h_valid[0] = ord_head_valid;
    h_stamp[0] = ord_head_stamp;
    h_port[0]  = link_port_q;
    h_shed[0]  = shed_q;
  end

  always_ff @(posedge clk) begin
    for (int d = 1; d <= PICK_DEPTH; d++) begin
      h_valid[d] <= h_valid[d-1];
      h_stamp[d] <= h_stamp[d-1];
      h_port[d]  <= h_port[d-1];
      h_shed[d]  <= h_shed[d-1];
    end
  end

  function automatic logic older(input logic [15:0] a, input logic [15:0] b);
    logic [15:0] diff;
    diff = a - b;
    return diff[15];
  endfunction

  genvar l;
  genvar p;
  generate
    for (l = 0; l < 4; l++) begin : g_link
      // every queued AxC descriptor has exactly one order entry
      a_order_count :
      assert property (@(posedge clk) disable iff (!rst_n)
        ord_count[9*l+:9] == 9'(m_size[l]));
      for (genvar f = 0; f < 32; f++) begin : g_flow
        a_order_flow :
        assert property (@(posedge clk) disable iff (!rst_n)
          q_nonempty[36*l+f] == (m_per_flow[l][f] != 0));
      end
      a_order_head :
      assert property (@(posedge clk) disable iff (!rst_n)
        ord_head_valid[l] |-> m_size[l] > 0 &&
          ord_head_flow[5*l+:5] == m_flow[l][m_head[l]] &&
          ord_head_stamp[16*l+:16] == m_stamp[l][m_head[l]]);
      a_order_head_known :
      assert property (@(posedge clk) disable iff (!rst_n)
        m_size[l] > 0 && !ord_head_valid[l] |-> ord_head_busy[l]);
      a_order_room :
      assert property (@(posedge clk) disable iff (!rst_n) m_size[l] <= DEPTH);

      // a requeued AxC frame is the newest one taken, with its own stamp
      a_order_requeue :
      assert property (@(posedge clk) disable iff (!rst_n)
        q_rq_done[l] && !q_rq_flow[6*l+5] |-> rq_match[l] &&
          q_rq_stamp[16*l+:16] == t_stamp[l][(t_top[l]+7)%8]);

      // an AxC dequeue, take or drop, is of the head flow
      a_order_pop_head :
      assert property (@(posedge clk) disable iff (!rst_n)
        q_dq_done[l] && !q_dq_flow[6*l+5] |-> ord_head_valid[l] &&
          ord_head_flow[5*l+:5] == q_dq_flow[6*l+:5]);
    end

    for (p = 0; p < 2; p++) begin : g_port
      // No AxC take while another link of the port has held an older head
      // since the candidate was picked.
      for (l = 0; l < 4; l++) begin : g_other
        a_close_order :
        assert property (@(posedge clk) disable iff (!rst_n)
          take[p] && !cand_flow[6*p+5] && cand_link[2*p+:2] != l[1:0] &&
            h_valid[PICK_DEPTH][l] && ord_head_valid[l] &&
            h_stamp[PICK_DEPTH][16*l+:16] == ord_head_stamp[16*l+:16] &&
            h_port[PICK_DEPTH][l] == p[0] && link_port_q[l] == p[0] &&
            !h_shed[PICK_DEPTH][l] && !shed_q[l] |->
          !older(ord_head_stamp[16*l+:16], ord_head_stamp[16*cand_link[2*p+:2]+:16]));
      end
    end
  endgenerate

endmodule

bind cj_sch cj_sch_order_sva u_cj_sch_order_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .q_enq_done    (q_enq_done),
    .q_enq_flow    (q_enq_flow),
    .q_dq_done     (q_dq_done),
    .q_dq_flow     (q_dq_flow),
    .q_rq_done     (q_rq_done),
    .q_rq_flow     (q_rq_flow),
    .q_rq_stamp    (q_rq_stamp),
    .close_stamp_q ({close_stamp_q[3], close_stamp_q[2], close_stamp_q[1], close_stamp_q[0]}),
    .q_nonempty    (q_nonempty),
    .ord_head_valid(ord_head_valid),
    .ord_head_flow (ord_head_flow),
    .ord_head_stamp(ord_head_stamp),
    .ord_head_busy (ord_head_busy),
    .ord_count     (ord_count),
    .link_port_q   (link_port_q),
    .shed_q        (shed_q),
    .take          (take),
    .cand_link     (cand_link),
    .cand_flow     (cand_flow)
);
