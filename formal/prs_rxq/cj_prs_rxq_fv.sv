// Formal wrapper of the parser RX FIFO: frame order, dropped frames and single reads.

module cj_prs_rxq_fv #(
    parameter int FIFO_AW = 4,
    parameter int DESC_AW = 1
) (
    input logic        clk,
    input logic [ 7:0] rx_tkeep,
    input logic        rx_tlast,
    input logic        rx_tuser,
    input logic        rx_tvalid,
    input logic        dsp_credit,
    input logic        dsp_wq_pop,
    input logic        pick
);

  localparam logic [63:0] MARK = 64'd1;
  localparam int VERDICT_DELAY = 3;

  localparam logic [2:0] TRK_NONE = 3'd0;
  localparam logic [2:0] TRK_IN = 3'd1;
  localparam logic [2:0] TRK_WAIT = 3'd2;
  localparam logic [2:0] TRK_KEPT = 3'd3;
  localparam logic [2:0] TRK_DROP = 3'd4;
  localparam logic [2:0] TRK_GONE = 3'd5;

  // RESET
  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  logic [ 63:0] rx_tdata;
  logic         rxq_tready;
  logic         rxq_ev_frame;
  logic         rxq_ev_crc;
  logic         rxq_ev_mac_err;
  logic         rxq_ev_overflow;
  logic [ 10:0] rxq_ev_len;
  logic         rxq_frame_start;
  logic         rxq_wq_valid;
  logic [ 63:0] rxq_wq_data;
  logic [  3:0] rxq_wq_count;
  logic         rxq_wq_last;
  logic         rxq_hdr_valid;
  logic [255:0] rxq_hdr_data;
  logic [ 10:0] rxq_hdr_len;

  cj_prs_rxq #(
      .FIFO_AW(FIFO_AW),
      .DESC_AW(DESC_AW)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rx_tdata       (rx_tdata),
      .rx_tkeep       (rx_tkeep),
      .rx_tlast       (rx_tlast),
      .rx_tuser       (rx_tuser),
      .rx_tvalid      (rx_tvalid),
      .rxq_tready     (rxq_tready),
      .rxq_ev_frame   (rxq_ev_frame),
      .rxq_ev_crc     (rxq_ev_crc),
      .rxq_ev_mac_err (rxq_ev_mac_err),
      .rxq_ev_overflow(rxq_ev_overflow),
      .rxq_ev_len     (rxq_ev_len),
      .dsp_credit     (dsp_credit),
      .rxq_frame_start(rxq_frame_start),
      .rxq_wq_valid   (rxq_wq_valid),
      .rxq_wq_data    (rxq_wq_data),
      .rxq_wq_count   (rxq_wq_count),
      .rxq_wq_last    (rxq_wq_last),
      .dsp_wq_pop     (dsp_wq_pop),
      .rxq_hdr_valid  (rxq_hdr_valid),
      .rxq_hdr_data   (rxq_hdr_data),
      .rxq_hdr_len    (rxq_hdr_len)
  );

  // ENVIRONMENT
  always @(*) begin
    if (rst_n) assume (!dsp_wq_pop || rxq_wq_valid);
  end

  wire pop = rst_n && dsp_wq_pop;
  wire pop_mark = pop && rxq_wq_data == MARK;
  wire trk_gone = pop_mark && rxq_wq_last;

  // INPUT SIDE
  // The unit never looks at payload except through the CRC, which the script
  // cuts, so two data values are enough. Every word of the tracked frame
  // carries MARK and every other word carries zero.
  wire        take = rx_tvalid && rxq_tready;
  logic       open;  // a frame is open on the bus
  logic [2:0] trk;  // state of the tracked frame
  logic [7:0] trk_words;
  logic [3:0] trk_bytes;  // bytes in its last word
  logic [7:0] kept;  // kept frames so far
  logic [7:0] kept_before;  // kept frames ahead of the tracked one
  logic [7:0] ended;  // frames received to the end
  logic [7:0] ended_before;
  logic [VERDICT_DELAY-1:0] end_pipe;  // frame ends on their way to a verdict
  logic [VERDICT_DELAY-1:0] trk_pipe;

  wire        tracked_beat = take && (open ? trk == TRK_IN : pick && trk == TRK_NONE);
  wire        verdict = rxq_ev_frame || rxq_ev_crc || rxq_ev_mac_err || rxq_ev_overflow;
  wire        trk_verdict = trk_pipe[VERDICT_DELAY-1];

  assign rx_tdata = tracked_beat ? MARK : 64'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      open        <= 1'b0;
      trk         <= TRK_NONE;
      trk_words   <= 8'd0;
      trk_bytes   <= 4'd0;
      kept        <= 8'd0;
      kept_before <= 8'd0;
      ended       <= 8'd0;
      ended_before <= 8'd0;
      end_pipe    <= '0;
      trk_pipe    <= '0;
    end else begin
      if (take) open <= !rx_tlast;
      end_pipe <= {end_pipe[VERDICT_DELAY-2:0], take && rx_tlast};
      trk_pipe <= {trk_pipe[VERDICT_DELAY-2:0], tracked_beat && rx_tlast};
      if (rxq_ev_frame) kept <= kept + 8'd1;
      if (take && rx_tlast) ended <= ended + 8'd1;

      if (tracked_beat) begin
        if (!open) ended_before <= ended;
        trk       <= rx_tlast ? TRK_WAIT : TRK_IN;
        trk_words <= trk_words + 8'd1;
        trk_bytes <= 4'(int'($countones(rx_tkeep)));
      end
      if (trk_verdict) begin
        trk         <= rxq_ev_frame ? TRK_KEPT : TRK_DROP;
        kept_before <= kept;
      end
      if (trk_gone) trk <= TRK_GONE;
    end
  end

  // OUTPUT SIDE
  logic       out_open;  // a frame is partly popped
  logic       out_trk;  // and it is the tracked one
  logic [7:0] out_words;  // tracked words popped
  logic [7:0] out_done;  // frames popped whole
  logic [7:0] out_started;


  always @(posedge clk) begin
    if (!rst_n) begin
      out_open    <= 1'b0;
      out_trk     <= 1'b0;
      out_words   <= 8'd0;
      out_done    <= 8'd0;
      out_started <= 8'd0;
    end else if (pop) begin
      out_open <= !rxq_wq_last;
      if (!out_open) begin
        out_trk     <= pop_mark;
        out_started <= out_started + 8'd1;
      end
      if (rxq_wq_last) out_done <= out_done + 8'd1;
      if (pop_mark) out_words <= out_words + 8'd1;
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (rst_n) begin
      // Exactly one verdict per frame, a fixed time after its last beat
      a_verdict : assert (verdict == end_pipe[VERDICT_DELAY-1]);
      a_verdict_one :
      assert ($countones({rxq_ev_frame, rxq_ev_crc, rxq_ev_mac_err, rxq_ev_overflow}) <= 1);

      // Only kept frames leave
      a_started : assert (8'(kept - out_started) <= 8'd128);

      if (pop) begin
        // A dropped frame is never read, the tracked frame leaves once
        a_mark_kept : assert (!pop_mark || trk == TRK_KEPT);

        // A frame leaves whole, with no words of another frame inside it
        a_whole : assert (!out_open || pop_mark == out_trk);

        // Frames leave in the order they were kept
        a_order : assert (!(pop_mark && !out_open) || out_done == kept_before);

        // With its own word count and last word size
        a_length : assert (!pop_mark || rxq_wq_last == (out_words + 8'd1 == trk_words));
        a_bytes : assert (!pop_mark || rxq_wq_count == (rxq_wq_last ? trk_bytes : 4'd8));
      end

      // Traces the bound must reach
      c_after_kept : cover (trk_gone && kept_before == 8'd1);
      c_after_drop : cover (trk_gone && ended_before != kept_before);
    end
  end

endmodule
