// Builder beat generator: cuts framer beats from the frame slots and holds them for the pull.

module cj_bld_gen #(
    parameter SLOT_W = 2  // frame slot index bits, 1 to 3
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     tl_active,
    input  wire                     tl_load,
    input  wire [             19:0] tl_hf,
    input  wire [              7:0] tl_hfn,
    input  wire                     tl_go,
    input  wire                     tl_run,
    input  wire                     reg_act_bank,
    input  wire                     reg_cmt_busy,
    input  wire [             19:0] reg_cmt_hf,
    input  wire [              4:0] cfg_cwb_b0,
    input  wire [              4:0] cfg_cwb_b1,
    input  wire [              2:0] cfg_beat_b0,
    input  wire [              2:0] cfg_beat_b1,
    input  wire [  (1<<SLOT_W)-1:0] slot_ready,
    input  wire [4*(1<<SLOT_W)-1:0] slot_tags,
    output wire                     gen_ren,
    output wire [       SLOT_W+4:0] gen_raddr_even,
    output wire [       SLOT_W+4:0] gen_raddr_odd,
    input  wire [             63:0] gen_rdata_even,
    input  wire [             63:0] gen_rdata_odd,
    output wire                     gen_release,
    output wire [              3:0] gen_release_tag,
    output wire                     gen_off_nz,
    input  wire                     fo_ready,
    output wire                     fo_valid,
    output wire [             63:0] fo_data,
    output wire [              7:0] fo_hfn,
    output wire [              7:0] fo_bf,
    output wire [              8:0] fo_offset,
    output wire [             19:0] bld_egr_hf,
    output wire                     bld_bank,
    output wire                     gen_ev_underrun,
    output wire                     gen_ev_hf
);

  // Shared constant headers, of which this unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "cj_bld_funcs.vh"

  localparam BEAT_W = 64 + 8 + 8 + 9 + 20 + 1 + 1 + 1;
  localparam BEAT_AW = 2;
  localparam [3:0] BEAT_DEPTH = 4'd4;

  function [19:0] hf_inc;
    input [19:0] hf;
    begin
      hf_inc = (hf == CJ_HF_MOD - 20'd1) ? 20'd0 : hf + 20'd1;
    end
  endfunction

  // GENERATOR POSITION
  reg  [19:0] g_hf;
  reg  [19:0] g_hf_next;
  reg  [ 7:0] g_hfn;
  reg  [ 7:0] g_x;
  reg  [ 8:0] g_off;
  reg  [ 3:0] g_tag;
  reg         g_bank;
  reg         g_started;
  reg  [20:0] g_bank_diff;
  reg         g_bank_calc;

  // The bank of the coming hyperframe is computed ahead and taken at the wrap
  wire        g_bank_after = hf_after(g_bank_diff);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_bank_diff <= 21'd0;
      g_bank_calc <= 1'b0;
    end else begin
      g_bank_diff <= {1'b0, (g_started ? g_hf_next : g_hf)} - {1'b0, reg_cmt_hf};
      g_bank_calc <= (reg_cmt_busy && g_bank_after) ? !reg_act_bank : reg_act_bank;
    end
  end

  // BEAT GEOMETRY
  wire [       3:0] g_beat_bytes;
  wire [       4:0] g_cwb;
  wire [       9:0] g_frame_bytes;
  wire [       5:0] g_last_word;
  wire [       5:0] g_word;
  wire [       2:0] g_shift;
  wire              g_spill;
  wire              g_straddle;
  wire [       3:0] g_tag_next;
  wire [SLOT_W-1:0] g_slot;
  wire [SLOT_W-1:0] g_slot_next;
  wire              g_ready_cur;
  wire              g_ready_next;
  wire              g_ready;
  wire [       9:0] g_off_sum;
  wire              g_frame_end;
  wire [       4:0] g_pair;
  wire [       4:0] g_pair_next;

  assign g_beat_bytes = {1'b0, (g_bank ? cfg_beat_b1 : cfg_beat_b0)} + 4'd1;
  assign g_cwb = cwb_clamp(g_bank ? cfg_cwb_b1 : cfg_cwb_b0);
  assign g_frame_bytes = {1'b0, g_cwb, 4'b0000};
  assign g_last_word = {g_cwb, 1'b0} - 6'd1;
  assign g_word = g_off[8:3];
  assign g_shift = g_off[2:0];
  assign g_spill = ({1'b0, g_shift} + g_beat_bytes) > 4'd8;
  assign g_straddle = (g_word == g_last_word) && g_spill;
  assign g_tag_next = g_tag + 4'd1;
  assign g_slot = g_tag[SLOT_W-1:0];
  assign g_slot_next = g_tag_next[SLOT_W-1:0];
  assign g_ready_cur = slot_ready[g_slot] && (slot_tags[4*g_slot+:4] == g_tag);
  assign g_ready_next = slot_ready[g_slot_next] && (slot_tags[4*g_slot_next+:4] == g_tag_next);
  assign g_ready = g_ready_cur && (!g_straddle || g_ready_next);
  assign g_off_sum = {1'b0, g_off} + {6'd0, g_beat_bytes};
  assign g_frame_end = (g_off_sum >= g_frame_bytes);
  assign g_pair = g_word[5:1];
  assign g_pair_next = g_pair + 5'd1;

  // ISSUE
  reg              g1_valid;
  wire [BEAT_AW:0] beat_count;
  wire             g_issue;

  assign g_issue = tl_active && (({1'b0, beat_count} + {3'd0, g1_valid}) < BEAT_DEPTH) &&
                   (tl_go || g_ready);

  // Both words of a beat are read at once, one from each parity
  assign gen_ren = g_issue;
  assign gen_raddr_even = g_word[0] ?
      (g_straddle ? {g_slot_next, 5'd0} : {g_slot, g_pair_next}) : {g_slot, g_pair};
  assign gen_raddr_odd = {g_slot, g_pair};

  wire [19:0] g_tl_hf_inc = hf_inc(tl_hf);
  wire [19:0] g_hf_next_inc = hf_inc(g_hf_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_hf      <= 20'd0;
      g_hf_next <= 20'd1;
      g_hfn     <= 8'd0;
      g_x       <= 8'd0;
      g_off     <= 9'd0;
      g_tag     <= 4'd0;
      g_bank    <= 1'b0;
      g_started <= 1'b0;
    end else if (!tl_active || tl_load) begin
      g_hf      <= tl_hf;
      g_hf_next <= g_tl_hf_inc;
      g_hfn     <= tl_hfn;
      g_x       <= 8'd0;
      g_off     <= 9'd0;
      g_tag     <= 4'd0;
      g_started <= 1'b0;
    end else begin
      if (!g_started) begin
        g_bank <= g_bank_calc;
      end
      if (g_issue) begin
        g_started <= 1'b1;
        if (g_frame_end) begin
          g_off <= g_off_sum[8:0] - g_frame_bytes[8:0];
          g_tag <= g_tag_next;
          g_x   <= g_x + 8'd1;
          if (g_x == 8'hff) begin
            g_hf      <= g_hf_next;
            g_hf_next <= g_hf_next_inc;
            g_bank    <= g_bank_calc;
            g_hfn     <= (g_hfn == CJ_HFN_MOD[7:0] - 8'd1) ? 8'd0 : g_hfn + 8'd1;
          end
        end else begin
          g_off <= g_off_sum[8:0];
        end
      end
    end
  end

  assign gen_release     = g_issue && g_frame_end;
  assign gen_release_tag = g_tag;
  assign gen_off_nz      = (g_off != 9'd0);

  // EXTRACT
  reg [ 2:0] g1_shift;
  reg [ 3:0] g1_bytes;
  reg        g1_odd;
  reg        g1_ready;
  reg [ 7:0] g1_hfn;
  reg [ 7:0] g1_x;
  reg [ 8:0] g1_off;
  reg [19:0] g1_hf;
  reg        g1_bank;
  reg        g1_hf_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid <= 1'b0;
    end else begin
      g1_valid <= g_issue;
    end
  end

  always @(posedge clk) begin
    g1_shift    <= g_shift;
    g1_bytes    <= g_beat_bytes;
    g1_odd      <= g_word[0];
    g1_ready    <= g_ready;
    g1_hfn      <= g_hfn;
    g1_x        <= g_x;
    g1_off      <= g_off;
    g1_hf       <= g_hf;
    g1_bank     <= g_bank;

    // A hyperframe may start inside a beat that straddles two basic frames
    g1_hf_start <= ((g_x == 8'd0) && (g_off == 9'd0)) || ((g_x == 8'hff) && g_straddle);
  end

  wire [127:0] g1_pair;
  wire [ 63:0] g1_shifted;
  wire [ 63:0] g1_keep;
  wire [ 63:0] g1_data;
  genvar b;

  assign g1_pair = g1_odd ? {gen_rdata_even, gen_rdata_odd} : {gen_rdata_odd, gen_rdata_even};
  generate
    for (b = 0; b < 8; b = b + 1) begin : g_keep
      assign g1_shifted[8*b+:8] = g1_pair[8*({1'b0, g1_shift}+b)+:8];
      assign g1_keep[8*b+:8] = {8{(b < g1_bytes) && g1_ready}};
    end
  endgenerate
  assign g1_data = g1_shifted[63:0] & g1_keep;

  // BEAT QUEUE AND PULL
  wire [BEAT_W-1:0] beat_head;
  wire              beat_empty;
  wire              beat_pop;
  reg               ev_underrun_q;
  reg               ev_hf_q;

  assign beat_pop = tl_run && fo_ready;

  cj_fifo #(
      .DW(BEAT_W),
      .AW(BEAT_AW)
  ) u_beat_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .clr  (!tl_active),
      .push (g1_valid),
      .din  ({g1_hf_start, !g1_ready, g1_bank, g1_hf, g1_off, g1_x, g1_hfn, g1_data}),
      .pop  (beat_pop),
      .dout (beat_head),
      .empty(beat_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // Credit-based issue keeps the queue from filling
      .full (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count(beat_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_underrun_q <= 1'b0;
      ev_hf_q       <= 1'b0;
    end else begin
      ev_underrun_q <= beat_pop && !beat_empty && beat_head[BEAT_W-2];
      ev_hf_q       <= beat_pop && !beat_empty && beat_head[BEAT_W-1];
    end
  end

  assign fo_valid        = tl_run;
  assign fo_data         = beat_head[63:0];
  assign fo_hfn          = beat_head[71:64];
  assign fo_bf           = beat_head[79:72];
  assign fo_offset       = beat_head[88:80];
  assign bld_egr_hf      = tl_run ? beat_head[108:89] : 20'd0;
  assign bld_bank        = tl_run ? beat_head[109] : reg_act_bank;
  assign gen_ev_underrun = ev_underrun_q;
  assign gen_ev_hf       = ev_hf_q;

endmodule
