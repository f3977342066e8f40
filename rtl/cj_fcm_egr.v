// Fast C&M bridge toward the framer: policer, frame FIFO, FCS check and strip

module cj_fcm_egr (
    input  wire          clk,
    input  wire          rst_n,
    // Only the egress policer fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [1023:0] reg_lcfg_b0,
    input  wire [1023:0] reg_lcfg_b1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire          bld_bank,
    input  wire          prs_fc_valid,
    output wire          fco_fc_ready,
    input  wire [  63:0] prs_fc_data,
    input  wire [   3:0] prs_fc_count,
    input  wire          prs_fc_last,
    output wire          fco_valid,
    input  wire          fco_ready,
    output wire [   7:0] fco_data,
    output wire          fco_last,
    output wire          fco_error,
    output wire [   3:0] fco_ev
);

  // The shared constant files define far more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = 8;  // 2 KB of 64-bit words
  localparam [AW:0] WORDS = 9'd256;
  localparam [10:0] MIN_BYTES = 11'd5;  // at least one byte besides the FCS
  localparam DQ_AW = 2;
  localparam DQ_W = AW + 11;
  localparam WQ_AW = 2;
  localparam WQ_W = 64 + 11;

  /* verilator lint_off UNUSEDPARAM */
  `include "cj_crc32_rows.vh"
  /* verilator lint_on UNUSEDPARAM */

  // POLICER CONFIGURATION
  // Both banks are copied into flops, because the burst compare reached the
  // FIFO pointers in the same cycle as the port and missed 575 MHz. The
  // builder bank still selects the copy in its own cycle.
  reg [15:0] fe_rate_b0;
  reg [15:0] fe_rate_b1;
  reg [15:0] fe_burst_b0;
  reg [15:0] fe_burst_b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_rate_b0  <= 16'd0;
      fe_rate_b1  <= 16'd0;
      fe_burst_b0 <= 16'd0;
      fe_burst_b1 <= 16'd0;
    end else begin
      fe_rate_b0  <= reg_lcfg_b0[CJ_LC_FPE_RATE_LSB+:16];
      fe_rate_b1  <= reg_lcfg_b1[CJ_LC_FPE_RATE_LSB+:16];
      fe_burst_b0 <= reg_lcfg_b0[CJ_LC_FPE_BURST_LSB+:16];
      fe_burst_b1 <= reg_lcfg_b1[CJ_LC_FPE_BURST_LSB+:16];
    end
  end


  // INPUT STAGE
  // The parser's beat is registered before the policer and the FIFO count,
  // because the path from the parser's dispatcher through the count and the
  // admission compare missed 575 MHz in the assembled block. The input is
  // ready in every cycle after reset, so the stage never stalls.
  reg        fe_ready;
  reg        fe_in_valid;
  reg [63:0] fe_in_data;
  reg [ 3:0] fe_in_count;
  reg        fe_in_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_ready    <= 1'b0;
      fe_in_valid <= 1'b0;
      fe_in_count <= 4'd0;
      fe_in_last  <= 1'b0;
    end else begin
      fe_ready    <= 1'b1;
      fe_in_valid <= prs_fc_valid && fe_ready;
      fe_in_count <= prs_fc_count;
      fe_in_last  <= prs_fc_last;
    end
  end

  always @(posedge clk) begin
    fe_in_data <= prs_fc_data;
  end

  // INPUT AND WRITE
  reg [AW-1:0] fe_base;
  reg [7:0] fe_widx;
  reg [10:0] fe_len;
  reg fe_over;
  reg [AW:0] fe_used;
  wire rd_issue;

  wire fe_take = fe_in_valid;
  wire [AW:0] fe_free = WORDS - fe_used;
  wire fe_room = ({1'b0, fe_widx} < fe_free);
  wire [3:0] fe_count = (fe_in_count > 4'd8) ? 4'd8 : fe_in_count;
  wire [11:0] fe_total = {1'b0, fe_len} + {8'd0, fe_count};
  wire fe_fits = !fe_over && fe_room && !fe_total[11];
  wire fe_wr = fe_take && fe_fits;

  reg [15:0] pol_tokens;
  reg [15:0] pol_frac;

  // BUCKET FILL PER BANK
  // The fill is formed for both banks and the builder bank picks one at the
  // end, because bld_bank can come straight from the register port and the
  // rate add and burst compare behind its select missed 575 MHz.
  wire [16:0] pol_frac_sum_b0 = {1'b0, pol_frac} + {1'b0, fe_rate_b0};
  wire [16:0] pol_frac_sum_b1 = {1'b0, pol_frac} + {1'b0, fe_rate_b1};
  wire [15:0] pol_fill_b0 = (pol_tokens >= fe_burst_b0) ? fe_burst_b0 :
      pol_tokens + {15'd0, pol_frac_sum_b0[16]};
  wire [15:0] pol_fill_b1 = (pol_tokens >= fe_burst_b1) ? fe_burst_b1 :
      pol_tokens + {15'd0, pol_frac_sum_b1[16]};
  wire pol_burst_ok_b0 = (fe_burst_b0 >= {5'd0, fe_total[10:0]});
  wire pol_burst_ok_b1 = (fe_burst_b1 >= {5'd0, fe_total[10:0]});
  wire [15:0] pol_frac_next = bld_bank ? pol_frac_sum_b1[15:0] : pol_frac_sum_b0[15:0];
  wire [15:0] pol_fill = bld_bank ? pol_fill_b1 : pol_fill_b0;
  wire pol_burst_ok = bld_bank ? pol_burst_ok_b1 : pol_burst_ok_b0;

  wire fe_end = fe_take && fe_in_last;
  wire fe_short = (fe_total[10:0] < MIN_BYTES);
  // The burst is compared as well because the bucket is only capped to a
  // lowered burst in the cycle after the builder changes bank.
  wire fe_tokens_ok = (pol_tokens >= {5'd0, fe_total[10:0]}) && pol_burst_ok;
  wire dq_full;
  wire fe_admit = fe_end && fe_fits && !fe_short && fe_tokens_ok && !dq_full;
  wire fe_drop_crc = fe_end && fe_short;
  wire fe_drop_pol = fe_end && !fe_short && !fe_tokens_ok;
  wire fe_drop_over = fe_end && !fe_short && fe_tokens_ok && (!fe_fits || dq_full);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_base    <= {AW{1'b0}};
      fe_widx    <= 8'd0;
      fe_len     <= 11'd0;
      fe_over    <= 1'b0;
      pol_tokens <= 16'd0;
      pol_frac   <= 16'd0;
      fe_used    <= {(AW + 1) {1'b0}};
    end else begin
      pol_frac <= pol_frac_next;
      pol_tokens <= pol_fill - (fe_admit ? {5'd0, fe_total[10:0]} : 16'd0);
      fe_used    <= fe_used + (fe_admit ? {1'b0, fe_widx + 8'd1} : {(AW + 1) {1'b0}})
          - {{AW{1'b0}}, rd_issue};
      if (fe_end) begin
        fe_widx <= 8'd0;
        fe_len  <= 11'd0;
        fe_over <= 1'b0;
        if (fe_admit) begin
          fe_base <= fe_base + fe_widx + 8'd1;
        end
      end else if (fe_take) begin
        fe_widx <= fe_widx + 8'd1;
        fe_len  <= fe_total[10:0];
        fe_over <= !fe_fits;
      end
    end
  end

  assign fco_fc_ready = fe_ready;

  // FRAME FIFO RAM
  wire [AW-1:0] rd_addr;
  wire [  63:0] rd_data;

  cj_ram_dp #(
      .DW(64),
      .AW(AW)
  ) u_ram (
      .clk  (clk),
      .wen  (fe_wr),
      .waddr(fe_base + fe_widx),
      .wdata(fe_in_data),
      .ren  (rd_issue),
      .raddr(rd_addr),
      .rdata(rd_data)
  );

  // DESCRIPTOR QUEUE
  reg  [ DQ_W-1:0] dq_mem                                                [0:(1<<DQ_AW)-1];
  reg  [DQ_AW-1:0] dq_wptr;
  reg  [DQ_AW-1:0] dq_rptr;
  reg  [  DQ_AW:0] dq_cnt;
  wire [ DQ_W-1:0] dq_head = dq_mem[dq_rptr];
  wire [   AW-1:0] dq_base = dq_head[DQ_W-1-:AW];
  wire [     10:0] dq_len = dq_head[10:0];
  wire [      7:0] dq_words = dq_len[10:3] + {7'd0, dq_len[2:0] != 3'd0};
  assign dq_full = (dq_cnt == {1'b1, {DQ_AW{1'b0}}});

  // WORD READER
  // The reader stops at the end of a frame until the byte walker has passed
  // its last data byte, so the FCS verdict always belongs to that frame.
  reg  [ 7:0] rd_idx;
  reg         rd_hold;
  reg         rd_v_s1;
  reg         rd_last_s1;
  reg  [10:0] rd_len_s1;
  reg  [ 3:0] rd_count_s1;
  wire [ 2:0] wq_cnt;
  wire        rd_last = (rd_idx + 8'd1 == dq_words);
  wire        dq_pop = rd_issue && rd_last;
  wire        wk_frame_done;
  assign rd_issue = (dq_cnt != {(DQ_AW + 1) {1'b0}}) && !rd_hold
      && ({1'b0, wq_cnt} + {3'd0, rd_v_s1} < 4'd4);
  assign rd_addr = dq_base + rd_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_wptr <= {DQ_AW{1'b0}};
      dq_rptr <= {DQ_AW{1'b0}};
      dq_cnt  <= {(DQ_AW + 1) {1'b0}};
      rd_idx  <= 8'd0;
      rd_hold <= 1'b0;
      rd_v_s1 <= 1'b0;
    end else begin
      if (fe_admit) begin
        dq_wptr <= dq_wptr + 1'b1;
      end
      if (dq_pop) begin
        dq_rptr <= dq_rptr + 1'b1;
      end
      dq_cnt <= dq_cnt + {{DQ_AW{1'b0}}, fe_admit} - {{DQ_AW{1'b0}}, dq_pop};
      if (rd_issue) begin
        rd_idx <= rd_last ? 8'd0 : rd_idx + 8'd1;
      end
      if (dq_pop) begin
        rd_hold <= 1'b1;
      end else if (wk_frame_done) begin
        rd_hold <= 1'b0;
      end
      rd_v_s1 <= rd_issue;
    end
  end

  always @(posedge clk) begin
    if (fe_admit) begin
      dq_mem[dq_wptr] <= {fe_base, fe_total[10:0]};
    end
    if (rd_issue) begin
      rd_len_s1   <= dq_len;
      rd_last_s1  <= rd_last;
      rd_count_s1 <= (rd_last && (dq_len[2:0] != 3'd0)) ? {1'b0, dq_len[2:0]} : 4'd8;
    end
  end

  // FCS CHECK ON THE READ WORDS
  // The last word is taken with its lanes above the count as zeros and checked
  // against the residue carried through those lanes, so the check behind the
  // RAM output has no byte-count select. The byte-serial CRC there missed
  // 575 MHz.
  reg  [31:0] ck_crc;
  reg         ck_done;
  reg         ck_ok;
  wire [31:0] ck_crc_next = crc_step(ck_crc) ^ crc_load(crc_lanes(rd_data, rd_count_s1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_crc  <= CRC32_INIT;
      ck_done <= 1'b0;
      ck_ok   <= 1'b0;
    end else begin
      if (rd_v_s1) begin
        ck_crc <= rd_last_s1 ? CRC32_INIT : ck_crc_next;
        if (rd_last_s1) begin
          ck_done <= 1'b1;
          ck_ok   <= (ck_crc_next == CRC32_RES[32*rd_count_s1+:32]);
        end
      end
      if (wk_frame_done) begin
        ck_done <= 1'b0;
      end
    end
  end

  // WORD QUEUE
  wire [WQ_W-1:0] wq_head;
  wire            wq_empty;
  wire            wq_pop;

  cj_fifo #(
      .DW(WQ_W),
      .AW(WQ_AW)
  ) u_wq (
      .clk  (clk),
      .rst_n(rst_n),
      .clr  (1'b0),
      .push (rd_v_s1),
      .din  ({rd_len_s1, rd_data}),
      .pop  (wq_pop),
      .dout (wq_head),
      .empty(wq_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // The reader issues only with room for the word in flight
      .full (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count(wq_cnt)
  );

  // BYTE WALKER
  // Bytes of the FCS are walked without output. The last data byte waits for
  // the FCS verdict, because it carries the error flag.
  reg  [10:0] wk_pos;
  wire [10:0] wk_len = wq_head[74:64];
  wire        wk_have = !wq_empty;
  wire [10:0] wk_data_len = wk_len - CJ_FCS_BYTES[10:0];
  wire        wk_is_data = (wk_pos < wk_data_len);
  wire        wk_is_last = (wk_pos + 11'd1 == wk_data_len);
  wire        wk_byte_ok = wk_have && (!wk_is_last || ck_done);
  wire        wk_step = wk_byte_ok && (!wk_is_data || fco_ready);
  wire        wk_end_byte = (wk_pos + 11'd1 == wk_len);
  assign wq_pop = wk_step && ((wk_pos[2:0] == 3'd7) || wk_end_byte);
  assign wk_frame_done = wk_step && wk_is_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_pos <= 11'd0;
    end else if (wk_step) begin
      wk_pos <= wk_end_byte ? 11'd0 : wk_pos + 11'd1;
    end
  end

  assign fco_valid = wk_byte_ok && wk_is_data;
  assign fco_data  = wq_head[8*wk_pos[2:0]+:8];
  assign fco_last  = wk_is_last;
  assign fco_error = wk_is_last && !ck_ok;

  // EVENTS
  reg [3:0] fe_ev;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_ev <= 4'd0;
    end else begin
      fe_ev <= {
        fe_drop_over, fe_drop_pol, fe_drop_crc || (wk_frame_done && !ck_ok), wk_frame_done && ck_ok
      };
    end
  end
  assign fco_ev = fe_ev;

endmodule
