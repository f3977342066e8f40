// Guard band that holds control frames while an AxC close on their port is due.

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
    input wire [ 3:0] trk_bank,
    input wire [ 3:0] link_port,
    input wire [ 3:0] shed,
    input wire [15:0] port_rate0,
    input wire [15:0] port_rate1,
    input wire [15:0] bf_cycles,
    input wire [35:0] axg_next_close,

    // CONTROL QUEUE HEADS, link L flow 32+c in slice 4L+c
    input wire [175:0] ctl_len,
    input wire [ 15:0] ctl_fcs,
    input wire [ 15:0] ctl_change,
    input wire [ 15:0] ctl_nonempty,

    output wire [15:0] hold,
    output wire [15:0] held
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

  genvar gl;
  genvar gc;

  reg  [WAIT_W-1:0] wait_cfg[0:2*CJ_LINKS*CTL_N-1];  // {bank, link, control flow}
  wire [       4:0] wait_index = {tbl_bank, tbl_link, tbl_flow};

  generate
    for (gc = 0; gc < 2 * CJ_LINKS * CTL_N; gc = gc + 1) begin : g_wait_cfg
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_cfg[gc] <= {WAIT_W{1'b0}};
        end else if (tbl_wait_we && wait_index == gc) begin
          wait_cfg[gc] <= tbl_wait;
        end
      end
    end
  endgenerate

  // HOLD PIPELINE
  // A control frame is held while it would still be on the wire when the
  // next AxC close of a link on its port is due. Both sides are in 1/256
  // cycle units, so they compare directly.
  reg  [               7:0] beats_g0[0:CJ_LINKS*CTL_N-1];
  reg  [        RATE_W-1:0] rate_g0 [      0:CJ_LINKS-1];
  reg  [               8:0] close_g0[      0:CJ_LINKS-1];
  reg  [         FIN_W-1:0] fin_g1  [0:CJ_LINKS*CTL_N-1];
  reg  [         DUE_W-1:0] due_g1  [      0:CJ_LINKS-1];
  reg  [         FIN_W-1:0] fin_g2  [0:CJ_LINKS*CTL_N-1];
  reg  [         DUE_W-1:0] due_g2  [      0:CJ_PORTS-1];
  reg  [CJ_LINKS*CTL_N-1:0] hold_g3;
  reg  [        WAIT_W-1:0] wait_cnt[0:CJ_LINKS*CTL_N-1];
  reg  [CJ_LINKS*CTL_N-1:0] held_q;
  reg  [         DUE_W-1:0] due_min [      0:CJ_PORTS-1];

  wire [      CJ_LEN_W-1:0] wire_len[0:CJ_LINKS*CTL_N-1];
  wire [CJ_LINKS*CTL_N-1:0] waited;

  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_guard_link
      for (gc = 0; gc < CTL_N; gc = gc + 1) begin : g_guard_flow
        localparam ACTIVE0 = CTL_N * gl + gc;
        localparam ACTIVE1 = CJ_LINKS * CTL_N + CTL_N * gl + gc;
        assign wire_len[CTL_N*gl+gc] = ctl_len[44*gl+11*gc+:11] +
            {8'd0, ctl_fcs[4*gl+gc], 2'b00} + 11'd7;
        assign waited[CTL_N*gl+gc] = (wait_cnt[CTL_N*gl+gc] >=
            (trk_bank[gl] ? wait_cfg[ACTIVE1] : wait_cfg[ACTIVE0]));
        assign hold[CTL_N*gl+gc] = hold_g3[CTL_N*gl+gc] && !waited[CTL_N*gl+gc];
      end
    end
  endgenerate

  generate
    for (gl = 0; gl < CJ_LINKS * CTL_N; gl = gl + 1) begin : g_guard_hold
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hold_g3[gl]  <= 1'b0;
          held_q[gl]   <= 1'b0;
          wait_cnt[gl] <= {WAIT_W{1'b0}};
        end else begin
          hold_g3[gl] <= {1'b0, fin_g2[gl]} > due_g2[link_port[gl/CTL_N]];
          if (ctl_change[gl] || !ctl_nonempty[gl]) begin
            wait_cnt[gl] <= {WAIT_W{1'b0}};
            held_q[gl]   <= 1'b0;
          end else begin
            if (hold_g3[gl] && wait_cnt[gl] != {WAIT_W{1'b1}}) begin
              wait_cnt[gl] <= wait_cnt[gl] + 1'b1;
            end
            if (hold[gl]) begin
              held_q[gl] <= 1'b1;
            end
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin : b_guard_data
    integer l;
    integer c;
    integer p;
    for (l = 0; l < CJ_LINKS; l = l + 1) begin
      rate_g0[l]  <= link_port[l] ? port_rate1 : port_rate0;
      close_g0[l] <= axg_next_close[9*l+:9];
      due_g1[l]   <= {16'd0, close_g0[l]} * {9'd0, bf_cycles};
      for (c = 0; c < CTL_N; c = c + 1) begin
        beats_g0[CTL_N*l+c] <= wire_len[CTL_N*l+c][CJ_LEN_W-1:3];
        fin_g1[CTL_N*l+c]   <= {16'd0, beats_g0[CTL_N*l+c]} * {8'd0, rate_g0[l]};
        fin_g2[CTL_N*l+c]   <= fin_g1[CTL_N*l+c];
      end
    end
    for (p = 0; p < CJ_PORTS; p = p + 1) begin
      due_g2[p] <= due_min[p];
    end
  end

  // nearest AxC close among the links of each port
  always @(*) begin : b_due_min
    integer l;
    integer p;
    for (p = 0; p < CJ_PORTS; p = p + 1) begin
      due_min[p] = {DUE_W{1'b1}};
      for (l = 0; l < CJ_LINKS; l = l + 1) begin
        if (link_port[l] == p[0] && !shed[l] && due_g1[l] < due_min[p]) begin
          due_min[p] = due_g1[l];
        end
      end
    end
  end

  assign held = held_q;

endmodule
