// Gather front: packs the IQ bytes of each basic frame into 64-bit groups

module cj_axg_pack (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  8:0] axg_iqb_b0,
    input  wire [  8:0] axg_iqb_b1,
    input  wire         axg_ing_b0,
    input  wire         axg_ing_b1,
    input  wire         trk_iq_valid,
    input  wire [ 63:0] trk_iq_data,
    input  wire [  7:0] trk_iq_mask,
    input  wire         trk_iq_sof,
    input  wire [  2:0] trk_iq_sof_lane,
    input  wire [ 27:0] trk_iq_pos,
    input  wire         trk_iq_bank,
    input  wire         trk_resync,
    output wire         axg_g0_push,
    output wire [106:0] axg_g0_entry,
    output wire         axg_g1_push,
    output wire [106:0] axg_g1_entry,
    output wire         axg_g_lost
);

  // The shared include files define constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // GROUP ENTRY
  localparam G_DATA_LSB = 0;
  localparam G_NB_LSB = 64;
  localparam G_IDX_LSB = 68;
  localparam G_BANK = 74;
  localparam G_POS_LSB = 75;
  localparam G_RESTART = 103;
  localparam G_FIRST = 104;
  localparam G_RESYNC = 105;
  localparam G_ORIGIN = 106;
  localparam G_W = 107;

  // LANE SPLIT
  // Lanes below the sof lane end the previous basic frame and lanes from it
  // start the next one. Each part is contiguous, so a shift compacts it.
  wire [7:0] axg_low = (8'h01 << trk_iq_sof_lane) - 8'h01;
  wire [7:0] axg_ma = trk_iq_mask & (trk_iq_sof ? axg_low : 8'hFF);
  wire [7:0] axg_mb = trk_iq_sof ? (trk_iq_mask & ~axg_low) : 8'h00;
  reg [63:0] axg_bytes_a;
  reg [63:0] axg_bytes_b;
  reg [2:0] axg_a0;
  reg [3:0] axg_na;
  reg [3:0] axg_nb;

  integer i;

  always @(*) begin
    axg_a0 = 3'd0;
    axg_na = 4'd0;
    axg_nb = 4'd0;
    for (i = 0; i < 8; i = i + 1) begin
      axg_bytes_a[8*i+:8] = axg_ma[i] ? trk_iq_data[8*i+:8] : 8'd0;
      axg_bytes_b[8*i+:8] = axg_mb[i] ? trk_iq_data[8*i+:8] : 8'd0;
    end
    for (i = 7; i >= 0; i = i - 1) begin
      if (axg_ma[i]) begin
        axg_a0 = i[2:0];
      end
    end
    for (i = 0; i < 8; i = i + 1) begin
      axg_na = axg_na + {3'd0, axg_ma[i]};
      axg_nb = axg_nb + {3'd0, axg_mb[i]};
    end
  end

  reg        axg_valid_s1;
  reg        axg_sof_s1;
  reg [63:0] axg_da_s1;
  reg [ 3:0] axg_na_s1;
  reg [63:0] axg_db_s1;
  reg [ 3:0] axg_nb_s1;
  reg [27:0] axg_pos_s1;
  reg        axg_bank_s1;
  reg        axg_ing_off_s1;  // the tracker's bank has ingress off

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_valid_s1   <= 1'b0;
      axg_sof_s1     <= 1'b0;
      axg_na_s1      <= 4'd0;
      axg_nb_s1      <= 4'd0;
      axg_pos_s1     <= 28'd0;
      axg_bank_s1    <= 1'b0;
      axg_ing_off_s1 <= 1'b1;
    end else begin
      axg_valid_s1   <= trk_iq_valid && !trk_resync;
      axg_sof_s1     <= trk_iq_sof;
      axg_na_s1      <= axg_na;
      axg_nb_s1      <= axg_nb;
      axg_pos_s1     <= trk_iq_pos;
      axg_bank_s1    <= trk_iq_bank;
      axg_ing_off_s1 <= !(trk_iq_bank ? axg_ing_b1 : axg_ing_b0);
    end
  end

  always @(posedge clk) begin
    axg_da_s1 <= axg_bytes_a >> {axg_a0, 3'd0};
    axg_db_s1 <= axg_bytes_b >> {trk_iq_sof_lane, 3'd0};
  end

  // BASIC FRAME STATE
  reg            axg_active;
  reg            axg_need_restart;
  reg            axg_last_bank;
  reg  [   63:0] axg_pend;
  reg  [    2:0] axg_pcnt;
  reg  [    8:0] axg_bidx;
  reg  [    5:0] axg_gidx;
  reg  [   27:0] axg_bf_pos;
  reg            axg_bf_bank;
  reg            axg_bf_restart;
  reg            axg_bf_resync;
  reg            axg_bf_origin;
  reg            axg_need_origin;

  wire [    8:0] axg_iqb = axg_bf_bank ? axg_iqb_b1 : axg_iqb_b0;
  wire           axg_a_on = axg_valid_s1 && axg_active;
  wire [    3:0] axg_tot = {1'b0, axg_pcnt} + axg_na_s1;
  wire [  127:0] axg_comb = {64'd0, axg_pend} | ({64'd0, axg_da_s1} << {axg_pcnt, 3'd0});
  wire [    8:0] axg_nbidx = axg_bidx + {5'd0, axg_na_s1};
  wire           axg_end_a = axg_a_on && ((axg_nbidx >= axg_iqb) || axg_sof_s1);
  wire           axg_full_a = axg_a_on && (axg_tot >= 4'd8);
  wire           axg_part0 = axg_end_a && !axg_full_a && (axg_tot != 4'd0);
  wire           axg_part1 = axg_end_a && axg_full_a && (axg_tot != 4'd8);
  wire           axg_new_bf = axg_valid_s1 && axg_sof_s1;
  wire           axg_new_full = axg_new_bf && (axg_nb_s1 == 4'd8);
  wire           axg_new_restart = axg_need_restart || (axg_bank_s1 != axg_last_bank);
  wire           axg_new_origin = axg_need_origin || axg_ing_off_s1;

  // A full group of a new basic frame only arrives when its sof lane is 0,
  // and then the old frame has no lanes in the beat.
  wire           axg_a_push0 = axg_full_a || axg_part0;
  wire           axg_a_push1 = axg_part1;

  reg  [G_W-1:0] axg_ea0;
  reg  [G_W-1:0] axg_ea1;
  reg  [G_W-1:0] axg_eb;

  always @(*) begin
    axg_ea0                 = {G_W{1'b0}};
    axg_ea0[G_DATA_LSB+:64] = axg_comb[63:0];
    axg_ea0[G_NB_LSB+:4]    = axg_full_a ? 4'd8 : axg_tot;
    axg_ea0[G_IDX_LSB+:6]   = axg_gidx;
    axg_ea0[G_BANK]         = axg_bf_bank;
    axg_ea0[G_POS_LSB+:28]  = axg_bf_pos;
    axg_ea0[G_RESTART]      = axg_bf_restart && (axg_gidx == 6'd0);
    axg_ea0[G_FIRST]        = axg_gidx == 6'd0;
    axg_ea0[G_RESYNC]       = axg_bf_resync && (axg_gidx == 6'd0);
    axg_ea0[G_ORIGIN]       = axg_bf_origin && (axg_gidx == 6'd0);

    axg_ea1                 = {G_W{1'b0}};
    axg_ea1[G_DATA_LSB+:64] = axg_comb[127:64];
    axg_ea1[G_NB_LSB+:4]    = axg_tot - 4'd8;
    axg_ea1[G_IDX_LSB+:6]   = axg_gidx + 6'd1;
    axg_ea1[G_BANK]         = axg_bf_bank;
    axg_ea1[G_POS_LSB+:28]  = axg_bf_pos;

    axg_eb                  = {G_W{1'b0}};
    axg_eb[G_DATA_LSB+:64]  = axg_db_s1;
    axg_eb[G_NB_LSB+:4]     = 4'd8;
    axg_eb[G_BANK]          = axg_bank_s1;
    axg_eb[G_POS_LSB+:28]   = axg_pos_s1;
    axg_eb[G_RESTART]       = axg_new_restart;
    axg_eb[G_FIRST]         = 1'b1;
    axg_eb[G_RESYNC]        = axg_need_restart;
    axg_eb[G_ORIGIN]        = axg_new_origin;
  end

  assign axg_g0_push  = axg_a_push0 || axg_new_full;
  assign axg_g0_entry = axg_a_push0 ? axg_ea0 : axg_eb;
  assign axg_g1_push  = axg_a_push1 || (axg_a_push0 && axg_new_full);
  assign axg_g1_entry = axg_a_push1 ? axg_ea1 : axg_eb;
  assign axg_g_lost   = axg_a_push1 && axg_new_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_active       <= 1'b0;
      axg_need_restart <= 1'b1;
      axg_last_bank    <= 1'b0;
      axg_pcnt         <= 3'd0;
      axg_bidx         <= 9'd0;
      axg_gidx         <= 6'd0;
      axg_bf_pos       <= 28'd0;
      axg_bf_bank      <= 1'b0;
      axg_bf_restart   <= 1'b0;
      axg_bf_resync    <= 1'b0;
      axg_bf_origin    <= 1'b0;
    end else if (trk_resync) begin
      axg_active       <= 1'b0;
      axg_need_restart <= 1'b1;
      axg_pcnt         <= 3'd0;
    end else if (axg_new_bf) begin
      axg_active       <= 1'b1;
      axg_need_restart <= 1'b0;
      axg_last_bank    <= axg_bank_s1;
      axg_pcnt         <= axg_nb_s1[2:0];
      axg_bidx         <= {5'd0, axg_nb_s1};
      axg_gidx         <= axg_new_full ? 6'd1 : 6'd0;
      axg_bf_pos       <= axg_pos_s1;
      axg_bf_bank      <= axg_bank_s1;
      axg_bf_restart   <= axg_new_restart && !axg_new_full;
      axg_bf_resync    <= axg_need_restart && !axg_new_full;
      axg_bf_origin    <= axg_new_origin && !axg_new_full;
    end else if (axg_a_on) begin
      if (axg_end_a) begin
        axg_active <= 1'b0;
        axg_pcnt   <= 3'd0;
      end else begin
        axg_pcnt <= axg_tot[2:0];
        axg_bidx <= axg_nbidx;
        axg_gidx <= axg_gidx + {5'd0, axg_full_a};
      end
    end
  end

  // INGRESS GAP
  // Set from reset and while the bank in force has ingress off, and carried
  // by the next restart, so that the first start after ingress comes back
  // sets a new origin also when it is in the bank of the old count.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_need_origin <= 1'b1;
    end else if (axg_ing_off_s1) begin
      axg_need_origin <= 1'b1;
    end else if (axg_new_bf && !trk_resync && axg_new_restart) begin
      axg_need_origin <= 1'b0;
    end
  end

  // Bytes above the pending count must stay zero, because the merge ORs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_pend <= 64'd0;
    end else if (trk_resync) begin
      axg_pend <= 64'd0;
    end else if (axg_new_bf) begin
      axg_pend <= axg_new_full ? 64'd0 : axg_db_s1;
    end else if (axg_a_on) begin
      if (axg_end_a) begin
        axg_pend <= 64'd0;
      end else begin
        axg_pend <= axg_full_a ? axg_comb[127:64] : axg_comb[63:0];
      end
    end
  end

endmodule
