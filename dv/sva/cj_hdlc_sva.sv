// Assertions of the slow C&M HDLC engine

module cj_hdlc_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        cwd_cm_valid,
    input logic        hdi_overflow,
    input logic [ 5:0] hdi_fifo_cnt,
    input logic        hdi_valid,
    input logic        pkt_hdi_ready,
    input logic [63:0] hdi_data,
    input logic [ 3:0] hdi_count,
    input logic        hdi_last,
    input logic        hdi_drop,
    input logic        hdi_end,
    input logic        hdi_abort,
    input logic [ 2:0] hdi_last_bits,
    input logic        hdi_bank,
    input logic [ 3:0] hdi_ev,
    input logic [ 4:0] dl_fill,
    input logic [ 8:0] sg_used,
    input logic [ 3:0] dq_cnt,
    input logic [ 2:0] oq_cnt,
    input logic        oq_push,
    input logic        tok_valid,
    input logic        tok_ready,
    input logic        tok_end,
    input logic [ 7:0] tok_byte
);

  // OUTPUT HANDSHAKE
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hdi_valid && !pkt_hdi_ready |=> hdi_valid
      && $stable(
      {hdi_data, hdi_count, hdi_last, hdi_end, hdi_abort, hdi_last_bits, hdi_bank}
  ));

  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n) hdi_valid && !hdi_last |-> hdi_count == 4'd8
      && !hdi_end && !hdi_abort);

  a_out_last_count :
  assert property (@(posedge clk) disable iff (!rst_n) hdi_valid && hdi_last |->
      hdi_count >= 4'd1 && hdi_count <= 4'd8);

  a_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(hdi_valid && hdi_drop));

  a_abort_ends :
  assert property (@(posedge clk) disable iff (!rst_n) hdi_valid && hdi_abort |-> hdi_end);

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hdi_ev));

  // INTERNAL STREAM
  a_tok_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tok_valid && !tok_ready |=> tok_valid
      && $stable(
      {tok_end, tok_byte}
  ));

  // FIFOS AND BUFFERS
  a_in_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) cwd_cm_valid |-> !hdi_overflow);

  a_in_fifo_range :
  assert property (@(posedge clk) disable iff (!rst_n) hdi_fifo_cnt <= 6'd32);

  a_delay_line :
  assert property (@(posedge clk) disable iff (!rst_n) dl_fill <= 5'd22);

  a_seg_ram :
  assert property (@(posedge clk) disable iff (!rst_n) sg_used <= 9'd256);

  a_seg_desc :
  assert property (@(posedge clk) disable iff (!rst_n) dq_cnt <= 4'd8);

  a_out_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !(oq_push && oq_cnt == 3'd4));

endmodule

module cj_hdlc_tx_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        prs_cm_valid,
    input logic        hdo_cm_ready,
    input logic [63:0] prs_cm_data,
    input logic [ 3:0] prs_cm_count,
    input logic        prs_cm_first,
    input logic        prs_cm_last,
    input logic [30:0] prs_cm_seq,
    input logic [ 1:0] in_state,
    input logic [14:0] rs_used,
    input logic [ 5:0] dq_cnt,
    input logic        dq_push,
    input logic        dq_pop,
    input logic [31:0] rs_map,
    input logic [31:0] rs_fmap,
    input logic [31:0] rs_emap,
    input logic        rs_hunt,
    input logic        rs_move,
    input logic        hf_complete,
    input logic        in_wr,
    input logic [15:0] in_end_woff,
    input logic [14:0] rs_free,
    input logic [ 5:0] lq_cnt,
    input logic [ 1:0] bq_cnt,
    input logic [ 1:0] g_phase,
    input logic [ 4:0] g_idx,
    input logic        bld_cm_take,
    input logic        fl_go,
    input logic [ 5:0] ls_pend
);

  // Before the first frame an empty line queue reads as idle flags, which is
  // harmless. From the first frame on, a take must find a line byte. An
  // egress stop empties the queue again.
  logic lq_started;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lq_started <= 1'b0;
    else if (fl_go) lq_started <= 1'b0;
    else if (g_phase != 2'd0) lq_started <= 1'b1;
  end

  // EGRESS STOP
  a_stop_clear :
  assert property (@(posedge clk) disable iff (!rst_n) fl_go |=> dq_cnt == 6'd0 && rs_used == 15'd0
      && rs_map == 32'd0 && rs_hunt && lq_cnt == 6'd0);

  a_stop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fl_go |-> in_state == 2'd0 && !rs_move);

  // INPUT HANDSHAKE
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) prs_cm_valid && !hdo_cm_ready |=> prs_cm_valid
      && $stable(
      {prs_cm_data, prs_cm_count, prs_cm_first, prs_cm_last, prs_cm_seq}
  ));

  // A waiting segment is judged again after each head move, and the window
  // holds 32 numbers, so the wait ends after at most 32 moves
  localparam int IN_WAIT_MAX = 256;
  int in_wait;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_wait <= 0;
    else if (prs_cm_valid && !hdo_cm_ready) in_wait <= in_wait + 1;
    else in_wait <= 0;
  end

  a_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) in_wait <= IN_WAIT_MAX);

  // A segment is streamed only after its first word was judged
  a_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n) in_state == 2'd1 |=> in_state == 2'd2
      || in_state == 2'd0);

  // BUFFERS
  a_ring :
  assert property (@(posedge clk) disable iff (!rst_n) rs_used <= 15'd16384);

  a_desc_range :
  assert property (@(posedge clk) disable iff (!rst_n) dq_cnt <= 6'd32);

  a_desc_push :
  assert property (@(posedge clk) disable iff (!rst_n) dq_push |-> dq_cnt < 6'd32);

  a_desc_pop :
  assert property (@(posedge clk) disable iff (!rst_n) dq_pop |-> dq_cnt != 6'd0);

  // REASSEMBLY
  // Only a run from a first segment to its end goes to the line
  a_whole_run :
  assert property (@(posedge clk) disable iff (!rst_n) dq_push |-> hf_complete && rs_fmap[0]);

  a_flags_held :
  assert property (@(posedge clk) disable iff (!rst_n) ((rs_fmap | rs_emap) & ~rs_map) == 32'd0);

  a_hunt_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rs_hunt |-> rs_map == 32'd0);

  a_move_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rs_move |-> in_state == 2'd0);

  a_place_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_wr |-> in_end_woff <= {2'd0, rs_free});

  a_byte_queue :
  assert property (@(posedge clk) disable iff (!rst_n) bq_cnt <= 2'd2);

  a_line_queue :
  assert property (@(posedge clk) disable iff (!rst_n) lq_cnt <= 6'd32);

  a_line_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) lq_started && bld_cm_take |-> lq_cnt != 6'd0);

  // Losses of both input queues wait in a 6-bit count for a free event cycle
  a_lost_room :
  assert property (@(posedge clk) disable iff (!rst_n) ls_pend <= 6'd61);

  a_gen_index :
  assert property (@(posedge clk) disable iff (!rst_n) (g_phase == 2'd2) ? (g_idx <= 5'd16)
      : (g_idx <= 5'd7));

endmodule

bind cj_hdlc_ing cj_hdlc_sva u_hdlc_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .cwd_cm_valid (cwd_cm_valid),
    .hdi_overflow (hdi_overflow),
    .hdi_fifo_cnt (hdi_fifo_cnt),
    .hdi_valid    (hdi_valid),
    .pkt_hdi_ready(pkt_hdi_ready),
    .hdi_data     (hdi_data),
    .hdi_count    (hdi_count),
    .hdi_last     (hdi_last),
    .hdi_drop     (hdi_drop),
    .hdi_end      (hdi_end),
    .hdi_abort    (hdi_abort),
    .hdi_last_bits(hdi_last_bits),
    .hdi_bank     (hdi_bank),
    .hdi_ev       (hdi_ev),
    .dl_fill      (u_deframe.hdi_fill),
    .sg_used      (u_seg.sg_used),
    .dq_cnt       (u_seg.dq_cnt),
    .oq_cnt       (u_seg.oq_cnt),
    .oq_push      (u_seg.rd_v_s1),
    .tok_valid    (hdi_tok_valid),
    .tok_ready    (hdi_tok_ready),
    .tok_end      (hdi_tok_end),
    .tok_byte     (hdi_tok_byte)
);

bind cj_hdlc_egr cj_hdlc_tx_sva u_hdlc_tx_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .prs_cm_valid(prs_cm_valid),
    .hdo_cm_ready(hdo_cm_ready),
    .prs_cm_data (prs_cm_data),
    .prs_cm_count(prs_cm_count),
    .prs_cm_first(prs_cm_first),
    .prs_cm_last (prs_cm_last),
    .prs_cm_seq  (prs_cm_seq),
    .in_state    (in_state),
    .rs_used     (rs_used),
    .dq_cnt      (dq_cnt),
    .dq_push     (dq_push),
    .dq_pop      (dq_pop),
    .rs_map      (rs_map),
    .rs_fmap     (rs_fmap),
    .rs_emap     (rs_emap),
    .rs_hunt     (rs_hunt),
    .rs_move     (rs_move),
    .hf_complete (u_head.hf_complete),
    .in_wr       (in_wr),
    .in_end_woff (in_end_woff),
    .rs_free     (rs_free),
    .lq_cnt      (u_line.lq_cnt),
    .bq_cnt      (u_line.bq_cnt),
    .g_phase     (u_line.g_phase),
    .g_idx       (u_line.g_idx),
    .bld_cm_take (bld_cm_take),
    .fl_go       (fl_go),
    .ls_pend     (ls_pend)
);
