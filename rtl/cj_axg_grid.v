// Gather grid keeper: carries the packet grid and method 1 blocks across restarts

module cj_axg_grid #(
    parameter AXC_N = 32  // containers per link, a power of two
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [         7:0] axg_nbf_m1_b0,
    input  wire [         7:0] axg_nbf_m1_b1,
    input  wire [24*AXC_N-1:0] axg_cfg_nc,
    input  wire [16*AXC_N-1:0] axg_cfg_phase,
    input  wire [30*AXC_N-1:0] axg_cfg_kmask,
    input  wire [58*AXC_N-1:0] axg_cfg_dinit,
    input  wire [   AXC_N-1:0] axg_cfg_same,
    input  wire                axg_link_keep,
    input  wire                axg_frame,
    input  wire                axg_restart,
    input  wire                axg_resync,
    input  wire                axg_origin,
    input  wire [        27:0] axg_pos,
    input  wire                axg_bank,
    output wire                axg_grid_busy,
    output wire                axg_grid_keep,
    output wire [   AXC_N-1:0] axg_grid_hold,
    output wire [         1:0] axg_grid_we,
    output wire [         3:0] axg_grid_pair,
    output wire [        15:0] axg_grid_cnt,   // two containers per write
    output wire [        29:0] axg_grid_blk,
    output wire [        57:0] axg_grid_dist
);

  // The shared include files define constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DW = CJ_M1_DIST_W;
  localparam BW = CJ_M1_BLK_W;
  localparam AXC_W = $clog2(AXC_N);
  localparam PAIRS = AXC_N / 2;
  localparam HORNER_STEPS = 14;  // two distance bits per step

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DIST = 3'd1;
  localparam [2:0] ST_MOD = 3'd2;
  localparam [2:0] ST_SUM = 3'd3;
  localparam [2:0] ST_WALK = 3'd4;

  // COUNT FROM THE ORIGIN
  reg           axg_known;  // an origin exists
  reg           axg_org_bank;  // bank of the frames counted
  reg  [   7:0] axg_res;  // basic frames since the origin, modulo N_bf
  reg  [BW-1:0] axg_count;  // basic frames since the origin, modulo 2^15
  reg  [  27:0] axg_last;  // position of the last basic frame counted

  reg  [   2:0] axg_state;
  reg  [   7:0] axg_nbf_m1;
  wire [   8:0] axg_nbf = {1'b0, axg_nbf_m1} + 9'd1;
  wire [   7:0] axg_nbf_m1_org = axg_org_bank ? axg_nbf_m1_b1 : axg_nbf_m1_b0;
  wire [   7:0] axg_nbf_m1_new = axg_bank ? axg_nbf_m1_b1 : axg_nbf_m1_b0;
  wire          axg_res_next = axg_res == axg_nbf_m1_org;

  // A restart keeps the count unless it is the first start, the first after
  // ingress was off, or a bank change that moves N_bf or has ingress off in
  // either bank. After a resynchronization the count is carried over the
  // lost frames. At a live bank change the restart frame follows the last
  // one counted, and only the containers that the commit changes are
  // written.
  wire          axg_same_bank = axg_bank == axg_org_bank;
  wire          axg_go_on = axg_known && !axg_origin && (axg_same_bank || axg_link_keep);
  wire          axg_resume = axg_resync && axg_go_on;
  wire          axg_carry = !axg_resync && !axg_same_bank && axg_go_on;
  wire          axg_start = axg_restart && axg_resume && (axg_state == ST_IDLE);
  wire          axg_live = axg_restart && axg_carry && (axg_state == ST_IDLE);

  // DISTANCE AND ITS RESIDUE
  // The residue of the label distance modulo N_bf is taken two bits per
  // cycle, MSB first, each bit a doubling and one conditional subtract, so no
  // divider is needed and the result is exact for every N_bf.
  reg  [BW-1:0] axg_dist_pos;  // low bits of the distance, for the block count
  reg  [  27:0] axg_shift;
  reg  [   7:0] axg_acc;
  reg  [   3:0] axg_step;
  reg  [  27:0] axg_res_pos;
  reg  [   7:0] axg_g;  // grid residue of the resume frame
  reg  [BW-1:0] axg_b;  // block count of the resume frame

  wire [  28:0] axg_diff = {1'b0, axg_res_pos} - {1'b0, axg_last};
  wire [  27:0] axg_diff_mod = axg_diff[28] ? axg_diff[27:0] + CJ_POS_MOD : axg_diff[27:0];

  function [7:0] axg_dbl;
    input [7:0] a;
    input bit_in;
    input [8:0] n;
    reg [8:0] t;
    begin
      t = {a, bit_in};
      axg_dbl = (t >= n) ? t[7:0] - n[7:0] : t[7:0];
    end
  endfunction

  wire [      7:0] axg_h1 = axg_dbl(axg_acc, axg_shift[27], axg_nbf);
  wire [      7:0] axg_h2 = axg_dbl(axg_h1, axg_shift[26], axg_nbf);
  wire [      8:0] axg_sum = {1'b0, axg_acc} + {1'b0, axg_res};
  wire [      7:0] axg_sum_mod = (axg_sum >= axg_nbf) ? axg_sum[7:0] - axg_nbf[7:0] : axg_sum[7:0];

  // WALK
  // The walk visits only the pairs it writes, lowest first, so a live bank
  // change that keeps most containers holds the restart for a few cycles.
  // The pairs to write and the first of them are registered from the kept
  // bits ahead of the restart.
  reg  [AXC_N-1:0] axg_hold;  // containers the walk leaves alone
  reg  [PAIRS-1:0] axg_todo;  // pairs left to write
  reg  [      3:0] axg_pair;
  reg  [PAIRS-1:0] axg_live_todo;
  reg  [      3:0] axg_live_first;
  reg              axg_live_none;

  function [3:0] axg_lowest;
    input [PAIRS-1:0] set;
    integer k;
    begin
      axg_lowest = 4'd0;
      for (k = PAIRS - 1; k >= 0; k = k - 1) begin
        if (set[k]) begin
          axg_lowest = k[3:0];
        end
      end
    end
  endfunction

  wire    [PAIRS-1:0] axg_todo_left = axg_todo & ~({{(PAIRS - 1) {1'b0}}, 1'b1} << axg_pair);
  wire    [      3:0] axg_left_first = axg_lowest(axg_todo_left);
  wire    [      3:0] axg_todo_first = axg_lowest(axg_live_todo);
  reg     [PAIRS-1:0] axg_todo_now;

  integer             ik;

  always @(*) begin
    for (ik = 0; ik < PAIRS; ik = ik + 1) begin
      axg_todo_now[ik] = !(axg_cfg_same[2*ik] && axg_cfg_same[2*ik+1]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_live_todo  <= {PAIRS{1'b0}};
      axg_live_first <= 4'd0;
      axg_live_none  <= 1'b1;
    end else begin
      axg_live_todo  <= axg_todo_now;
      axg_live_first <= axg_todo_first;
      axg_live_none  <= axg_live_todo == {PAIRS{1'b0}};
    end
  end

  reg axg_valid_a;
  reg axg_valid_b;
  reg axg_valid_c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_state    <= ST_IDLE;
      axg_known    <= 1'b0;
      axg_org_bank <= 1'b0;
      axg_res      <= 8'd0;
      axg_count    <= {BW{1'b0}};
      axg_last     <= 28'd0;
      axg_nbf_m1   <= 8'd0;
      axg_res_pos  <= 28'd0;
      axg_dist_pos <= {BW{1'b0}};
      axg_shift    <= 28'd0;
      axg_acc      <= 8'd0;
      axg_step     <= 4'd0;
      axg_g        <= 8'd0;
      axg_b        <= {BW{1'b0}};
      axg_pair     <= 4'd0;
      axg_hold     <= {AXC_N{1'b0}};
      axg_todo     <= {PAIRS{1'b0}};
    end else begin
      case (axg_state)
        ST_IDLE: begin
          if (axg_start) begin
            axg_state    <= ST_DIST;
            axg_res_pos  <= axg_pos;
            axg_nbf_m1   <= axg_nbf_m1_new;
            axg_org_bank <= axg_bank;
            axg_hold     <= {AXC_N{1'b0}};
          end else if (axg_live && axg_live_none) begin
            // every container kept
            axg_org_bank <= axg_bank;
            axg_hold     <= axg_cfg_same;
            axg_res      <= axg_res_next ? 8'd0 : axg_res + 8'd1;
            axg_count    <= axg_count + 1'b1;
            axg_last     <= axg_pos;
          end else if (axg_live) begin
            axg_state    <= ST_WALK;
            axg_res_pos  <= axg_pos;
            axg_nbf_m1   <= axg_nbf_m1_new;
            axg_org_bank <= axg_bank;
            axg_hold     <= axg_cfg_same;
            axg_g        <= axg_res_next ? 8'd0 : axg_res + 8'd1;
            axg_b        <= axg_count + 1'b1;
            axg_todo     <= axg_live_todo;
            axg_pair     <= axg_live_first;
          end else if (axg_restart) begin
            // new origin
            axg_known    <= 1'b1;
            axg_org_bank <= axg_bank;
            axg_res      <= 8'd0;
            axg_count    <= {BW{1'b0}};
            axg_last     <= axg_pos;
            axg_hold     <= {AXC_N{1'b0}};
          end else if (axg_frame) begin
            axg_res   <= axg_res_next ? 8'd0 : axg_res + 8'd1;
            axg_count <= axg_count + 1'b1;
            axg_last  <= axg_pos;
          end
        end

        ST_DIST: begin
          axg_state    <= ST_MOD;
          axg_dist_pos <= axg_diff_mod[BW-1:0];
          axg_shift    <= axg_diff_mod;
          axg_acc      <= 8'd0;
          axg_step     <= 4'd0;
        end

        ST_MOD: begin
          axg_acc   <= axg_h2;
          axg_shift <= {axg_shift[25:0], 2'd0};
          axg_step  <= axg_step + 4'd1;
          if (axg_step == HORNER_STEPS - 1) begin
            axg_state <= ST_SUM;
          end
        end

        ST_SUM: begin
          axg_state <= ST_WALK;
          axg_g     <= axg_sum_mod;
          axg_b     <= axg_count + axg_dist_pos;
          axg_todo  <= {PAIRS{1'b1}};
          axg_pair  <= 4'd0;
        end

        default: begin
          axg_todo <= axg_todo_left;
          axg_pair <= axg_left_first;
          if (axg_todo_left == {PAIRS{1'b0}}) begin
            axg_state <= ST_IDLE;
            axg_res   <= axg_g;
            axg_count <= axg_b;
            axg_last  <= axg_res_pos;
          end
        end
      endcase
    end
  end

  // STAGE A: TABLE FIELDS OF A PAIR
  reg     [   3:0] axg_pair_a;
  reg     [   1:0] axg_wr_a;
  reg     [   7:0] axg_phase_a                                              [0:1];
  reg     [  11:0] axg_nc_a                                                 [0:1];
  reg     [BW-1:0] axg_kmask_a                                              [0:1];
  reg     [DW-1:0] axg_dinit_a                                              [0:1];

  wire             axg_issue = axg_state == ST_WALK;
  wire             axg_bank_w = axg_org_bank;

  wire    [   1:0] axg_hold_pair = axg_hold[{axg_pair[AXC_W-2:0], 1'b0}+:2];

  integer          ia;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_valid_a <= 1'b0;
      axg_pair_a  <= 4'd0;
      axg_wr_a    <= 2'd0;
    end else begin
      axg_valid_a <= axg_issue;
      axg_pair_a  <= axg_pair;
      axg_wr_a    <= axg_issue ? ~axg_hold_pair : 2'd0;
    end
  end

  always @(posedge clk) begin
    for (ia = 0; ia < 2; ia = ia + 1) begin
      axg_phase_a[ia] <= axg_cfg_phase[8*{axg_bank_w, axg_pair[AXC_W-2:0], ia[0]}+:8];
      axg_nc_a[ia]    <= axg_cfg_nc[12*{axg_bank_w, axg_pair[AXC_W-2:0], ia[0]}+:12];
      axg_kmask_a[ia] <= axg_cfg_kmask[BW*{axg_bank_w, axg_pair[AXC_W-2:0], ia[0]}+:BW];
      axg_dinit_a[ia] <= axg_cfg_dinit[DW*{axg_bank_w, axg_pair[AXC_W-2:0], ia[0]}+:DW];
    end
  end

  // STAGE B: GRID COUNT, BLOCK INDEX, STUFFING PRODUCT
  // The low eight bits of the block index are zero here, because every
  // restart frame has X 0, so only bits 14:8 are multiplied by N_c.
  reg     [   3:0] axg_pair_b;
  reg     [   1:0] axg_wr_b;
  reg     [   7:0] axg_cnt_b  [0:1];
  reg     [BW-1:0] axg_blk_b  [0:1];
  reg     [  18:0] axg_prod_b [0:1];
  reg     [DW-1:0] axg_dinit_b[0:1];
  reg     [   8:0] axg_back   [0:1];
  reg     [BW-1:0] axg_bidx   [0:1];

  integer          ib;

  always @(*) begin
    for (ib = 0; ib < 2; ib = ib + 1) begin
      axg_back[ib] = {1'b0, axg_phase_a[ib]} - {1'b0, axg_g};
      axg_bidx[ib] = axg_b & axg_kmask_a[ib];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_valid_b <= 1'b0;
      axg_pair_b  <= 4'd0;
      axg_wr_b    <= 2'd0;
    end else begin
      axg_valid_b <= axg_valid_a;
      axg_pair_b  <= axg_pair_a;
      axg_wr_b    <= axg_wr_a;
    end
  end

  always @(posedge clk) begin
    for (ib = 0; ib < 2; ib = ib + 1) begin
      axg_cnt_b[ib]   <= axg_back[ib][8] ? axg_back[ib][7:0] + axg_nbf[7:0] : axg_back[ib][7:0];
      axg_blk_b[ib]   <= axg_bidx[ib];
      axg_prod_b[ib]  <= {12'd0, axg_bidx[ib][BW-1:8]} * {7'd0, axg_nc_a[ib]};
      axg_dinit_b[ib] <= axg_dinit_a[ib];
    end
  end

  // STAGE C: WRITE PORT
  reg     [   3:0] axg_pair_c;
  reg     [   1:0] axg_wr_c;
  reg     [   7:0] axg_cnt_c  [0:1];
  reg     [BW-1:0] axg_blk_c  [0:1];
  reg     [DW-1:0] axg_dist_c [0:1];

  integer          ic;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_valid_c <= 1'b0;
      axg_pair_c  <= 4'd0;
      axg_wr_c    <= 2'd0;
    end else begin
      axg_valid_c <= axg_valid_b;
      axg_pair_c  <= axg_pair_b;
      axg_wr_c    <= axg_wr_b;
    end
  end

  always @(posedge clk) begin
    for (ic = 0; ic < 2; ic = ic + 1) begin
      axg_cnt_c[ic]  <= axg_cnt_b[ic];
      axg_blk_c[ic]  <= axg_blk_b[ic];
      axg_dist_c[ic] <= axg_dinit_b[ic] + {{(DW - 27) {1'b0}}, axg_prod_b[ic], 8'd0};
    end
  end

  // The restart is held until the last pair is written, and the cut keeps
  // the written state instead of loading the origin values.
  reg axg_keep_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_keep_q <= 1'b0;
    end else if (axg_start || axg_live) begin
      axg_keep_q <= 1'b1;
    end else if (axg_restart) begin
      axg_keep_q <= 1'b0;
    end
  end

  assign axg_grid_busy = (axg_state != ST_IDLE) || axg_valid_a || axg_valid_b || axg_valid_c;
  assign axg_grid_keep = axg_keep_q;
  assign axg_grid_hold = axg_hold;
  assign axg_grid_we   = axg_wr_c;
  assign axg_grid_pair = axg_pair_c;
  assign axg_grid_cnt  = {axg_cnt_c[1], axg_cnt_c[0]};
  assign axg_grid_blk  = {axg_blk_c[1], axg_blk_c[0]};
  assign axg_grid_dist = {axg_dist_c[1], axg_dist_c[0]};

endmodule
