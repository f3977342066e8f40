// Builder frame assembly: control word bytes and the scattered IQ area packed into a frame slot.

module cj_bld_asm #(
    parameter SLOT_W = 2  // frame slot index bits, 1 to 3
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              tl_active,
    input  wire              pf_job_valid,
    input  wire [      39:0] pf_job,
    input  wire [       4:0] cfg_cwb_b0,
    input  wire [       4:0] cfg_cwb_b1,
    input  wire [     159:0] cfg_sync_b0,
    input  wire [     159:0] cfg_sync_b1,
    input  wire              cr_accept,
    input  wire              pob_cr_valid,
    input  wire [      63:0] pob_cr_data,
    input  wire              pob_cr_last,
    input  wire              pob_cr_hit,
    output wire              asm_cr_credit,
    input  wire              axs_iq_valid,
    output wire              bld_iq_ready,
    input  wire [      63:0] axs_iq_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // The word count is known from the word width, so last is only checked by assertions
    input  wire              axs_iq_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       7:0] hdo_byte,
    output wire              bld_cm_take,
    output wire              asm_wen_even,
    output wire              asm_wen_odd,
    output wire [SLOT_W+4:0] asm_waddr,
    output wire [      63:0] asm_wdata,
    output wire              asm_done,
    output wire [       3:0] asm_done_tag,
    output wire              asm_cr_idle
);

  // Shared constant headers, of which this unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "cj_bld_funcs.vh"

  localparam [1:0] A_IDLE = 2'd0;
  localparam [1:0] A_CW = 2'd1;
  localparam [1:0] A_EMIT = 2'd2;
  localparam [1:0] A_IQ = 2'd3;
  localparam CR_W = 65;
  localparam [2:0] CR_LIMIT = 3'd2;  // two answers of three words fit the queue

  function [63:0] lane_mask;
    input [3:0] nbytes;
    integer b;
    begin
      lane_mask = 64'd0;
      for (b = 0; b < 8; b = b + 1) begin
        lane_mask[8*b+:8] = (b < nbytes) ? 8'hff : 8'h00;
      end
    end
  endfunction

  // JOB QUEUE
  wire        job_empty;
  wire [39:0] job_head;
  wire        job_pop;

  cj_fifo #(
      .DW(40),
      .AW(SLOT_W)
  ) u_job_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .clr  (!tl_active),
      .push (pf_job_valid),
      .din  (pf_job),
      .pop  (job_pop),
      .dout (job_head),
      .empty(job_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // One job per frame slot, so the queue never fills
      .full (),
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // CONTROL BYTE ANSWERS
  wire            cr_empty;
  wire [CR_W-1:0] cr_head;
  wire            cr_pop;
  reg  [     2:0] cr_outstanding;

  cj_fifo #(
      .DW(CR_W),
      .AW(3)
  ) u_cr_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .clr  (1'b0),
      .push (pob_cr_valid),
      .din  ({pob_cr_last, pob_cr_hit ? pob_cr_data : 64'd0}),
      .pop  (cr_pop),
      .dout (cr_head),
      .empty(cr_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // The outstanding request limit keeps the queue from filling
      .full (),
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_outstanding <= 3'd0;
    end else begin
      cr_outstanding <= cr_outstanding + {2'd0, cr_accept} -
                        {2'd0, (cr_pop && !cr_empty && cr_head[CR_W-1])};
    end
  end

  assign asm_cr_credit = (cr_outstanding < CR_LIMIT);
  assign asm_cr_idle   = (cr_outstanding == 3'd0) && cr_empty;

  // JOB REGISTERS
  reg  [  1:0] a_state;
  reg          a_cb;
  reg  [  3:0] a_class;
  reg  [  4:0] a_yfirst;
  reg  [  4:0] a_ylast;
  reg  [ 11:0] a_bfn;
  reg  [  7:0] a_hfn;
  reg  [  3:0] a_tag;
  reg  [  4:0] a_cwb;
  reg  [159:0] a_sync;
  reg  [  4:0] a_y;
  reg  [  1:0] a_part;
  reg  [  5:0] a_iq_word;
  reg  [159:0] a_cw;

  wire [  4:0] job_cwb;
  wire [  8:0] job_iq_bytes;
  wire [  5:0] job_iq_last;
  wire [  3:0] job_iq_tail;
  wire [  1:0] job_chunks_m1;
  reg  [  5:0] a_iq_last;
  reg  [  3:0] a_iq_tail;
  reg  [  1:0] a_chunks_m1;
  wire [ 19:0] a_range;
  wire [159:0] a_range_bits;
  wire [159:0] a_cw_masked;
  wire [  5:0] a_cr_pos;
  wire [159:0] a_cr_placed;
  wire         a_chunk_last;
  wire [  4:0] a_chunk_left;
  wire [  3:0] a_chunk_bytes;
  wire         a_iq_take;
  wire         a_iq_last_word;

  assign job_cwb       = cwb_clamp(job_head[38] ? cfg_cwb_b1 : cfg_cwb_b0);
  assign job_pop       = tl_active && (a_state == A_IDLE) && !job_empty;

  assign job_iq_bytes  = {job_cwb, 4'b0000} - {4'b0000, job_cwb};
  assign job_iq_last   = job_iq_bytes[8:3] - {5'd0, (job_iq_bytes[2:0] == 3'd0)};
  assign job_iq_tail   = (job_iq_bytes[2:0] == 3'd0) ? 4'd8 : {1'b0, job_iq_bytes[2:0]};
  assign job_chunks_m1 = job_cwb[4:3] - {1'b0, (job_cwb[2:0] == 3'd0)};

  assign a_range       = ({20{1'b1}} << a_yfirst) & ~(({20{1'b1}} << a_ylast) << 1);
  genvar y;
  generate
    for (y = 0; y < CJ_CWB_MAX; y = y + 1) begin : g_range
      assign a_range_bits[8*y+:8] = {8{a_range[y] && (a_ylast >= a_yfirst)}};
    end
  endgenerate
  assign a_cw_masked    = a_cw & a_range_bits;

  assign a_cr_pos       = {1'b0, a_yfirst} + {1'b0, a_part, 3'b000};
  assign a_cr_placed    = {96'd0, cr_head[63:0]} << {a_cr_pos, 3'b000};

  assign a_chunk_left   = a_cwb - {a_part, 3'b000};
  assign a_chunk_bytes  = (a_chunk_left[4:3] != 2'd0) ? 4'd8 : {1'b0, a_chunk_left[2:0]};
  assign a_chunk_last   = (a_part == a_chunks_m1);

  assign a_iq_take      = (a_state == A_IQ) && axs_iq_valid;
  assign a_iq_last_word = (a_iq_word == a_iq_last);

  assign bld_cm_take    = tl_active && (a_state == A_CW) && (a_class == CJ_CLS_SCM);
  assign cr_pop         = !tl_active || ((a_state == A_CW) && a_cb);
  assign bld_iq_ready   = !tl_active || (a_state == A_IQ);

  // CONTROL WORD AND STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_state     <= A_IDLE;
      a_cb        <= 1'b0;
      a_class     <= CJ_CLS_NONE;
      a_yfirst    <= 5'd0;
      a_ylast     <= 5'd0;
      a_bfn       <= 12'd0;
      a_hfn       <= 8'd0;
      a_tag       <= 4'd0;
      a_cwb       <= 5'd1;
      a_iq_last   <= 6'd0;
      a_iq_tail   <= 4'd8;
      a_chunks_m1 <= 2'd0;
      a_sync      <= 160'd0;
      a_y         <= 5'd0;
      a_part      <= 2'd0;
      a_iq_word   <= 6'd0;
      a_cw        <= 160'd0;
    end else if (!tl_active) begin
      a_state <= A_IDLE;
    end else begin
      case (a_state)
        A_IDLE: begin
          if (!job_empty) begin
            a_state     <= A_CW;
            a_cb        <= job_head[39];
            a_class     <= job_head[37:34];
            a_yfirst    <= job_head[33:29];
            a_ylast     <= job_head[28:24];
            a_bfn       <= job_head[23:12];
            a_hfn       <= job_head[11:4];
            a_tag       <= job_head[3:0];
            a_cwb       <= job_cwb;
            a_iq_last   <= job_iq_last;
            a_iq_tail   <= job_iq_tail;
            a_chunks_m1 <= job_chunks_m1;
            a_sync      <= job_head[38] ? cfg_sync_b1 : cfg_sync_b0;
            a_y         <= job_head[33:29];
            a_part      <= 2'd0;
            a_iq_word   <= 6'd0;
            a_cw        <= 160'd0;
          end
        end
        A_CW: begin
          if (a_cb) begin
            if (!cr_empty) begin
              a_cw   <= a_cw | a_cr_placed;
              a_part <= a_part + 2'd1;
              if (cr_head[CR_W-1]) begin
                a_state <= A_EMIT;
                a_part  <= 2'd0;
              end
            end
          end else begin
            case (a_class)
              CJ_CLS_SYNC: begin
                a_cw    <= a_sync;
                a_state <= A_EMIT;
              end
              CJ_CLS_HFN: begin
                a_cw    <= {CJ_CWB_MAX{a_hfn}};
                a_state <= A_EMIT;
              end
              CJ_CLS_BFN_LO: begin
                a_cw    <= {CJ_CWB_MAX{a_bfn[7:0]}};
                a_state <= A_EMIT;
              end
              CJ_CLS_BFN_HI: begin
                a_cw    <= {CJ_CWB_MAX{4'd0, a_bfn[11:8]}};
                a_state <= A_EMIT;
              end
              CJ_CLS_SCM: begin
                a_cw[{a_y, 3'b000}+:8] <= hdo_byte;
                a_y <= a_y + 5'd1;
                if (a_y >= a_ylast) begin
                  a_state <= A_EMIT;
                end
              end
              default: begin
                a_state <= A_EMIT;
              end
            endcase
          end
        end
        A_EMIT: begin
          a_part <= a_part + 2'd1;
          if (a_chunk_last) begin
            a_state <= A_IQ;
          end
        end
        default: begin
          if (axs_iq_valid) begin
            a_iq_word <= a_iq_word + 6'd1;
            if (a_iq_last_word) begin
              a_state <= A_IDLE;
            end
          end
        end
      endcase
    end
  end

  // BYTE PACKER INPUT
  wire        pk_in_valid;
  wire [63:0] pk_in_data;
  wire [ 3:0] pk_in_bytes;
  wire        pk_in_first;
  wire        pk_in_end;

  assign pk_in_valid = tl_active && ((a_state == A_EMIT) || a_iq_take);
  assign pk_in_first = (a_state == A_EMIT) && (a_part == 2'd0);
  assign pk_in_end = a_iq_take && a_iq_last_word;
  assign pk_in_data  = ((a_state == A_EMIT) ? a_cw_masked[{a_part, 6'd0}+:64] : axs_iq_data) &
                       lane_mask(
      pk_in_bytes
  );
  assign pk_in_bytes = (a_state == A_EMIT) ? a_chunk_bytes : (a_iq_last_word ? a_iq_tail : 4'd8);

  // BYTE PACKER, aligned frame words into the slot
  reg  [      63:0] pk_carry;
  reg  [       2:0] pk_count;
  reg  [       5:0] pk_word;
  reg               pk_wen_q;
  reg  [SLOT_W+4:0] pk_waddr_q;
  reg               pk_odd_q;
  reg  [      63:0] pk_wdata_q;
  reg               pk_done_q;
  reg  [       3:0] pk_tag_q;

  wire [       2:0] pk_base_count;
  wire [      63:0] pk_base_carry;
  wire [       5:0] pk_base_word;
  wire [     127:0] pk_merged;
  wire [       3:0] pk_total;

  assign pk_base_count = pk_in_first ? 3'd0 : pk_count;
  assign pk_base_carry = pk_in_first ? 64'd0 : pk_carry;
  assign pk_base_word  = pk_in_first ? 6'd0 : pk_word;
  assign pk_merged     = ({64'd0, pk_in_data} << {pk_base_count, 3'b000}) | {64'd0, pk_base_carry};
  assign pk_total      = {1'b0, pk_base_count} + pk_in_bytes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_carry   <= 64'd0;
      pk_count   <= 3'd0;
      pk_word    <= 6'd0;
      pk_wen_q   <= 1'b0;
      pk_waddr_q <= {(SLOT_W + 5) {1'b0}};
      pk_odd_q   <= 1'b0;
      pk_wdata_q <= 64'd0;
      pk_done_q  <= 1'b0;
      pk_tag_q   <= 4'd0;
    end else begin
      pk_wen_q  <= 1'b0;
      pk_done_q <= 1'b0;
      if (pk_in_valid) begin
        if (pk_total[3]) begin
          pk_carry   <= pk_merged[127:64];
          pk_count   <= pk_total[2:0];
          pk_word    <= pk_base_word + 6'd1;
          pk_wen_q   <= 1'b1;
          pk_waddr_q <= {a_tag[SLOT_W-1:0], pk_base_word[5:1]};
          pk_odd_q   <= pk_base_word[0];
          pk_wdata_q <= pk_merged[63:0];
          pk_done_q  <= pk_in_end;
          pk_tag_q   <= a_tag;
        end else begin
          pk_carry <= pk_merged[63:0];
          pk_count <= pk_total[2:0];
          pk_word  <= pk_base_word;
        end
      end
    end
  end

  assign asm_wen_even = pk_wen_q && !pk_odd_q;
  assign asm_wen_odd  = pk_wen_q && pk_odd_q;
  assign asm_waddr    = pk_waddr_q;
  assign asm_wdata    = pk_wdata_q;
  assign asm_done     = pk_done_q;
  assign asm_done_tag = pk_tag_q;

endmodule
