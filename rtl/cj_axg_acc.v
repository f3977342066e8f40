// Gather back end: per-flow bit accumulators and payload words

module cj_axg_acc #(
    parameter AXC_N = 32  // containers per link
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         axg_pc_valid,
    input  wire [  4:0] axg_pc_flow,
    input  wire [ 63:0] axg_pc_data,
    input  wire [  6:0] axg_pc_nbits,
    input  wire         axg_pc_first,
    input  wire         axg_pc_last,
    input  wire         axg_pc_drop,
    input  wire [ 27:0] axg_pc_pos,
    input  wire         axg_pc_bank,
    output wire         axg_inflight,
    output wire         axg_w0_push,
    output wire [103:0] axg_w0_entry,
    output wire         axg_w1_push,
    output wire [103:0] axg_w1_entry
);

  // The shared include files define constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = AXC_N;

  // WORD ENTRY
  localparam W_DATA_LSB = 0;
  localparam W_CNT_LSB = 64;
  localparam W_LAST = 68;
  localparam W_BANK = 69;
  localparam W_POS_LSB = 70;
  localparam W_FLOW_LSB = 98;
  localparam W_DROP = 103;

  // FLOW STATE
  // Bits are held MSB first, and at least one bit stays held until the
  // close so that the final word always carries last.
  reg     [ 63:0] axg_acc      [0:N-1];
  reg     [  6:0] axg_cnt      [0:N-1];  // 0..64 held bits
  reg     [ 27:0] axg_ppos     [0:N-1];
  reg     [N-1:0] axg_pbank;

  integer         i;

  // STAGE A1: READ
  reg             axg_valid_a1;
  reg     [  4:0] axg_flow_a1;
  reg     [ 63:0] axg_data_a1;
  reg     [  6:0] axg_nbits_a1;
  reg             axg_first_a1;
  reg             axg_last_a1;
  reg             axg_drop_a1;
  reg     [ 27:0] axg_pos_a1;
  reg             axg_bank_a1;
  reg     [ 63:0] axg_racc_a1;
  reg     [  6:0] axg_rcnt_a1;
  reg     [ 27:0] axg_rpos_a1;
  reg             axg_rbank_a1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_valid_a1 <= 1'b0;
      axg_flow_a1  <= 5'd0;
      axg_nbits_a1 <= 7'd0;
      axg_first_a1 <= 1'b0;
      axg_last_a1  <= 1'b0;
      axg_drop_a1  <= 1'b0;
      axg_pos_a1   <= 28'd0;
      axg_bank_a1  <= 1'b0;
      axg_rcnt_a1  <= 7'd0;
      axg_rpos_a1  <= 28'd0;
      axg_rbank_a1 <= 1'b0;
    end else begin
      axg_valid_a1 <= axg_pc_valid;
      axg_flow_a1  <= axg_pc_flow;
      axg_nbits_a1 <= axg_pc_nbits;
      axg_first_a1 <= axg_pc_first;
      axg_last_a1  <= axg_pc_last;
      axg_drop_a1  <= axg_pc_drop;
      axg_pos_a1   <= axg_pc_pos;
      axg_bank_a1  <= axg_pc_bank;
      axg_rcnt_a1  <= axg_cnt[axg_pc_flow];
      axg_rpos_a1  <= axg_ppos[axg_pc_flow];
      axg_rbank_a1 <= axg_pbank[axg_pc_flow];
    end
  end

  always @(posedge clk) begin
    axg_data_a1 <= axg_pc_data;
    axg_racc_a1 <= axg_acc[axg_pc_flow];
  end

  // STAGE A2: MERGE
  // The state read in A1 misses the write of the piece ahead of it, so a
  // piece of the same flow takes the copy of that write instead.
  reg          axg_wvalid_q;
  reg  [  4:0] axg_wflow_q;
  reg  [ 63:0] axg_wacc_q;
  reg  [  6:0] axg_wcnt_q;
  reg  [ 27:0] axg_wpos_q;
  reg          axg_wbank_q;

  wire         axg_byp = axg_wvalid_q && (axg_wflow_q == axg_flow_a1);
  wire [ 63:0] axg_acc_in = axg_first_a1 ? 64'd0 : (axg_byp ? axg_wacc_q : axg_racc_a1);
  wire [  6:0] axg_cnt_in = axg_first_a1 ? 7'd0 : (axg_byp ? axg_wcnt_q : axg_rcnt_a1);
  wire [ 27:0] axg_pos_in = axg_first_a1 ? axg_pos_a1 : (axg_byp ? axg_wpos_q : axg_rpos_a1);
  wire         axg_bank_in = axg_first_a1 ? axg_bank_a1 : (axg_byp ? axg_wbank_q : axg_rbank_a1);
  wire [127:0] axg_comb = {axg_acc_in, 64'd0} | ({axg_data_a1, 64'd0} >> axg_cnt_in);
  wire [  7:0] axg_tot = {1'b0, axg_cnt_in} + {1'b0, axg_nbits_a1};
  wire         axg_over = axg_tot > 8'd64;
  wire [  6:0] axg_rest = axg_tot[6:0] - 7'd64;
  wire [  3:0] axg_bytes0 = axg_tot[6:3] + {3'd0, |axg_tot[2:0]};
  wire [  3:0] axg_bytes1 = axg_rest[6:3] + {3'd0, |axg_rest[2:0]};

  wire         axg_push0 = axg_valid_a1 && (axg_over || axg_last_a1);
  wire         axg_push1 = axg_valid_a1 && axg_over && axg_last_a1;
  wire [  3:0] axg_cnt0 = axg_over ? 4'd8 : axg_bytes0;
  wire         axg_last0 = axg_last_a1 && !axg_over;
  wire [  3:0] axg_cnt1 = axg_bytes1;

  wire [ 63:0] axg_nacc = axg_last_a1 ? 64'd0 : (axg_over ? axg_comb[63:0] : axg_comb[127:64]);
  wire [  6:0] axg_ncnt = axg_last_a1 ? 7'd0 : (axg_over ? axg_rest : axg_tot[6:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < N; i = i + 1) begin
        axg_acc[i]  <= 64'd0;
        axg_cnt[i]  <= 7'd0;
        axg_ppos[i] <= 28'd0;
      end
      axg_pbank    <= {N{1'b0}};
      axg_wvalid_q <= 1'b0;
      axg_wflow_q  <= 5'd0;
      axg_wacc_q   <= 64'd0;
      axg_wcnt_q   <= 7'd0;
      axg_wpos_q   <= 28'd0;
      axg_wbank_q  <= 1'b0;
    end else begin
      axg_wvalid_q <= axg_valid_a1;
      if (axg_valid_a1) begin
        axg_acc[axg_flow_a1]   <= axg_nacc;
        axg_cnt[axg_flow_a1]   <= axg_ncnt;
        axg_ppos[axg_flow_a1]  <= axg_pos_in;
        axg_pbank[axg_flow_a1] <= axg_bank_in;
        axg_wflow_q            <= axg_flow_a1;
        axg_wacc_q             <= axg_nacc;
        axg_wcnt_q             <= axg_ncnt;
        axg_wpos_q             <= axg_pos_in;
        axg_wbank_q            <= axg_bank_in;
      end
    end
  end

  // OUTPUT WORDS
  function [63:0] lanes;
    input [63:0] msb;
    integer k;
    begin
      lanes = 64'd0;
      for (k = 0; k < 8; k = k + 1) begin
        lanes[8*k+:8] = msb[63-8*k-:8];
      end
    end
  endfunction

  reg [103:0] axg_e0;
  reg [103:0] axg_e1;

  always @(*) begin
    axg_e0                 = 104'd0;
    axg_e0[W_DATA_LSB+:64] = lanes(axg_comb[127:64]);
    axg_e0[W_CNT_LSB+:4]   = axg_cnt0;
    axg_e0[W_LAST]         = axg_last0;
    axg_e0[W_BANK]         = axg_bank_in;
    axg_e0[W_POS_LSB+:28]  = axg_pos_in;
    axg_e0[W_FLOW_LSB+:5]  = axg_flow_a1;
    axg_e0[W_DROP]         = axg_drop_a1;

    axg_e1                 = 104'd0;
    axg_e1[W_DATA_LSB+:64] = lanes(axg_comb[63:0]);
    axg_e1[W_CNT_LSB+:4]   = axg_cnt1;
    axg_e1[W_LAST]         = 1'b1;
    axg_e1[W_BANK]         = axg_bank_in;
    axg_e1[W_POS_LSB+:28]  = axg_pos_in;
    axg_e1[W_FLOW_LSB+:5]  = axg_flow_a1;
    axg_e1[W_DROP]         = axg_drop_a1;
  end

  assign axg_w0_push  = axg_push0;
  assign axg_w0_entry = axg_e0;
  assign axg_w1_push  = axg_push1;
  assign axg_w1_entry = axg_e1;
  assign axg_inflight = axg_valid_a1;

endmodule
