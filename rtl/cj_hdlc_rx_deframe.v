// Flag hunt, destuffing and FCS check of the slow C&M receive path

module cj_hdlc_rx_deframe (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire        in_valid,
    output wire        in_ready,
    input  wire [ 7:0] in_bits,
    input  wire        in_bank,
    input  wire        cfg_msb_b0,
    input  wire        cfg_msb_b1,
    input  wire [15:0] cfg_max_b0,
    input  wire [15:0] cfg_max_b1,
    output wire        out_valid,
    input  wire        out_ready,
    output wire        out_end,
    output wire [ 7:0] out_byte,
    output wire [ 1:0] out_kind,
    output wire [ 2:0] out_last_bits,
    output wire        out_bank
);

  localparam [1:0] KIND_GOOD = 2'd0;
  localparam [1:0] KIND_CRC = 2'd1;
  localparam [1:0] KIND_ABORT = 2'd2;
  localparam [1:0] KIND_LONG = 2'd3;

  localparam [1:0] TOK_BITS = 2'd0;
  localparam [1:0] TOK_CLOSE = 2'd1;
  localparam [1:0] TOK_FAIL = 2'd2;

  localparam DL_W = 22;  // FCS and the six flag bits that precede its last zero
  localparam [4:0] DL_FULL = 5'd22;
  localparam [4:0] PREFIX_BITS = 5'd6;
  localparam BODY_W = 20;
  localparam [15:0] CRC_INIT = 16'hFFFF;

  // Pipeline handshakes, from the output back
  wire           s5_free;
  wire           s4_take;
  wire           s4_free;
  wire           s3_take;
  wire           s3_free;
  wire           s2_take;
  wire           s2_free;
  wire           seq_fire;
  wire           seq_done;

  // CLASSIFY
  // A line bit is judged on the seven bits before it: a zero after exactly
  // five ones is stuffing, a zero after exactly six ones ends a flag, a one
  // after six ones is an abort, and the sixth one is held back as no data.
  reg     [ 6:0] hdi_hist;
  wire    [14:0] cls_win = {in_bits, hdi_hist};
  reg     [ 7:0] cls_data;
  reg     [ 7:0] cls_flag;
  reg     [ 7:0] cls_abort;
  integer        pos;
  always @(*) begin
    for (pos = 0; pos < 8; pos = pos + 1) begin
      cls_flag[pos]  = !cls_win[pos+7] && (&cls_win[pos+1+:6]) && !cls_win[pos];
      cls_abort[pos] = cls_win[pos+7] && (&cls_win[pos+1+:6]);
      cls_data[pos]  = !((&cls_win[pos+2+:5]) && !cls_win[pos+1]) && !(&cls_win[pos+1+:6]);
    end
  end

  reg        s1_valid;
  reg  [7:0] s1_bits;
  reg  [7:0] s1_data;
  reg  [7:0] s1_flag;
  reg  [7:0] s1_event;
  reg  [7:0] s1_rem;
  reg        s1_bank;

  // SPLIT AT EVENTS
  // One token per cycle: the data bits up to the next flag or abort, or the
  // event itself, so later stages never see bits and an event together.
  wire [7:0] seq_ev = s1_event & s1_rem;
  wire [7:0] seq_first = seq_ev & (~seq_ev + 8'd1);
  wire [7:0] seq_low = s1_rem & (~s1_rem + 8'd1);
  wire       seq_at_event = |(seq_first & seq_low);
  wire [7:0] seq_below = (seq_ev ^ (seq_ev - 8'd1)) & ~seq_ev;
  wire [7:0] seq_take = seq_at_event ? seq_first : (s1_rem & seq_below);
  wire [7:0] seq_rem_next = s1_rem & ~seq_take;

  assign seq_fire = s1_valid && s2_free;
  assign seq_done = (seq_rem_next == 8'd0);

  wire s1_load = !s1_valid || (seq_fire && seq_done);
  assign in_ready = s1_load && !flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdi_hist <= 7'd0;
      s1_valid <= 1'b0;
      s1_rem   <= 8'd0;
    end else if (flush) begin
      hdi_hist <= 7'd0;
      s1_valid <= 1'b0;
      s1_rem   <= 8'd0;
    end else if (s1_load) begin
      s1_valid <= in_valid;
      s1_rem   <= 8'hFF;
      if (in_valid) begin
        hdi_hist <= in_bits[7:1];
      end
    end else if (seq_fire) begin
      s1_rem <= seq_rem_next;
    end
  end

  always @(posedge clk) begin
    if (s1_load && in_valid) begin
      s1_bits  <= in_bits;
      s1_data  <= cls_data;
      s1_flag  <= cls_flag;
      s1_event <= cls_flag | cls_abort;
      s1_bank  <= in_bank;
    end
  end

  reg       s2_valid;
  reg       s2_event;
  reg       s2_flag;
  reg [7:0] s2_mask;
  reg [7:0] s2_bits;
  reg       s2_bank;

  assign s2_take = s2_valid && s3_free;
  assign s2_free = !s2_valid || s2_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else if (flush) begin
      s2_valid <= 1'b0;
    end else if (s2_free) begin
      s2_valid <= seq_fire;
    end
  end

  always @(posedge clk) begin
    if (seq_fire && s2_free) begin
      s2_event <= seq_at_event;
      s2_flag  <= |(seq_first & s1_flag);
      s2_mask  <= seq_take & s1_data;
      s2_bits  <= s1_bits;
      s2_bank  <= s1_bank;
    end
  end

  // COMPACT DATA BITS
  reg [7:0] cmp_bits;
  reg [3:0] cmp_count;
  integer src;
  always @(*) begin
    cmp_bits  = 8'd0;
    cmp_count = 4'd0;
    for (src = 0; src < 8; src = src + 1) begin
      if (s2_mask[src]) begin
        cmp_bits[cmp_count[2:0]] = s2_bits[src];
        cmp_count = cmp_count + 4'd1;
      end
    end
  end

  reg       s3_valid;
  reg       s3_event;
  reg       s3_flag;
  reg [7:0] s3_bits;
  reg [3:0] s3_count;
  reg       s3_bank;

  assign s3_free = !s3_valid || s3_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else if (flush) begin
      s3_valid <= 1'b0;
    end else if (s3_free) begin
      s3_valid <= s2_take;
    end
  end

  always @(posedge clk) begin
    if (s2_take) begin
      s3_event <= s2_event;
      s3_flag  <= s2_flag;
      s3_bits  <= cmp_bits;
      s3_count <= cmp_count;
      s3_bank  <= s2_bank;
    end
  end

  // DELAY LINE
  // Body bits leave only when 22 newer data bits stand behind them, so the
  // FCS and the flag prefix never reach the packer.
  reg               hdi_hunt;
  reg               hdi_kill_pend;
  reg  [       4:0] hdi_fill;
  reg  [  DL_W-1:0] hdi_dl;
  reg  [BODY_W-1:0] hdi_body_bits;
  reg               hdi_fbank;

  wire [      15:0] dl_max = hdi_fbank ? cfg_max_b1 : cfg_max_b0;
  wire              dl_over = !hdi_hunt && (hdi_body_bits > {1'b0, dl_max, 3'd0});
  wire [  DL_W+7:0] dl_comb = {8'd0, hdi_dl} | ({22'd0, s3_bits} << hdi_fill);
  wire [       5:0] dl_sum = {1'b0, hdi_fill} + {2'd0, s3_count};
  wire              dl_spill = (dl_sum > {1'b0, DL_FULL});
  wire [       3:0] dl_out_cnt = dl_spill ? (dl_sum[3:0] - DL_FULL[3:0]) : 4'd0;
  wire [  DL_W-1:0] dl_next = dl_comb[{1'b0, dl_out_cnt}+:DL_W];

  assign s3_take = s3_valid && s4_free && !hdi_kill_pend;

  reg        s4_valid;
  reg [ 1:0] s4_type;
  reg [ 1:0] s4_kind;
  reg [ 7:0] s4_bits;
  reg [ 3:0] s4_count;
  reg [15:0] s4_fcs;
  reg        s4_bank;

  reg        dl_emit;
  reg [ 1:0] dl_type;
  reg [ 1:0] dl_kind;
  reg        dl_start;
  reg        dl_to_hunt;
  reg        dl_shift_en;

  always @(*) begin
    dl_emit     = 1'b0;
    dl_type     = TOK_BITS;
    dl_kind     = KIND_GOOD;
    dl_start    = 1'b0;
    dl_to_hunt  = 1'b0;
    dl_shift_en = 1'b0;
    if (hdi_kill_pend) begin
      dl_to_hunt = 1'b1;
      if (!hdi_hunt && (hdi_fill > PREFIX_BITS)) begin
        dl_emit = 1'b1;
        dl_type = TOK_FAIL;
        dl_kind = KIND_ABORT;
      end
    end else if (s3_valid) begin
      if (dl_over) begin
        dl_emit    = 1'b1;
        dl_type    = TOK_FAIL;
        dl_kind    = KIND_LONG;
        dl_start   = s3_event && s3_flag;
        dl_to_hunt = !dl_start;
      end else if (!s3_event) begin
        dl_shift_en = !hdi_hunt;
        dl_emit     = !hdi_hunt && dl_spill;
      end else if (s3_flag) begin
        dl_start = 1'b1;
        if (!hdi_hunt && (hdi_fill > PREFIX_BITS)) begin
          dl_emit = 1'b1;
          if (hdi_body_bits == {BODY_W{1'b0}}) begin
            dl_type = TOK_FAIL;
            dl_kind = KIND_CRC;
          end else begin
            dl_type = TOK_CLOSE;
          end
        end
      end else begin
        dl_to_hunt = 1'b1;
        if (!hdi_hunt && (hdi_fill > PREFIX_BITS)) begin
          dl_emit = 1'b1;
          dl_type = TOK_FAIL;
          dl_kind = KIND_ABORT;
        end
      end
    end
  end

  wire dl_step = s4_free && (hdi_kill_pend || s3_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdi_hunt      <= 1'b1;
      hdi_kill_pend <= 1'b0;
      hdi_fill      <= 5'd0;
      hdi_body_bits <= {BODY_W{1'b0}};
      hdi_fbank     <= 1'b0;
    end else begin
      if (flush) begin
        hdi_kill_pend <= 1'b1;
      end else if (dl_step && hdi_kill_pend) begin
        hdi_kill_pend <= 1'b0;
      end
      if (dl_step) begin
        if (dl_start) begin
          hdi_hunt      <= 1'b0;
          hdi_fill      <= 5'd0;
          hdi_body_bits <= {BODY_W{1'b0}};
          hdi_fbank     <= s3_bank;
        end else if (dl_to_hunt) begin
          hdi_hunt <= 1'b1;
        end else if (dl_shift_en) begin
          hdi_fill      <= dl_spill ? DL_FULL : dl_sum[4:0];
          hdi_body_bits <= hdi_body_bits + {{(BODY_W - 4) {1'b0}}, dl_out_cnt};
        end
      end
    end
  end

  // The line is cleared at a frame start because new bits are ORed in above
  // the fill level
  always @(posedge clk) begin
    if (dl_step && dl_start) begin
      hdi_dl <= {DL_W{1'b0}};
    end else if (dl_step && dl_shift_en) begin
      hdi_dl <= dl_next;
    end
  end

  assign s4_free = !s4_valid || s4_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else if (s4_free) begin
      s4_valid <= dl_step && dl_emit;
    end
  end

  always @(posedge clk) begin
    if (dl_step && dl_emit) begin
      s4_type  <= dl_type;
      s4_kind  <= dl_kind;
      s4_bits  <= dl_comb[7:0];
      s4_count <= dl_out_cnt;
      s4_fcs   <= hdi_dl[15:0];
      s4_bank  <= hdi_fbank;
    end
  end

  // FCS AND BYTE ASSEMBLY
  reg  [15:0] hdi_crc;
  reg  [ 6:0] hdi_bacc;
  reg  [ 2:0] hdi_bfill;
  reg         hdi_end_pend;
  reg  [ 1:0] hdi_pend_kind;
  reg  [ 2:0] hdi_pend_bits;

  wire        by_msb = s4_bank ? cfg_msb_b1 : cfg_msb_b0;
  wire [ 7:0] by_mask = ~(8'hFF << s4_count);
  wire [ 7:0] by_in = s4_bits & by_mask;
  wire [14:0] by_acc = {8'd0, hdi_bacc} | ({7'd0, by_in} << hdi_bfill);
  wire [ 3:0] by_sum = {1'b0, hdi_bfill} + s4_count;
  wire        by_full = by_sum[3];
  wire [15:0] by_crc;
  wire        by_fcs_ok = (s4_fcs == ~hdi_crc);

  cj_crc16_d8 u_crc (
      .crc_in (hdi_crc),
      .bits   (by_in),
      .count  (s4_count),
      .crc_out(by_crc)
  );

  reg [7:0] by_rev_full;
  reg [7:0] by_rev_part;
  integer rev;
  always @(*) begin
    for (rev = 0; rev < 8; rev = rev + 1) begin
      by_rev_full[rev] = by_acc[7-rev];
      by_rev_part[rev] = (rev == 0) ? 1'b0 : hdi_bacc[7-rev];
    end
  end

  // The last byte of a frame keeps its valid bits at the top of the byte
  wire [7:0] by_full_byte = by_msb ? by_rev_full : by_acc[7:0];
  wire [7:0] by_part_byte = by_msb ? by_rev_part : ({1'b0, hdi_bacc} << (4'd8 - {1'b0, hdi_bfill}));

  reg s5_valid;
  reg s5_end;
  reg [7:0] s5_byte;
  reg [1:0] s5_kind;
  reg [2:0] s5_bits;
  reg s5_bank;

  assign s5_free = !s5_valid || out_ready;
  assign s4_take = s4_valid && s5_free && !hdi_end_pend;

  reg       by_emit;
  reg       by_end;
  reg [7:0] by_byte;
  reg [1:0] by_kind;
  reg [2:0] by_bits;
  always @(*) begin
    by_emit = 1'b0;
    by_end  = 1'b0;
    by_byte = by_full_byte;
    by_kind = KIND_GOOD;
    by_bits = 3'd0;
    if (hdi_end_pend) begin
      by_emit = 1'b1;
      by_end  = 1'b1;
      by_kind = hdi_pend_kind;
      by_bits = hdi_pend_bits;
    end else if (s4_valid) begin
      case (s4_type)
        TOK_BITS: begin
          by_emit = by_full;
        end
        TOK_CLOSE: begin
          by_emit = 1'b1;
          by_kind = by_fcs_ok ? KIND_GOOD : KIND_CRC;
          if (hdi_bfill != 3'd0) begin
            by_byte = by_part_byte;
            by_bits = hdi_bfill;
          end else begin
            by_end = 1'b1;
          end
        end
        default: begin
          by_emit = 1'b1;
          by_end  = 1'b1;
          by_kind = s4_kind;
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdi_crc       <= CRC_INIT;
      hdi_bacc      <= 7'd0;
      hdi_bfill     <= 3'd0;
      hdi_end_pend  <= 1'b0;
      hdi_pend_kind <= KIND_GOOD;
      hdi_pend_bits <= 3'd0;
      s5_valid      <= 1'b0;
    end else if (s5_free) begin
      s5_valid <= by_emit;
      if (hdi_end_pend) begin
        hdi_end_pend <= 1'b0;
      end else if (s4_valid) begin
        if (s4_type == TOK_BITS) begin
          hdi_crc   <= by_crc;
          hdi_bacc  <= by_full ? by_acc[14:8] : by_acc[6:0];
          hdi_bfill <= by_sum[2:0];
        end else begin
          hdi_crc   <= CRC_INIT;
          hdi_bacc  <= 7'd0;
          hdi_bfill <= 3'd0;
          if ((s4_type == TOK_CLOSE) && (hdi_bfill != 3'd0)) begin
            hdi_end_pend  <= 1'b1;
            hdi_pend_kind <= by_kind;
            hdi_pend_bits <= hdi_bfill;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s5_free && by_emit) begin
      s5_end  <= by_end;
      s5_byte <= by_byte;
      s5_kind <= by_kind;
      s5_bits <= by_bits;
      s5_bank <= s4_bank;
    end
  end

  assign out_valid     = s5_valid;
  assign out_end       = s5_end;
  assign out_byte      = s5_byte;
  assign out_kind      = s5_kind;
  assign out_last_bits = s5_bits;
  assign out_bank      = s5_bank;

endmodule
