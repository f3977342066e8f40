// Fast C&M bridge toward Ethernet: pad, FCS append, policer and frame FIFO

module cj_fcm_ing (
    input  wire          clk,
    input  wire          rst_n,
    // Only the ingress policer fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [1023:0] reg_lcfg_b0,
    input  wire [1023:0] reg_lcfg_b1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire          trk_bank,
    input  wire          fci_valid,
    input  wire [   7:0] fci_data,
    input  wire          fci_last,
    input  wire          fci_error,
    output wire          fci_pk_valid,
    input  wire          pkt_fci_ready,
    output wire [  63:0] fci_pk_data,
    output wire [   3:0] fci_pk_count,
    output wire          fci_pk_last,
    output wire          fci_pk_drop,
    output wire [   2:0] fci_ev
);

  // The shared constant files define far more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = 9;  // 4 KB of 64-bit words
  localparam [AW:0] WORDS = 10'd512;
  localparam [10:0] MIN_BYTES = 11'd14;
  localparam [10:0] MAX_BYTES = 11'd1514;  // 1518 with the FCS
  localparam [10:0] PAD_BYTES = CJ_MIN_FRAME[10:0];
  localparam [10:0] LEN_SAT = 11'd2047;
  localparam DQ_AW = 2;
  localparam DQ_W = AW + 8 + 4;
  localparam OQ_W = 64 + 4 + 1;

  // INPUT REGISTERS
  // The framer bytes are registered because the CRC and byte logic behind
  // the port budget missed 575 MHz. The tracker bank is delayed with them, so
  // a frame is still policed on the bank of the cycle after its last byte.
  reg       in_valid;
  reg [7:0] in_data;
  reg       in_last;
  reg       in_error;
  reg       in_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_data  <= 8'd0;
      in_last  <= 1'b0;
      in_error <= 1'b0;
      in_bank  <= 1'b0;
    end else begin
      in_valid <= fci_valid;
      in_data  <= fci_data;
      in_last  <= fci_last;
      in_error <= fci_error;
      in_bank  <= trk_bank;
    end
  end

  // POLICER CONFIGURATION
  wire [15:0] fi_rate = in_bank ? reg_lcfg_b1[CJ_LC_FPI_RATE_LSB+:16] : reg_lcfg_b0[CJ_LC_FPI_RATE_LSB+:16];
  wire [15:0] fi_burst = in_bank ? reg_lcfg_b1[CJ_LC_FPI_BURST_LSB+:16] : reg_lcfg_b0[CJ_LC_FPI_BURST_LSB+:16];

  // BYTE ASSEMBLY
  reg [63:0] fi_acc;
  reg [2:0] fi_lane;
  reg [10:0] fi_len;
  reg fi_err;
  reg [31:0] fi_crc;
  reg [7:0] fi_widx;
  reg [AW-1:0] fi_base;
  reg [AW:0] fi_used;
  reg fi_pend;
  reg [63:0] fi_pend_data;
  reg [AW-1:0] fi_pend_addr;

  wire [31:0] fi_crc_byte;
  cj_crc32_d64 u_crc_byte (
      .crc_in (fi_crc),
      .data   ({56'd0, in_data}),
      .count  (4'd1),
      .crc_out(fi_crc_byte)
  );

  reg [63:0] fi_acc_byte;
  always @(*) begin
    fi_acc_byte = fi_acc;
    fi_acc_byte[8*fi_lane+:8] = in_data;
  end

  wire [AW:0] fi_free = WORDS - fi_used;
  wire        fi_word_done = in_valid && (fi_lane == 3'd7);
  wire        fi_room = ({2'd0, fi_widx} < fi_free);
  wire        fi_too_long = (fi_len >= MAX_BYTES);
  wire        fi_word_ok = fi_word_done && !fi_err && !in_error && !fi_too_long && fi_room;
  wire        fi_pend_wr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fi_lane <= 3'd0;
      fi_len  <= 11'd0;
      fi_err  <= 1'b0;
      fi_crc  <= 32'hFFFF_FFFF;
      fi_widx <= 8'd0;
      fi_pend <= 1'b0;
    end else begin
      if (in_valid) begin
        if (in_last) begin
          fi_lane <= 3'd0;
          fi_len  <= 11'd0;
          fi_err  <= 1'b0;
          fi_crc  <= 32'hFFFF_FFFF;
          fi_widx <= 8'd0;
        end else begin
          fi_lane <= fi_lane + 3'd1;
          fi_len  <= (fi_len == LEN_SAT) ? LEN_SAT : fi_len + 11'd1;
          fi_err  <= fi_err || in_error || (fi_word_done && !fi_word_ok);
          fi_crc  <= fi_crc_byte;
          if (fi_word_done) begin
            fi_widx <= fi_widx + 8'd1;
          end
        end
      end
      if (fi_word_ok && !in_last) begin
        fi_pend <= 1'b1;
      end else if (fi_pend_wr) begin
        fi_pend <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      fi_acc <= fi_acc_byte;
    end
    if (fi_word_ok && !in_last) begin
      fi_pend_data <= fi_acc_byte;
      fi_pend_addr <= fi_base + {1'b0, fi_widx};
    end
  end

  // HANDOVER AT THE LAST BYTE
  reg            ho_valid;
  reg     [63:0] ho_acc;
  reg     [ 2:0] ho_lane;
  reg     [10:0] ho_len;
  reg            ho_err;
  reg     [31:0] ho_crc;
  reg     [ 7:0] ho_widx;

  reg     [63:0] fi_acc_mask;
  integer        lane;
  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      fi_acc_mask[8*lane+:8] = (lane <= fi_lane) ? fi_acc_byte[8*lane+:8] : 8'd0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ho_valid <= 1'b0;
    end else begin
      ho_valid <= in_valid && in_last;
    end
  end

  // A last byte that fills a word leaves the whole word to the finisher
  always @(posedge clk) begin
    if (in_valid && in_last) begin
      ho_acc  <= fi_acc_mask;
      ho_lane <= fi_lane + 3'd1;
      ho_len  <= fi_len + 11'd1;
      ho_err  <= fi_err || in_error || fi_too_long || (fi_word_done && !fi_room);
      ho_crc  <= fi_crc_byte;
      ho_widx <= fi_widx;
    end
  end

  // POLICER
  reg [15:0] pol_tokens;
  reg [15:0] pol_frac;
  wire [16:0] pol_frac_sum = {1'b0, pol_frac} + {1'b0, fi_rate};
  wire [10:0] ho_pad_len = (ho_len < PAD_BYTES) ? PAD_BYTES : ho_len;
  wire [10:0] ho_fcs_len = ho_pad_len + CJ_FCS_BYTES[10:0];
  wire [7:0] ho_words = ho_fcs_len[10:3] + {7'd0, ho_fcs_len[2:0] != 3'd0};
  wire ho_shape_ok = !ho_err && (ho_len >= MIN_BYTES);
  wire dq_room;
  wire ho_fits = ({2'd0, ho_words} <= fi_free) && dq_room;
  // The burst is compared as well because the bucket is only capped to a
  // lowered burst in the cycle after the ingress bank changes.
  wire ho_tokens_ok = (pol_tokens >= {5'd0, ho_fcs_len}) && (fi_burst >= {5'd0, ho_fcs_len});
  wire fin_busy;
  wire ho_admit = ho_valid && ho_shape_ok && ho_fits && ho_tokens_ok && !fin_busy;
  wire ho_drop_err = ho_valid && !(ho_shape_ok && ho_fits && !fin_busy);
  wire ho_drop_pol = ho_valid && ho_shape_ok && ho_fits && !fin_busy && !ho_tokens_ok;

  wire [15:0] pol_fill = (pol_tokens >= fi_burst) ? fi_burst : pol_tokens + {15'd0, pol_frac_sum[16]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pol_tokens <= 16'd0;
      pol_frac   <= 16'd0;
    end else begin
      pol_frac   <= pol_frac_sum[15:0];
      pol_tokens <= pol_fill - (ho_admit ? {5'd0, ho_fcs_len} : 16'd0);
    end
  end

  // FINISHER: zero pad and FCS
  reg          fin_active;
  reg [  63:0] fin_acc;
  reg [   3:0] fin_lane;
  reg [  10:0] fin_pos;
  reg [  10:0] fin_pad_end;
  reg [  31:0] fin_crc;
  reg [   2:0] fin_fcs_idx;
  reg [AW-1:0] fin_addr;
  reg [AW-1:0] fin_base;
  reg [   7:0] fin_words;
  reg [   3:0] fin_lastcnt;
  assign fin_busy = fin_active;

  wire        fin_pad_phase = (fin_pos < fin_pad_end);
  wire [10:0] fin_pad_need = fin_pad_end - fin_pos;
  wire [ 3:0] fin_room = 4'd8 - fin_lane;
  wire [ 3:0] fin_zero_cnt = (fin_pad_need < {7'd0, fin_room}) ? fin_pad_need[3:0] : fin_room;
  wire [ 3:0] fin_fcs_left = 4'd4 - {1'b0, fin_fcs_idx};
  wire [ 3:0] fin_fcs_cnt = (fin_fcs_left < fin_room) ? fin_fcs_left : fin_room;
  wire [31:0] fin_crc_pad;
  wire [31:0] fin_fcs = ~fin_crc;

  cj_crc32_d64 u_crc_pad (
      .crc_in (fin_crc),
      .data   (64'd0),
      .count  (fin_zero_cnt),
      .crc_out(fin_crc_pad)
  );

  reg [63:0] fin_word;
  reg [ 3:0] fin_rel;
  reg [ 1:0] fin_sel;
  integer    slot;
  always @(*) begin
    fin_word = fin_acc;
    for (slot = 0; slot < 8; slot = slot + 1) begin
      fin_rel = slot[3:0] - fin_lane;
      fin_sel = fin_fcs_idx[1:0] + fin_rel[1:0];
      if (!fin_pad_phase && (slot[3:0] >= fin_lane) && (fin_rel < fin_fcs_cnt)) begin
        fin_word[8*slot+:8] = fin_fcs[8*fin_sel+:8];
      end
    end
  end

  wire [3:0] fin_step = fin_pad_phase ? fin_zero_cnt : fin_fcs_cnt;
  wire [3:0] fin_lane_next = fin_lane + fin_step;
  wire [2:0] fin_idx_next = fin_fcs_idx + fin_fcs_cnt[2:0];
  wire       fin_done = !fin_pad_phase && (fin_idx_next == 3'd4);
  wire       fin_wr_want = fin_active && ((fin_lane_next == 4'd8) || fin_done);
  wire       fin_go = fin_active && !fi_pend;
  wire       fin_wr = fin_go && fin_wr_want;
  wire       fin_commit = fin_go && fin_done;
  assign fi_pend_wr = fi_pend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_active <= 1'b0;
      fi_base    <= {AW{1'b0}};
    end else begin
      if (ho_admit) begin
        fin_active <= 1'b1;
        fi_base    <= fi_base + {1'b0, ho_words};
      end else if (fin_commit) begin
        fin_active <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ho_admit) begin
      fin_acc     <= ho_acc;
      fin_lane    <= (ho_lane == 3'd0) ? 4'd8 : {1'b0, ho_lane};
      fin_pos     <= ho_len;
      fin_pad_end <= ho_pad_len;
      fin_crc     <= ho_crc;
      fin_fcs_idx <= 3'd0;
      fin_addr    <= fi_base + {1'b0, ho_widx};
      fin_base    <= fi_base;
      fin_words   <= ho_words;
      fin_lastcnt <= (ho_fcs_len[2:0] == 3'd0) ? 4'd8 : {1'b0, ho_fcs_len[2:0]};
    end else if (fin_go) begin
      if (fin_pad_phase) begin
        fin_crc <= fin_crc_pad;
        fin_pos <= fin_pos + {7'd0, fin_zero_cnt};
      end else begin
        fin_fcs_idx <= fin_idx_next;
      end
      if (fin_wr_want) begin
        fin_acc  <= 64'd0;
        fin_lane <= 4'd0;
        fin_addr <= fin_addr + 1'b1;
      end else begin
        fin_acc  <= fin_word;
        fin_lane <= fin_lane_next;
      end
    end
  end

  // FRAME FIFO RAM
  wire          rd_issue;
  wire [AW-1:0] rd_addr;
  wire [  63:0] rd_data;

  cj_ram_dp #(
      .DW(64),
      .AW(AW)
  ) u_ram (
      .clk  (clk),
      .wen  (fi_pend || fin_wr),
      .waddr(fi_pend ? fi_pend_addr : fin_addr),
      .wdata(fi_pend ? fi_pend_data : fin_word),
      .ren  (rd_issue),
      .raddr(rd_addr),
      .rdata(rd_data)
  );

  // DESCRIPTOR QUEUE
  reg  [ DQ_W-1:0] dq_mem [0:(1<<DQ_AW)-1];
  reg  [DQ_AW-1:0] dq_wptr;
  reg  [DQ_AW-1:0] dq_rptr;
  reg  [  DQ_AW:0] dq_cnt;
  wire [ DQ_W-1:0] dq_head = dq_mem[dq_rptr];
  wire [   AW-1:0] dq_base = dq_head[DQ_W-1-:AW];
  assign dq_room = (dq_cnt != {1'b1, {DQ_AW{1'b0}}});
  wire [7:0] dq_words = dq_head[11:4];
  wire [3:0] dq_lastcnt = dq_head[3:0];
  reg  [7:0] rd_idx;
  wire       rd_last = (rd_idx + 8'd1 == dq_words);
  wire       dq_pop = rd_issue && rd_last;

  // READER
  reg        rd_v_s1;
  reg  [4:0] rd_tag_s1;
  wire [2:0] oq_cnt;
  assign rd_issue = (dq_cnt != {(DQ_AW + 1) {1'b0}}) && ({1'b0, oq_cnt} + {3'd0, rd_v_s1} < 4'd4);
  assign rd_addr  = dq_base + {1'b0, rd_idx};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_wptr <= {DQ_AW{1'b0}};
      dq_rptr <= {DQ_AW{1'b0}};
      dq_cnt  <= {(DQ_AW + 1) {1'b0}};
      rd_idx  <= 8'd0;
      rd_v_s1 <= 1'b0;
      fi_used <= {(AW + 1) {1'b0}};
    end else begin
      if (fin_commit) begin
        dq_wptr <= dq_wptr + 1'b1;
      end
      if (dq_pop) begin
        dq_rptr <= dq_rptr + 1'b1;
      end
      dq_cnt <= dq_cnt + {{DQ_AW{1'b0}}, fin_commit} - {{DQ_AW{1'b0}}, dq_pop};
      if (rd_issue) begin
        rd_idx <= rd_last ? 8'd0 : rd_idx + 8'd1;
      end
      rd_v_s1 <= rd_issue;
      fi_used <= fi_used + (ho_admit ? {2'd0, ho_words} : {(AW + 1) {1'b0}}) - {{AW{1'b0}}, rd_issue};
    end
  end

  always @(posedge clk) begin
    if (fin_commit) begin
      dq_mem[dq_wptr] <= {fin_base, fin_words, fin_lastcnt};
    end
    if (rd_issue) begin
      rd_tag_s1 <= {rd_last, rd_last ? dq_lastcnt : 4'd8};
    end
  end

  // OUTPUT QUEUE
  wire [OQ_W-1:0] oq_head;
  wire            oq_empty;
  wire            oq_pop = fci_pk_valid && pkt_fci_ready;

  cj_fifo #(
      .DW(OQ_W),
      .AW(2)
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

  assign fci_pk_valid = !oq_empty;
  assign fci_pk_data  = oq_head[63:0];
  assign fci_pk_count = oq_head[67:64];
  assign fci_pk_last  = oq_head[68];

  // Frames are committed whole, so a dropped frame never reaches the packetizer
  assign fci_pk_drop  = 1'b0;

  // EVENTS
  reg [2:0] fi_ev;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fi_ev <= 3'd0;
    end else begin
      fi_ev <= {ho_drop_pol, ho_drop_err, fin_commit};
    end
  end
  assign fci_ev = fi_ev;

endmodule
