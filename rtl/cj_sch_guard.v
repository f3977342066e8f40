// Guard band that holds non-AxC frames while their port has AxC work due within the slack.

module cj_sch_guard (
    input wire clk,
    input wire rst_n,

    // MAXIMUM WAIT TABLE WRITE
    input wire        tbl_wait_we,
    input wire        tbl_bank,
    input wire [ 1:0] tbl_link,
    input wire [ 1:0] tbl_flow,
    input wire [15:0] tbl_wait,

    // LINK AND PORT STATE
    input wire [ 3:0] trk_bank_next,   // the ingress bank of the next cycle
    input wire [ 3:0] link_port,
    input wire [ 3:0] shed,
    input wire [ 3:0] link_port_next,
    input wire [ 3:0] shed_next,
    input wire [15:0] port_rate0,
    input wire [15:0] port_rate1,
    input wire [15:0] bf_cycles,
    input wire [ 7:0] guard_slack,
    input wire [35:0] axg_next_close,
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
  localparam DUE_W = 25;  // basic frames times 8.8 cycles per basic frame
  localparam SINCE_W = 16;
  localparam CLOSE_HOLD_W = 7;
  // A packet reaches its queue about 20 cycles after the gather closes it,
  // so its port counts as due for 64 cycles after every close.
  localparam [CLOSE_HOLD_W-1:0] CLOSE_HOLD = 7'd64;
  localparam [8:0] CLOSE_NONE = 9'd256;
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
  // The count of basic frames to the next close only tells which basic
  // frame the close falls in. Counting the cycles since the count changed
  // places it inside that basic frame.
  reg [8:0] close_g0[0:CJ_LINKS-1];
  reg [SINCE_W-1:0] since_g0[0:CJ_LINKS-1];
  reg [CLOSE_HOLD_W-1:0] close_hold_g0[0:CJ_LINKS-1];
  reg [DUE_W-1:0] close_at_g1[0:CJ_LINKS-1];
  reg [SINCE_W+7:0] elapsed_g1[0:CJ_LINKS-1];
  reg [CJ_LINKS-1:0] none_g1;
  reg [CJ_LINKS-1:0] now_g1;
  // Read only by the bound checker, the ports use their own copies.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DUE_W-1:0] due_g2[0:CJ_LINKS-1];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [DUE_W-1:0] port_due_g2[0:CJ_PORTS*CJ_LINKS-1];  // {port, link}
  reg [DUE_W-1:0] slack_g3[0:CJ_PORTS-1];
  reg [CJ_PORTS-1:0] axc_port_g3;

  wire [SINCE_W+7:0] bf_wide = {{SINCE_W - 8{1'b0}}, bf_cycles};
  wire [DUE_W-1:0] slack_wide = {{DUE_W - 16{1'b0}}, guard_slack, 8'd0};

  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_close
      wire [8:0] close_in = axg_next_close[9*gl+:9];
      wire changed = (close_in != close_g0[gl]);
      reg [DUE_W-1:0] due_next;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          close_g0[gl]      <= CLOSE_NONE;
          since_g0[gl]      <= {SINCE_W{1'b0}};
          close_hold_g0[gl] <= {CLOSE_HOLD_W{1'b0}};
          none_g1[gl]       <= 1'b1;
          now_g1[gl]        <= 1'b0;
          due_g2[gl]        <= DUE_NEVER;
        end else begin
          close_g0[gl] <= close_in;
          if (changed) begin
            since_g0[gl] <= {SINCE_W{1'b0}};
          end else if (since_g0[gl] != {SINCE_W{1'b1}}) begin
            since_g0[gl] <= since_g0[gl] + 1'b1;
          end
          if (changed && close_g0[gl] == 9'd1) begin
            close_hold_g0[gl] <= CLOSE_HOLD;
          end else if (close_hold_g0[gl] != {CLOSE_HOLD_W{1'b0}}) begin
            close_hold_g0[gl] <= close_hold_g0[gl] - 1'b1;
          end

          none_g1[gl] <= (close_g0[gl] == CLOSE_NONE);
          now_g1[gl] <= (close_hold_g0[gl] != {CLOSE_HOLD_W{1'b0}}) ||
              ((close_g0[gl] == 9'd1) && ({since_g0[gl], 8'd0} >= bf_wide));
          due_g2[gl] <= due_next;
        end
      end

      // A close just seen stays due even when no packet is open yet,
      // because the gather shows no count until the next packet opens.
      always @(*) begin
        if (now_g1[gl]) begin
          due_next = {DUE_W{1'b0}};
        end else if (none_g1[gl]) begin
          due_next = DUE_NEVER;
        end else if ({1'b0, elapsed_g1[gl]} >= close_at_g1[gl]) begin
          due_next = {DUE_W{1'b0}};
        end else begin
          due_next = close_at_g1[gl] - {1'b0, elapsed_g1[gl]};
        end
      end

      // The copy of each port is masked with the port and shed state of the
      // next cycle, so it matches due_g2 masked in its own cycle and the
      // minimum sees no older state than before.
      for (gc = 0; gc < CJ_PORTS; gc = gc + 1) begin : g_port_due
        localparam [0:0] PORT = gc;
        wire carried = (link_port_next[gl] == PORT) && !shed_next[gl];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            port_due_g2[CJ_LINKS*gc+gl] <= DUE_NEVER;
          end else begin
            port_due_g2[CJ_LINKS*gc+gl] <= carried ? due_next : DUE_NEVER;
          end
        end
      end

      always @(posedge clk) begin
        close_at_g1[gl] <= {16'd0, close_g0[gl]} * {9'd0, bf_cycles};
        elapsed_g1[gl]  <= {since_g0[gl], 8'd0};
      end
    end
  endgenerate

  // PORT SLACK
  // The nearest close of each port plus the slack, and whether the port has
  // any AxC descriptor queued.
  reg [CJ_PORTS-1:0] axc_port;

  always @(*) begin : b_axc_port
    integer l;
    integer p;
    for (p = 0; p < CJ_PORTS; p = p + 1) begin
      axc_port[p] = 1'b0;
      for (l = 0; l < CJ_LINKS; l = l + 1) begin
        if (link_port[l] == p[0] && !shed[l] && axc_queued[l]) begin
          axc_port[p] = 1'b1;
        end
      end
    end
  end

  generate
    for (gc = 0; gc < CJ_PORTS; gc = gc + 1) begin : g_port_slack
      wire [DUE_W-1:0] due0 = port_due_g2[CJ_LINKS*gc+0];
      wire [DUE_W-1:0] due1 = port_due_g2[CJ_LINKS*gc+1];
      wire [DUE_W-1:0] due2 = port_due_g2[CJ_LINKS*gc+2];
      wire [DUE_W-1:0] due3 = port_due_g2[CJ_LINKS*gc+3];

      // Minimum as a tree of pairs
      wire [DUE_W-1:0] min01 = (due1 < due0) ? due1 : due0;
      wire [DUE_W-1:0] min23 = (due3 < due2) ? due3 : due2;
      wire [DUE_W-1:0] slack_min = (min23 < min01) ? min23 : min01;

      // Saturate on the carry
      wire [  DUE_W:0] slack_sum = {1'b0, slack_min} + {1'b0, slack_wide};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slack_g3[gc]    <= DUE_NEVER;
          axc_port_g3[gc] <= 1'b0;
        end else begin
          axc_port_g3[gc] <= axc_port[gc];
          slack_g3[gc]    <= slack_sum[DUE_W] ? DUE_NEVER : slack_sum[DUE_W-1:0];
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
        // table word, so the hold leaves a flop straight into the take. Both
        // banks are compared, and the bank from the input port only selects
        // a result.
        wire [WAIT_W-1:0] wait_max0 = wait_cfg_next[ACTIVE0];
        wire [WAIT_W-1:0] wait_max1 = wait_cfg_next[ACTIVE1];
        wire bank_next = trk_bank_next[gl];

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
        wire waited_clear = bank_next ? (wait_max1 == {WAIT_W{1'b0}}) : (wait_max0 == {WAIT_W{1'b0}});
        wire waited_step = bank_next ? (wait_cnt_step >= wait_max1) : (wait_cnt_step >= wait_max0);
        wire waited_keep = bank_next ? (wait_cnt >= wait_max1) : (wait_cnt >= wait_max0);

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
        assign hold[INDEX] = settle || (hold_g3[INDEX] && !waited_q);
        // Only a frame forced out past its maximum wait is held, not one
        // that the guard delayed and then let go.
        assign held[INDEX] = hold_g3[INDEX] && waited_q;
      end
    end
  endgenerate

endmodule
