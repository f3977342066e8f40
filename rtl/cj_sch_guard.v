// Guard band that holds non-AxC frames while their port has AxC work due within the slack.

module cj_sch_guard #(
    parameter CLOSE_TO_PORT = 51,  // D, from the closing ingress beat to the first port beat
    parameter BEAT_LAG      = 10   // from an ingress beat to its strobe at this input register
) (
    input wire clk,
    input wire rst_n,

    // MAXIMUM WAIT TABLE WRITE
    input wire        tbl_wait_we,
    input wire        tbl_bank,
    input wire [ 1:0] tbl_link,
    input wire [ 1:0] tbl_flow,
    input wire [15:0] tbl_wait,

    // LINK AND PORT STATE
    input wire [ 3:0] trk_bank_next,    // the ingress bank of the next cycle
    input wire [ 3:0] link_port,
    input wire [ 3:0] shed,
    input wire [15:0] port_rate0,
    input wire [15:0] port_rate1,
    input wire [95:0] beat_interval,    // BEAT of the ingress bank, 8.16 cycles per beat
    input wire [ 7:0] guard_slack,
    input wire [ 3:0] axg_beat,
    input wire [63:0] axg_close_beats,
    input wire [ 3:0] axc_queued,

    // CONTROL QUEUE HEADS, link L flow 32+c in slice 4L+c
    input wire [175:0] ctl_len,
    input wire [ 15:0] ctl_fcs,
    input wire [ 15:0] ctl_change,
    input wire [ 15:0] ctl_nonempty,

    output wire [ 15:0] hold,
    output wire [ 15:0] held,
    output wire [511:0] wait_table
);

  // The shared constant files define more names than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CTL_N = 4;
  localparam WAIT_W = 16;
  localparam RATE_W = 16;
  localparam FIN_W = 24;  // beats times 8.8 cycles per beat
  localparam DUE_W = 25;  // cycles in 8.8 fixed point
  localparam SINCE_W = 16;
  localparam BEATS_W = 16;
  localparam BEAT_W = 24;
  localparam PROD_W = BEATS_W + BEAT_W;
  // Cycles from the estimate input register to the take that uses its hold.
  localparam DECIDE_LAG = 6;
  localparam LAG = BEAT_LAG + DECIDE_LAG;
  // A closing beat is remembered until its packet falls due at the take.
  localparam PEND_N = CLOSE_TO_PORT - LAG + 1;
  localparam PEND_IW = $clog2(PEND_N);
  localparam [8:0] D_CYCLES = CLOSE_TO_PORT;
  localparam [SINCE_W+1:0] LAG_CYCLES = LAG;
  localparam [BEATS_W-1:0] BEATS_NONE = {BEATS_W{1'b1}};
  localparam [DUE_W-1:0] DUE_NEVER = {DUE_W{1'b1}};

  genvar gl;
  genvar gc;

  // MAXIMUM WAIT TABLE
  reg [WAIT_W-1:0] wait_cfg[0:2*CJ_LINKS*CTL_N-1];  // {bank, link, control flow}
  wire [WAIT_W-1:0] wait_cfg_next[0:2*CJ_LINKS*CTL_N-1];
  wire [4:0] wait_index = {tbl_bank, tbl_link, tbl_flow};

  generate
    for (gc = 0; gc < 2 * CJ_LINKS * CTL_N; gc = gc + 1) begin : g_wait_cfg
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_cfg[gc] <= {WAIT_W{1'b0}};
        end else if (tbl_wait_we && wait_index == gc) begin
          wait_cfg[gc] <= tbl_wait;
        end
      end

      assign wait_cfg_next[gc] = (tbl_wait_we && wait_index == gc) ? tbl_wait : wait_cfg[gc];
      assign wait_table[WAIT_W*gc+:WAIT_W] = wait_cfg[gc];
    end
  endgenerate

  // CLOSE ESTIMATE
  // The next close lies k*I - t cycles after the current cycle, k being the
  // gather's beat count, I the beat interval and t the cycles since the
  // link's last beat strobe. Each term below is the limit that a port time
  // must not exceed, the due time of the packet plus the slack, formed for
  // the cycle of the take. The estimate and the slack are folded into one
  // subtraction: max(D + S, k*I - (t + LAG - D - S)) with LAG the cycles
  // from the ingress beat to the take.
  reg [BEATS_W-1:0] beats_e0[0:CJ_LINKS-1];
  reg [SINCE_W-1:0] since_e0[0:CJ_LINKS-1];
  reg [PEND_N-1:0] pend_e0[0:CJ_LINKS-1];  // closing beats, bit j j cycles old
  reg [BEAT_W-1:0] beat_e0[0:CJ_LINKS-1];
  reg [BEAT_W+7:0] prod_lo_e1[0:CJ_LINKS-1];
  reg [BEAT_W+7:0] prod_hi_e1[0:CJ_LINKS-1];
  reg [SINCE_W-1:0] since_e1[0:CJ_LINKS-1];
  reg [CJ_LINKS-1:0] none_e1;
  reg [CJ_LINKS-1:0] pend_e1;
  reg [PEND_IW-1:0] oldest_e1[0:CJ_LINKS-1];
  reg [PROD_W-1:0] prod_e2[0:CJ_LINKS-1];
  reg signed [SINCE_W+1:0] lead_e2[0:CJ_LINKS-1];
  reg [CJ_LINKS-1:0] none_e2;
  reg [DUE_W-1:0] pend_lim_e2[0:CJ_LINKS-1];
  reg [DUE_W-1:0] est_lim_e3[0:CJ_LINKS-1];
  reg [DUE_W-1:0] pend_lim_e3[0:CJ_LINKS-1];
  reg [DUE_W-1:0] lim_e4[0:2*CJ_LINKS-1];  // {port, link}, never when off the port
  reg [DUE_W-1:0] slack_g3[0:CJ_PORTS-1];
  reg [CJ_PORTS-1:0] axc_port_g3;

  // Read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CJ_LINKS-1:0] closing_flag;
  /* verilator lint_on UNUSEDSIGNAL */

  // D + S, and D + S less the lag
  wire [8:0] due_floor = D_CYCLES + {1'b0, guard_slack};
  wire signed [SINCE_W+1:0] lead_base = $signed(
      {{(SINCE_W - 8) {1'b0}}, due_floor}
  ) - $signed(
      LAG_CYCLES
  );

  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_close
      wire [BEATS_W-1:0] beats_in = axg_close_beats[BEATS_W*gl+:BEATS_W];
      // The beat just strobed was the closing one when one beat was left.
      wire closing = axg_beat[gl] && (beats_e0[gl] == {{(BEATS_W - 1) {1'b0}}, 1'b1});

      assign closing_flag[gl] = closing;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          beats_e0[gl] <= BEATS_NONE;
          since_e0[gl] <= {SINCE_W{1'b1}};
          pend_e0[gl]  <= {PEND_N{1'b0}};
        end else begin
          if (axg_beat[gl]) begin
            beats_e0[gl] <= beats_in;
          end
          if (axg_beat[gl]) begin
            since_e0[gl] <= {SINCE_W{1'b0}};
          end else if (since_e0[gl] != {SINCE_W{1'b1}}) begin
            since_e0[gl] <= since_e0[gl] + 1'b1;
          end
          pend_e0[gl] <= {pend_e0[gl][PEND_N-2:0], closing};
        end
      end

      always @(posedge clk) begin
        beat_e0[gl] <= beat_interval[BEAT_W*gl+:BEAT_W];
      end

      // OLDEST CLOSING BEAT
      reg [PEND_IW-1:0] oldest;
      always @(*) begin : b_oldest
        integer j;
        oldest = {PEND_IW{1'b0}};
        for (j = 0; j < PEND_N; j = j + 1) begin
          if (pend_e0[gl][j]) begin
            oldest = j[PEND_IW-1:0];
          end
        end
      end

      // PRODUCT, split in two multiplies of eight bits of the count
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          none_e1[gl] <= 1'b1;
          pend_e1[gl] <= 1'b0;
          none_e2[gl] <= 1'b1;
        end else begin
          none_e1[gl] <= (beats_e0[gl] == BEATS_NONE);
          pend_e1[gl] <= (pend_e0[gl] != {PEND_N{1'b0}});
          none_e2[gl] <= none_e1[gl];
        end
      end

      always @(posedge clk) begin
        prod_lo_e1[gl] <= {{BEAT_W{1'b0}}, beats_e0[gl][7:0]} * {8'd0, beat_e0[gl]};
        prod_hi_e1[gl] <= {{BEAT_W{1'b0}}, beats_e0[gl][15:8]} * {8'd0, beat_e0[gl]};
        since_e1[gl]   <= since_e0[gl];
        oldest_e1[gl]  <= oldest;
        prod_e2[gl]    <= {8'd0, prod_lo_e1[gl]} + {prod_hi_e1[gl], 8'd0};
        lead_e2[gl]    <= $signed({2'b00, since_e1[gl]}) - lead_base;
      end

      // A closing beat j cycles old falls due D + S - LAG - j cycles after
      // the take, counting the slack.
      wire signed [SINCE_W+1:0] pend_left = lead_base - $signed(
          {{(SINCE_W + 2 - PEND_IW) {1'b0}}, oldest_e1[gl]}
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_lim_e2[gl] <= DUE_NEVER;
        end else if (!pend_e1[gl]) begin
          pend_lim_e2[gl] <= DUE_NEVER;
        end else if (pend_left[SINCE_W+1]) begin
          pend_lim_e2[gl] <= {DUE_W{1'b0}};
        end else begin
          pend_lim_e2[gl] <= {pend_left[DUE_W-9:0], 8'd0};
        end
      end

      // ESTIMATE LIMIT
      wire [PROD_W-9:0] prod_cycles = prod_e2[gl][PROD_W-1:8];
      wire signed [PROD_W-7:0] est_raw = $signed(
          {2'b00, prod_cycles}
      ) - $signed(
          {{(PROD_W - SINCE_W - 16) {lead_e2[gl][SINCE_W+1]}}, lead_e2[gl], 8'd0}
      );
      wire est_low = est_raw < $signed({{(PROD_W - 23) {1'b0}}, due_floor, 8'd0});
      wire est_high = !est_raw[PROD_W-7] && (est_raw[PROD_W-8:DUE_W] != {(PROD_W - 7 - DUE_W) {1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          est_lim_e3[gl]  <= DUE_NEVER;
          pend_lim_e3[gl] <= DUE_NEVER;
        end else begin
          pend_lim_e3[gl] <= pend_lim_e2[gl];
          if (none_e2[gl] || est_high) begin
            est_lim_e3[gl] <= DUE_NEVER;
          end else if (est_low) begin
            est_lim_e3[gl] <= {{(DUE_W - 17) {1'b0}}, due_floor, 8'd0};
          end else begin
            est_lim_e3[gl] <= est_raw[DUE_W-1:0];
          end
        end
      end

      // PORT MASK
      // The nearer of the two limits is kept only on the port that carries
      // the link, so the port minimum below starts from flops.
      wire [DUE_W-1:0] link_lim = (pend_lim_e3[gl] < est_lim_e3[gl]) ? pend_lim_e3[gl] :
          est_lim_e3[gl];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lim_e4[gl]          <= DUE_NEVER;
          lim_e4[CJ_LINKS+gl] <= DUE_NEVER;
        end else begin
          lim_e4[gl]          <= (!link_port[gl] && !shed[gl]) ? link_lim : DUE_NEVER;
          lim_e4[CJ_LINKS+gl] <= (link_port[gl] && !shed[gl]) ? link_lim : DUE_NEVER;
        end
      end
    end
  endgenerate

  // PORT SLACK
  // The nearest limit of each port, as a two-level tree of minima.
  reg [DUE_W-1:0] slack_pair[0:2*CJ_PORTS-1];
  reg [DUE_W-1:0] slack_min [  0:CJ_PORTS-1];

  always @(*) begin : b_slack_min
    integer h;
    integer p;
    for (h = 0; h < 2 * CJ_PORTS; h = h + 1) begin
      slack_pair[h] = (lim_e4[2*h+1] < lim_e4[2*h]) ? lim_e4[2*h+1] : lim_e4[2*h];
    end
    for (p = 0; p < CJ_PORTS; p = p + 1) begin
      slack_min[p] = (slack_pair[2*p+1] < slack_pair[2*p]) ? slack_pair[2*p+1] : slack_pair[2*p];
    end
  end

  // A descriptor queued in the take cycle itself holds the frame as well,
  // so the second condition is decided in that cycle.
  reg [CJ_PORTS-1:0] axc_now;

  always @(*) begin : b_axc_now
    integer l;
    integer p;
    for (p = 0; p < CJ_PORTS; p = p + 1) begin
      axc_now[p] = 1'b0;
      for (l = 0; l < CJ_LINKS; l = l + 1) begin
        if (link_port[l] == p[0] && !shed[l] && axc_queued[l]) begin
          axc_now[p] = 1'b1;
        end
      end
    end
  end

  generate
    for (gc = 0; gc < CJ_PORTS; gc = gc + 1) begin : g_port_slack
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slack_g3[gc]    <= DUE_NEVER;
          axc_port_g3[gc] <= 1'b0;
        end else begin
          axc_port_g3[gc] <= axc_now[gc];
          slack_g3[gc]    <= slack_min[gc];
        end
      end
    end
  endgenerate

  // HOLD AND MAXIMUM WAIT
  reg  [        RATE_W-1:0] rate_g0      [      0:CJ_LINKS-1];
  reg  [               7:0] beats_g0     [0:CJ_LINKS*CTL_N-1];
  reg  [         FIN_W-1:0] fin_g1       [0:CJ_LINKS*CTL_N-1];
  reg  [         FIN_W-1:0] fin_g2       [0:CJ_LINKS*CTL_N-1];
  reg  [CJ_LINKS*CTL_N-1:0] hold_g3;

  reg  [      CJ_LINKS-1:0] link_port_g0;
  // Read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CJ_LINKS*CTL_N-1:0] settle_flag;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_guard_link
      always @(posedge clk) begin
        rate_g0[gl] <= link_port[gl] ? port_rate1 : port_rate0;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          link_port_g0[gl] <= 1'b0;
        end else begin
          link_port_g0[gl] <= link_port[gl];
        end
      end

      for (gc = 0; gc < CTL_N; gc = gc + 1) begin : g_guard_flow
        localparam INDEX = CTL_N * gl + gc;
        localparam ACTIVE0 = INDEX;
        localparam ACTIVE1 = CJ_LINKS * CTL_N + INDEX;

        reg [WAIT_W-1:0] wait_cnt;
        reg [WAIT_W-1:0] wait_cnt_next;
        reg waited_next;
        reg waited_q;
        reg nonempty_g0;
        reg [2:0] settle_q;
        // The port time counts 20 bytes of preamble and gap, and only the
        // beat count of the rounded-up length is used.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [CJ_LEN_W-1:0] wire_len = ctl_len[44*gl+11*gc+:11] +
            {8'd0, ctl_fcs[INDEX], 2'b00} + 11'd27;
        /* verilator lint_on UNUSEDSIGNAL */
        wire [7:0] wire_beats = wire_len[CJ_LEN_W-1:3];
        // The wait compare is made a cycle early on the next count, bank and
        // table word, so the hold leaves a flop straight into the take.
        wire [  WAIT_W-1:0] wait_max_next = trk_bank_next[gl] ? wait_cfg_next[ACTIVE1] :
            wait_cfg_next[ACTIVE0];

        // A frame that reaches the head of an empty flow, or whose link has
        // just moved to another port, is held for the four cycles that its
        // port time and the port slack take to reach hold_g3. Otherwise the
        // hold of the frame before it, or of the old port, would let it go.
        // Heads that follow a take or a requeue are covered by the blackout.
        wire                settle_start = (ctl_nonempty[INDEX] && !nonempty_g0) ||
            (link_port[gl] != link_port_g0[gl]);
        wire settle = settle_start || (settle_q != 3'd0);
        wire holding = hold_g3[INDEX] || settle;

        // The compare is made for each of the three next counts, so the head
        // change from the queue only selects a result.
        wire [WAIT_W-1:0] wait_cnt_step = (wait_cnt != {WAIT_W{1'b1}}) ? wait_cnt + 1'b1 : wait_cnt;
        wire waited_clear = (wait_max_next == {WAIT_W{1'b0}});
        wire waited_step = (wait_cnt_step >= wait_max_next);
        wire waited_keep = (wait_cnt >= wait_max_next);

        always @(*) begin
          if (ctl_change[INDEX] || !ctl_nonempty[INDEX]) begin
            wait_cnt_next = {WAIT_W{1'b0}};
            waited_next   = waited_clear;
          end else if (holding) begin
            wait_cnt_next = wait_cnt_step;
            waited_next   = waited_step;
          end else begin
            wait_cnt_next = wait_cnt;
            waited_next   = waited_keep;
          end
        end

        always @(posedge clk) begin
          beats_g0[INDEX] <= wire_beats;
          fin_g1[INDEX]   <= {16'd0, beats_g0[INDEX]} * {8'd0, rate_g0[gl]};
          fin_g2[INDEX]   <= fin_g1[INDEX];
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            hold_g3[INDEX] <= 1'b0;
            wait_cnt       <= {WAIT_W{1'b0}};
            waited_q       <= 1'b1;
            nonempty_g0    <= 1'b0;
            settle_q       <= 3'd0;
          end else begin
            nonempty_g0 <= ctl_nonempty[INDEX];
            settle_q <= {settle_q[1:0], settle_start};
            hold_g3[INDEX] <= axc_port_g3[link_port[gl]] ||
                ({1'b0, fin_g2[INDEX]} > slack_g3[link_port[gl]]);
            wait_cnt <= wait_cnt_next;
            waited_q <= waited_next;
          end
        end

        assign settle_flag[INDEX] = settle;
        wire guarded = hold_g3[INDEX] || axc_now[link_port[gl]];

        assign hold[INDEX] = settle || (guarded && !waited_q);
        // Only a frame forced out past its maximum wait is held, not one
        // that the guard delayed and then let go.
        assign held[INDEX] = guarded && waited_q;
      end
    end
  endgenerate

endmodule
