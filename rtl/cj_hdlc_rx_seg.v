// Segment buffer of the slow C&M receiver, releases whole segments

module cj_hdlc_rx_seg #(
    parameter AW = 8  // segment buffer of 2 KB in 64-bit words
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        tok_valid,
    output wire        tok_ready,
    input  wire        tok_end,
    input  wire [ 7:0] tok_byte,
    input  wire [ 1:0] tok_kind,
    input  wire [ 2:0] tok_last_bits,
    input  wire        tok_bank,
    input  wire [10:0] cfg_pcm_b0,
    input  wire [10:0] cfg_pcm_b1,
    output wire        hdi_valid,
    input  wire        pkt_hdi_ready,
    output wire [63:0] hdi_data,
    output wire [ 3:0] hdi_count,
    output wire        hdi_last,
    output wire        hdi_end,
    output wire        hdi_abort,
    output wire [ 2:0] hdi_last_bits,
    output wire        hdi_fseg,
    output wire        hdi_bank,
    output wire [ 3:0] hdi_ev
);

  localparam [1:0] KIND_GOOD = 2'd0;

  localparam [AW:0] WORDS = {1'b1, {AW{1'b0}}};
  localparam [10:0] PCM_MIN = 11'd8;
  localparam [10:0] PCM_MAX = 11'd1500;
  localparam DQ_AW = 3;
  localparam DQ_DEPTH = 1 << DQ_AW;
  localparam DQ_W = AW + 19;
  localparam OQ_AW = 2;
  localparam OQ_DEPTH = 1 << OQ_AW;
  localparam OQ_W = 76;

  // SEGMENT STATE
  reg [63:0] sg_acc;
  reg [2:0] sg_lane;
  reg [AW-1:0] sg_wptr;
  reg [AW-1:0] sg_start;
  reg [10:0] sg_bytes;
  reg [7:0] sg_words;
  reg [3:0] sg_lastcnt;
  reg sg_full;
  reg sg_sent;
  reg [AW:0] sg_used;

  wire [10:0] sg_pcm_raw = tok_bank ? cfg_pcm_b1 : cfg_pcm_b0;
  wire [    10:0] sg_pcm = (sg_pcm_raw < PCM_MIN) ? PCM_MIN :
                           (sg_pcm_raw > PCM_MAX) ? PCM_MAX : sg_pcm_raw;

  // DESCRIPTOR QUEUE
  reg [DQ_W-1:0] dq_mem[0:DQ_DEPTH-1];
  reg [DQ_AW-1:0] dq_wptr;
  reg [DQ_AW-1:0] dq_rptr;
  reg [DQ_AW:0] dq_cnt;
  wire dq_full = (dq_cnt == DQ_DEPTH[DQ_AW:0]);
  wire dq_pop;

  // TOKEN HANDLING
  wire [10:0] sg_bytes_eff = sg_full ? 11'd0 : sg_bytes;
  wire sg_seg_done = (sg_bytes_eff + 11'd1 == sg_pcm);
  wire sg_good = (tok_kind == KIND_GOOD);
  wire sg_flush_word = !sg_full && (sg_lane != 3'd0);
  wire sg_keep = sg_good || sg_sent;

  reg sg_wr;
  reg [63:0] sg_wdata;
  reg sg_push;
  reg [DQ_W-1:0] sg_desc;
  reg sg_rewind;
  reg [63:0] sg_acc_byte;
  always @(*) begin
    sg_acc_byte = sg_acc;
    sg_acc_byte[8*sg_lane+:8] = tok_byte;
  end

  always @(*) begin
    sg_wr     = 1'b0;
    sg_wdata  = sg_acc_byte;
    sg_push   = 1'b0;
    sg_desc   = {sg_start, sg_words, sg_lastcnt, 1'b0, 1'b0, 3'd0, tok_bank, !sg_sent};
    sg_rewind = 1'b0;
    if (tok_valid) begin
      if (!tok_end) begin
        sg_wr   = (sg_lane == 3'd7) || sg_seg_done;
        sg_push = sg_full;
      end else if (sg_keep) begin
        sg_wr = sg_flush_word;
        sg_wdata = sg_acc;
        sg_push = 1'b1;
        sg_desc = {
          sg_start,
          sg_words + {7'd0, sg_flush_word},
          sg_flush_word ? {1'b0, sg_lane} : sg_lastcnt,
          1'b1,
          !sg_good,
          tok_last_bits,
          tok_bank,
          !sg_sent
        };
      end else begin
        sg_rewind = 1'b1;
      end
    end
  end

  wire sg_stall = (sg_wr && (sg_used == WORDS)) || (sg_push && dq_full);
  assign tok_ready = !sg_stall;
  wire sg_fire = tok_valid && !sg_stall;

  // READER
  reg [AW-1:0] rd_idx;
  reg rd_v_s1;
  reg [11:0] rd_tag_s1;
  wire [2:0] oq_cnt;
  wire oq_pop;
  wire [DQ_W-1:0] dq_head = dq_mem[dq_rptr];
  wire [AW-1:0] dq_start = dq_head[DQ_W-1-:AW];
  wire [7:0] dq_words = dq_head[18:11];
  wire [3:0] dq_lastcnt = dq_head[10:7];
  wire dq_last_word = (rd_idx + 8'd1 == dq_words);
  wire          rd_issue = (dq_cnt != {(DQ_AW + 1) {1'b0}})
      && ({1'b0, oq_cnt} + {3'd0, rd_v_s1} < OQ_DEPTH[3:0]);
  wire [AW-1:0] rd_addr = dq_start + rd_idx;
  wire [63:0] rd_data;
  assign dq_pop = rd_issue && dq_last_word;

  // WORD COUNT IN THE BUFFER
  wire [AW:0] sg_used_next = sg_used + {{AW{1'b0}}, sg_fire && sg_wr}
      - {{AW{1'b0}}, rd_issue} - ((sg_fire && sg_rewind) ? {1'b0, sg_words} : {(AW + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sg_lane    <= 3'd0;
      sg_wptr    <= {AW{1'b0}};
      sg_start   <= {AW{1'b0}};
      sg_bytes   <= 11'd0;
      sg_words   <= 8'd0;
      sg_lastcnt <= 4'd8;
      sg_full    <= 1'b0;
      sg_sent    <= 1'b0;
      sg_used    <= {(AW + 1) {1'b0}};
    end else begin
      sg_used <= sg_used_next;
      if (sg_fire && !tok_end) begin
        if (sg_full) begin
          sg_start <= sg_wptr;
          sg_sent  <= 1'b1;
        end
        sg_full  <= sg_seg_done;
        sg_bytes <= sg_bytes_eff + 11'd1;
        if (sg_wr) begin
          sg_wptr    <= sg_wptr + 1'b1;
          sg_lane    <= 3'd0;
          sg_lastcnt <= {1'b0, sg_lane} + 4'd1;
          sg_words   <= (sg_full ? 8'd0 : sg_words) + 8'd1;
        end else begin
          sg_lane  <= sg_lane + 3'd1;
          sg_words <= sg_full ? 8'd0 : sg_words;
        end
      end else if (sg_fire) begin
        sg_start   <= sg_rewind ? sg_start : (sg_wptr + {{(AW - 1) {1'b0}}, sg_flush_word});
        sg_wptr    <= sg_rewind ? sg_start : (sg_wptr + {{(AW - 1) {1'b0}}, sg_flush_word});
        sg_lane    <= 3'd0;
        sg_bytes   <= 11'd0;
        sg_words   <= 8'd0;
        sg_lastcnt <= 4'd8;
        sg_full    <= 1'b0;
        sg_sent    <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (sg_fire && !tok_end) begin
      sg_acc <= sg_acc_byte;
    end
  end

  // SEGMENT RAM
  cj_ram_dp #(
      .DW(64),
      .AW(AW)
  ) u_ram (
      .clk  (clk),
      .wen  (sg_fire && sg_wr),
      .waddr(sg_wptr),
      .wdata(sg_wdata),
      .ren  (rd_issue),
      .raddr(rd_addr),
      .rdata(rd_data)
  );

  // DESCRIPTOR QUEUE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_wptr <= {DQ_AW{1'b0}};
      dq_rptr <= {DQ_AW{1'b0}};
      dq_cnt  <= {(DQ_AW + 1) {1'b0}};
    end else begin
      if (sg_fire && sg_push) begin
        dq_wptr <= dq_wptr + 1'b1;
      end
      if (dq_pop) begin
        dq_rptr <= dq_rptr + 1'b1;
      end
      dq_cnt <= dq_cnt + {{DQ_AW{1'b0}}, sg_fire && sg_push} - {{DQ_AW{1'b0}}, dq_pop};
    end
  end

  always @(posedge clk) begin
    if (sg_fire && sg_push) begin
      dq_mem[dq_wptr] <= sg_desc;
    end
  end

  // READ PIPELINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_idx  <= {AW{1'b0}};
      rd_v_s1 <= 1'b0;
    end else begin
      rd_v_s1 <= rd_issue;
      if (rd_issue) begin
        rd_idx <= dq_last_word ? {AW{1'b0}} : rd_idx + 1'b1;
      end
    end
  end

  // Tag: last, count, end, abort, last_bits, bank, first segment
  always @(posedge clk) begin
    if (rd_issue) begin
      rd_tag_s1 <= {
        dq_last_word,
        dq_last_word ? dq_lastcnt : 4'd8,
        dq_last_word & dq_head[6],
        dq_last_word & dq_head[5],
        dq_last_word ? dq_head[4:2] : 3'd0,
        dq_head[1],
        dq_head[0]
      };
    end
  end

  // OUTPUT QUEUE
  wire [OQ_W-1:0] oq_head;
  wire            oq_empty;
  assign oq_pop = hdi_valid && pkt_hdi_ready;

  cj_fifo #(
      .DW(OQ_W),
      .AW(OQ_AW)
  ) u_oq (
      .clk  (clk),
      .rst_n(rst_n),
      .clr  (1'b0),
      .push (rd_v_s1),
      .din  ({rd_tag_s1, rd_data}),
      .pop  (oq_pop),
      .dout (oq_head),
      .empty(oq_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // The reader issues only with room for the word in flight
      .full (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count(oq_cnt)
  );

  assign hdi_valid     = !oq_empty;
  assign hdi_data      = oq_head[63:0];
  assign hdi_fseg      = oq_head[64];
  assign hdi_bank      = oq_head[65];
  assign hdi_last_bits = oq_head[68:66];
  assign hdi_abort     = oq_head[69];
  assign hdi_end       = oq_head[70];
  assign hdi_count     = oq_head[74:71];
  assign hdi_last      = oq_head[75];

  // EVENTS
  reg [3:0] sg_ev;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sg_ev <= 4'd0;
    end else begin
      sg_ev <= 4'd0;
      if (sg_fire && tok_end) begin
        sg_ev[tok_kind] <= 1'b1;
      end
    end
  end
  assign hdi_ev = sg_ev;

endmodule
