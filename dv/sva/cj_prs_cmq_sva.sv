// Checker of the slow C&M input queues: write order, room, FIFOs and output handshake

module cj_prs_cmq_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] dsp_cm_valid,
    input logic [ 1:0] dsp_cm_first,
    input logic [ 1:0] dsp_cm_last,
    input logic [ 1:0] cmq_lost,
    input logic        cmq_valid,
    input logic        hdo_cm_ready,
    input logic [63:0] cmq_data,
    input logic [ 3:0] cmq_count,
    input logic        cmq_first,
    input logic        cmq_last,
    input logic [30:0] cmq_seq,
    input logic        cmq_cut,
    input logic [ 1:0] open_q,
    input logic [ 1:0] wen,
    input logic [17:0] word_idx,
    input logic [17:0] need,
    input logic [19:0] used,
    input logic [ 1:0] hdr_push,
    input logic [ 1:0] hdr_full,
    input logic [ 1:0] hdr_pop,
    input logic [ 1:0] hdr_empty,
    input logic        issue,
    input logic        rd_busy,
    input logic        of_push,
    input logic [ 2:0] of_count
);

  for (genvar q = 0; q < 2; q++) begin : g_queue
    logic [8:0] need_q;
    always_ff @(posedge clk) if (dsp_cm_valid[q] && dsp_cm_first[q]) need_q <= need[9*q+:9];

    // WRITE ORDER
    a_first_closed :
    assert property (@(posedge clk) disable iff (!rst_n) dsp_cm_valid[q] && dsp_cm_first[q] |->
        !open_q[q]);

    a_next_open :
    assert property (@(posedge clk) disable iff (!rst_n) dsp_cm_valid[q] && !dsp_cm_first[q] |->
        open_q[q]);

    // ROOM
    a_used_range :
    assert property (@(posedge clk) disable iff (!rst_n) used[10*q+:10] <= 10'd512);

    a_whole_words :
    assert property (@(posedge clk) disable iff (!rst_n) wen[q] && !dsp_cm_first[q] |->
        {1'b0, word_idx[9*q+:9]} < {1'b0, need_q});

    a_hdr_push :
    assert property (@(posedge clk) disable iff (!rst_n) hdr_push[q] |-> !hdr_full[q]);

    a_hdr_pop :
    assert property (@(posedge clk) disable iff (!rst_n) hdr_pop[q] |-> !hdr_empty[q]);

    a_lost_full :
    assert property (@(posedge clk) disable iff (!rst_n) cmq_lost[q] |-> $past(hdr_full[q]));
  end

  // READ SIDE
  a_issue_busy :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> rd_busy);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) of_push |-> of_count < 3'd4);

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cmq_valid && !hdo_cm_ready |=> cmq_valid
      && $stable(
      {cmq_data, cmq_count, cmq_first, cmq_last, cmq_seq, cmq_cut}
  ));

  a_cut_one_word :
  assert property (@(posedge clk) disable iff (!rst_n) cmq_valid && cmq_cut |-> cmq_first &&
      cmq_last && cmq_count == 4'd0);

endmodule

bind cj_prs_cmq cj_prs_cmq_sva u_cj_prs_cmq_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .dsp_cm_valid(dsp_cm_valid),
    .dsp_cm_first(dsp_cm_first),
    .dsp_cm_last (dsp_cm_last),
    .cmq_lost    (cmq_lost),
    .cmq_valid   (cmq_valid),
    .hdo_cm_ready(hdo_cm_ready),
    .cmq_data    (cmq_data),
    .cmq_count   (cmq_count),
    .cmq_first   (cmq_first),
    .cmq_last    (cmq_last),
    .cmq_seq     (cmq_seq),
    .cmq_cut     (cmq_cut),
    .open_q      ({g_queue[1].open_q, g_queue[0].open_q}),
    .wen         ({g_queue[1].wen, g_queue[0].wen}),
    .word_idx    ({g_queue[1].word_idx, g_queue[0].word_idx}),
    .need        ({g_queue[1].need, g_queue[0].need}),
    .used        ({g_queue[1].used, g_queue[0].used}),
    .hdr_push    ({g_queue[1].hdr_push, g_queue[0].hdr_push}),
    .hdr_full    ({g_queue[1].hdr_full, g_queue[0].hdr_full}),
    .hdr_pop     (hdr_pop),
    .hdr_empty   (hdr_empty),
    .issue       (issue),
    .rd_busy     (rd_busy),
    .of_push     (of_push),
    .of_count    (of_count)
);
