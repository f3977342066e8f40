// Merges the four packetizer inputs into one stream of words and adds the HFN of each

module cj_pkt_in (
    input  wire          clk,
    input  wire          rst_n,
    // Only N_bf of the configuration vectors is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [1023:0] reg_lcfg_b0,
    input  wire [1023:0] reg_lcfg_b1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire          axg_valid,
    output wire          pkt_axg_ready,
    input  wire [   4:0] axg_flow,
    input  wire [  63:0] axg_data,
    input  wire [   3:0] axg_count,
    input  wire          axg_last,
    input  wire          axg_drop,
    input  wire [  27:0] axg_pos,
    input  wire          axg_bank,
    input  wire          cb_op_valid,
    output wire          cb_op_ready,
    input  wire          cb_op_ctrl,
    input  wire [  63:0] cb_op_data,
    input  wire [   3:0] cb_op_count,
    input  wire          cb_op_last,
    input  wire [  19:0] cb_op_hf,
    input  wire [   7:0] cb_op_seg,
    input  wire          cb_op_s,
    input  wire          cb_op_bank,
    input  wire          hdi_valid,
    output wire          pkt_hdi_ready,
    input  wire [  63:0] hdi_data,
    input  wire [   3:0] hdi_count,
    input  wire          hdi_last,
    input  wire          hdi_drop,
    input  wire          hdi_end,
    input  wire          hdi_abort,
    input  wire [   2:0] hdi_last_bits,
    input  wire          hdi_fseg,
    input  wire          hdi_bank,
    input  wire          fci_pk_valid,
    output wire          pkt_fci_ready,
    input  wire [  63:0] fci_pk_data,
    input  wire [   3:0] fci_pk_count,
    input  wire          fci_pk_last,
    input  wire          fci_pk_drop,
    input  wire          trk_bank,
    output wire          op_next_load,
    output wire [   5:0] op_next_flow,
    output wire          op_valid,
    input  wire          op_take,
    output wire [   5:0] op_flow,
    output wire [  63:0] op_data,
    output wire [   3:0] op_count,
    output wire          op_last,
    output wire          op_discard,
    output wire          op_bank,
    output wire [  27:0] op_pos,
    output wire [   7:0] op_hfn,
    output wire [   7:0] op_xs,
    output wire          op_s,
    output wire          op_e,
    output wire          op_abort,
    output wire [   2:0] op_lbits
);

  // Shared constant files, most of their names serve other units
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // WORD FIELDS
  localparam F_LBITS = 0;
  localparam F_ABORT = 3;
  localparam F_E = 4;
  localparam F_S = 5;
  localparam F_XS = 6;
  localparam F_POS = 14;
  localparam F_BANK = 42;
  localparam F_DISC = 43;
  localparam F_LAST = 44;
  localparam F_CNT = 45;
  localparam F_DATA = 49;
  localparam F_FLOW = 113;
  localparam OP_W = 119;
  localparam MD_STAGES = 6;
  localparam FIFO_D = 8;
  localparam [19:0] HFN_MOD = CJ_HFN_MOD;

  integer i;

  // A packet contains X=0 when it starts at X=0 or runs past the end of the hyperframe.
  wire [7:0] in_nbf_m1 = axg_bank ? reg_lcfg_b1[CJ_LC_NBF_M1_LSB+:8] :
      reg_lcfg_b0[CJ_LC_NBF_M1_LSB+:8];
  wire [8:0] in_xend = {1'b0, axg_pos[7:0]} + {1'b0, in_nbf_m1};
  wire in_axc_s = (axg_pos[7:0] == 8'd0) || (in_xend > 9'd255);

  // SOURCE WORDS
  wire [OP_W-1:0] in_word_axg = {
    1'b0,
    axg_flow,
    axg_data,
    axg_count,
    axg_last,
    axg_drop && axg_last,
    axg_bank,
    axg_pos,
    axg_pos[7:0],
    in_axc_s,
    5'd0
  };
  wire [OP_W-1:0] in_word_cb = {
    (cb_op_ctrl ? CJ_FLOW_CTRL : CJ_FLOW_VSD),
    cb_op_data,
    cb_op_count,
    cb_op_last,
    1'b0,
    cb_op_bank,
    cb_op_hf,
    8'd0,
    cb_op_seg,
    cb_op_s,
    5'd0
  };
  wire [OP_W-1:0] in_word_hdi = {
    CJ_FLOW_SCM,
    hdi_data,
    hdi_count,
    hdi_last,
    hdi_drop && hdi_last,
    hdi_bank,
    28'd0,
    {7'd0, hdi_fseg},
    1'b0,
    hdi_end,
    hdi_abort,
    hdi_last_bits
  };
  wire [OP_W-1:0] in_word_fci = {
    CJ_FLOW_FCM,
    fci_pk_data,
    fci_pk_count,
    fci_pk_last,
    fci_pk_drop && fci_pk_last,
    trk_bank,
    28'd0,
    8'd0,
    6'd0
  };

  // ARBITER
  reg in_run;
  reg [1:0] in_rr;
  reg [3:0] in_credit;
  wire [3:0] in_req = {fci_pk_valid, hdi_valid, cb_op_valid, axg_valid};
  reg [3:0] in_req_rot;
  reg [1:0] in_pick_ofs;

  always @(*) begin
    case (in_rr)
      2'd0: in_req_rot = in_req;
      2'd1: in_req_rot = {in_req[0], in_req[3:1]};
      2'd2: in_req_rot = {in_req[1:0], in_req[3:2]};
      default: in_req_rot = {in_req[2:0], in_req[3]};
    endcase
  end

  always @(*) begin
    casez (in_req_rot)
      4'b???1: in_pick_ofs = 2'd0;
      4'b??10: in_pick_ofs = 2'd1;
      4'b?100: in_pick_ofs = 2'd2;
      default: in_pick_ofs = 2'd3;
    endcase
  end

  wire [1:0] in_pick = in_rr + in_pick_ofs;
  wire in_issue = in_run && (in_req != 4'd0) && (in_credit < FIFO_D[3:0]);
  wire [3:0] in_gnt = in_issue ? (4'd1 << in_pick) : 4'd0;

  assign pkt_axg_ready = in_gnt[0];
  assign cb_op_ready   = in_gnt[1];
  assign pkt_hdi_ready = in_gnt[2];
  assign pkt_fci_ready = in_gnt[3];

  reg [OP_W-1:0] in_word;

  always @(*) begin
    case (in_pick)
      2'd0: in_word = in_word_axg;
      2'd1: in_word = in_word_cb;
      2'd2: in_word = in_word_hdi;
      default: in_word = in_word_fci;
    endcase
  end

  // HFN PIPELINE
  // Two restoring steps of hf mod 150 per stage, the word travels alongside.
  function [19:0] md_step;
    input [19:0] value;
    input integer shift;
    reg [19:0] sub;
    begin
      sub = HFN_MOD << shift;
      md_step = (value >= sub) ? value - sub : value;
    end
  endfunction

  reg [MD_STAGES:1] md_valid;
  reg [19:0] md_rem[1:MD_STAGES];
  reg [OP_W-1:0] md_word[1:MD_STAGES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_valid <= {MD_STAGES{1'b0}};
    end else begin
      md_valid <= {md_valid[MD_STAGES-1:1], in_issue};
    end
  end

  always @(posedge clk) begin
    md_word[1] <= in_word;
    md_rem[1]  <= md_step(md_step(in_word[F_POS+8+:20], 11), 10);
    for (i = 2; i <= MD_STAGES; i = i + 1) begin
      md_word[i] <= md_word[i-1];
      md_rem[i]  <= md_step(md_step(md_rem[i-1], 13 - 2 * i), 12 - 2 * i);
    end
  end

  // WORD FIFO
  reg [OP_W+7:0] fq_mem[0:FIFO_D-1];
  reg [2:0] fq_wp;
  reg [2:0] fq_rp;
  reg [3:0] fq_cnt;
  wire fq_push = md_valid[MD_STAGES];
  reg op_s1_valid;
  reg [OP_W+7:0] op_s1;
  wire fq_pop = (fq_cnt != 4'd0) && (!op_s1_valid || op_take);

  always @(posedge clk) begin
    if (fq_push) begin
      fq_mem[fq_wp] <= {md_rem[MD_STAGES][7:0], md_word[MD_STAGES]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_run <= 1'b0;
      in_rr <= 2'd0;
      in_credit <= 4'd0;
      fq_wp <= 3'd0;
      fq_rp <= 3'd0;
      fq_cnt <= 4'd0;
      op_s1_valid <= 1'b0;
      op_s1 <= {(OP_W + 8) {1'b0}};
    end else begin
      in_run <= 1'b1;
      if (in_issue) begin
        in_rr <= in_pick + 2'd1;
      end
      in_credit <= in_credit + {3'd0, in_issue} - {3'd0, fq_pop};
      if (fq_push) begin
        fq_wp <= fq_wp + 3'd1;
      end
      if (fq_pop) begin
        fq_rp <= fq_rp + 3'd1;
      end
      fq_cnt <= fq_cnt + {3'd0, fq_push} - {3'd0, fq_pop};
      if (fq_pop) begin
        op_s1_valid <= 1'b1;
        op_s1 <= fq_mem[fq_rp];
      end else if (op_take) begin
        op_s1_valid <= 1'b0;
      end
    end
  end

  // WRITER SIDE
  assign op_next_load = fq_pop;
  assign op_next_flow = fq_mem[fq_rp][F_FLOW+:6];
  assign op_valid = op_s1_valid;
  assign op_flow = op_s1[F_FLOW+:6];
  assign op_data = op_s1[F_DATA+:64];
  assign op_count = op_s1[F_CNT+:4];
  assign op_last = op_s1[F_LAST];
  assign op_discard = op_s1[F_DISC];
  assign op_bank = op_s1[F_BANK];
  assign op_pos = op_s1[F_POS+:28];
  assign op_xs = op_s1[F_XS+:8];
  assign op_s = op_s1[F_S];
  assign op_e = op_s1[F_E];
  assign op_abort = op_s1[F_ABORT];
  assign op_lbits = op_s1[F_LBITS+:3];
  assign op_hfn = op_s1[OP_W+:8];

endmodule
