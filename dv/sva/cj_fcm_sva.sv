// Assertions of the fast C&M bridge

module cj_fcm_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        fci_pk_valid,
    input logic        pkt_fci_ready,
    input logic [63:0] fci_pk_data,
    input logic [ 3:0] fci_pk_count,
    input logic        fci_pk_last,
    input logic        fci_pk_drop,
    input logic [ 2:0] fci_ev,
    input logic        ho_valid,
    input logic        fin_busy,
    input logic        fi_word_new,
    input logic        fi_pend,
    input logic [ 9:0] fi_used,
    input logic [ 2:0] dq_cnt,
    input logic        fin_commit,
    input logic [ 2:0] oq_cnt
);

  // OUTPUT HANDSHAKE
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) fci_pk_valid && !pkt_fci_ready |=> fci_pk_valid
      && $stable(
      {fci_pk_data, fci_pk_count, fci_pk_last}
  ));

  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n) fci_pk_valid && !fci_pk_last |-> fci_pk_count == 4'd8);

  a_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(fci_pk_valid && fci_pk_drop));

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fci_ev[2:1]));

  // The finisher of one frame is done before the next frame can end
  a_handover :
  assert property (@(posedge clk) disable iff (!rst_n) ho_valid |-> !fin_busy);

  // The one-word write buffer is empty whenever a new word completes
  a_pend :
  assert property (@(posedge clk) disable iff (!rst_n) fi_word_new |-> !fi_pend);

  // FIFOS
  a_ram :
  assert property (@(posedge clk) disable iff (!rst_n) fi_used <= 10'd512);

  a_desc :
  assert property (@(posedge clk) disable iff (!rst_n) fin_commit |-> dq_cnt < 3'd4);

  a_out_queue :
  assert property (@(posedge clk) disable iff (!rst_n) oq_cnt <= 3'd4);

endmodule

module cj_fcm_egr_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        prs_fc_valid,
    input logic        fco_fc_ready,
    input logic [63:0] prs_fc_data,
    input logic [ 3:0] prs_fc_count,
    input logic        prs_fc_last,
    input logic        fco_valid,
    input logic        fco_ready,
    input logic [ 7:0] fco_data,
    input logic        fco_last,
    input logic        fco_error,
    input logic [ 8:0] fe_used,
    input logic [ 2:0] dq_cnt,
    input logic        fe_admit,
    input logic [ 2:0] wq_cnt,
    input logic        rd_hold,
    input logic        dq_pop
);

  // HANDSHAKES
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) prs_fc_valid && !fco_fc_ready |=> prs_fc_valid
      && $stable(
      {prs_fc_data, prs_fc_count, prs_fc_last}
  ));

  a_in_full_words :
  assert property (@(posedge clk) disable iff (!rst_n) prs_fc_valid && !prs_fc_last |->
      prs_fc_count == 4'd8);

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) fco_valid && !fco_ready |=> fco_valid
      && $stable(
      {fco_data, fco_last, fco_error}
  ));

  a_error_last :
  assert property (@(posedge clk) disable iff (!rst_n) fco_valid && fco_error |-> fco_last);

  // FIFOS
  a_ram :
  assert property (@(posedge clk) disable iff (!rst_n) fe_used <= 9'd256);

  a_desc :
  assert property (@(posedge clk) disable iff (!rst_n) fe_admit |-> dq_cnt < 3'd4);

  a_word_queue :
  assert property (@(posedge clk) disable iff (!rst_n) wq_cnt <= 3'd4);

  // One frame at a time between the word reader and the byte walker
  a_reader_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dq_pop |-> !rd_hold);

endmodule

bind cj_fcm_ing cj_fcm_sva u_fcm_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .fci_pk_valid (fci_pk_valid),
    .pkt_fci_ready(pkt_fci_ready),
    .fci_pk_data  (fci_pk_data),
    .fci_pk_count (fci_pk_count),
    .fci_pk_last  (fci_pk_last),
    .fci_pk_drop  (fci_pk_drop),
    .fci_ev       (fci_ev),
    .ho_valid     (ho_valid),
    .fin_busy     (fin_busy),
    .fi_word_new  (fi_word_ok && !in_last),
    .fi_pend      (fi_pend),
    .fi_used      (fi_used),
    .dq_cnt       (dq_cnt),
    .fin_commit   (fin_commit),
    .oq_cnt       (oq_cnt)
);

bind cj_fcm_egr cj_fcm_egr_sva u_fcm_egr_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .prs_fc_valid(prs_fc_valid),
    .fco_fc_ready(fco_fc_ready),
    .prs_fc_data (prs_fc_data),
    .prs_fc_count(prs_fc_count),
    .prs_fc_last (prs_fc_last),
    .fco_valid   (fco_valid),
    .fco_ready   (fco_ready),
    .fco_data    (fco_data),
    .fco_last    (fco_last),
    .fco_error   (fco_error),
    .fe_used     (fe_used),
    .dq_cnt      (dq_cnt),
    .fe_admit    (fe_admit),
    .wq_cnt      (wq_cnt),
    .rd_hold     (rd_hold),
    .dq_pop      (dq_pop)
);
