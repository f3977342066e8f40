// Slow C&M receiver that turns HDLC frames into packet segments

module cj_hdlc_ing (
    input  wire          clk,
    input  wire          rst_n,
    // Only the bit order, segment size and frame limit are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [1023:0] reg_lcfg_b0,
    input  wire [1023:0] reg_lcfg_b1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire          trk_resync,
    input  wire          cwd_cm_valid,
    input  wire [  63:0] cwd_cm_data,
    input  wire [   3:0] cwd_cm_count,
    input  wire          cwd_cm_bank,
    output wire          hdi_valid,
    input  wire          pkt_hdi_ready,
    output wire [  63:0] hdi_data,
    output wire [   3:0] hdi_count,
    output wire          hdi_last,
    output wire          hdi_drop,
    output wire          hdi_end,
    output wire          hdi_abort,
    output wire [   2:0] hdi_last_bits,
    output wire          hdi_fseg,
    output wire          hdi_bank,
    output wire [   3:0] hdi_ev
);

  // The shared constant files define far more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FIFO_AW = 5;
  localparam FIFO_DEPTH = 1 << FIFO_AW;

  // CONFIGURATION
  // Both banks are copied into flops, because the fields reach the FIFO
  // count through the deframer and missed 575 MHz behind the port budget. The
  // bank of each byte still selects its copy in the same cycle.
  reg        hdi_msb_b0;
  reg        hdi_msb_b1;
  reg [10:0] hdi_pcm_b0;
  reg [10:0] hdi_pcm_b1;
  reg [15:0] hdi_max_b0;
  reg [15:0] hdi_max_b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdi_msb_b0 <= 1'b0;
      hdi_msb_b1 <= 1'b0;
      hdi_pcm_b0 <= 11'd0;
      hdi_pcm_b1 <= 11'd0;
      hdi_max_b0 <= 16'd0;
      hdi_max_b1 <= 16'd0;
    end else begin
      hdi_msb_b0 <= reg_lcfg_b0[CJ_LC_CM_MSB_FIRST];
      hdi_msb_b1 <= reg_lcfg_b1[CJ_LC_CM_MSB_FIRST];
      hdi_pcm_b0 <= reg_lcfg_b0[CJ_LC_PCM_LSB+:11];
      hdi_pcm_b1 <= reg_lcfg_b1[CJ_LC_PCM_LSB+:11];
      hdi_max_b0 <= reg_lcfg_b0[CJ_LC_SCM_MAX_LSB+:16];
      hdi_max_b1 <= reg_lcfg_b1[CJ_LC_SCM_MAX_LSB+:16];
    end
  end

  // BYTE FIFO
  reg  [FIFO_DEPTH*8-1:0] hdi_fifo_data;
  reg  [  FIFO_DEPTH-1:0] hdi_fifo_bank;
  reg  [     FIFO_AW-1:0] hdi_fifo_wptr;
  reg  [     FIFO_AW-1:0] hdi_fifo_rptr;
  reg  [       FIFO_AW:0] hdi_fifo_cnt;
  wire                    hdi_fifo_pop;

  wire [             3:0] hdi_in_count = (cwd_cm_count > 4'd8) ? 4'd8 : cwd_cm_count;
  wire [       FIFO_AW:0] hdi_fifo_free = FIFO_DEPTH[FIFO_AW:0] - hdi_fifo_cnt;
  wire                    hdi_overflow = cwd_cm_valid && ({2'd0, hdi_in_count} > hdi_fifo_free);
  wire                    hdi_flush = trk_resync || hdi_overflow;
  wire                    hdi_push = cwd_cm_valid && !hdi_flush;

  // Every entry picks its lane from the distance to the write pointer, so up
  // to eight bytes land in one cycle without a multi-port array.
  genvar entry;
  generate
    for (entry = 0; entry < FIFO_DEPTH; entry = entry + 1) begin : g_fifo
      wire [FIFO_AW-1:0] hdi_lane = entry[FIFO_AW-1:0] - hdi_fifo_wptr;
      always @(posedge clk) begin
        if (hdi_push && ({1'b0, hdi_lane} < {2'd0, hdi_in_count})) begin
          hdi_fifo_data[8*entry+:8] <= cwd_cm_data[8*hdi_lane[2:0]+:8];
          hdi_fifo_bank[entry]      <= cwd_cm_bank;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdi_fifo_wptr <= {FIFO_AW{1'b0}};
      hdi_fifo_rptr <= {FIFO_AW{1'b0}};
      hdi_fifo_cnt  <= {(FIFO_AW + 1) {1'b0}};
    end else if (hdi_flush) begin
      hdi_fifo_rptr <= hdi_fifo_wptr;
      hdi_fifo_cnt  <= {(FIFO_AW + 1) {1'b0}};
    end else begin
      if (hdi_push) begin
        hdi_fifo_wptr <= hdi_fifo_wptr + {1'b0, hdi_in_count};
      end
      if (hdi_fifo_pop) begin
        hdi_fifo_rptr <= hdi_fifo_rptr + 1'b1;
      end
      hdi_fifo_cnt <= hdi_fifo_cnt + (hdi_push ? {2'd0, hdi_in_count} : {(FIFO_AW + 1) {1'b0}})
          - {{FIFO_AW{1'b0}}, hdi_fifo_pop};
    end
  end

  // LINE BIT ORDER
  wire    [7:0] hdi_head_byte = hdi_fifo_data[8*hdi_fifo_rptr+:8];
  wire          hdi_head_bank = hdi_fifo_bank[hdi_fifo_rptr];
  wire          hdi_head_msb = hdi_head_bank ? hdi_msb_b1 : hdi_msb_b0;
  reg     [7:0] hdi_head_line;
  integer       bit_idx;
  always @(*) begin
    for (bit_idx = 0; bit_idx < 8; bit_idx = bit_idx + 1) begin
      hdi_head_line[bit_idx] = hdi_head_msb ? hdi_head_byte[7-bit_idx] : hdi_head_byte[bit_idx];
    end
  end

  wire hdi_head_valid = (hdi_fifo_cnt != {(FIFO_AW + 1) {1'b0}}) && !hdi_flush;
  wire hdi_head_ready;
  assign hdi_fifo_pop = hdi_head_valid && hdi_head_ready;

  // DEFRAMER
  wire       hdi_tok_valid;
  wire       hdi_tok_ready;
  wire       hdi_tok_end;
  wire [7:0] hdi_tok_byte;
  wire [1:0] hdi_tok_kind;
  wire [2:0] hdi_tok_last_bits;
  wire       hdi_tok_bank;

  cj_hdlc_rx_deframe u_deframe (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (hdi_flush),
      .in_valid     (hdi_head_valid),
      .in_ready     (hdi_head_ready),
      .in_bits      (hdi_head_line),
      .in_bank      (hdi_head_bank),
      .cfg_msb_b0   (hdi_msb_b0),
      .cfg_msb_b1   (hdi_msb_b1),
      .cfg_max_b0   (hdi_max_b0),
      .cfg_max_b1   (hdi_max_b1),
      .out_valid    (hdi_tok_valid),
      .out_ready    (hdi_tok_ready),
      .out_end      (hdi_tok_end),
      .out_byte     (hdi_tok_byte),
      .out_kind     (hdi_tok_kind),
      .out_last_bits(hdi_tok_last_bits),
      .out_bank     (hdi_tok_bank)
  );

  // SEGMENT BUFFER
  cj_hdlc_rx_seg u_seg (
      .clk          (clk),
      .rst_n        (rst_n),
      .tok_valid    (hdi_tok_valid),
      .tok_ready    (hdi_tok_ready),
      .tok_end      (hdi_tok_end),
      .tok_byte     (hdi_tok_byte),
      .tok_kind     (hdi_tok_kind),
      .tok_last_bits(hdi_tok_last_bits),
      .tok_bank     (hdi_tok_bank),
      .cfg_pcm_b0   (hdi_pcm_b0),
      .cfg_pcm_b1   (hdi_pcm_b1),
      .hdi_valid    (hdi_valid),
      .pkt_hdi_ready(pkt_hdi_ready),
      .hdi_data     (hdi_data),
      .hdi_count    (hdi_count),
      .hdi_last     (hdi_last),
      .hdi_end      (hdi_end),
      .hdi_abort    (hdi_abort),
      .hdi_last_bits(hdi_last_bits),
      .hdi_fseg     (hdi_fseg),
      .hdi_bank     (hdi_bank),
      .hdi_ev       (hdi_ev)
  );

  // Segments are buffered whole, so a failed frame that has sent nothing is
  // discarded inside the buffer and never reaches the packetizer.
  assign hdi_drop = 1'b0;

endmodule
