// Slow C&M transmitter: segment reassembly and the HDLC line toward the builder

module cj_hdlc_egr #(
    // Kept for a uniform instance list, not used inside
    /* verilator lint_off UNUSEDPARAM */
    parameter LINK = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire          clk,
    input  wire          rst_n,
    // Only the bit order and segment size are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [1023:0] reg_lcfg_b0,
    input  wire [1023:0] reg_lcfg_b1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  23:0] reg_reorder_wait,
    input  wire          bld_bank,
    input  wire          prs_cm_valid,
    output wire          hdo_cm_ready,
    input  wire [  63:0] prs_cm_data,
    input  wire [   3:0] prs_cm_count,
    input  wire          prs_cm_first,
    input  wire          prs_cm_last,
    input  wire [  30:0] prs_cm_seq,
    input  wire          prs_cm_end,
    input  wire          prs_cm_abort,
    input  wire [   2:0] prs_cm_last_bits,
    output wire [   7:0] hdo_byte,
    input  wire          bld_cm_take,
    output wire [   2:0] hdo_ev
);

  // The shared constant files define far more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BYTE_AW = 12;
  localparam WORD_AW = BYTE_AW - 3;
  localparam USED_W = BYTE_AW + 1;
  localparam OFF_W = 16;  // segment index times P_cm, plus bytes
  localparam WOFF_W = OFF_W + 1;
  localparam [USED_W-1:0] RING_BYTES = 13'd4096;
  localparam [OFF_W-1:0] FRAME_MAX = 16'd2047;
  localparam SEGS = 32;
  localparam [1:0] IN_IDLE = 2'd0;
  localparam [1:0] IN_CALC = 2'd1;
  localparam [1:0] IN_STREAM = 2'd2;
  localparam DQ_AW = 2;
  localparam DQ_W = BYTE_AW + 11 + 3 + USED_W;

  // CONFIGURATION
  wire ho_msb = bld_bank ? reg_lcfg_b1[CJ_LC_CM_MSB_FIRST] : reg_lcfg_b0[CJ_LC_CM_MSB_FIRST];
  wire [10:0] ho_pcm = bld_bank ? reg_lcfg_b1[CJ_LC_PCM_LSB+:11] : reg_lcfg_b0[CJ_LC_PCM_LSB+:11];

  // REASSEMBLY WINDOW
  // Segment n of the window is placed at rs_fb + rs_base + n * P_cm whatever
  // frame it belongs to, so its place never depends on an end that is still
  // missing. The window holds the frame in progress and the one behind it.
  reg [1:0] in_state;
  reg rs_sync;
  reg [30:0] rs_f0;
  reg [SEGS-1:0] rs_map;
  reg [USED_W-1:0] rs_base;  // window start past the write pointer
  reg rs_skip;
  reg rs_force;
  reg [23:0] rs_timer;
  reg [BYTE_AW-1:0] rs_fb;
  reg [USED_W-1:0] rs_used;

  // FRAME IN PROGRESS
  reg rs_end_known;
  reg [4:0] rs_end_idx;
  reg [OFF_W-1:0] rs_stop;  // window offset past the last byte
  reg [10:0] rs_slack;  // P_cm less the last segment
  reg [2:0] rs_lbits;
  reg rs_abort;

  // NEXT FRAME
  reg nx_end_known;
  reg [4:0] nx_end_idx;
  reg [OFF_W-1:0] nx_stop;
  reg [10:0] nx_slack;
  reg [2:0] nx_lbits;
  reg nx_abort;

  // SEGMENT IN FLIGHT
  reg [30:0] sg_seq;
  reg [30:0] sg_d;
  reg sg_end;
  reg sg_abort;
  reg [2:0] sg_lbits;
  reg sg_acc;
  reg sg_ovf;
  reg [4:0] sg_idx;
  reg [OFF_W-1:0] sg_off;
  reg [WOFF_W-1:0] sg_woff;
  reg [10:0] sg_bytes;

  // TX DESCRIPTORS
  reg [DQ_W-1:0] dq_mem[0:(1<<DQ_AW)-1];
  reg [DQ_AW-1:0] dq_wptr;
  reg [DQ_AW-1:0] dq_rptr;
  reg [DQ_AW:0] dq_cnt;
  wire dq_full = (dq_cnt == {1'b1, {DQ_AW{1'b0}}});
  wire dq_pop;
  wire tx_free_valid;
  wire [USED_W-1:0] tx_free_len;
  wire tx_sent;

  // FRAME STATUS
  wire [SEGS-1:0] rs_end_mask = {SEGS{1'b1}} >> (5'd31 - rs_end_idx);
  wire rs_complete = rs_end_known && ((rs_map & rs_end_mask) == rs_end_mask);
  wire [SEGS-1:0] rs_map_inc = rs_map + {{(SEGS - 1) {1'b0}}, 1'b1};
  wire rs_hole = (rs_map != {SEGS{1'b0}}) && ((rs_map_inc & rs_map) != {SEGS{1'b0}});
  wire rs_expired = rs_hole && (rs_timer >= reg_reorder_wait);
  wire rs_later = (rs_map & ~rs_end_mask) != {SEGS{1'b0}};
  wire [10:0] rs_len = rs_stop[10:0];
  wire rs_good = !rs_abort && (rs_stop != {OFF_W{1'b0}}) && (rs_stop <= FRAME_MAX);
  wire rs_commit = (in_state == IN_IDLE) && rs_complete && (!rs_good || !dq_full);
  wire rs_drop = (in_state == IN_IDLE) && !rs_complete && (rs_expired || rs_force);
  wire rs_busy = rs_complete || rs_expired || rs_force;
  wire rs_keep = rs_commit && rs_good;
  wire [30:0] rs_f0_next = rs_f0 + {26'd0, rs_end_idx} + 31'd1;
  wire [5:0] rs_shift = {1'b0, rs_end_idx} + 6'd1;
  wire [OFF_W-1:0] rs_span = rs_stop + {5'd0, rs_slack};
  wire [USED_W-1:0] rs_adv = rs_base + {2'd0, rs_len};

  // Window start once the frame in progress has left. A kept frame leaves
  // its slack behind and a dropped one all of its space, as long as later
  // segments sit beyond it.
  reg [USED_W-1:0] rs_base_next;
  always @(*) begin
    if (!rs_later) begin
      rs_base_next = {USED_W{1'b0}};
    end else if (rs_keep) begin
      rs_base_next = {2'd0, rs_slack};
    end else begin
      rs_base_next = rs_base + rs_span[USED_W-1:0];
    end
  end

  // INPUT
  wire                in_take = prs_cm_valid && ((in_state == IN_STREAM) || ((in_state == IN_IDLE) && !prs_cm_first));
  wire in_start = prs_cm_valid && prs_cm_first && (in_state == IN_IDLE) && !rs_busy;
  assign hdo_cm_ready = in_take;

  // Decision on the first word, one cycle after the sequence difference
  wire [30:0] cl_d = rs_sync ? sg_d : 31'd0;
  wire cl_old = cl_d[30];
  wire cl_win = !cl_old && (cl_d[29:5] == 25'd0);
  wire [4:0] cl_idx = cl_d[4:0];
  wire cl_dup = cl_win && rs_map[cl_idx];
  wire cl_past_next = nx_end_known && (cl_idx > nx_end_idx);
  wire cl_third_end = sg_end && nx_end_known && !cl_dup;
  wire cl_far = !cl_old && (!cl_win || cl_past_next || cl_third_end);
  wire cl_acc = !rs_skip && cl_win && !cl_dup && !cl_far;
  wire cl_drop_cur = cl_far && !rs_skip && rs_sync && (rs_map != {SEGS{1'b0}});
  wire cl_skip_new = cl_far && !rs_skip && rs_sync && (rs_map == {SEGS{1'b0}});
  wire [15:0] cl_off = {11'd0, cl_idx} * {5'd0, ho_pcm};

  // Per-word bound: inside P_cm and inside free ring space
  wire [3:0] in_count = (prs_cm_count > 4'd8) ? 4'd8 : prs_cm_count;
  wire [OFF_W-1:0] in_end_off = sg_off + {12'd0, in_count};
  wire [WOFF_W-1:0] in_end_woff = sg_woff + {13'd0, in_count};
  wire [11:0] in_bytes = {1'b0, sg_bytes} + {8'd0, in_count};
  wire [USED_W-1:0] rs_free = RING_BYTES - rs_used;
  wire in_fits = (in_bytes <= {1'b0, ho_pcm}) && (in_end_woff <= {4'd0, rs_free});
  wire in_word = in_take && (in_state == IN_STREAM);
  wire in_wr = in_word && sg_acc && !sg_ovf && in_fits;
  wire in_seg_end = in_word && prs_cm_last;
  wire in_seg_ok = sg_acc && !sg_ovf && in_fits && (sg_end || (in_bytes == {1'b0, ho_pcm}));

  reg [2:0] ev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_state     <= IN_IDLE;
      rs_sync      <= 1'b0;
      rs_f0        <= 31'd0;
      rs_map       <= {SEGS{1'b0}};
      rs_base      <= {USED_W{1'b0}};
      rs_skip      <= 1'b0;
      rs_force     <= 1'b0;
      rs_timer     <= 24'd0;
      rs_fb        <= {BYTE_AW{1'b0}};
      rs_end_known <= 1'b0;
      rs_end_idx   <= 5'd0;
      rs_stop      <= {OFF_W{1'b0}};
      rs_slack     <= 11'd0;
      rs_lbits     <= 3'd0;
      rs_abort     <= 1'b0;
      nx_end_known <= 1'b0;
      nx_end_idx   <= 5'd0;
      nx_stop      <= {OFF_W{1'b0}};
      nx_slack     <= 11'd0;
      nx_lbits     <= 3'd0;
      nx_abort     <= 1'b0;
      sg_acc       <= 1'b0;
      sg_ovf       <= 1'b0;
      sg_idx       <= 5'd0;
      sg_off       <= {OFF_W{1'b0}};
      sg_woff      <= {WOFF_W{1'b0}};
      sg_bytes     <= 11'd0;
      ev_q         <= 3'd0;
    end else begin
      ev_q <= 3'd0;
      rs_timer <= !rs_hole ? 24'd0 : ((rs_timer == 24'hFFFFFF) ? rs_timer : rs_timer + 24'd1);

      // Frame complete or expired, the next frame moves up
      if (rs_commit || rs_drop) begin
        ev_q[1]  <= rs_drop || !rs_good;
        rs_force <= 1'b0;
        rs_timer <= 24'd0;
        if (rs_end_known) begin
          rs_f0        <= rs_f0_next;
          rs_map       <= rs_map >> rs_shift;
          rs_base      <= rs_base_next;
          rs_end_known <= nx_end_known;
          rs_end_idx   <= nx_end_idx - rs_shift[4:0];
          rs_stop      <= nx_stop - rs_span;
          rs_slack     <= nx_slack;
          rs_lbits     <= nx_lbits;
          rs_abort     <= nx_abort;
          nx_end_known <= 1'b0;
        end else begin
          rs_map  <= {SEGS{1'b0}};
          rs_base <= {USED_W{1'b0}};
          rs_skip <= 1'b1;
        end
        if (rs_keep) begin
          rs_fb <= rs_fb + rs_adv[BYTE_AW-1:0];
        end
      end

      case (in_state)
        // A segment the window cannot hold, beyond the next frame or a third
        // frame end, drops the frame in progress at once and is judged again
        // against the window that moved up. With nothing received the segment
        // starts a skip to the next frame end instead.
        IN_CALC: begin
          in_state <= cl_drop_cur ? IN_IDLE : IN_STREAM;
          rs_force <= cl_drop_cur;
          if (cl_skip_new) begin
            rs_skip <= 1'b1;
          end
          sg_acc   <= cl_acc;
          sg_ovf   <= 1'b0;
          sg_idx   <= cl_idx;
          sg_off   <= cl_off;
          sg_woff  <= {4'd0, rs_base} + {1'b0, cl_off};
          sg_bytes <= 11'd0;
          ev_q[2]  <= !rs_skip && (cl_old || cl_dup);
          if (!rs_sync) begin
            rs_sync <= 1'b1;
            rs_f0   <= sg_seq;
          end
        end
        IN_STREAM: begin
          if (in_word) begin
            sg_off   <= in_end_off;
            sg_woff  <= in_end_woff;
            sg_bytes <= in_bytes[10:0];
            sg_ovf   <= sg_ovf || !in_fits;
          end
          if (in_seg_end) begin
            in_state <= IN_IDLE;
            if (rs_skip) begin
              if (sg_end) begin
                rs_skip <= 1'b0;
                rs_f0   <= sg_seq + 31'd1;
              end
            end else if (in_seg_ok) begin
              rs_map[sg_idx] <= 1'b1;

              // Frame ends kept in window order
              if (sg_end) begin
                if (!rs_end_known || (sg_idx < rs_end_idx)) begin
                  rs_end_known <= 1'b1;
                  rs_end_idx   <= sg_idx;
                  rs_stop      <= in_end_off;
                  rs_slack     <= ho_pcm - in_bytes[10:0];
                  rs_lbits     <= sg_lbits;
                  rs_abort     <= sg_abort;
                end
                if (rs_end_known && (sg_idx < rs_end_idx)) begin
                  nx_end_known <= 1'b1;
                  nx_end_idx   <= rs_end_idx;
                  nx_stop      <= rs_stop;
                  nx_slack     <= rs_slack;
                  nx_lbits     <= rs_lbits;
                  nx_abort     <= rs_abort;
                end
                if (rs_end_known && (sg_idx > rs_end_idx)) begin
                  nx_end_known <= 1'b1;
                  nx_end_idx   <= sg_idx;
                  nx_stop      <= in_end_off;
                  nx_slack     <= ho_pcm - in_bytes[10:0];
                  nx_lbits     <= sg_lbits;
                  nx_abort     <= sg_abort;
                end
              end
            end
          end
        end
        default: begin
          if (in_start) begin
            in_state <= IN_CALC;
          end
        end
      endcase
      ev_q[0] <= tx_sent;
    end
  end

  always @(posedge clk) begin
    if (in_start) begin
      sg_seq   <= prs_cm_seq;
      sg_d     <= prs_cm_seq - rs_f0;
      sg_end   <= prs_cm_end;
      sg_abort <= prs_cm_abort;
      sg_lbits <= prs_cm_last_bits;
    end
  end

  assign hdo_ev = ev_q;

  // RING SPACE
  // A frame frees its own bytes and the window space left ahead of it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_used <= {USED_W{1'b0}};
    end else begin
      rs_used <= rs_used + (rs_keep ? rs_adv : {USED_W{1'b0}})
          - (tx_free_valid ? tx_free_len : {USED_W{1'b0}});
    end
  end

  // TX DESCRIPTOR QUEUE
  wire            dq_push = rs_keep;
  wire [DQ_W-1:0] dq_head = dq_mem[dq_rptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_wptr <= {DQ_AW{1'b0}};
      dq_rptr <= {DQ_AW{1'b0}};
      dq_cnt  <= {(DQ_AW + 1) {1'b0}};
    end else begin
      if (dq_push) begin
        dq_wptr <= dq_wptr + 1'b1;
      end
      if (dq_pop) begin
        dq_rptr <= dq_rptr + 1'b1;
      end
      dq_cnt <= dq_cnt + {{DQ_AW{1'b0}}, dq_push} - {{DQ_AW{1'b0}}, dq_pop};
    end
  end

  always @(posedge clk) begin
    if (dq_push) begin
      dq_mem[dq_wptr] <= {rs_fb + rs_base[BYTE_AW-1:0], rs_len, rs_lbits, rs_adv};
    end
  end

  // RING WRITE STAGE
  reg               wr_v;
  reg [BYTE_AW-1:0] wr_addr;
  reg [       63:0] wr_data;
  reg [        3:0] wr_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_v <= 1'b0;
    end else begin
      wr_v <= in_wr;
    end
  end

  always @(posedge clk) begin
    if (in_wr) begin
      wr_addr  <= rs_fb + sg_woff[BYTE_AW-1:0];
      wr_data  <= prs_cm_data;
      wr_count <= in_count;
    end
  end

  // RING RAMS
  // The ring is two banks of 64-bit words, even and odd word addresses. An
  // unaligned word of input spans two neighbouring words, one in each bank,
  // so both halves are written in the same cycle with byte enables.
  wire [  2:0] wr_lane = wr_addr[2:0];
  wire [WORD_AW-1:0] wr_word = wr_addr[BYTE_AW-1:3];
  reg  [ 63:0] wr_rot;
  reg  [  7:0] wr_low;  // lanes of the first word
  reg  [  7:0] wr_high;  // lanes that wrap into the next word
  integer      lane;

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      wr_rot[8*lane+:8] = wr_data[8*(lane[2:0]-wr_lane)+:8];
      wr_low[lane] = wr_v && (lane[2:0] >= wr_lane) && ({1'b0, lane[2:0] - wr_lane} < wr_count);
      wr_high[lane] = wr_v && (lane[2:0] < wr_lane) && ({1'b0, lane[2:0] - wr_lane} < wr_count);
    end
  end

  wire               rd_en;
  wire [BYTE_AW-1:0] rd_addr;
  reg  [        3:0] rd_sel_s1;  // bank and lane of the byte in flight
  wire [       63:0] rd_bank_data [0:1];

  always @(posedge clk) begin
    if (rd_en) begin
      rd_sel_s1 <= rd_addr[3:0];
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      // The first word goes to its own bank and the wrapped lanes to the other
      wire               bk_own = (wr_word[0] == bank[0]);
      wire [WORD_AW-2:0] bk_row = wr_word[WORD_AW-1:1] + {{(WORD_AW - 2) {1'b0}}, !bk_own && (bank == 0)};
      wire [        7:0] bk_wbe = bk_own ? wr_low : wr_high;

      cj_ram_dpm #(
          .DW(64),
          .AW(WORD_AW - 1)
      ) u_ring (
          .clk  (clk),
          .wen  (bk_wbe != 8'd0),
          .wbe  (bk_wbe),
          .waddr(bk_row),
          .wdata(wr_rot),
          .ren  (rd_en && (rd_addr[3] == bank[0])),
          .raddr(rd_addr[BYTE_AW-1:4]),
          .rdata(rd_bank_data[bank])
      );
    end
  endgenerate

  wire [63:0] rd_word = rd_bank_data[rd_sel_s1[3]];

  // LINE SIDE

  cj_hdlc_tx_line #(
      .RING_AW(BYTE_AW)
  ) u_line (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_msb     (ho_msb),
      .dq_valid    (dq_cnt != {(DQ_AW + 1) {1'b0}}),
      .dq_base     (dq_head[DQ_W-1-:BYTE_AW]),
      .dq_len      ({2'd0, dq_head[USED_W+13:USED_W+3]}),
      .dq_last_bits(dq_head[USED_W+2:USED_W]),
      .dq_free     (dq_head[USED_W-1:0]),
      .dq_pop      (dq_pop),
      .rd_en       (rd_en),
      .rd_addr     (rd_addr),
      .rd_data     (rd_word[8*rd_sel_s1[2:0]+:8]),
      .free_valid  (tx_free_valid),
      .free_len    (tx_free_len),
      .hdo_byte    (hdo_byte),
      .bld_cm_take (bld_cm_take),
      .sent        (tx_sent)
  );

endmodule
