// Validation of one link's pending bank and the timed bank switch.

module cj_reg_commit #(
    parameter LINK = 0
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          cm_init,
    input  wire [   8:0] cm_init_addr,
    input  wire          tbl_we,
    input  wire [   1:0] tbl_link,
    input  wire [  11:0] tbl_addr,
    input  wire [  31:0] tbl_wdata,
    input  wire          tbl_bank,
    input  wire          cm_go,
    input  wire [  11:0] cm_bfn,
    input  wire [   7:0] cm_hfn,
    input  wire [1023:0] pend_cfg,
    input  wire [1023:0] act_cfg,
    input  wire [  19:0] ing_hf,
    input  wire [  19:0] egr_hf,
    input  wire          egr_run,
    input  wire          sch_gap_bad,
    input  wire [  15:0] bf_cycles,
    output wire          cm_act_bank,
    output wire          cm_busy,
    output wire [  19:0] cm_hf,
    output wire          cm_done,
    output wire          cm_refused,
    output wire          cm_answer,
    output wire          cm_st_refused,
    output wire [   3:0] cm_st_reason
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // SCAN RANGE
  localparam [5:0] ENT_LAST = 6'd33;  // 32 containers, then the VSD and Ctrl_AxC rings

  // LIMITS
  localparam [4:0] CWB_MAX = CJ_CWB_MAX;
  localparam [10:0] PCM_MIN = 11'd64;
  localparam [10:0] PCM_MAX = 11'd1500;
  localparam [11:0] REASM_BYTES = 12'd2048;  // reassembly places of one slow C&M frame
  localparam [19:0] HFN_MAX = 20'd149;

  // STATES
  localparam [3:0] V_IDLE = 4'd0;
  localparam [3:0] V_SCALAR = 4'd1;
  localparam [3:0] V_SCAN = 4'd2;
  localparam [3:0] V_DRAIN = 4'd3;
  localparam [3:0] V_SAMPLE = 4'd4;
  localparam [3:0] V_DIFF = 4'd5;
  localparam [3:0] V_WRAP = 4'd6;
  localparam [3:0] V_DECIDE = 4'd7;
  localparam [3:0] V_RESULT = 4'd8;

  reg  [ 3:0] cm_state;
  reg         cm_bank_q;
  reg         cm_busy_q;
  reg  [19:0] cm_hf_q;
  reg  [19:0] cm_hf_lag_q;
  reg         cm_done_q;
  reg         cm_refused_q;
  reg         cm_answer_q;
  reg         cm_st_refused_q;
  reg  [ 3:0] cm_st_reason_q;

  wire        cm_pbank = ~cm_bank_q;

  // SNOOP
  wire        sn_hit = tbl_we && (tbl_link == LINK[1:0]);
  wire [ 1:0] sn_scm_en;
  wire [ 1:0] sn_scm_ts;

  // PENDING SCALARS
  // The fields the checks use are copied into flops every cycle, which takes
  // the bank select off the check paths. Both banks are still for many
  // cycles before a commit reads them, because scalars are written over APB
  // and the active bank changes only at the end of a commit.
  reg  [ 4:0] pc_cwb;
  reg  [ 2:0] pc_beat_m1;
  reg  [ 7:0] pc_nbf_m1;
  reg  [ 9:0] pc_win_m1;
  reg  [10:0] pc_pcm;
  reg  [15:0] pc_scm_max;
  reg         pc_ing;
  reg         pc_egr;
  reg  [ 7:0] cfg_lag_max;
  reg         ac_ing;

  always @(posedge clk) begin
    pc_cwb <= pend_cfg[CJ_LC_CWB_LSB+:5];
    pc_beat_m1 <= pend_cfg[CJ_LC_BEAT_M1_LSB+:3];
    pc_nbf_m1 <= pend_cfg[CJ_LC_NBF_M1_LSB+:8];
    pc_win_m1 <= pend_cfg[CJ_LC_WIN_M1_LSB+:10];
    pc_pcm <= pend_cfg[CJ_LC_PCM_LSB+:11];
    pc_scm_max <= pend_cfg[CJ_LC_SCM_MAX_LSB+:16];
    pc_ing <= pend_cfg[CJ_LC_ING_EN];
    pc_egr <= pend_cfg[CJ_LC_EGR_EN];
    cfg_lag_max <= (pend_cfg[CJ_LC_LAG_LSB+:8] > act_cfg[CJ_LC_LAG_LSB+:8]) ?
        pend_cfg[CJ_LC_LAG_LSB+:8] : act_cfg[CJ_LC_LAG_LSB+:8];
    ac_ing <= act_cfg[CJ_LC_ING_EN];
  end

  wire [3:0] pc_nb = {1'b0, pc_beat_m1} + 4'd1;
  wire [8:0] pc_nbf = {1'b0, pc_nbf_m1} + 9'd1;
  wire [10:0] pc_win = {1'b0, pc_win_m1} + 11'd1;
  wire pc_any = pc_ing || pc_egr;
  wire [8:0] pc_cwb16 = {pc_cwb, 4'd0};
  wire [10:0] pc_nb149 = {pc_nb, 7'd0} + {3'd0, pc_nb, 4'd0} + {5'd0, pc_nb, 2'd0} + {7'd0, pc_nb};
  wire [11:0] pc_iq_bits = {pc_cwb, 7'd0} - {4'd0, pc_cwb, 3'd0};

  // SLOW C&M MAP
  wire [14:0] mp_rate;

  cj_reg_cmt_map u_map (
      .clk         (clk),
      .rst_n       (rst_n),
      .cm_init     (cm_init),
      .cm_init_addr(cm_init_addr),
      .sn_hit      (sn_hit),
      .tbl_addr    (tbl_addr),
      .tbl_wdata   (tbl_wdata),
      .tbl_bank    (tbl_bank),
      .mp_start    (cm_state == V_SCALAR),
      .cm_pbank    (cm_pbank),
      .pc_cwb      (pc_cwb),
      .mp_rate     (mp_rate)
  );

  reg ck_format;
  reg ck_beats;
  reg ck_window;
  reg ck_payload;
  reg ck_scm_ts;
  reg ck_scm_rate;
  reg ck_segs;
  reg seg_en;
  reg seg_done;
  reg [11:0] seg_acc;
  reg [15:0] seg_longest;
  wire [12:0] seg_next = {1'b0, seg_acc} + {2'd0, pc_pcm};
  reg ck_axc;
  reg ck_ring;
  reg ck_any;
  reg ck_egr;
  reg [11:0] ck_iq_bits;
  reg [8:0] ck_nbf;
  reg [10:0] ck_win;

  // SCAN
  reg [5:0] sc_i;
  reg [5:0] sc_j;
  wire sc_issue = (cm_state == V_SCAN);
  wire sc_busy;
  wire p4_valid;
  wire p4_self;
  wire p4_cout;
  wire p4_pay;
  wire p4_ring_over;
  wire p4_covl;
  wire p4_rovl;

  cj_reg_cmt_scan u_scan (
      .clk         (clk),
      .rst_n       (rst_n),
      .cm_init     (cm_init),
      .cm_init_addr(cm_init_addr[6:0]),
      .sn_hit      (sn_hit),
      .tbl_addr    (tbl_addr),
      .tbl_wdata   (tbl_wdata),
      .tbl_bank    (tbl_bank),
      .cm_pbank    (cm_pbank),
      .sc_issue    (sc_issue),
      .sc_i        (sc_i),
      .sc_j        (sc_j),
      .ck_any      (ck_any),
      .ck_egr      (ck_egr),
      .ck_iq_bits  (ck_iq_bits),
      .ck_nbf      (ck_nbf),
      .ck_win      (ck_win),
      .sn_scm_en   (sn_scm_en),
      .sn_scm_ts   (sn_scm_ts),
      .sc_busy     (sc_busy),
      .p4_valid    (p4_valid),
      .p4_self     (p4_self),
      .p4_cout     (p4_cout),
      .p4_pay      (p4_pay),
      .p4_ring_over(p4_ring_over),
      .p4_covl     (p4_covl),
      .p4_rovl     (p4_rovl)
  );

  // SCHEDULER GAP FLAG
  reg gap_bad_q;
  reg [15:0] bf_cycles_q;

  always @(posedge clk) begin
    bf_cycles_q <= bf_cycles;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_bad_q <= 1'b0;
    end else begin
      gap_bad_q <= sch_gap_bad;
    end
  end

  // LABEL ARITHMETIC
  // hf = BFN * 150 + HFN as shifts and adds, over two cycles.
  reg [11:0] lb_bfn;
  reg [7:0] lb_hfn;
  reg [19:0] lb_part_a;
  reg [19:0] lb_part_b;
  reg [19:0] lb_hf;
  reg [19:0] lb_ing;
  reg [19:0] lb_egr;
  reg lb_ing_on;
  reg lb_egr_on;
  reg [20:0] lb_d_ing;
  reg [20:0] lb_d_egr;
  reg [20:0] lb_lag_sum;
  reg [19:0] lb_hf_lag;
  wire [7:0] lb_lag = cfg_lag_max;
  wire lb_ing_ahead = (lb_d_ing != 21'd0) && (lb_d_ing < {1'b0, CJ_HF_HALF});
  wire lb_egr_ahead = (lb_d_egr != 21'd0) && (lb_d_egr < {1'b0, CJ_HF_HALF});
  wire        lb_ok = (lb_ing_ahead || !lb_ing_on) && (lb_egr_ahead || !lb_egr_on) &&
      ({12'd0, lb_hfn} <= HFN_MAX);
  wire        lb_stale = (lb_ing != ing_hf) || (lb_egr != egr_hf) || (lb_egr_on != egr_run) ||
      (lb_ing_on != ac_ing);

  always @(posedge clk) begin
    lb_part_a <= {lb_bfn, 7'd0} + {4'd0, lb_bfn, 4'd0};
    lb_part_b <= {6'd0, lb_bfn, 2'd0} + {7'd0, lb_bfn, 1'b0} + {12'd0, lb_hfn};
    lb_hf     <= lb_part_a + lb_part_b;
    if (cm_go && cm_state == V_IDLE) begin
      lb_bfn <= cm_bfn;
      lb_hfn <= cm_hfn;
    end
    if (cm_state == V_SAMPLE) begin
      lb_ing     <= ing_hf;
      lb_egr     <= egr_hf;
      lb_ing_on  <= ac_ing;
      lb_egr_on  <= egr_run;
      lb_lag_sum <= {1'b0, lb_hf} + {13'd0, lb_lag};
    end
    if (cm_state == V_DIFF) begin
      lb_d_ing <= {1'b0, lb_hf} - {1'b0, lb_ing};
      lb_d_egr <= {1'b0, lb_hf} - {1'b0, lb_egr};
      lb_hf_lag <= (lb_lag_sum >= {1'b0, CJ_HF_MOD}) ? lb_lag_sum[19:0] - CJ_HF_MOD : lb_lag_sum[19:0];
    end
    if (cm_state == V_WRAP) begin
      lb_d_ing <= lb_d_ing[20] ? lb_d_ing + {1'b0, CJ_HF_MOD} : lb_d_ing;
      lb_d_egr <= lb_d_egr[20] ? lb_d_egr + {1'b0, CJ_HF_MOD} : lb_d_egr;
    end
  end

  // SEQUENCE
  wire seg_fail = seg_en && ({4'd0, seg_longest} > {8'd0, seg_acc});
  wire rate_fail = ck_egr && ({1'b0, mp_rate} > bf_cycles_q);
  wire ck_early_fail = ck_format || ck_beats || ck_window || ck_payload || ck_segs ||
      ck_scm_ts || ck_scm_rate || ck_axc || ck_ring;
  reg [3:0] ck_reason;

  always @(*) begin
    if (ck_format) begin
      ck_reason = CJ_REF_FORMAT;
    end else if (ck_beats) begin
      ck_reason = CJ_REF_BEATS;
    end else if (ck_window) begin
      ck_reason = CJ_REF_WINDOW;
    end else if (ck_payload) begin
      ck_reason = CJ_REF_PAYLOAD;
    end else if (ck_segs) begin
      ck_reason = CJ_REF_SCM_SEGS;
    end else if (ck_scm_ts) begin
      ck_reason = CJ_REF_SCM_TS;
    end else if (ck_scm_rate) begin
      ck_reason = CJ_REF_SCM_RATE;
    end else if (ck_axc) begin
      ck_reason = CJ_REF_AXC;
    end else if (ck_ring) begin
      ck_reason = CJ_REF_RING;
    end else begin
      // Only the scheduler gap flag is left
      ck_reason = CJ_REF_PORT_GAP;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_state        <= V_IDLE;
      sc_i            <= 6'd0;
      sc_j            <= 6'd0;
      ck_format       <= 1'b0;
      ck_beats        <= 1'b0;
      ck_window       <= 1'b0;
      ck_payload      <= 1'b0;
      ck_scm_ts       <= 1'b0;
      ck_scm_rate     <= 1'b0;
      ck_segs         <= 1'b0;
      seg_en          <= 1'b0;
      seg_done        <= 1'b0;
      seg_acc         <= 12'd0;
      seg_longest     <= 16'd0;
      ck_axc          <= 1'b0;
      ck_ring         <= 1'b0;
      ck_any          <= 1'b0;
      ck_egr          <= 1'b0;
      ck_iq_bits      <= 12'd0;
      ck_nbf          <= 9'd0;
      ck_win          <= 11'd0;
      cm_refused_q    <= 1'b0;
      cm_answer_q     <= 1'b0;
      cm_st_refused_q <= 1'b0;
      cm_st_reason_q  <= 4'd0;
    end else begin
      cm_refused_q <= 1'b0;
      cm_answer_q  <= 1'b0;

      case (cm_state)
        V_IDLE: begin
          if (cm_go) begin
            if (cm_busy_q) begin
              cm_refused_q    <= 1'b1;
              cm_answer_q     <= 1'b1;
              cm_st_refused_q <= 1'b1;
              cm_st_reason_q  <= CJ_REF_BUSY;
            end else begin
              cm_state <= V_SCALAR;
            end
          end
        end

        V_SCALAR: begin
          ck_any      <= pc_any;
          ck_egr      <= pc_egr;
          ck_iq_bits  <= pc_iq_bits;
          ck_nbf      <= pc_nbf;
          ck_win      <= pc_win;
          ck_format   <= pc_any && (pc_cwb == 5'd0 || pc_cwb > CWB_MAX);
          ck_beats    <= pc_any && ({2'd0, pc_cwb16} > pc_nb149);
          ck_window   <= pc_egr && ({2'd0, pc_nbf} + 11'd2 > pc_win);
          ck_payload  <= pc_any && sn_scm_en[cm_pbank] && (pc_pcm < PCM_MIN || pc_pcm > PCM_MAX);
          ck_scm_ts   <= pc_any && sn_scm_ts[cm_pbank];
          ck_scm_rate <= 1'b0;
          ck_segs     <= 1'b0;
          seg_en      <= pc_any && sn_scm_en[cm_pbank] && (pc_pcm >= PCM_MIN);
          seg_done    <= 1'b0;
          seg_acc     <= {1'b0, pc_pcm};
          seg_longest <= pc_scm_max;
          ck_axc      <= 1'b0;
          ck_ring     <= 1'b0;
          sc_i        <= 6'd0;
          sc_j        <= 6'd0;
          cm_state    <= V_SCAN;
        end

        // The largest multiple of P_cm within the reassembly places is found
        // by adding P_cm once a cycle. It takes at most 32 steps, far fewer
        // than the scan, and the longest body is compared with it after.
        V_SCAN: begin
          if (!seg_done) begin
            if (seg_next <= {1'b0, REASM_BYTES}) begin
              seg_acc <= seg_next[11:0];
            end else begin
              seg_done <= 1'b1;
            end
          end
          if (sc_j == ENT_LAST) begin
            if (sc_i == ENT_LAST) begin
              cm_state <= V_DRAIN;
            end else begin
              sc_i <= sc_i + 6'd1;
              sc_j <= sc_i + 6'd1;
            end
          end else begin
            sc_j <= sc_j + 6'd1;
          end
        end

        // The scan lasts far longer than the 64 cycles the scheduler needs
        // to settle its gap flag after the last table write, so the flag is
        // sampled here.
        V_DRAIN: begin
          if (!sc_busy) begin
            ck_segs <= seg_fail;
            ck_scm_rate <= rate_fail;
            cm_state <= (ck_early_fail || seg_fail || rate_fail || gap_bad_q) ? V_RESULT : V_SAMPLE;
          end
        end

        V_SAMPLE: cm_state <= V_DIFF;
        V_DIFF:   cm_state <= V_WRAP;
        V_WRAP:   cm_state <= V_DECIDE;

        // Positions that moved since the sample send the check round again.
        // The commit is taken in the same cycle as the last comparison, so a
        // label seen ahead here is still ahead when the busy flag is seen.
        V_DECIDE: begin
          if (lb_stale) begin
            cm_state <= V_SAMPLE;
          end else begin
            cm_answer_q     <= 1'b1;
            cm_state        <= V_IDLE;
            cm_refused_q    <= !lb_ok;
            cm_st_refused_q <= !lb_ok;
            cm_st_reason_q  <= lb_ok ? 4'd0 : CJ_REF_LABEL;
          end
        end

        V_RESULT: begin
          cm_answer_q     <= 1'b1;
          cm_state        <= V_IDLE;
          cm_refused_q    <= 1'b1;
          cm_st_refused_q <= 1'b1;
          cm_st_reason_q  <= ck_reason;
        end

        default: cm_state <= V_IDLE;
      endcase

      if (p4_valid) begin
        if (p4_self) begin
          ck_axc     <= ck_axc || p4_cout;
          ck_payload <= ck_payload || p4_pay;
          ck_ring    <= ck_ring || p4_ring_over;
        end else begin
          ck_axc  <= ck_axc || p4_covl;
          ck_ring <= ck_ring || p4_rovl;
        end
      end
    end
  end

  // ACTIVATION AND COMPLETION
  // Both positions pass through a short pipeline; the valid bits keep a
  // result computed before the commit started from ending it.
  reg         cp_v1;
  reg         cp_v2;
  reg         cp_v3;
  reg  [19:0] cp_ing_s1;
  reg  [19:0] cp_egr_s1;
  reg         cp_ing_off_s1;
  reg         cp_egr_off_s1;
  reg  [20:0] cp_d_ing_s2;
  reg  [20:0] cp_d_egr_s2;
  reg         cp_ing_off_s2;
  reg         cp_egr_off_s2;
  reg  [20:0] cp_d_ing_s3;
  reg  [20:0] cp_d_egr_s3;
  reg         cp_ing_off_s3;
  reg         cp_egr_off_s3;
  wire        cp_ing_past = cp_ing_off_s3 || (cp_d_ing_s3 < {1'b0, CJ_HF_HALF});
  wire        cp_egr_past = cp_egr_off_s3 || (cp_d_egr_s3 < {1'b0, CJ_HF_HALF});
  wire        cp_finish = cm_busy_q && cp_v3 && cp_ing_past && cp_egr_past;
  wire        cm_accept = (cm_state == V_DECIDE) && !lb_stale && lb_ok;

  always @(posedge clk) begin
    cp_ing_s1     <= ing_hf;
    cp_egr_s1     <= egr_hf;
    cp_ing_off_s1 <= !ac_ing;
    cp_egr_off_s1 <= !egr_run;
    cp_d_ing_s2   <= {1'b0, cp_ing_s1} - {1'b0, cm_hf_q};
    cp_d_egr_s2   <= {1'b0, cp_egr_s1} - {1'b0, cm_hf_lag_q};
    cp_ing_off_s2 <= cp_ing_off_s1;
    cp_egr_off_s2 <= cp_egr_off_s1;
    cp_d_ing_s3   <= cp_d_ing_s2[20] ? cp_d_ing_s2 + {1'b0, CJ_HF_MOD} : cp_d_ing_s2;
    cp_d_egr_s3   <= cp_d_egr_s2[20] ? cp_d_egr_s2 + {1'b0, CJ_HF_MOD} : cp_d_egr_s2;
    cp_ing_off_s3 <= cp_ing_off_s2;
    cp_egr_off_s3 <= cp_egr_off_s2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_bank_q   <= 1'b0;
      cm_busy_q   <= 1'b0;
      cm_hf_q     <= 20'd0;
      cm_hf_lag_q <= 20'd0;
      cm_done_q   <= 1'b0;
      cp_v1       <= 1'b0;
      cp_v2       <= 1'b0;
      cp_v3       <= 1'b0;
    end else begin
      cm_done_q <= 1'b0;
      cp_v1     <= cm_busy_q && !cp_finish;
      cp_v2     <= cp_v1 && !cp_finish;
      cp_v3     <= cp_v2 && !cp_finish;
      if (cm_accept) begin
        cm_busy_q   <= 1'b1;
        cm_hf_lag_q <= lb_hf_lag;
      end else if (cp_finish) begin
        cm_busy_q <= 1'b0;
        cm_bank_q <= ~cm_bank_q;
        cm_done_q <= 1'b1;
      end

      // The label follows the check and is settled long before BUSY rises,
      // because the units compare it in pipelines up to three cycles deep
      // and qualify the result with the BUSY of the current cycle.
      if (!cm_busy_q && cm_state != V_IDLE) begin
        cm_hf_q <= lb_hf;
      end
    end
  end

  assign cm_act_bank   = cm_bank_q;
  assign cm_busy       = cm_busy_q;
  assign cm_hf         = cm_hf_q;
  assign cm_done       = cm_done_q;
  assign cm_refused    = cm_refused_q;
  assign cm_answer     = cm_answer_q;
  assign cm_st_refused = cm_st_refused_q;
  assign cm_st_reason  = cm_st_reason_q;

endmodule
