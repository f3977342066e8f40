// Ingress position tracker: checks the framer sideband, labels beats and splits them

module cj_trk (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          fi_valid,
    input  wire [  63:0] fi_data,
    input  wire [   7:0] fi_hfn,
    input  wire [   7:0] fi_bf,
    input  wire [   8:0] fi_offset,
    input  wire [  63:0] tod,
    // Only the enable, word width and T of the link words are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [1023:0] reg_lcfg_b0,
    input  wire [1023:0] reg_lcfg_b1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire          reg_act_bank,
    input  wire          reg_cmt_busy,
    input  wire [  19:0] reg_cmt_hf,
    input  wire          cwd_sw_valid,
    input  wire [   3:0] cwd_sw_class,
    input  wire [   7:0] cwd_sw_byte,
    input  wire [  19:0] cwd_sw_hf,
    output wire          trk_cw_valid,
    output wire [  63:0] trk_cw_data,
    output wire [   7:0] trk_cw_mask,
    output wire [   7:0] trk_cw_x,
    output wire [   4:0] trk_cw_y,
    output wire [  19:0] trk_cw_hf,
    output wire          trk_cw_bank,
    output wire          trk_iq_valid,
    output wire [  63:0] trk_iq_data,
    output wire [   7:0] trk_iq_mask,
    output wire          trk_iq_sof,
    output wire [   2:0] trk_iq_sof_lane,
    output wire [  27:0] trk_iq_pos,
    output wire          trk_iq_bank,
    output wire          trk_resync,
    output wire          trk_live,
    output wire          trk_hf_start,
    output wire [  19:0] trk_hf_label,
    output wire [  19:0] trk_ing_hf,
    output wire          trk_bank,
    output wire [  63:0] trk_tod_cap,
    output wire [  19:0] trk_tod_hf,
    output wire [   3:0] trk_ev
);

  // The shared include files define constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [7:0] HFN_LAST = CJ_HFN_MOD - 1;
  localparam [19:0] HF_LAST = CJ_HF_MOD - 20'd1;
  localparam [19:0] HF_PER_BFN = CJ_HFN_MOD;
  localparam RX_SETTLE = 3'd6;  // cycles for a received BFN to reach the bank decision

  // BANK IN FORCE
  reg       trk_bank_q;

  // LINK WORD COPIES
  // Both banks are copied into flops so that the lane split and the
  // hyperframe start begin at flops rather than at the register ports. The
  // bank in force still selects its copy in its own cycle, so only a scalar
  // write, which goes to the pending bank, arrives one cycle later.
  reg       trk_en_b0;
  reg       trk_en_b1;
  reg [2:0] trk_beat_b0;
  reg [2:0] trk_beat_b1;
  reg [4:0] trk_cwb_b0;
  reg [4:0] trk_cwb_b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_en_b0   <= 1'b0;
      trk_en_b1   <= 1'b0;
      trk_beat_b0 <= 3'd0;
      trk_beat_b1 <= 3'd0;
      trk_cwb_b0  <= 5'd0;
      trk_cwb_b1  <= 5'd0;
    end else begin
      trk_en_b0   <= reg_lcfg_b0[CJ_LC_ING_EN];
      trk_en_b1   <= reg_lcfg_b1[CJ_LC_ING_EN];
      trk_beat_b0 <= reg_lcfg_b0[CJ_LC_BEAT_M1_LSB+:3];
      trk_beat_b1 <= reg_lcfg_b1[CJ_LC_BEAT_M1_LSB+:3];
      trk_cwb_b0  <= reg_lcfg_b0[CJ_LC_CWB_LSB+:5];
      trk_cwb_b1  <= reg_lcfg_b1[CJ_LC_CWB_LSB+:5];
    end
  end

  wire        trk_en = trk_bank_q ? trk_en_b1 : trk_en_b0;
  wire [ 3:0] trk_nbytes = {1'b0, (trk_bank_q ? trk_beat_b1 : trk_beat_b0)} + 4'd1;
  wire [ 4:0] trk_cwb = trk_bank_q ? trk_cwb_b1 : trk_cwb_b0;
  wire [ 8:0] trk_bflen = {trk_cwb, 4'd0};

  // STAGE 1: FRAMER BEAT
  reg         trk_valid_s1;
  reg  [63:0] trk_data_s1;
  reg  [ 7:0] trk_hfn_s1;
  reg  [ 7:0] trk_x_s1;
  reg  [ 8:0] trk_off_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_valid_s1 <= 1'b0;
      trk_hfn_s1   <= 8'd0;
      trk_x_s1     <= 8'd0;
      trk_off_s1   <= 9'd0;
    end else begin
      trk_valid_s1 <= fi_valid;
      trk_hfn_s1   <= fi_hfn;
      trk_x_s1     <= fi_bf;
      trk_off_s1   <= fi_offset;
    end
  end

  always @(posedge clk) begin
    trk_data_s1 <= fi_data;
  end

  // EXPECTED POSITION
  wire [9:0] trk_off_end = {1'b0, trk_off_s1} + {6'd0, trk_nbytes};
  wire trk_wrap = trk_off_end >= {1'b0, trk_bflen};
  wire trk_straddle = trk_off_end > {1'b0, trk_bflen};
  wire [8:0] trk_nx_off = trk_wrap ? trk_off_end[8:0] - trk_bflen : trk_off_end[8:0];
  wire [7:0] trk_nx_x = trk_x_s1 + {7'd0, trk_wrap};
  wire trk_hf_wrap = trk_wrap && (trk_x_s1 == 8'hFF);
  wire [7:0] trk_hfn_inc = (trk_hfn_s1 == HFN_LAST) ? 8'd0 : trk_hfn_s1 + 8'd1;
  wire [7:0] trk_nx_hfn = trk_hf_wrap ? trk_hfn_inc : trk_hfn_s1;

  reg trk_locked;
  reg [8:0] trk_exp_off;
  reg [7:0] trk_exp_x;
  reg [7:0] trk_exp_hfn;

  wire        trk_match = (trk_off_s1 == trk_exp_off) && (trk_x_s1 == trk_exp_x) &&
      (trk_hfn_s1 == trk_exp_hfn);
  wire trk_at_start = (trk_off_s1 == 9'd0) && (trk_x_s1 == 8'd0);
  wire trk_jump = trk_en && trk_locked && trk_valid_s1 && !trk_match;
  wire trk_lock = trk_en && !trk_locked && trk_valid_s1 && trk_at_start;
  wire trk_take = trk_en && trk_valid_s1 && ((trk_locked && trk_match) || trk_lock);
  wire trk_drop_lock = !trk_en && trk_locked;

  // hyperframe starts at the first byte, or inside the beat after X = 255
  wire trk_hfs_head = trk_take && trk_at_start;
  wire trk_hfs_mid = trk_take && trk_straddle && (trk_x_s1 == 8'hFF);
  wire trk_hfs = trk_hfs_head || trk_hfs_mid;
  wire trk_hfs_adv = trk_hfs && !trk_lock;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_locked  <= 1'b0;
      trk_exp_off <= 9'd0;
      trk_exp_x   <= 8'd0;
      trk_exp_hfn <= 8'd0;
    end else begin
      if (trk_jump || trk_drop_lock) begin
        trk_locked <= 1'b0;
      end else if (trk_lock) begin
        trk_locked <= 1'b1;
      end
      if (trk_take) begin
        trk_exp_off <= trk_nx_off;
        trk_exp_x   <= trk_nx_x;
        trk_exp_hfn <= trk_nx_hfn;
      end
    end
  end

  // LABELS
  reg  [11:0] trk_bfn_q;
  reg  [ 7:0] trk_hfnc_q;
  reg  [19:0] trk_lin_q;
  reg  [19:0] trk_prev_lin_q;
  reg  [ 7:0] trk_prev_hfn_q;
  reg         trk_bfn_known;
  reg  [19:0] trk_bfn150_q;

  // received BFN
  reg  [ 7:0] trk_rx_lo;
  reg  [ 3:0] trk_rx_hi;
  reg         trk_got_lo;
  reg         trk_got_hi;
  reg  [ 2:0] trk_rx_age;
  reg  [11:0] trk_cand_s1;
  reg  [19:0] trk_cand_a_s2;
  reg  [19:0] trk_cand_b_s2;
  reg  [19:0] trk_cand150_s3;

  // next hyperframe, counted and received
  reg  [11:0] trk_nx_bfn_cnt;
  reg  [19:0] trk_nx_lin_cnt;
  reg  [11:0] trk_nx_bfn_rx;
  reg  [19:0] trk_nx_lin_rx;
  reg  [ 7:0] trk_nx_hfnc;
  wire        trk_rx_ready = trk_got_lo && trk_got_hi && (trk_rx_age == RX_SETTLE);
  wire [19:0] trk_nx_lin = trk_rx_ready ? trk_nx_lin_rx : trk_nx_lin_cnt;

  // label of the locked hyperframe from the counted BFN
  wire [19:0] trk_lock_lin = trk_bfn150_q + {12'd0, trk_hfn_s1};

  // counted BFN times 150
  wire [19:0] trk_bfn150_d;

  assign trk_bfn150_d = ({8'd0, trk_bfn_q} << 7) + ({8'd0, trk_bfn_q} << 4) +
      ({8'd0, trk_bfn_q} << 2) + ({8'd0, trk_bfn_q} << 1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_nx_bfn_cnt <= 12'd0;
      trk_nx_lin_cnt <= 20'd0;
      trk_nx_bfn_rx  <= 12'd0;
      trk_nx_lin_rx  <= 20'd0;
      trk_nx_hfnc    <= 8'd0;
      trk_bfn150_q   <= 20'd0;
      trk_cand_s1    <= 12'd0;
      trk_cand_a_s2  <= 20'd0;
      trk_cand_b_s2  <= 20'd0;
      trk_cand150_s3 <= 20'd0;
    end else begin
      trk_nx_hfnc <= (trk_hfnc_q == HFN_LAST) ? 8'd0 : trk_hfnc_q + 8'd1;
      trk_nx_bfn_cnt <= trk_bfn_q + {11'd0, trk_hfnc_q == HFN_LAST};
      trk_nx_lin_cnt <= (trk_lin_q == HF_LAST) ? 20'd0 : trk_lin_q + 20'd1;
      trk_bfn150_q <= trk_bfn150_d;

      // received BFN times 150 in two adder stages
      trk_cand_s1 <= {trk_rx_hi, trk_rx_lo};
      trk_cand_a_s2 <= ({8'd0, trk_cand_s1} << 7) + ({8'd0, trk_cand_s1} << 4);
      trk_cand_b_s2 <= ({8'd0, trk_cand_s1} << 2) + ({8'd0, trk_cand_s1} << 1);
      trk_cand150_s3 <= trk_cand_a_s2 + trk_cand_b_s2;
      if (trk_hfnc_q == HFN_LAST) begin
        trk_nx_bfn_rx <= trk_cand_s1 + 12'd1;
        trk_nx_lin_rx <= (trk_cand150_s3 == CJ_HF_MOD - HF_PER_BFN) ? 20'd0 :
            trk_cand150_s3 + HF_PER_BFN;
      end else begin
        trk_nx_bfn_rx <= trk_cand_s1;
        trk_nx_lin_rx <= trk_cand150_s3 + {12'd0, trk_hfnc_q} + 20'd1;
      end
    end
  end

  // received bytes of the current hyperframe only
  wire trk_sw_cur = cwd_sw_valid && (cwd_sw_hf == trk_lin_q);
  wire trk_sw_lo = trk_sw_cur && (cwd_sw_class == CJ_CLS_BFN_LO);
  wire trk_sw_hi = trk_sw_cur && (cwd_sw_class == CJ_CLS_BFN_HI);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_rx_lo  <= 8'd0;
      trk_rx_hi  <= 4'd0;
      trk_got_lo <= 1'b0;
      trk_got_hi <= 1'b0;
      trk_rx_age <= 3'd0;
    end else if (trk_hfs || trk_jump || trk_drop_lock) begin
      trk_got_lo <= 1'b0;
      trk_got_hi <= 1'b0;
      trk_rx_age <= 3'd0;
    end else begin
      if (trk_sw_lo) begin
        trk_rx_lo  <= cwd_sw_byte;
        trk_got_lo <= 1'b1;
      end
      if (trk_sw_hi) begin
        trk_rx_hi  <= cwd_sw_byte[3:0];
        trk_got_hi <= 1'b1;
      end
      if (trk_sw_lo || trk_sw_hi) begin
        trk_rx_age <= 3'd0;
      end else if (trk_got_lo && trk_got_hi && trk_rx_age != RX_SETTLE) begin
        trk_rx_age <= trk_rx_age + 3'd1;
      end
    end
  end

  // BFN check at the hyperframe start
  wire trk_bfn_err = trk_hfs_adv && trk_rx_ready && trk_bfn_known &&
      (trk_nx_bfn_rx != trk_nx_bfn_cnt);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_bfn_q      <= 12'd0;
      trk_hfnc_q     <= 8'd0;
      trk_lin_q      <= 20'd0;
      trk_prev_lin_q <= 20'd0;
      trk_prev_hfn_q <= 8'd0;
      trk_bfn_known  <= 1'b0;
    end else if (trk_lock) begin
      trk_hfnc_q     <= trk_hfn_s1;
      trk_lin_q      <= trk_lock_lin;
      trk_prev_lin_q <= trk_lin_q;
      trk_prev_hfn_q <= trk_hfnc_q;
    end else if (trk_hfs_adv) begin
      trk_prev_lin_q <= trk_lin_q;
      trk_prev_hfn_q <= trk_hfnc_q;
      trk_hfnc_q     <= trk_nx_hfnc;
      trk_lin_q      <= trk_nx_lin;
      if (trk_rx_ready) begin
        trk_bfn_q     <= trk_nx_bfn_rx;
        trk_bfn_known <= 1'b1;
      end else begin
        trk_bfn_q <= trk_nx_bfn_cnt;
      end
    end
  end

  // HFN byte against the sideband of its hyperframe
  wire trk_hfn_err = cwd_sw_valid && (cwd_sw_class == CJ_CLS_HFN) &&
      (((cwd_sw_hf == trk_lin_q) && (cwd_sw_byte != trk_hfnc_q)) ||
       ((cwd_sw_hf != trk_lin_q) && (cwd_sw_hf == trk_prev_lin_q) && (cwd_sw_byte != trk_prev_hfn_q)));

  // BANK SWITCH
  // The decision for the next hyperframe start is prepared over two stages,
  // (next - h) mod 614400 below 307200 meaning at or after h.
  reg [20:0] trk_cmt_diff_s1;
  reg trk_cmt_due_s2;
  wire [19:0] trk_cmt_mod = trk_cmt_diff_s1[20] ? trk_cmt_diff_s1[19:0] + CJ_HF_MOD :
      trk_cmt_diff_s1[19:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_cmt_diff_s1 <= 21'd0;
      trk_cmt_due_s2  <= 1'b0;
    end else begin
      trk_cmt_diff_s1 <= {1'b0, trk_nx_lin} - {1'b0, reg_cmt_hf};
      trk_cmt_due_s2  <= trk_cmt_mod < CJ_HF_HALF;
    end
  end

  // A lock beat starts a hyperframe as well, but its label comes from the
  // sideband in the same cycle, so its decision adds the HFN to a registered
  // BFN*150 - h and compares the signed sum against 0 and -307200. The
  // difference is taken from the same BFN as trk_bfn150_q, because a lock
  // can come two cycles after a hyperframe start that changed the BFN.
  localparam [20:0] TRK_NEG_HALF = 21'd0 - {1'b0, CJ_HF_HALF};
  reg [20:0] trk_lock_base_q;
  wire [20:0] trk_lock_diff = trk_lock_base_q + {13'd0, trk_hfn_s1};
  wire trk_lock_due = trk_lock_diff[20] ? (trk_lock_diff < TRK_NEG_HALF) :
      (trk_lock_diff[19:0] < CJ_HF_HALF);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_lock_base_q <= 21'd0;
    end else begin
      trk_lock_base_q <= {1'b0, trk_bfn150_d} - {1'b0, reg_cmt_hf};
    end
  end

  wire trk_due = trk_lock ? trk_lock_due : trk_cmt_due_s2;
  wire trk_switch = trk_hfs && reg_cmt_busy && trk_due && (trk_bank_q == reg_act_bank);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_bank_q <= 1'b0;
    end else if (!reg_cmt_busy) begin
      trk_bank_q <= reg_act_bank;
    end else if (trk_switch) begin
      trk_bank_q <= ~reg_act_bank;
    end
  end

  // LANE SPLIT
  reg     [7:0] trk_cw_lanes;
  reg     [7:0] trk_iq_lanes;
  reg     [7:0] trk_nx_lanes;
  reg     [4:0] trk_y_low;
  reg           trk_sof;
  reg     [2:0] trk_sof_lane;
  reg     [2:0] trk_top_lane;
  reg     [9:0] trk_lane_off;
  reg     [8:0] trk_in_off;

  integer       j;

  always @(*) begin
    trk_cw_lanes = 8'd0;
    trk_iq_lanes = 8'd0;
    trk_nx_lanes = 8'd0;
    trk_y_low    = 5'd0;
    trk_sof      = 1'b0;
    trk_sof_lane = 3'd0;
    trk_top_lane = 3'd0;
    trk_lane_off = 10'd0;
    trk_in_off   = 9'd0;
    for (j = 7; j >= 0; j = j - 1) begin
      trk_lane_off = {1'b0, trk_off_s1} + j[9:0];
      trk_in_off   = (trk_lane_off >= {1'b0, trk_bflen}) ? trk_lane_off[8:0] - trk_bflen :
          trk_lane_off[8:0];
      if (j[3:0] < trk_nbytes) begin
        trk_nx_lanes[j] = trk_lane_off >= {1'b0, trk_bflen};
        if (trk_in_off < {4'd0, trk_cwb}) begin
          trk_cw_lanes[j] = 1'b1;
          trk_y_low       = trk_in_off[4:0];
        end else begin
          trk_iq_lanes[j] = 1'b1;
          if (trk_in_off == {4'd0, trk_cwb}) begin
            trk_sof      = 1'b1;
            trk_sof_lane = j[2:0];
          end
        end
      end
    end
    for (j = 0; j < 8; j = j + 1) begin
      if (trk_iq_lanes[j]) begin
        trk_top_lane = j[2:0];
      end
    end
  end

  wire trk_cw_next = (trk_cw_lanes & trk_nx_lanes) != 8'd0;
  wire trk_iq_next = trk_nx_lanes[trk_top_lane];

  // STAGE 2: OUTPUTS
  reg trk_cw_valid_s2;
  reg [63:0] trk_data_s2;
  reg [7:0] trk_cw_mask_s2;
  reg [7:0] trk_cw_x_s2;
  reg [4:0] trk_cw_y_s2;
  reg [19:0] trk_cw_hf_s2;
  reg trk_iq_valid_s2;
  reg [7:0] trk_iq_mask_s2;
  reg trk_sof_s2;
  reg [2:0] trk_sof_lane_s2;
  reg [27:0] trk_iq_pos_s2;
  reg trk_bank_s2;
  reg trk_resync_s2;
  reg trk_hfs_s2;
  reg [19:0] trk_hf_label_s2;
  reg [63:0] trk_tod_q;
  reg [19:0] trk_tod_hf_q;
  reg [3:0] trk_ev_s2;

  // LIVE FLAG
  // IQ and hyperframe starts go out only from the first hyperframe whose BFN
  // is known, so that no timestamp or egress start carries a counted BFN.
  reg trk_live_q;
  wire trk_go_live = (trk_hfs_adv && (trk_rx_ready || trk_bfn_known)) || (trk_lock && trk_bfn_known);
  wire trk_live_now = !(trk_jump || trk_drop_lock) && (trk_live_q || trk_go_live);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_live_q <= 1'b0;
    end else begin
      trk_live_q <= trk_live_now;
    end
  end

  // A beat that starts a hyperframe at its first byte already carries the
  // new label, while the state changes at the end of the cycle.
  wire [19:0] trk_lin_head = trk_lock ? trk_lock_lin : (trk_hfs_head ? trk_nx_lin : trk_lin_q);
  wire [19:0] trk_hf_new = trk_lock ? trk_lock_lin : trk_nx_lin;
  wire [19:0] trk_lin_next = (trk_x_s1 == 8'hFF) ? trk_nx_lin : trk_lin_head;
  wire        trk_bank_now = trk_switch ? ~reg_act_bank : trk_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_cw_valid_s2 <= 1'b0;
      trk_cw_mask_s2  <= 8'd0;
      trk_cw_x_s2     <= 8'd0;
      trk_cw_y_s2     <= 5'd0;
      trk_cw_hf_s2    <= 20'd0;
      trk_iq_valid_s2 <= 1'b0;
      trk_iq_mask_s2  <= 8'd0;
      trk_sof_s2      <= 1'b0;
      trk_sof_lane_s2 <= 3'd0;
      trk_iq_pos_s2   <= 28'd0;
      trk_bank_s2     <= 1'b0;
      trk_resync_s2   <= 1'b0;
      trk_hfs_s2      <= 1'b0;
      trk_hf_label_s2 <= 20'd0;
      trk_tod_q       <= 64'd0;
      trk_tod_hf_q    <= 20'd0;
      trk_ev_s2       <= 4'd0;
    end else begin
      trk_cw_valid_s2 <= trk_take && (trk_cw_lanes != 8'd0);
      trk_cw_mask_s2  <= trk_cw_lanes;
      trk_cw_x_s2     <= trk_cw_next ? trk_nx_x : trk_x_s1;
      trk_cw_y_s2     <= trk_y_low;
      trk_cw_hf_s2    <= trk_cw_next ? trk_lin_next : trk_lin_head;
      trk_iq_valid_s2 <= trk_take && (trk_iq_lanes != 8'd0) && trk_live_now;
      trk_iq_mask_s2  <= trk_iq_lanes;
      trk_sof_s2      <= trk_sof;
      trk_sof_lane_s2 <= trk_sof_lane;
      trk_iq_pos_s2   <= trk_iq_next ? {trk_lin_next, trk_nx_x} : {trk_lin_head, trk_x_s1};
      trk_bank_s2     <= trk_bank_now;
      trk_resync_s2   <= trk_jump || trk_drop_lock;
      trk_hfs_s2      <= trk_hfs && trk_live_now;
      trk_hf_label_s2 <= trk_hf_new;
      if (trk_hfs) begin
        trk_tod_q    <= tod;
        trk_tod_hf_q <= trk_hf_new;
      end
      trk_ev_s2 <= {trk_hfs && trk_live_now, trk_bfn_err, trk_hfn_err, trk_jump};
    end
  end

  always @(posedge clk) begin
    trk_data_s2 <= trk_data_s1;
  end

  assign trk_cw_valid    = trk_cw_valid_s2;
  assign trk_cw_data     = trk_data_s2;
  assign trk_cw_mask     = trk_cw_mask_s2;
  assign trk_cw_x        = trk_cw_x_s2;
  assign trk_cw_y        = trk_cw_y_s2;
  assign trk_cw_hf       = trk_cw_hf_s2;
  assign trk_cw_bank     = trk_bank_s2;
  assign trk_iq_valid    = trk_iq_valid_s2;
  assign trk_iq_data     = trk_data_s2;
  assign trk_iq_mask     = trk_iq_mask_s2;
  assign trk_iq_sof      = trk_sof_s2;
  assign trk_iq_sof_lane = trk_sof_lane_s2;
  assign trk_iq_pos      = trk_iq_pos_s2;
  assign trk_iq_bank     = trk_bank_s2;
  assign trk_resync      = trk_resync_s2;
  assign trk_live        = trk_live_q;
  assign trk_hf_start    = trk_hfs_s2;
  assign trk_hf_label    = trk_hf_label_s2;
  assign trk_ing_hf      = trk_lin_q;
  assign trk_bank        = trk_bank_q;
  assign trk_tod_cap     = trk_tod_q;
  assign trk_tod_hf      = trk_tod_hf_q;
  assign trk_ev          = trk_ev_s2;

endmodule
