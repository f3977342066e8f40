// Parser dispatcher: verdict queue, flow state requests and payload realignment toward the links

module cj_prs_disp (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        rxq_frame_start,
    output wire        dsp_credit,
    input  wire        cls_valid,
    input  wire [ 1:0] cls_action,
    input  wire [ 1:0] cls_link,
    input  wire [ 5:0] cls_flow,
    input  wire [27:0] cls_pos,
    input  wire [ 7:0] cls_seg,
    input  wire [30:0] cls_seq,
    input  wire        cls_ts,
    input  wire        cls_end,
    input  wire        cls_abort,
    input  wire [ 2:0] cls_last_bits,
    input  wire [10:0] cls_pay_len,
    input  wire        cls_shift,
    input  wire        cls_align,
    input  wire        rxq_wq_valid,
    input  wire [63:0] rxq_wq_data,
    input  wire [ 3:0] rxq_wq_count,
    input  wire        rxq_wq_last,
    output wire        dsp_wq_pop,
    output wire        dsp_fl_valid,
    input  wire        flw_fl_ready,
    output wire [ 7:0] dsp_fl_gflow,
    output wire [30:0] dsp_fl_seq,
    output wire        dsp_fl_ts,
    output wire        dsp_fl_align,
    output wire        dsp_out_valid,
    input  wire        arb_out_ready,
    output wire [ 1:0] dsp_out_kind,
    output wire [ 1:0] dsp_out_link,
    output wire [63:0] dsp_out_data,
    output wire [ 3:0] dsp_out_count,
    output wire        dsp_out_first,
    output wire        dsp_out_last,
    output wire [ 5:0] dsp_out_flow,
    output wire [27:0] dsp_out_pos,
    output wire [ 7:0] dsp_out_seg,
    output wire [30:0] dsp_out_seq,
    output wire        dsp_out_end,
    output wire        dsp_out_abort,
    output wire [ 2:0] dsp_out_last_bits,
    output wire [10:0] dsp_out_len
);

  localparam [1:0] ACT_DROP = 2'd0;
  localparam [1:0] ACT_FC = 2'd1;
  localparam [1:0] ACT_PB = 2'd2;
  localparam [1:0] ACT_CM = 2'd3;

  localparam VQ_AW = 2;
  localparam [VQ_AW:0] VQ_DEPTH = 3'd4;

  // Verdict entry: action, link, flow, pos, seg, seq, ts, end, abort, last_bits, pay_len, shift, align, gflow
  localparam VW = 2 + 2 + 6 + 28 + 8 + 31 + 1 + 1 + 1 + 3 + 11 + 1 + 1 + 8;

  // Output entry: kind, link, data, count, first, last, flow, pos, seg, seq, end, abort, last_bits, pay_len
  localparam OW = 2 + 2 + 64 + 4 + 1 + 1 + 6 + 28 + 8 + 31 + 1 + 1 + 3 + 11;

  // FRAME CREDIT
  reg  [VQ_AW:0] pend;  // frames started by the reader and not yet dispatched
  wire           vq_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend <= {(VQ_AW + 1) {1'b0}};
    end else begin
      pend <= pend + {{VQ_AW{1'b0}}, rxq_frame_start} - {{VQ_AW{1'b0}}, vq_pop};
    end
  end

  assign dsp_credit = (pend < VQ_DEPTH);

  // VERDICT QUEUE
  reg [VW-1:0] vq_mem[0:3];
  reg [VQ_AW:0] vq_wr;
  reg [VQ_AW:0] vq_fl;  // next entry for the flow state
  reg [VQ_AW:0] vq_rd;  // entry being dispatched

  wire [7:0] gflow_c = {1'b0, cls_link, 5'd0} + {3'd0, cls_link, 2'd0} + {2'd0, cls_flow};

  always @(posedge clk) begin
    if (cls_valid) begin
      vq_mem[vq_wr[VQ_AW-1:0]] <= {
        cls_action,
        cls_link,
        cls_flow,
        cls_pos,
        cls_seg,
        cls_seq,
        cls_ts,
        cls_end,
        cls_abort,
        cls_last_bits,
        cls_pay_len,
        cls_shift,
        cls_align,
        gflow_c
      };
    end
  end

  // Flow state request of the entry at vq_fl
  wire [VW-1:0] fl_entry = vq_mem[vq_fl[VQ_AW-1:0]];
  wire          fl_pending = (vq_fl != vq_wr);
  wire          fl_needs = fl_entry[VW-1];  // PB and CM verdicts
  assign dsp_fl_valid = fl_pending && fl_needs;
  assign dsp_fl_seq   = fl_entry[VW-47-:31];
  assign dsp_fl_ts    = fl_entry[VW-78];
  assign dsp_fl_align = fl_entry[8];
  assign dsp_fl_gflow = fl_entry[7:0];
  wire fl_advance = fl_pending && (!fl_needs || flw_fl_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vq_wr <= {(VQ_AW + 1) {1'b0}};
      vq_fl <= {(VQ_AW + 1) {1'b0}};
      vq_rd <= {(VQ_AW + 1) {1'b0}};
    end else begin
      vq_wr <= vq_wr + {{VQ_AW{1'b0}}, cls_valid};
      vq_fl <= vq_fl + {{VQ_AW{1'b0}}, fl_advance};
      vq_rd <= vq_rd + {{VQ_AW{1'b0}}, vq_pop};
    end
  end

  // Head entry fields
  wire [VW-1:0] head = vq_mem[vq_rd[VQ_AW-1:0]];
  wire          head_ok = (vq_rd != vq_fl);
  wire [   1:0] h_action = head[VW-1-:2];
  wire [   1:0] h_link = head[VW-3-:2];
  wire [   5:0] h_flow = head[VW-5-:6];
  wire [  27:0] h_pos = head[VW-11-:28];
  wire [   7:0] h_seg = head[VW-39-:8];
  wire [  30:0] h_seq = head[VW-47-:31];
  wire          h_end = head[VW-79];
  wire          h_abort = head[VW-80];
  wire [   2:0] h_lbits = head[VW-81-:3];
  wire [  10:0] h_pay_len = head[VW-84-:11];
  wire          h_shift = head[9];

  // OUTPUT FIFO
  reg  [OW-1:0] of_mem                                       [0:1];
  reg           of_wr;
  reg           of_rd;
  reg  [   1:0] of_count;
  wire          of_space = (of_count != 2'd2);
  wire          of_pop = (of_count != 2'd0) && arb_out_ready;

  // DISPATCH
  reg           fresh;  // next cycle starts the head frame
  reg  [   1:0] widx;
  reg  [  10:0] rem;
  reg           carry_v;
  reg  [  55:0] carry;
  reg           pay_done;
  reg           words_done;
  reg           emitted;

  wire [   1:0] widx_now = fresh ? 2'd0 : widx;
  wire [  10:0] rem_now = fresh ? h_pay_len : rem;
  wire          carry_v_now = fresh ? 1'b0 : carry_v;
  wire          pay_done_now = fresh ? 1'b0 : pay_done;
  wire          words_done_now = fresh ? 1'b0 : words_done;
  wire          emitted_now = fresh ? 1'b0 : emitted;
  wire          rem_small = (rem_now < 11'd8);
  wire          rem_word = (rem_now <= 11'd8);

  reg           pop_c;
  reg           emit_c;
  reg  [  63:0] emit_data_c;
  reg  [   3:0] emit_count_c;
  reg           emit_last_c;
  reg           pay_done_c;
  reg           words_done_c;
  reg           load_carry_c;
  reg           rem_step_c;

  always @(*) begin
    pop_c        = 1'b0;
    emit_c       = 1'b0;
    emit_data_c  = rxq_wq_data;
    emit_count_c = 4'd8;
    emit_last_c  = 1'b0;
    pay_done_c   = pay_done_now;
    words_done_c = words_done_now;
    load_carry_c = 1'b0;
    rem_step_c   = 1'b0;
    if (head_ok) begin
      case (h_action)
        ACT_DROP: begin
          pay_done_c = 1'b1;
          pop_c      = rxq_wq_valid;
        end
        ACT_FC: begin
          pay_done_c   = 1'b1;
          pop_c        = rxq_wq_valid && of_space;
          emit_c       = pop_c;
          emit_count_c = rxq_wq_count;
          emit_last_c  = rxq_wq_last;
        end
        default: begin
          if (pay_done_now || (widx_now != 2'd3)) begin
            // Header words before the payload and the pad and FCS after it
            pop_c = rxq_wq_valid && !words_done_now;
          end else if (!h_shift) begin
            pop_c        = rxq_wq_valid && of_space;
            emit_c       = pop_c;
            emit_count_c = rem_word ? rem_now[3:0] : 4'd8;
            emit_last_c  = rem_word;
            pay_done_c   = pop_c && rem_word;
            rem_step_c   = pop_c;
          end else if (carry_v_now && rem_small) begin
            // The rest of the payload sits in the carry; the frame may have no word left.
            emit_c       = of_space;
            emit_data_c  = {8'd0, carry};
            emit_count_c = rem_now[3:0];
            emit_last_c  = 1'b1;
            pay_done_c   = of_space;
          end else if (carry_v_now) begin
            pop_c        = rxq_wq_valid && of_space;
            emit_c       = pop_c;
            emit_data_c  = {rxq_wq_data[7:0], carry};
            emit_last_c  = rem_word;
            pay_done_c   = pop_c && rem_word;
            load_carry_c = pop_c;
            rem_step_c   = pop_c;
          end else begin
            // First payload word, payload starts in lane 1
            pop_c        = rxq_wq_valid && (of_space || !rem_small);
            emit_c       = pop_c && rem_small;
            emit_data_c  = {8'd0, rxq_wq_data[63:8]};
            emit_count_c = rem_now[3:0];
            emit_last_c  = 1'b1;
            pay_done_c   = pop_c && rem_small;
            load_carry_c = pop_c;
          end
          if (pop_c && rxq_wq_last) begin
            words_done_c = 1'b1;
          end
        end
      endcase
      if (h_action != ACT_PB && h_action != ACT_CM && pop_c && rxq_wq_last) begin
        words_done_c = 1'b1;
      end
    end
  end

  wire finish = head_ok && pay_done_c && words_done_c;
  assign vq_pop     = finish;
  assign dsp_wq_pop = pop_c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh      <= 1'b1;
      widx       <= 2'd0;
      rem        <= 11'd0;
      carry_v    <= 1'b0;
      pay_done   <= 1'b0;
      words_done <= 1'b0;
      emitted    <= 1'b0;
    end else if (head_ok) begin
      fresh      <= finish;
      widx       <= (pop_c && (widx_now != 2'd3)) ? widx_now + 2'd1 : widx_now;
      rem        <= rem_step_c ? rem_now - 11'd8 : rem_now;
      carry_v    <= carry_v_now || load_carry_c;
      pay_done   <= pay_done_c;
      words_done <= words_done_c;
      emitted    <= emitted_now || emit_c;
    end
  end

  always @(posedge clk) begin
    if (load_carry_c) begin
      carry <= rxq_wq_data[63:8];
    end
  end

  // Output FIFO write and read
  always @(posedge clk) begin
    if (emit_c) begin
      of_mem[of_wr] <= {
        h_action,
        h_link,
        emit_data_c,
        emit_count_c,
        !emitted_now,
        emit_last_c,
        h_flow,
        h_pos,
        h_seg,
        h_seq,
        h_end,
        h_abort,
        h_lbits,
        h_pay_len
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      of_wr    <= 1'b0;
      of_rd    <= 1'b0;
      of_count <= 2'd0;
    end else begin
      of_wr    <= of_wr ^ emit_c;
      of_rd    <= of_rd ^ of_pop;
      of_count <= of_count + {1'b0, emit_c} - {1'b0, of_pop};
    end
  end

  wire [OW-1:0] of_head = of_mem[of_rd];
  assign dsp_out_valid     = (of_count != 2'd0);
  assign dsp_out_kind      = of_head[OW-1-:2];
  assign dsp_out_link      = of_head[OW-3-:2];
  assign dsp_out_data      = of_head[OW-5-:64];
  assign dsp_out_count     = of_head[OW-69-:4];
  assign dsp_out_first     = of_head[OW-73];
  assign dsp_out_last      = of_head[OW-74];
  assign dsp_out_flow      = of_head[OW-75-:6];
  assign dsp_out_pos       = of_head[OW-81-:28];
  assign dsp_out_seg       = of_head[OW-109-:8];
  assign dsp_out_seq       = of_head[OW-117-:31];
  assign dsp_out_end       = of_head[15];
  assign dsp_out_abort     = of_head[14];
  assign dsp_out_last_bits = of_head[13:11];
  assign dsp_out_len       = of_head[10:0];

endmodule
