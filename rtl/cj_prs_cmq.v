// Slow C&M input queues of one link, one per port, read in turn toward reassembly

module cj_prs_cmq #(
    parameter DATA_AW   = 9,  // 512 words per queue
    parameter HDR_AW    = 6,  // 64 segment entries per queue
    parameter WHOLE_MAX = 48  // entries below which a segment is queued whole
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  1:0] dsp_cm_valid,
    input  wire [127:0] dsp_cm_data,
    input  wire [  7:0] dsp_cm_count,
    input  wire [  1:0] dsp_cm_first,
    input  wire [  1:0] dsp_cm_last,
    input  wire [ 21:0] dsp_cm_len,
    input  wire [ 61:0] dsp_cm_seq,
    input  wire [  1:0] dsp_cm_fseg,
    input  wire [  1:0] dsp_cm_end,
    input  wire [  1:0] dsp_cm_abort,
    input  wire [  5:0] dsp_cm_last_bits,
    output wire [  1:0] cmq_lost,
    output wire         cmq_idle,
    output wire         cmq_valid,
    input  wire         hdo_cm_ready,
    output wire [ 63:0] cmq_data,
    output wire [  3:0] cmq_count,
    output wire         cmq_first,
    output wire         cmq_last,
    output wire [ 30:0] cmq_seq,
    output wire         cmq_fseg,
    output wire         cmq_end,
    output wire         cmq_abort,
    output wire [  2:0] cmq_last_bits,
    output wire         cmq_cut
);

  localparam USED_W = DATA_AW + 1;
  localparam [USED_W-1:0] DATA_WORDS = {1'b1, {DATA_AW{1'b0}}};
  localparam [HDR_AW:0] WHOLE_LIMIT = WHOLE_MAX;

  // Entry: cut, payload length, last word index, last word count, seq, F, E, abort, last_bits
  localparam HDR_W = 1 + 11 + DATA_AW + 4 + 31 + 1 + 1 + 1 + 3;
  // Output word: data, count, first, last, seq, F, E, abort, last_bits, cut
  localparam OUT_W = 64 + 4 + 1 + 1 + 31 + 1 + 1 + 1 + 3 + 1;

  genvar q;

  // WRITE SIDE, one queue per port
  wire [          1:0] hdr_empty;
  wire [  2*HDR_W-1:0] hdr_dout;
  wire [          1:0] hdr_pop;
  wire [          1:0] rd_word;  // a data word leaves queue q
  wire [          1:0] wr_open;
  wire [     2*64-1:0] ram_rdata;
  wire [2*DATA_AW-1:0] rd_ptr_all;
  wire                 rd_ren;
  wire                 rd_q;
  wire [  DATA_AW-1:0] rd_addr;

  generate
    for (q = 0; q < 2; q = q + 1) begin : g_queue
      wire valid = dsp_cm_valid[q];
      wire first = dsp_cm_first[q];
      wire last = dsp_cm_last[q];
      wire [10:0] len = dsp_cm_len[11*q+:11];

      reg open_q;
      reg whole_q;
      reg cut_q;
      reg [DATA_AW-1:0] words_q;  // words written so far in the segment
      reg [DATA_AW-1:0] wr_ptr;
      reg [DATA_AW-1:0] rd_ptr;
      reg [USED_W-1:0] used;
      reg lost;
      wire [HDR_AW:0] hdr_count;
      wire hdr_full;

      // Decision at the first word
      wire [8:0] need = (len == 11'd0) ? 9'd1 : ({1'b0, len[10:3]} + {8'd0, (len[2:0] != 3'd0)});
      wire [USED_W-1:0] room = DATA_WORDS - used;
      wire fits = ({{(USED_W - 9) {1'b0}}, need} <= room);
      wire take_whole = (hdr_count < WHOLE_LIMIT) && fits;
      wire take_cut = !take_whole && !hdr_full;
      wire whole_now = first ? take_whole : whole_q;
      wire cut_now = first ? take_cut : cut_q;
      wire [DATA_AW-1:0] word_idx = first ? {DATA_AW{1'b0}} : words_q;
      wire wen = valid && whole_now;
      wire hdr_push = valid && last && (whole_now || cut_now);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          open_q  <= 1'b0;
          whole_q <= 1'b0;
          cut_q   <= 1'b0;
          words_q <= {DATA_AW{1'b0}};
          wr_ptr  <= {DATA_AW{1'b0}};
          used    <= {USED_W{1'b0}};
          lost    <= 1'b0;
        end else begin
          lost <= valid && first && !take_whole && !take_cut;
          if (valid) begin
            open_q  <= !last;
            whole_q <= whole_now;
            cut_q   <= cut_now;
            words_q <= word_idx + 1'b1;
          end
          if (wen) begin
            wr_ptr <= wr_ptr + 1'b1;
          end
          used <= used + {{(USED_W - 1) {1'b0}}, wen} - {{(USED_W - 1) {1'b0}}, rd_word[q]};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_ptr <= {DATA_AW{1'b0}};
        end else if (rd_word[q]) begin
          rd_ptr <= rd_ptr + 1'b1;
        end
      end

      assign wr_open[q] = open_q;
      assign cmq_lost[q] = lost;
      assign rd_ptr_all[DATA_AW*q+:DATA_AW] = rd_ptr;

      // SEGMENT ENTRIES
      cj_fifo #(
          .DW(HDR_W),
          .AW(HDR_AW)
      ) u_hdr (
          .clk(clk),
          .rst_n(rst_n),
          .clr(1'b0),
          .push(hdr_push),
          .din({
            !whole_now,
            len,
            word_idx,
            dsp_cm_count[4*q+:4],
            dsp_cm_seq[31*q+:31],
            dsp_cm_fseg[q],
            dsp_cm_end[q],
            dsp_cm_abort[q],
            dsp_cm_last_bits[3*q+:3]
          }),
          .pop(hdr_pop[q]),
          .dout(hdr_dout[HDR_W*q+:HDR_W]),
          .empty(hdr_empty[q]),
          .full(hdr_full),
          .count(hdr_count)
      );

      // DATA AREA
      cj_ram_dp #(
          .DW(64),
          .AW(DATA_AW)
      ) u_data (
          .clk  (clk),
          .wen  (wen),
          .waddr(wr_ptr),
          .wdata(dsp_cm_data[64*q+:64]),
          .ren  (rd_ren && (rd_q == q)),
          .raddr(rd_addr),
          .rdata(ram_rdata[64*q+:64])
      );

      assign rd_word[q] = rd_ren && (rd_q == q);
    end
  endgenerate

  // ARBITER
  // The output FIFO has four places, and a read is issued only while the
  // FIFO and the read in flight leave one free.
  reg                rd_busy;
  reg                rd_sel;
  reg                prefer;
  reg  [DATA_AW-1:0] rd_idx;
  reg  [  HDR_W-1:0] rd_hdr;
  reg                s1_valid;
  reg                s1_sel;
  reg                s1_first;
  reg                s1_last;
  wire [        2:0] of_count;
  wire               of_empty;
  wire               of_push = s1_valid;
  wire               of_pop = !of_empty && hdo_cm_ready;

  wire               pick = !rd_busy && (hdr_empty != 2'b11);
  wire               pick_q = hdr_empty[prefer] ? !prefer : prefer;
  wire               hdr_cut = rd_hdr[HDR_W-1];
  wire [       10:0] hdr_len = rd_hdr[HDR_W-2-:11];
  wire [DATA_AW-1:0] hdr_last_idx = rd_hdr[HDR_W-13-:DATA_AW];
  wire [        3:0] hdr_last_count = rd_hdr[HDR_W-13-DATA_AW-:4];
  wire [       36:0] hdr_fields = rd_hdr[36:0];  // seq, F, E, abort, last_bits
  wire               out_room = ({1'b0, of_count} + {3'd0, s1_valid}) < 4'd4;
  wire               issue = rd_busy && out_room;
  wire               issue_last = hdr_cut || (rd_idx == hdr_last_idx);

  assign rd_ren  = issue && !hdr_cut;
  assign rd_q    = rd_sel;
  assign rd_addr = rd_sel ? rd_ptr_all[DATA_AW+:DATA_AW] : rd_ptr_all[0+:DATA_AW];
  assign hdr_pop = {pick && pick_q, pick && !pick_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy  <= 1'b0;
      rd_sel   <= 1'b0;
      prefer   <= 1'b0;
      rd_idx   <= {DATA_AW{1'b0}};
      s1_valid <= 1'b0;
      s1_sel   <= 1'b0;
      s1_first <= 1'b0;
      s1_last  <= 1'b0;
    end else begin
      s1_valid <= issue;
      if (pick) begin
        rd_busy <= 1'b1;
        rd_sel  <= pick_q;
        prefer  <= !pick_q;
        rd_idx  <= {DATA_AW{1'b0}};
      end else if (issue) begin
        rd_busy <= !issue_last;
        rd_idx  <= rd_idx + 1'b1;
      end
      if (issue) begin
        s1_sel   <= rd_sel;
        s1_first <= (rd_idx == {DATA_AW{1'b0}});
        s1_last  <= issue_last;
      end
    end
  end

  // Entries are picked only between segments, so the header of the word in
  // flight is still the one held here
  always @(posedge clk) begin
    if (pick) begin
      rd_hdr <= pick_q ? hdr_dout[HDR_W+:HDR_W] : hdr_dout[0+:HDR_W];
    end
  end

  // OUTPUT FIFO
  wire [63:0] s1_data = hdr_cut ? {53'd0, hdr_len} : (s1_sel ? ram_rdata[127:64] : ram_rdata[63:0]);
  wire [3:0] s1_count = hdr_cut ? 4'd0 : (s1_last ? hdr_last_count : 4'd8);
  wire [OUT_W-1:0] of_dout;

  cj_fifo #(
      .DW(OUT_W),
      .AW(2)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .clr  (1'b0),
      .push (of_push),
      .din  ({s1_data, s1_count, s1_first, s1_last, hdr_fields, hdr_cut}),
      .pop  (of_pop),
      .dout (of_dout),
      .empty(of_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // Reads are issued against the count, so the FIFO never overfills
      .full (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count(of_count)
  );

  assign cmq_valid = !of_empty;
  assign cmq_data = of_dout[OUT_W-1-:64];
  assign cmq_count = of_dout[OUT_W-65-:4];
  assign cmq_first = of_dout[OUT_W-69];
  assign cmq_last = of_dout[OUT_W-70];
  assign cmq_seq = of_dout[OUT_W-71-:31];
  assign cmq_fseg = of_dout[6];
  assign cmq_end = of_dout[5];
  assign cmq_abort = of_dout[4];
  assign cmq_last_bits = of_dout[3:1];
  assign cmq_cut = of_dout[0];

  assign cmq_idle = (hdr_empty == 2'b11) && (wr_open == 2'b00) && !rd_busy && !s1_valid && of_empty;

endmodule
