// Checker of the ingress parser: handshakes, FIFOs and committed-frame ordering

module cj_prs_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [  1:0] prs_rx_tready,
    input logic         reg_tbl_we,
    input logic         reg_tbl_re,
    input logic [ 31:0] prs_tbl_rdata,
    input logic         clr_busy,
    input logic [  3:0] prs_pb_valid,
    input logic [  3:0] pob_pb_ready,
    input logic [255:0] prs_pb_data,
    input logic [ 15:0] prs_pb_count,
    input logic [  3:0] prs_pb_first,
    input logic [  3:0] prs_pb_last,
    input logic [ 23:0] prs_pb_flow,
    input logic [111:0] prs_pb_pos,
    input logic [ 31:0] prs_pb_seg,
    input logic [  3:0] prs_cm_valid,
    input logic [  3:0] hdo_cm_ready,
    input logic [255:0] prs_cm_data,
    input logic [ 15:0] prs_cm_count,
    input logic [  3:0] prs_cm_first,
    input logic [  3:0] prs_cm_last,
    input logic [123:0] prs_cm_seq,
    input logic [  3:0] prs_fc_valid,
    input logic [  3:0] fco_fc_ready,
    input logic [255:0] prs_fc_data,
    input logic [ 15:0] prs_fc_count,
    input logic [  3:0] prs_fc_last,
    input logic         prs_fev_valid,
    input logic [  7:0] prs_fev_flow,
    input logic [  3:0] prs_fev_code,
    input logic         reg_prs_fev_ready,
    // port internals, index 0 and 1
    input logic [ 19:0] wr_cur,
    input logic [ 19:0] wr_ptr,
    input logic [ 19:0] rd_ptr,
    input logic [  1:0] wr_ram_we,
    input logic [  1:0] wr_good,
    input logic [  1:0] wr_bad,
    input logic [  1:0] rd_issue,
    input logic [  1:0] desc_full,
    input logic [  1:0] desc_pop,
    input logic [  1:0] desc_empty,
    input logic [  9:0] wq_count,
    input logic [  1:0] wq_push,
    input logic [  1:0] wq_pop,
    input logic [  1:0] wq_valid,
    input logic [  1:0] frame_start,
    input logic [  1:0] cls_valid,
    input logic [  5:0] vq_wr,
    input logic [  5:0] vq_rd,
    input logic [  1:0] vq_pop,
    input logic [  1:0] emit,
    input logic [  3:0] of_count,
    input logic [  1:0] fl_valid,
    input logic [  1:0] fl_ready,
    input logic [ 15:0] fl_gflow,
    input logic [ 61:0] fl_seq,
    input logic         eq_push,
    input logic [  3:0] eq_count,
    // verdicts and dispatch of dropped frames, index 0 and 1
    input logic [  3:0] cls_action,
    input logic [  1:0] cls_unknown,
    input logic [  1:0] cls_bad_hdr,
    input logic [  1:0] len_bad,
    input logic [  1:0] head_ok,
    input logic [  3:0] head_action
);

  localparam int FIFO_WORDS = 512;
  localparam int WQ_DEPTH = 16;
  localparam int VQ_DEPTH = 4;
  localparam logic [1:0] ACT_DROP = 2'd0;

  // RX READY
  a_tready_reset :
  assert property (@(posedge clk) !rst_n |-> prs_rx_tready == 2'b00);
  a_tready_run :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> prs_rx_tready == 2'b11);

  // TABLE READBACK, zero outside the third cycle after the strobe
  a_tbl_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      reg_tbl_re, 3
  ) |-> prs_tbl_rdata == 32'd0);

  // TABLE CLEARING, the sweep would overwrite a table word written meanwhile
  a_tbl_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clr_busy |-> !reg_tbl_we);

  // LINK STREAMS
  genvar l;
  generate
    for (l = 0; l < 4; l++) begin : g_link
      logic pb_open;
      logic cm_open;

      a_pb_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          prs_pb_valid[l] && !pob_pb_ready[l] |=> prs_pb_valid[l] &&
          $stable(
          prs_pb_data[64*l+:64]
      ) && $stable(
          prs_pb_count[4*l+:4]
      ) && $stable(
          prs_pb_first[l]
      ) && $stable(
          prs_pb_last[l]
      ) && $stable(
          prs_pb_flow[6*l+:6]
      ) && $stable(
          prs_pb_pos[28*l+:28]
      ) && $stable(
          prs_pb_seg[8*l+:8]
      ));
      a_cm_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          prs_cm_valid[l] && !hdo_cm_ready[l] |=> prs_cm_valid[l] &&
          $stable(
          prs_cm_data[64*l+:64]
      ) && $stable(
          prs_cm_count[4*l+:4]
      ) && $stable(
          prs_cm_first[l]
      ) && $stable(
          prs_cm_last[l]
      ) && $stable(
          prs_cm_seq[31*l+:31]
      ));
      a_fc_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          prs_fc_valid[l] && !fco_fc_ready[l] |=> prs_fc_valid[l] &&
          $stable(
          prs_fc_data[64*l+:64]
      ) && $stable(
          prs_fc_count[4*l+:4]
      ) && $stable(
          prs_fc_last[l]
      ));

      // Full words except the last, and first exactly at a packet start
      a_pb_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          prs_pb_valid[l] |-> (prs_pb_count[4*l+:4] != 0) && (prs_pb_count[4*l+:4] <= 8) &&
          (prs_pb_last[l] || prs_pb_count[4*l+:4] == 8));
      a_cm_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          prs_cm_valid[l] |-> (prs_cm_count[4*l+:4] != 0) && (prs_cm_count[4*l+:4] <= 8) &&
          (prs_cm_last[l] || prs_cm_count[4*l+:4] == 8));
      a_fc_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          prs_fc_valid[l] |-> (prs_fc_count[4*l+:4] != 0) && (prs_fc_count[4*l+:4] <= 8) &&
          (prs_fc_last[l] || prs_fc_count[4*l+:4] == 8));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pb_open <= 1'b0;
          cm_open <= 1'b0;
        end else begin
          if (prs_pb_valid[l] && pob_pb_ready[l]) pb_open <= !prs_pb_last[l];
          if (prs_cm_valid[l] && hdo_cm_ready[l]) cm_open <= !prs_cm_last[l];
        end
      end

      a_pb_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          prs_pb_valid[l] |-> prs_pb_first[l] == !pb_open);
      a_cm_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          prs_cm_valid[l] |-> prs_cm_first[l] == !cm_open);
    end
  endgenerate

  // FLOW EVENTS
  a_fev_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_fev_valid && !reg_prs_fev_ready |=> prs_fev_valid &&
      $stable(
      prs_fev_flow
  ) && $stable(
      prs_fev_code
  ));
  a_eq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) eq_push |-> eq_count < 8);

  // PORTS
  genvar p;
  generate
    for (p = 0; p < 2; p++) begin : g_port
      logic [9:0] cur;
      logic [9:0] cmt;
      logic [9:0] rd;
      int committed;  // frames committed and not yet started by the reader
      int started;  // frames started and not yet dispatched

      assign cur = wr_cur[10*p+:10];
      assign cmt = wr_ptr[10*p+:10];
      assign rd  = rd_ptr[10*p+:10];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          committed <= 0;
          started   <= 0;
        end else begin
          committed <= committed + int'(wr_good[p]) - int'(frame_start[p]);
          started   <= started + int'(frame_start[p]) - int'(vq_pop[p]);
        end
      end

      // RX FIFO: writes never pass the read pointer, reads never pass the commit point
      a_fifo_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          (10'(cur - rd) <= FIFO_WORDS) && (10'(cmt - rd) <= 10'(cur - rd)));
      a_fifo_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_ram_we[p] |-> 10'(cur - rd) < FIFO_WORDS);
      a_fifo_read :
      assert property (@(posedge clk) disable iff (!rst_n) rd_issue[p] |-> rd != cmt);
      a_commit_excl :
      assert property (@(posedge clk) disable iff (!rst_n) !(wr_good[p] && wr_bad[p]));
      a_bad_rewind :
      assert property (@(posedge clk) disable iff (!rst_n) wr_bad[p] |=> cur == cmt);

      // Only committed frames are read, and only started frames are dispatched
      a_start_committed :
      assert property (@(posedge clk) disable iff (!rst_n) frame_start[p] |-> committed > 0);
      a_pop_started :
      assert property (@(posedge clk) disable iff (!rst_n) vq_pop[p] |-> started > 0);
      a_desc_push :
      assert property (@(posedge clk) disable iff (!rst_n) wr_good[p] |-> !desc_full[p]);
      a_desc_pop :
      assert property (@(posedge clk) disable iff (!rst_n) desc_pop[p] |-> !desc_empty[p]);

      // Word queue, verdict queue and output FIFO
      a_wq_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          wq_push[p] |-> wq_count[5*p+:5] < WQ_DEPTH || wq_pop[p]);
      a_wq_pop :
      assert property (@(posedge clk) disable iff (!rst_n) wq_pop[p] |-> wq_valid[p]);
      a_vq_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          cls_valid[p] |-> 3'(vq_wr[3*p+:3] - vq_rd[3*p+:3]) < VQ_DEPTH);
      a_of_bound :
      assert property (@(posedge clk) disable iff (!rst_n) emit[p] |-> of_count[2*p+:2] < 2);

      // Flow state request handshake
      a_fl_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          fl_valid[p] && !fl_ready[p] |=> fl_valid[p] &&
          $stable(
          fl_gflow[8*p+:8]
      ) && $stable(
          fl_seq[31*p+:31]
      ));
      a_fl_ready :
      assert property (@(posedge clk) disable iff (!rst_n) fl_ready[p] |-> fl_valid[p]);

      // Dropped frames: counted once, no flow state, nothing toward a link
      a_drop_counted :
      assert property (@(posedge clk) disable iff (!rst_n)
          (cls_unknown[p] || cls_bad_hdr[p]) |-> cls_valid[p] && cls_action[2*p+:2] == ACT_DROP &&
          !(cls_unknown[p] && cls_bad_hdr[p]));
      a_len_drop :
      assert property (@(posedge clk) disable iff (!rst_n)
          len_bad[p] |=> cls_valid[p] && cls_bad_hdr[p] && cls_action[2*p+:2] == ACT_DROP);
      a_drop_no_emit :
      assert property (@(posedge clk) disable iff (!rst_n)
          head_ok[p] && head_action[2*p+:2] == ACT_DROP |-> !emit[p]);
    end
  endgenerate

endmodule

module cj_prs_rxq_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] rx_tdata,
    input logic [ 7:0] rx_tkeep,
    input logic        rx_tlast,
    input logic        rx_tvalid,
    input logic        rxq_tready,
    input logic        rxq_ev_frame,
    input logic        rxq_ev_crc,
    input logic        rxq_ev_mac_err,
    input logic        rxq_ev_overflow,
    input logic        dsp_wq_pop,
    input logic [63:0] rxq_wq_data,
    input logic [ 3:0] rxq_wq_count,
    input logic        rxq_wq_last
);

  localparam int VERDICT_DELAY = 3;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SHADOW FRAMES
  // Words of every received frame wait here for the verdict, and the words of
  // kept frames wait again until they are popped.
  logic [63:0] sv_open_words [$];
  logic [63:0] sv_wait_words [$];
  logic [63:0] sv_kept_words [$];
  int          sv_wait_size  [$];
  int          sv_wait_bytes [$];
  int          sv_kept_size  [$];
  int          sv_kept_bytes [$];
  int          sv_out_index;

  wire         sv_take = rx_tvalid && rxq_tready;
  wire         sv_verdict = rxq_ev_frame || rxq_ev_crc || rxq_ev_mac_err || rxq_ev_overflow;
  wire         sv_expect_valid = sv_kept_size.size() != 0;
  logic [63:0] sv_expect_word;
  logic        sv_expect_last;
  logic [ 3:0] sv_expect_count;

  always_comb begin
    sv_expect_word  = 64'd0;
    sv_expect_last  = 1'b0;
    sv_expect_count = 4'd8;
    if (sv_expect_valid) begin
      sv_expect_word = sv_kept_words[0];
      sv_expect_last = sv_out_index + 1 == sv_kept_size[0];
      if (sv_expect_last) sv_expect_count = 4'(sv_kept_bytes[0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_open_words.delete();
      sv_wait_words.delete();
      sv_kept_words.delete();
      sv_wait_size.delete();
      sv_wait_bytes.delete();
      sv_kept_size.delete();
      sv_kept_bytes.delete();
      sv_out_index <= 0;
    end else begin
      if (sv_take) begin
        sv_wait_words.push_back(rx_tdata);
        if (rx_tlast) begin
          sv_wait_size.push_back(sv_open_words.size() + 1);
          sv_wait_bytes.push_back($countones(rx_tkeep));
          sv_open_words.delete();
        end else begin
          sv_open_words.push_back(rx_tdata);
        end
      end

      if (sv_verdict && sv_wait_size.size() != 0) begin
        for (int w = 0; w < sv_wait_size[0]; w++) begin
          if (rxq_ev_frame) sv_kept_words.push_back(sv_wait_words[0]);
          void'(sv_wait_words.pop_front());
        end
        if (rxq_ev_frame) begin
          sv_kept_size.push_back(sv_wait_size[0]);
          sv_kept_bytes.push_back(sv_wait_bytes[0]);
        end
        void'(sv_wait_size.pop_front());
        void'(sv_wait_bytes.pop_front());
      end

      if (dsp_wq_pop && sv_expect_valid) begin
        void'(sv_kept_words.pop_front());
        if (rxq_wq_last) begin
          void'(sv_kept_size.pop_front());
          void'(sv_kept_bytes.pop_front());
          sv_out_index <= 0;
        end else begin
          sv_out_index <= sv_out_index + 1;
        end
      end
    end
  end

  // VERDICTS, one per frame a fixed time after its last beat
  a_rxq_verdict :
  assert property (sv_verdict == $past(sv_take && rx_tlast, VERDICT_DELAY));
  a_rxq_verdict_one :
  assert property ($countones({rxq_ev_frame, rxq_ev_crc, rxq_ev_mac_err, rxq_ev_overflow}) <= 1);

  // Only kept frames leave, whole, once and in the order they were kept
  a_rxq_kept :
  assert property (dsp_wq_pop |-> sv_expect_valid);
  a_rxq_order :
  assert property (dsp_wq_pop && sv_expect_valid |-> rxq_wq_data == sv_expect_word);
  a_rxq_length :
  assert property (dsp_wq_pop && sv_expect_valid |-> rxq_wq_last == sv_expect_last);
  a_rxq_bytes :
  assert property (dsp_wq_pop && sv_expect_valid |-> rxq_wq_count == sv_expect_count);

endmodule

bind cj_prs cj_prs_sva u_cj_prs_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .prs_rx_tready    (prs_rx_tready),
    .reg_tbl_we       (reg_tbl_we),
    .reg_tbl_re       (reg_tbl_re),
    .prs_tbl_rdata    (prs_tbl_rdata),
    .clr_busy         (prs_clr_busy),
    .prs_pb_valid     (prs_pb_valid),
    .pob_pb_ready     (pob_pb_ready),
    .prs_pb_data      (prs_pb_data),
    .prs_pb_count     (prs_pb_count),
    .prs_pb_first     (prs_pb_first),
    .prs_pb_last      (prs_pb_last),
    .prs_pb_flow      (prs_pb_flow),
    .prs_pb_pos       (prs_pb_pos),
    .prs_pb_seg       (prs_pb_seg),
    .prs_cm_valid     (prs_cm_valid),
    .hdo_cm_ready     (hdo_cm_ready),
    .prs_cm_data      (prs_cm_data),
    .prs_cm_count     (prs_cm_count),
    .prs_cm_first     (prs_cm_first),
    .prs_cm_last      (prs_cm_last),
    .prs_cm_seq       (prs_cm_seq),
    .prs_fc_valid     (prs_fc_valid),
    .fco_fc_ready     (fco_fc_ready),
    .prs_fc_data      (prs_fc_data),
    .prs_fc_count     (prs_fc_count),
    .prs_fc_last      (prs_fc_last),
    .prs_fev_valid    (prs_fev_valid),
    .prs_fev_flow     (prs_fev_flow),
    .prs_fev_code     (prs_fev_code),
    .reg_prs_fev_ready(reg_prs_fev_ready),
    .wr_cur           ({g_port[1].u_rxq.wr_cur, g_port[0].u_rxq.wr_cur}),
    .wr_ptr           ({g_port[1].u_rxq.wr_ptr, g_port[0].u_rxq.wr_ptr}),
    .rd_ptr           ({g_port[1].u_rxq.rd_ptr, g_port[0].u_rxq.rd_ptr}),
    .wr_ram_we        ({g_port[1].u_rxq.wr_ram_we, g_port[0].u_rxq.wr_ram_we}),
    .wr_good          ({g_port[1].u_rxq.wr_good, g_port[0].u_rxq.wr_good}),
    .wr_bad           ({g_port[1].u_rxq.wr_bad, g_port[0].u_rxq.wr_bad}),
    .rd_issue         ({g_port[1].u_rxq.rd_issue, g_port[0].u_rxq.rd_issue}),
    .desc_full        ({g_port[1].u_rxq.desc_full, g_port[0].u_rxq.desc_full}),
    .desc_pop         ({g_port[1].u_rxq.desc_pop, g_port[0].u_rxq.desc_pop}),
    .desc_empty       ({g_port[1].u_rxq.desc_empty, g_port[0].u_rxq.desc_empty}),
    .wq_count         ({g_port[1].u_rxq.wq_count, g_port[0].u_rxq.wq_count}),
    .wq_push          ({g_port[1].u_rxq.rd_pend, g_port[0].u_rxq.rd_pend}),
    .wq_pop           ({g_port[1].u_rxq.dsp_wq_pop, g_port[0].u_rxq.dsp_wq_pop}),
    .wq_valid         ({g_port[1].u_rxq.rxq_wq_valid, g_port[0].u_rxq.rxq_wq_valid}),
    .frame_start      ({g_port[1].u_rxq.rxq_frame_start, g_port[0].u_rxq.rxq_frame_start}),
    .cls_valid        ({g_port[1].u_disp.cls_valid, g_port[0].u_disp.cls_valid}),
    .vq_wr            ({g_port[1].u_disp.vq_wr, g_port[0].u_disp.vq_wr}),
    .vq_rd            ({g_port[1].u_disp.vq_rd, g_port[0].u_disp.vq_rd}),
    .vq_pop           ({g_port[1].u_disp.vq_pop, g_port[0].u_disp.vq_pop}),
    .emit             ({g_port[1].u_disp.emit_c, g_port[0].u_disp.emit_c}),
    .of_count         ({g_port[1].u_disp.of_count, g_port[0].u_disp.of_count}),
    .fl_valid         (dsp_fl_valid),
    .fl_ready         (flw_fl_ready),
    .fl_gflow         (dsp_fl_gflow),
    .fl_seq           (dsp_fl_seq),
    .eq_push          (u_flow.valid_s2),
    .eq_count         (u_flow.eq_count),
    .cls_action       ({g_port[1].u_cls.cls_action, g_port[0].u_cls.cls_action}),
    .cls_unknown      ({g_port[1].u_cls.cls_ev_unknown, g_port[0].u_cls.cls_ev_unknown}),
    .cls_bad_hdr      ({g_port[1].u_cls.cls_ev_bad_hdr, g_port[0].u_cls.cls_ev_bad_hdr}),
    .len_bad          ({g_port[1].u_cls.len_bad, g_port[0].u_cls.len_bad}),
    .head_ok          ({g_port[1].u_disp.head_ok, g_port[0].u_disp.head_ok}),
    .head_action      ({g_port[1].u_disp.h_action, g_port[0].u_disp.h_action})
);

bind cj_prs_rxq cj_prs_rxq_sva u_cj_prs_rxq_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .rx_tdata       (rx_tdata),
    .rx_tkeep       (rx_tkeep),
    .rx_tlast       (rx_tlast),
    .rx_tvalid      (rx_tvalid),
    .rxq_tready     (rxq_tready),
    .rxq_ev_frame   (rxq_ev_frame),
    .rxq_ev_crc     (rxq_ev_crc),
    .rxq_ev_mac_err (rxq_ev_mac_err),
    .rxq_ev_overflow(rxq_ev_overflow),
    .dsp_wq_pop     (dsp_wq_pop),
    .rxq_wq_data    (rxq_wq_data),
    .rxq_wq_count   (rxq_wq_count),
    .rxq_wq_last    (rxq_wq_last)
);
