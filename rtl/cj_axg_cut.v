// Gather middle: cuts groups into container pieces and applies stuffing

module cj_axg_cut #(
    parameter AXC_N = 32  // containers per link, a power of two
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [         7:0] axg_nbf_m1_b0,
    input  wire [         7:0] axg_nbf_m1_b1,
    input  wire [ 2*AXC_N-1:0] axg_cfg_en,
    input  wire [ 2*AXC_N-1:0] axg_cfg_m3,
    input  wire [24*AXC_N-1:0] axg_cfg_first,
    input  wire [24*AXC_N-1:0] axg_cfg_nc,
    input  wire [26*AXC_N-1:0] axg_cfg_end,
    input  wire [16*AXC_N-1:0] axg_cfg_phase,
    input  wire [30*AXC_N-1:0] axg_cfg_kmask,
    input  wire [58*AXC_N-1:0] axg_cfg_dinit,
    input  wire [12*AXC_N-1:0] axg_cfg_sample,
    input  wire                axg_q_nonempty,
    input  wire [       106:0] axg_q_head,
    output wire                axg_q_pop,
    input  wire                axg_room,
    input  wire                axg_grid_busy,
    input  wire                axg_grid_keep,
    input  wire [   AXC_N-1:0] axg_grid_hold,
    input  wire [         1:0] axg_grid_we,
    input  wire [         3:0] axg_grid_pair,
    input  wire [        15:0] axg_grid_cnt,
    input  wire [        29:0] axg_grid_blk,
    input  wire [        57:0] axg_grid_dist,
    output wire                axg_mask_re,
    output wire [         8:0] axg_mask_raddr,
    input  wire [        31:0] axg_mask_rdata,
    input  wire                axg_mask_busy,
    output wire [         2:0] axg_inflight,
    output wire                axg_pc_valid,
    output wire [         4:0] axg_pc_flow,
    output wire [        63:0] axg_pc_data,
    output wire [         6:0] axg_pc_nbits,
    output wire                axg_pc_first,
    output wire                axg_pc_last,
    output wire                axg_pc_drop,
    output wire [        27:0] axg_pc_pos,
    output wire                axg_pc_bank,
    output wire [         8:0] axg_next_close
);

  // The shared include files define constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = AXC_N;
  localparam AXC_W = $clog2(AXC_N);
  localparam DW = CJ_M1_DIST_W;  // method 1 stuffing distance, signed
  localparam BW = CJ_M1_BLK_W;

  // GROUP ENTRY
  localparam G_DATA_LSB = 0;
  localparam G_NB_LSB = 64;
  localparam G_IDX_LSB = 68;
  localparam G_BANK = 74;
  localparam G_POS_LSB = 75;
  localparam G_RESTART = 103;

  // HEAD INTERSECTION
  wire            axg_h_bank = axg_q_head[G_BANK];
  wire    [ 11:0] axg_h_gs = {axg_q_head[G_IDX_LSB+:6], 6'd0};
  wire    [ 12:0] axg_h_ge = {1'b0, axg_h_gs} + {6'd0, axg_q_head[G_NB_LSB+:4], 3'd0};
  reg     [N-1:0] axg_h_hit;

  integer         i;
  integer         ip;
  integer         ib;
  integer         ir;
  integer         im;
  integer         iq;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      axg_h_hit[i] = axg_cfg_en[{axg_h_bank, i[AXC_W-1:0]}] &&
          (axg_cfg_nc[12*{axg_h_bank, i[AXC_W-1:0]}+:12] != 12'd0) &&
          ({1'b0, axg_cfg_first[12*{axg_h_bank, i[AXC_W-1:0]}+:12]} < axg_h_ge) &&
          (axg_cfg_end[13*{axg_h_bank, i[AXC_W-1:0]}+:13] > {1'b0, axg_h_gs});
    end
  end

  // STAGE G: GROUP UNDER CUT
  reg          axg_valid_g;
  reg  [ 63:0] axg_data_g;
  reg  [  3:0] axg_nb_g;
  reg  [  5:0] axg_idx_g;
  reg          axg_bank_g;
  reg  [ 27:0] axg_pos_g;
  reg          axg_restart_g;
  reg  [N-1:0] axg_hit_g;

  // per-flow grid and stuffing state
  reg  [N-1:0] axg_open;
  reg  [N-1:0] axg_fresh;

  reg          axg_valid_s1;
  reg          axg_flush_s1;
  reg          axg_valid_s2;
  reg          axg_flush_s2;
  reg          axg_valid_z;

  // The keeper's hold mask names the containers that a bank change keeps,
  // whose open packets go on through the restart.
  wire [N-1:0] axg_flushable = axg_open & ~axg_grid_hold;

  // lowest hit and lowest flushable flow
  reg  [  4:0] axg_pick;
  reg  [  4:0] axg_fpick;

  always @(*) begin
    axg_pick  = 5'd0;
    axg_fpick = 5'd0;
    for (ip = N - 1; ip >= 0; ip = ip - 1) begin
      if (axg_hit_g[ip]) begin
        axg_pick = ip[4:0];
      end
      if (axg_flushable[ip]) begin
        axg_fpick = ip[4:0];
      end
    end
  end

  // Restart waits until no cut piece is ahead in S1 or S2, because S2 owns
  // the open bits, and until the grid keeper has written every container.
  // A packet still open at a restart holds fewer than N_bf basic frames, so
  // it is flushed as a drop, except in a container that a bank change keeps.
  wire axg_can_issue = axg_room && !axg_mask_busy;
  wire axg_drain = (axg_valid_s1 && !axg_flush_s1) || (axg_valid_s2 && !axg_flush_s2);
  wire axg_in_restart = axg_valid_g && axg_restart_g;
  wire axg_any_flush = axg_flushable != {N{1'b0}};
  wire axg_do_flush = axg_in_restart && !axg_drain && axg_any_flush && axg_can_issue;
  wire axg_do_fresh = axg_in_restart && !axg_drain && !axg_any_flush && !axg_grid_busy;
  wire axg_do_piece = axg_valid_g && !axg_restart_g && (axg_hit_g != {N{1'b0}}) && axg_can_issue;
  wire [N-1:0] axg_pick_oh = {{(N - 1) {1'b0}}, 1'b1} << axg_pick;
  wire [N-1:0] axg_hit_left = axg_hit_g & ~axg_pick_oh;
  wire       axg_g_done = axg_valid_g && !axg_restart_g &&
      ((axg_hit_g == {N{1'b0}}) || (axg_do_piece && (axg_hit_left == {N{1'b0}})));
  wire axg_g_load = axg_q_nonempty && (!axg_valid_g || axg_g_done);

  assign axg_q_pop      = axg_g_load;
  assign axg_mask_re    = axg_do_piece;
  assign axg_mask_raddr = {axg_bank_g, axg_pick, axg_pos_g[7:5]};

  reg [63:0] axg_head_msb;

  always @(*) begin
    for (ib = 0; ib < 8; ib = ib + 1) begin
      axg_head_msb[63-8*ib-:8] = axg_q_head[G_DATA_LSB+8*ib+:8];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_valid_g   <= 1'b0;
      axg_nb_g      <= 4'd0;
      axg_idx_g     <= 6'd0;
      axg_bank_g    <= 1'b0;
      axg_pos_g     <= 28'd0;
      axg_restart_g <= 1'b0;
      axg_hit_g     <= {N{1'b0}};
    end else if (axg_g_load) begin
      axg_valid_g   <= 1'b1;
      axg_nb_g      <= axg_q_head[G_NB_LSB+:4];
      axg_idx_g     <= axg_q_head[G_IDX_LSB+:6];
      axg_bank_g    <= axg_h_bank;
      axg_pos_g     <= axg_q_head[G_POS_LSB+:28];
      axg_restart_g <= axg_q_head[G_RESTART];
      axg_hit_g     <= axg_h_hit;
    end else begin
      if (axg_g_done) begin
        axg_valid_g <= 1'b0;
      end
      if (axg_do_fresh) begin
        axg_restart_g <= 1'b0;
      end
      if (axg_do_piece) begin
        axg_hit_g <= axg_hit_left;
      end
    end
  end

  always @(posedge clk) begin
    if (axg_g_load) begin
      axg_data_g <= axg_head_msb;
    end
  end

  // STAGE S1: CONTAINER GEOMETRY
  reg [ 4:0] axg_c_s1;
  reg [63:0] axg_data_s1;
  reg [ 3:0] axg_nb_s1;
  reg [ 5:0] axg_idx_s1;
  reg        axg_bank_s1;
  reg [27:0] axg_pos_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_valid_s1 <= 1'b0;
      axg_flush_s1 <= 1'b0;
      axg_c_s1     <= 5'd0;
      axg_nb_s1    <= 4'd0;
      axg_idx_s1   <= 6'd0;
      axg_bank_s1  <= 1'b0;
      axg_pos_s1   <= 28'd0;
    end else begin
      axg_valid_s1 <= axg_do_piece || axg_do_flush;
      axg_flush_s1 <= axg_do_flush;
      axg_c_s1     <= axg_do_flush ? axg_fpick : axg_pick;
      axg_nb_s1    <= axg_nb_g;
      axg_idx_s1   <= axg_idx_g;
      axg_bank_s1  <= axg_bank_g;
      axg_pos_s1   <= axg_pos_g;
    end
  end

  always @(posedge clk) begin
    axg_data_s1 <= axg_data_g;
  end

  wire [AXC_W:0] axg_e_s1 = {axg_bank_s1, axg_c_s1[AXC_W-1:0]};
  wire [   11:0] axg_first_s1 = axg_cfg_first[12*axg_e_s1+:12];
  wire [   11:0] axg_nc_s1 = axg_cfg_nc[12*axg_e_s1+:12];
  wire [   12:0] axg_end_s1 = axg_cfg_end[13*axg_e_s1+:13];
  wire [   11:0] axg_gs_s1 = {axg_idx_s1, 6'd0};
  wire [   12:0] axg_ge_s1 = {1'b0, axg_gs_s1} + {6'd0, axg_nb_s1, 3'd0};
  wire           axg_pfirst_s1 = axg_first_s1 >= axg_gs_s1;
  wire           axg_plast_s1 = axg_end_s1 <= axg_ge_s1;
  wire [    6:0] axg_lo_s1 = axg_pfirst_s1 ? axg_first_s1[6:0] : axg_gs_s1[6:0];
  wire [    6:0] axg_hi_s1 = axg_plast_s1 ? axg_end_s1[6:0] : axg_ge_s1[6:0];
  wire [    6:0] axg_n_s1 = axg_hi_s1 - axg_lo_s1;  // at most 64
  wire [    5:0] axg_sh_s1 = axg_lo_s1[5:0];  // groups start on 64-bit steps

  // Container bits from the piece start to the container end, summed from
  // the table fields alongside the first-bit compare instead of after it
  wire [   12:0] axg_rest_mid_s1 = {1'b0, axg_nc_s1} + {1'b0, axg_first_s1} - {1'b0, axg_gs_s1};
  wire [   12:0] axg_rest_s1 = axg_pfirst_s1 ? {1'b0, axg_nc_s1} : axg_rest_mid_s1;

  reg  [   63:0] axg_data_s2;
  reg  [    4:0] axg_c_s2;
  reg  [    5:0] axg_sh_s2;
  reg  [    6:0] axg_n_s2;
  reg  [   12:0] axg_rest_s2;
  reg  [   11:0] axg_nc_s2;
  reg            axg_pfirst_s2;
  reg            axg_plast_s2;
  reg  [    7:0] axg_phase_s2;
  reg  [ BW-1:0] axg_kmask_s2;
  reg  [ DW-1:0] axg_dinit_s2;
  reg  [    5:0] axg_sample_s2;
  reg            axg_m3_s2;
  reg            axg_mbit_s2;
  reg  [    7:0] axg_nbf_m1_s2;
  reg  [   27:0] axg_pos_s2;
  reg            axg_bank_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_valid_s2  <= 1'b0;
      axg_flush_s2  <= 1'b0;
      axg_c_s2      <= 5'd0;
      axg_pfirst_s2 <= 1'b0;
      axg_plast_s2  <= 1'b0;
      axg_nbf_m1_s2 <= 8'd0;
      axg_bank_s2   <= 1'b0;
    end else begin
      axg_valid_s2  <= axg_valid_s1;
      axg_flush_s2  <= axg_flush_s1;
      axg_c_s2      <= axg_c_s1;
      axg_pfirst_s2 <= axg_pfirst_s1;
      axg_plast_s2  <= axg_plast_s1;
      axg_nbf_m1_s2 <= axg_bank_s1 ? axg_nbf_m1_b1 : axg_nbf_m1_b0;
      axg_bank_s2   <= axg_bank_s1;
    end
  end

  always @(posedge clk) begin
    axg_data_s2   <= axg_data_s1;
    axg_sh_s2     <= axg_sh_s1;
    axg_n_s2      <= axg_n_s1;
    axg_rest_s2   <= axg_rest_s1;
    axg_nc_s2     <= axg_nc_s1;
    axg_phase_s2  <= axg_cfg_phase[8*axg_e_s1+:8];
    axg_kmask_s2  <= axg_cfg_kmask[BW*axg_e_s1+:BW];
    axg_dinit_s2  <= axg_cfg_dinit[DW*axg_e_s1+:DW];
    axg_sample_s2 <= axg_cfg_sample[6*axg_e_s1+:6];
    axg_m3_s2     <= axg_cfg_m3[axg_e_s1];
    axg_mbit_s2   <= axg_mask_rdata[axg_pos_s1[4:0]];
    axg_pos_s2    <= axg_pos_s1;
  end

  // STAGE S2: PACKET GRID AND STUFFING
  reg [7:0] axg_cnt[0:N-1];  // basic frames to the next boundary
  reg [BW-1:0] axg_blk[0:N-1];  // basic frame index in the method 1 block
  reg [DW-1:0] axg_dist[0:N-1];  // stuffing bits reaching into the next frame
  reg [11:0] axg_stuff[0:N-1];  // stuffing bits of the current frame
  reg [N-1:0] axg_carry;
  reg [N-1:0] axg_close;

  wire axg_fr_s2 = axg_fresh[axg_c_s2];
  wire [7:0] axg_cnt0 = axg_fr_s2 ? axg_phase_s2 : axg_cnt[axg_c_s2];
  wire [BW-1:0] axg_blk0 = axg_fr_s2 ? {BW{1'b0}} : axg_blk[axg_c_s2];
  wire axg_blk_end = axg_blk0 == axg_kmask_s2;
  wire axg_bnd = axg_cnt0 == 8'd0;
  wire axg_carry_new = axg_open[axg_c_s2] || axg_bnd;
  wire axg_close_new = axg_carry_new && ((axg_nbf_m1_s2 == 8'd0) || (axg_cnt0 == 8'd1));
  wire [DW-1:0] axg_d0 = axg_fr_s2 ? axg_dinit_s2 : axg_dist[axg_c_s2];
  wire [DW-1:0] axg_ncw = {{(DW - 12) {1'b0}}, axg_nc_s2};
  wire axg_d_pos = !axg_d0[DW-1] && (axg_d0 != {DW{1'b0}});
  wire axg_d_ge = axg_d_pos && (axg_d0 >= axg_ncw);
  wire [11:0] axg_s_m1 = !axg_d_pos ? 12'd0 : (axg_d_ge ? axg_nc_s2 : axg_d0[11:0]);
  wire [11:0] axg_s_m3 = axg_mbit_s2 ? {6'd0, axg_sample_s2} : 12'd0;
  wire [11:0] axg_s_new = axg_m3_s2 ? axg_s_m3 : axg_s_m1;

  wire axg_upd = axg_valid_s2 && !axg_flush_s2 && axg_pfirst_s2;
  wire axg_carry_s2 = axg_pfirst_s2 ? axg_carry_new : axg_carry[axg_c_s2];
  wire axg_close_s2 = axg_pfirst_s2 ? axg_close_new : axg_close[axg_c_s2];

  // Keep candidates
  // Each stuffing source gets its own subtractor, so the distance compare
  // only steers the last mux into axg_keep_z.
  wire [12:0] axg_k_old = axg_rest_s2 - {1'b0, axg_stuff[axg_c_s2]};
  wire [12:0] axg_k_dist = {1'b0, axg_nc_s2} - {1'b0, axg_d0[11:0]};
  wire [12:0] axg_k_m3 = {1'b0, axg_nc_s2} - {1'b0, axg_s_m3};
  reg [12:0] axg_k_s2;

  always @(*) begin
    if (!axg_pfirst_s2) begin
      axg_k_s2 = axg_k_old;
    end else if (axg_m3_s2) begin
      axg_k_s2 = axg_k_m3;
    end else if (!axg_d_pos) begin
      axg_k_s2 = {1'b0, axg_nc_s2};
    end else if (axg_d_ge) begin
      axg_k_s2 = 13'd0;
    end else begin
      axg_k_s2 = axg_k_dist;
    end
  end

  wire axg_shut = axg_valid_s2 && !axg_flush_s2 && axg_plast_s2 && axg_close_s2;
  wire [N-1:0] axg_c_oh = {{(N - 1) {1'b0}}, 1'b1} << axg_c_s2;
  wire [N-1:0] axg_f_oh = {{(N - 1) {1'b0}}, 1'b1} << axg_fpick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ir = 0; ir < N; ir = ir + 1) begin
        axg_cnt[ir]   <= 8'd0;
        axg_blk[ir]   <= {BW{1'b0}};
        axg_dist[ir]  <= {DW{1'b0}};
        axg_stuff[ir] <= 12'd0;
      end
      axg_carry <= {N{1'b0}};
      axg_close <= {N{1'b0}};
    end else if (axg_grid_we != 2'd0) begin
      for (ir = 0; ir < 2; ir = ir + 1) begin
        if (axg_grid_we[ir]) begin
          axg_cnt[{axg_grid_pair[AXC_W-2:0], ir[0]}]  <= axg_grid_cnt[8*ir+:8];
          axg_blk[{axg_grid_pair[AXC_W-2:0], ir[0]}]  <= axg_grid_blk[BW*ir+:BW];
          axg_dist[{axg_grid_pair[AXC_W-2:0], ir[0]}] <= axg_grid_dist[DW*ir+:DW];
        end
      end
    end else if (axg_upd) begin
      axg_cnt[axg_c_s2]   <= axg_bnd ? axg_nbf_m1_s2 : axg_cnt0 - 8'd1;
      axg_blk[axg_c_s2]   <= axg_blk_end ? {BW{1'b0}} : axg_blk0 + 1'b1;
      axg_dist[axg_c_s2]  <= axg_blk_end ? axg_dinit_s2 : axg_d0 + axg_ncw;
      axg_stuff[axg_c_s2] <= axg_s_new;
      axg_carry[axg_c_s2] <= axg_carry_new;
      axg_close[axg_c_s2] <= axg_close_new;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_open  <= {N{1'b0}};
      axg_fresh <= {N{1'b1}};
    end else if (axg_do_fresh) begin
      axg_fresh <= axg_grid_keep ? {N{1'b0}} : {N{1'b1}};
    end else begin
      if (axg_do_flush) begin
        axg_open <= axg_open & ~axg_f_oh;
      end else if (axg_upd || axg_shut) begin
        axg_open <= (axg_open & ~axg_c_oh) | (axg_carry_s2 && !axg_shut ? axg_c_oh : {N{1'b0}});
      end
      if (axg_upd) begin
        axg_fresh <= axg_fresh & ~axg_c_oh;
      end
    end
  end

  // STAGE Z: SHIFT AND ZERO
  reg        axg_flush_z;
  reg [ 4:0] axg_c_z;
  reg [63:0] axg_data_z;
  reg [ 5:0] axg_sh_z;
  reg [ 6:0] axg_n_z;
  reg [12:0] axg_keep_z;  // signed, container bits before stuffing minus the piece offset
  reg        axg_first_z;
  reg        axg_last_z;
  reg [27:0] axg_pos_z;
  reg        axg_bank_z;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_valid_z <= 1'b0;
      axg_flush_z <= 1'b0;
      axg_c_z     <= 5'd0;
      axg_n_z     <= 7'd0;
      axg_first_z <= 1'b0;
      axg_last_z  <= 1'b0;
      axg_pos_z   <= 28'd0;
      axg_bank_z  <= 1'b0;
    end else begin
      axg_valid_z <= axg_valid_s2 && (axg_flush_s2 || axg_carry_s2);
      axg_flush_z <= axg_flush_s2;
      axg_c_z     <= axg_c_s2;
      axg_n_z     <= axg_flush_s2 ? 7'd0 : axg_n_s2;
      axg_first_z <= !axg_flush_s2 && axg_pfirst_s2 && axg_bnd;
      axg_last_z  <= axg_flush_s2 || (axg_plast_s2 && axg_close_s2);
      axg_pos_z   <= axg_pos_s2;
      axg_bank_z  <= axg_bank_s2;
    end
  end

  always @(posedge clk) begin
    axg_data_z <= axg_data_s2;
    axg_sh_z   <= axg_sh_s2;
    axg_keep_z <= axg_k_s2;
  end

  wire [63:0] axg_shifted_z = axg_data_z << axg_sh_z;
  wire        axg_keep_neg = axg_keep_z[12];
  wire        axg_keep_big = !axg_keep_neg && (axg_keep_z[11:0] >= {5'd0, axg_n_z});
  wire [ 6:0] axg_zeff = axg_keep_neg ? 7'd0 : (axg_keep_big ? axg_n_z : axg_keep_z[6:0]);
  wire [ 6:0] axg_zinv = 7'd64 - axg_zeff;
  wire [63:0] axg_tmask = {64{1'b1}} << axg_zinv;

  reg         axg_valid_o;
  reg  [ 4:0] axg_c_o;
  reg  [63:0] axg_data_o;
  reg  [ 6:0] axg_n_o;
  reg         axg_first_o;
  reg         axg_last_o;
  reg         axg_drop_o;
  reg  [27:0] axg_pos_o;
  reg         axg_bank_o;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_valid_o <= 1'b0;
      axg_c_o     <= 5'd0;
      axg_n_o     <= 7'd0;
      axg_first_o <= 1'b0;
      axg_last_o  <= 1'b0;
      axg_drop_o  <= 1'b0;
      axg_pos_o   <= 28'd0;
      axg_bank_o  <= 1'b0;
    end else begin
      axg_valid_o <= axg_valid_z;
      axg_c_o     <= axg_c_z;
      axg_n_o     <= axg_n_z;
      axg_first_o <= axg_first_z;
      axg_last_o  <= axg_last_z;
      axg_drop_o  <= axg_flush_z;
      axg_pos_o   <= axg_pos_z;
      axg_bank_o  <= axg_bank_z;
    end
  end

  always @(posedge clk) begin
    axg_data_o <= axg_flush_z ? 64'd0 : (axg_shifted_z & axg_tmask);
  end

  assign axg_pc_valid = axg_valid_o;
  assign axg_pc_flow = axg_c_o;
  assign axg_pc_data = axg_data_o;
  assign axg_pc_nbits = axg_n_o;
  assign axg_pc_first = axg_first_o;
  assign axg_pc_last = axg_last_o;
  assign axg_pc_drop = axg_drop_o;
  assign axg_pc_pos = axg_pos_o;
  assign axg_pc_bank = axg_bank_o;

  assign axg_inflight = {2'd0, axg_valid_s1} + {2'd0, axg_valid_s2} + {2'd0, axg_valid_z} +
      {2'd0, axg_valid_o};

  // NEXT CLOSE
  // Minimum over open flows of the frames left in their packet, in two
  // registered levels of four-way and eight-way minimum, each a balanced
  // tree of two-way minimums.
  wire [8:0] axg_nbf_nc = {1'b0, axg_nbf_m1_s2} + 9'd1;
  // The search is built for 32 containers, and places above AXC_N stay
  // closed at a reduced size.
  localparam LEFT_N = 32;
  reg [8:0] axg_left    [0:LEFT_N-1];
  reg [8:0] axg_min4    [       0:7];
  reg [8:0] axg_min4_s1 [       0:7];
  reg [8:0] axg_min_pair[       0:3];
  reg [8:0] axg_min_all;
  reg [8:0] axg_next_q;

  function [8:0] axg_min2;
    input [8:0] a;
    input [8:0] b;
    begin
      axg_min2 = (b < a) ? b : a;
    end
  endfunction

  always @(*) begin
    for (im = 0; im < LEFT_N; im = im + 1) begin
      if (im >= N) begin
        axg_left[im] = 9'd256;
      end else if (!axg_open[im]) begin
        axg_left[im] = 9'd256;
      end else if (axg_cnt[im] == 8'd0) begin
        axg_left[im] = axg_nbf_nc;
      end else begin
        axg_left[im] = {1'b0, axg_cnt[im]};
      end
    end
    for (im = 0; im < 8; im = im + 1) begin
      axg_min4[im] = axg_min2(axg_min2(axg_left[4*im], axg_left[4*im+1]),
                              axg_min2(axg_left[4*im+2], axg_left[4*im+3]));
    end
    for (im = 0; im < 4; im = im + 1) begin
      axg_min_pair[im] = axg_min2(axg_min4_s1[2*im], axg_min4_s1[2*im+1]);
    end
    axg_min_all = axg_min2(axg_min2(axg_min_pair[0], axg_min_pair[1]),
                           axg_min2(axg_min_pair[2], axg_min_pair[3]));
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (iq = 0; iq < 8; iq = iq + 1) begin
        axg_min4_s1[iq] <= 9'd256;
      end
      axg_next_q <= 9'd256;
    end else begin
      for (iq = 0; iq < 8; iq = iq + 1) begin
        axg_min4_s1[iq] <= axg_min4[iq];
      end
      axg_next_q <= axg_min_all;
    end
  end

  assign axg_next_close = axg_next_q;

endmodule
