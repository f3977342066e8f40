// Slow C&M transmit line: body fetch, FCS, bit stuffing, flags and line bytes

module cj_hdlc_tx_line #(
    parameter RING_AW = 12  // byte address of the reassembly ring
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               cfg_msb,
    input  wire               dq_valid,
    input  wire [RING_AW-1:0] dq_base,
    input  wire [  RING_AW:0] dq_len,
    input  wire [        2:0] dq_last_bits,
    input  wire [  RING_AW:0] dq_free,
    output wire               dq_pop,
    output wire               rd_en,
    output wire [RING_AW-1:0] rd_addr,
    input  wire [        7:0] rd_data,
    output wire               free_valid,
    output wire [  RING_AW:0] free_len,
    output wire [        7:0] hdo_byte,
    input  wire               bld_cm_take,
    input  wire               flush,
    output wire               busy,
    output wire               sent
);

  localparam [1:0] PH_FLAG = 2'd0;
  localparam [1:0] PH_BODY = 2'd1;
  localparam [1:0] PH_FCS = 2'd2;
  localparam [7:0] FLAG = 8'h7E;
  localparam [4:0] FCS_BITS = 5'd16;
  localparam [2:0] RUN_MAX = 3'd5;
  localparam LQ_AW = 5;
  localparam [LQ_AW:0] LQ_LIMIT = 6'd29;

  // FETCH
  reg ft_active;
  reg [RING_AW-1:0] ft_ptr;
  reg [RING_AW:0] ft_left;
  reg [RING_AW:0] ft_free;
  reg [2:0] ft_lbits;
  reg ft_msb;
  reg ft_first;
  reg rd_v_s1;
  reg rd_last_s1;
  reg rd_first_s1;
  reg [1:0] bq_cnt;
  wire bq_pop;
  reg [1:0] g_phase;

  wire ft_start = !ft_active && dq_valid && (g_phase == PH_FLAG) && (bq_cnt == 2'd0) && !rd_v_s1;
  wire ft_issue = ft_active && ({1'b0, bq_cnt} + {2'd0, rd_v_s1} < 3'd2);
  wire ft_last = (ft_left == {{RING_AW{1'b0}}, 1'b1});
  assign dq_pop     = ft_start;
  assign rd_en      = ft_issue;
  assign rd_addr    = ft_ptr;
  assign free_valid = ft_issue && ft_last;
  assign free_len   = ft_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ft_active   <= 1'b0;
      ft_ptr      <= {RING_AW{1'b0}};
      ft_left     <= {(RING_AW + 1) {1'b0}};
      ft_free     <= {(RING_AW + 1) {1'b0}};
      ft_lbits    <= 3'd0;
      ft_msb      <= 1'b0;
      ft_first    <= 1'b0;
      rd_v_s1     <= 1'b0;
      rd_last_s1  <= 1'b0;
      rd_first_s1 <= 1'b0;
    end else if (flush) begin
      ft_active <= 1'b0;
      ft_first  <= 1'b0;
      rd_v_s1   <= 1'b0;
    end else begin
      rd_v_s1 <= ft_issue;
      if (ft_issue) begin
        rd_last_s1  <= ft_last;
        rd_first_s1 <= ft_first;
      end
      if (ft_start) begin
        ft_active <= (dq_len != {(RING_AW + 1) {1'b0}});
        ft_ptr    <= dq_base;
        ft_left   <= dq_len;
        ft_free   <= dq_free;
        ft_lbits  <= dq_last_bits;
        ft_msb    <= cfg_msb;
        ft_first  <= 1'b1;
      end else if (ft_issue) begin
        ft_active <= !ft_last;
        ft_ptr    <= ft_ptr + {{(RING_AW - 1) {1'b0}}, 1'b1};
        ft_left   <= ft_left - {{RING_AW{1'b0}}, 1'b1};
        ft_first  <= 1'b0;
      end
    end
  end

  // UNPACK AND FCS
  // A last byte of n bits holds them at the top, first bit at bit 8-n in
  // LSB-first mode and at bit 7 in MSB-first mode. The bit order is taken at
  // the frame start, so a bank switch never splits a frame.
  wire [3:0] up_n = (rd_last_s1 && (ft_lbits != 3'd0)) ? {1'b0, ft_lbits} : 4'd8;
  reg  [7:0] up_rev;
  integer    bit_idx;
  always @(*) begin
    for (bit_idx = 0; bit_idx < 8; bit_idx = bit_idx + 1) begin
      up_rev[bit_idx] = rd_data[7-bit_idx];
    end
  end
  wire [ 7:0] up_bits = ft_msb ? up_rev : (rd_data >> (4'd8 - up_n));

  reg  [15:0] fc_crc;
  reg  [15:0] fc_fcs;
  wire [15:0] fc_crc_in = rd_first_s1 ? 16'hFFFF : fc_crc;
  wire [15:0] fc_crc_next;

  cj_crc16_d8 u_crc (
      .crc_in (fc_crc_in),
      .bits   (up_bits),
      .count  (up_n),
      .crc_out(fc_crc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_crc <= 16'hFFFF;
      fc_fcs <= 16'd0;
    end else if (rd_v_s1) begin
      fc_crc <= fc_crc_next;
      if (rd_last_s1) begin
        fc_fcs <= ~fc_crc_next;
      end
    end
  end

  // BODY BYTE QUEUE
  reg  [12:0] bq_mem                    [0:1];
  reg         bq_wptr;
  reg         bq_rptr;
  wire [12:0] bq_head = bq_mem[bq_rptr];
  wire [ 7:0] bq_u = bq_head[7:0];
  wire [ 3:0] bq_n = bq_head[11:8];
  wire        bq_last = bq_head[12];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bq_wptr <= 1'b0;
      bq_rptr <= 1'b0;
      bq_cnt  <= 2'd0;
    end else if (flush) begin
      bq_wptr <= 1'b0;
      bq_rptr <= 1'b0;
      bq_cnt  <= 2'd0;
    end else begin
      if (rd_v_s1) begin
        bq_wptr <= ~bq_wptr;
      end
      if (bq_pop) begin
        bq_rptr <= ~bq_rptr;
      end
      bq_cnt <= bq_cnt + {1'b0, rd_v_s1} - {1'b0, bq_pop};
    end
  end

  always @(posedge clk) begin
    if (rd_v_s1) begin
      bq_mem[bq_wptr] <= {rd_last_s1, up_n, up_bits};
    end
  end

  // BIT GENERATOR, two line bits per cycle
  reg     [    4:0] g_idx;
  reg     [    2:0] g_ones;
  reg     [    8:0] lb_acc;
  reg     [    3:0] lb_fill;
  reg     [LQ_AW:0] lq_cnt;
  wire              g_run = (lq_cnt <= LQ_LIMIT);

  reg               st_v1;
  reg               st_b1;
  reg               st_v2;
  reg               st_b2;
  reg               st_pop;
  reg               st_sent;
  reg     [    1:0] st_phase;
  reg     [    4:0] st_idx;
  reg     [    2:0] st_ones;
  reg               st_bit;
  reg               st_valid;
  integer           step;

  // The second step of a cycle never takes a body byte after the first one
  // popped, so at most one byte leaves the queue per cycle.
  always @(*) begin
    st_phase = g_phase;
    st_idx   = g_idx;
    st_ones  = g_ones;
    st_pop   = 1'b0;
    st_sent  = 1'b0;
    st_v1    = 1'b0;
    st_b1    = 1'b0;
    st_v2    = 1'b0;
    st_b2    = 1'b0;
    for (step = 0; step < 2; step = step + 1) begin
      st_valid = 1'b0;
      st_bit   = 1'b0;
      case (st_phase)
        PH_BODY: begin
          if (st_ones == RUN_MAX) begin
            st_valid = 1'b1;
            st_ones  = 3'd0;
          end else if ((bq_cnt != 2'd0) && !st_pop) begin
            st_valid = 1'b1;
            st_bit   = bq_u[st_idx[2:0]];
            st_ones  = st_bit ? st_ones + 3'd1 : 3'd0;
            if (st_idx + 5'd1 == {1'b0, bq_n}) begin
              st_pop   = 1'b1;
              st_idx   = 5'd0;
              st_phase = bq_last ? PH_FCS : PH_BODY;
            end else begin
              st_idx = st_idx + 5'd1;
            end
          end
        end
        PH_FCS: begin
          if (st_ones == RUN_MAX) begin
            st_valid = 1'b1;
            st_ones  = 3'd0;
          end else if (st_idx == FCS_BITS) begin
            st_phase = PH_FLAG;
            st_idx   = 5'd0;
            st_ones  = 3'd0;
            st_sent  = 1'b1;
          end else begin
            st_valid = 1'b1;
            st_bit   = fc_fcs[st_idx[3:0]];
            st_ones  = st_bit ? st_ones + 3'd1 : 3'd0;
            st_idx   = st_idx + 5'd1;
          end
        end
        default: begin
          st_valid = 1'b1;
          st_bit   = FLAG[st_idx[2:0]];
          if (st_idx == 5'd7) begin
            st_idx   = 5'd0;
            st_phase = ((bq_cnt != 2'd0) && !st_pop) ? PH_BODY : PH_FLAG;
          end else begin
            st_idx = st_idx + 5'd1;
          end
        end
      endcase
      if (step == 0) begin
        st_v1 = st_valid;
        st_b1 = st_bit;
      end else begin
        st_v2 = st_valid;
        st_b2 = st_bit;
      end
    end
  end

  assign bq_pop = g_run && st_pop;

  // LINE BYTE ASSEMBLY
  wire [1:0] lb_cnt = {1'b0, st_v1} + {1'b0, st_v2};
  wire [1:0] lb_bits = st_v1 ? {st_b2, st_b1} : {1'b0, st_b2};
  wire [9:0] lb_sum = {1'b0, lb_acc} | ({8'd0, lb_bits} << lb_fill);
  wire [3:0] lb_fill_next = lb_fill + {2'd0, lb_cnt};
  wire       lb_push = g_run && lb_fill_next[3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_phase <= PH_FLAG;
      g_idx   <= 5'd0;
      g_ones  <= 3'd0;
      lb_acc  <= 9'd0;
      lb_fill <= 4'd0;
    end else if (flush) begin
      g_phase <= PH_FLAG;
      g_idx   <= 5'd0;
      g_ones  <= 3'd0;
      lb_acc  <= 9'd0;
      lb_fill <= 4'd0;
    end else if (g_run) begin
      g_phase <= st_phase;
      g_idx   <= st_idx;
      g_ones  <= st_ones;
      lb_acc  <= lb_push ? {7'd0, lb_sum[9:8]} : lb_sum[8:0];
      lb_fill <= lb_push ? lb_fill_next - 4'd8 : lb_fill_next;
    end
  end

  // LINE BYTE QUEUE
  reg  [      7:0] lq_mem                                                   [0:(1<<LQ_AW)-1];
  reg  [LQ_AW-1:0] lq_wptr;
  reg  [LQ_AW-1:0] lq_rptr;
  wire             lq_pop = bld_cm_take && (lq_cnt != {(LQ_AW + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_wptr <= {LQ_AW{1'b0}};
      lq_rptr <= {LQ_AW{1'b0}};
      lq_cnt  <= {(LQ_AW + 1) {1'b0}};
    end else if (flush) begin
      lq_wptr <= {LQ_AW{1'b0}};
      lq_rptr <= {LQ_AW{1'b0}};
      lq_cnt  <= {(LQ_AW + 1) {1'b0}};
    end else begin
      if (lb_push) begin
        lq_wptr <= lq_wptr + 1'b1;
      end
      if (lq_pop) begin
        lq_rptr <= lq_rptr + 1'b1;
      end
      lq_cnt <= lq_cnt + {{LQ_AW{1'b0}}, lb_push} - {{LQ_AW{1'b0}}, lq_pop};
    end
  end

  always @(posedge clk) begin
    if (lb_push) begin
      lq_mem[lq_wptr] <= lb_sum[7:0];
    end
  end

  // LINE BYTE OUT
  // An empty queue only happens right after reset, and idle flags read the
  // same in both bit orders.
  wire [7:0] lq_head = lq_mem[lq_rptr];
  reg  [7:0] lq_rev;
  integer    out_idx;
  always @(*) begin
    for (out_idx = 0; out_idx < 8; out_idx = out_idx + 1) begin
      lq_rev[out_idx] = lq_head[7-out_idx];
    end
  end
  assign hdo_byte = (lq_cnt == {(LQ_AW + 1) {1'b0}}) ? FLAG : (cfg_msb ? lq_rev : lq_head);

  reg sent_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= 1'b0;
    end else begin
      sent_q <= g_run && st_sent && !flush;
    end
  end
  assign sent = sent_q;
  assign busy = ft_active || rd_v_s1 || (bq_cnt != 2'd0) || (g_phase != PH_FLAG);

endmodule
