// Cover points on the packets that the packetizer closes

module cj_cover_pkt (
    input logic        clk,
    input logic        rst_n,
    input logic        cs_load,
    input logic [ 5:0] cs_flow,
    input logic [ 7:0] cs_xs,
    input logic        cs_s,
    input logic        cs_e,
    input logic        cs_abort,
    input logic [ 2:0] cs_lbits,
    input logic [30:0] cs_seq,
    input logic        cl_keep,
    input logic        cl_t
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [30:0] SEQ_LAST = 31'h7FFF_FFFF;

  wire sent = cs_load && cl_keep;
  wire axc = !cs_flow[5];
  wire scm = (cs_flow == CJ_FLOW_SCM);

  // SEQUENCE WRAP
  // A dropped packet uses its number too, so every close moves the flag.
  logic [CJ_FLOWS-1:0] seq_at_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_at_last <= '0;
    end else if (cs_load && !cl_t) begin
      seq_at_last[cs_flow] <= (cs_seq == SEQ_LAST);
    end
  end

  wire seq_wrap = sent && !cl_t && seq_at_last[cs_flow] && (cs_seq == 31'd0);

  // SLOW C&M SEGMENTS
  // F is bit 0 of cs_xs on a slow C&M packet. Count the segments of the
  // frame in progress, saturating at three.
  logic [1:0] scm_segments;
  wire  [1:0] scm_this = cs_xs[0] ? 2'd1 : (scm_segments == 2'd3) ? 2'd3 : scm_segments + 2'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scm_segments <= 2'd0;
    end else if (sent && scm) begin
      scm_segments <= cs_e ? 2'd0 : scm_this;
    end
  end

  wire scm_odd_end = sent && scm && cs_e && !cs_abort && (cs_lbits != 3'd0);

  // FLOW CLASSES
  c_tx_axc :
  cover property (sent && axc);
  c_tx_vsd :
  cover property (sent && cs_flow == CJ_FLOW_VSD);
  c_tx_ctrl_axc :
  cover property (sent && cs_flow == CJ_FLOW_CTRL);
  c_tx_scm :
  cover property (sent && scm);
  c_tx_fcm :
  cover property (sent && cs_flow == CJ_FLOW_FCM);

  // HEADER FIELDS
  c_tx_seq_t0 :
  cover property (sent && !cl_t);
  c_tx_ts_t1 :
  cover property (sent && cl_t);
  c_tx_seq_wrap :
  cover property (seq_wrap);
  c_tx_hf_inside :
  cover property (sent && axc && cs_s && cs_xs != 8'd0);

  // SLOW C&M FRAME ENDS
  c_tx_scm_odd_end :
  cover property (scm_odd_end);
  c_tx_scm_odd_end_split3 :
  cover property (scm_odd_end && scm_this == 2'd3);
  c_tx_scm_abort :
  cover property (sent && scm && cs_e && cs_abort);

endmodule

bind cj_pkt_cls cj_cover_pkt u_cj_cover_pkt (
    .clk     (clk),
    .rst_n   (rst_n),
    .cs_load (cs_load),
    .cs_flow (cs_flow),
    .cs_xs   (cs_xs),
    .cs_s    (cs_s),
    .cs_e    (cs_e),
    .cs_abort(cs_abort),
    .cs_lbits(cs_lbits),
    .cs_seq  (cs_seq),
    .cl_keep (cl_keep),
    .cl_t    (cl_t)
);
