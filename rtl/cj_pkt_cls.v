// Closes a packet: header words, tail and pad words, descriptor marker or page release

module cj_pkt_cls (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [1023:0] reg_lcfg_b0,
    input  wire [1023:0] reg_lcfg_b1,
    input  wire [  71:0] ft_ts,
    input  wire [ 431:0] ft_id,
    input  wire          cs_load,
    input  wire [   5:0] cs_flow,
    input  wire [   2:0] cs_status,
    input  wire          cs_pages,
    input  wire [   7:0] cs_first,
    input  wire [   7:0] cs_cur,
    input  wire [  10:0] cs_len,
    input  wire [ 127:0] cs_part,
    input  wire [  63:0] cs_w1,
    input  wire          cs_bank,
    input  wire [  27:0] cs_pos,
    input  wire [   7:0] cs_hfn,
    input  wire [   7:0] cs_xs,
    input  wire          cs_s,
    input  wire          cs_e,
    input  wire          cs_abort,
    input  wire [   2:0] cs_lbits,
    input  wire [  30:0] cs_seq,
    output wire          cs_busy,
    output wire          cl_lk_we,
    output wire [   7:0] cl_lk_page,
    output wire          wf_push_c,
    output reg           wf_mark_c,
    output reg  [  11:0] wf_addr_c,
    output reg  [ 127:0] wf_data_c,
    input  wire          wf_full,
    output reg           dr_valid,
    output reg  [   7:0] dr_page,
    input  wire          dr_ready,
    input  wire          ev_room,
    output reg           cl_fev_valid,
    output reg  [   5:0] cl_fev_flow,
    output reg  [   2:0] cl_ev
);

  // Shared constant files, most of their names serve other units
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] C_KEEP = 3'd0;
  localparam [2:0] C_NOPAGE = 3'd1;
  localparam [2:0] C_CAP = 3'd2;
  localparam [2:0] C_SHED = 3'd3;

  // STEPS, lowest first
  localparam A_TAIL = 0;
  localparam A_Z2 = 1;
  localparam A_Z3 = 2;
  localparam A_W1 = 3;
  localparam A_W0 = 4;
  localparam A_MARK = 5;
  localparam A_DROP = 6;
  localparam A_N = 7;

  localparam [10:0] MIN_LEN = CJ_MIN_FRAME[10:0];

  function [31:0] be32;
    input [31:0] value;
    begin
      be32 = {value[7:0], value[15:8], value[23:16], value[31:24]};
    end
  endfunction

  function [47:0] be48;
    input [47:0] value;
    begin
      be48 = {value[7:0], value[15:8], value[23:16], value[31:24], value[39:32], value[47:40]};
    end
  endfunction

  // HEADER FIELDS
  // Only the address, EtherType and packet type fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1023:0] cl_cfg = cs_bank ? reg_lcfg_b1 : reg_lcfg_b0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] cl_slot = cs_bank ? (7'd36 + {1'b0, cs_flow}) : {1'b0, cs_flow};
  wire cl_axc = !cs_flow[5];
  wire cl_scm = (cs_flow == CJ_FLOW_SCM);
  wire cl_fcm = (cs_flow == CJ_FLOW_FCM);
  wire cl_t = ft_ts[cl_slot] && !cl_scm;
  wire cl_e = cl_scm && cs_e;
  wire cl_short = cs_len < MIN_LEN;
  wire [5:0] cl_pad = cl_short ? (MIN_LEN[5:0] - cs_len[5:0]) : 6'd0;
  wire [10:0] cl_dlen = (cl_short && !cl_fcm) ? MIN_LEN : cs_len;
  wire [7:0] cl_b14 = cl_axc ? {2'b00, cl_cfg[CJ_LC_AXC_PT_LSB+:6]} : {2'b00, CJ_PT_CTRL};
  wire [7:0] cl_b15 = {cs_s, cl_e, ft_id[6*cl_slot+:6]};
  wire [30:0] cl_seqts = cl_t ? {3'd0, cs_pos} : cs_seq;
  wire [31:0] cl_ext = {cs_hfn, cs_xs, cl_e && cs_abort, cl_e ? cs_lbits : 3'd0, 6'd0, cl_pad};
  wire [127:0] cl_w0 = {
    cl_b15,
    cl_b14,
    cl_cfg[CJ_LC_ETYPE_LSB+:8],
    cl_cfg[CJ_LC_ETYPE_LSB+8+:8],
    be48(cl_cfg[CJ_LC_LMAC_LSB+:48]),
    be48(cl_cfg[CJ_LC_PMAC_LSB+:48])
  };
  wire [63:0] cl_w1_up = (cs_len[10:4] == 7'd1) ? cs_part[127:64] : cs_w1;
  wire [127:0] cl_w1 = {cl_w1_up, be32(cl_ext), be32({cl_t, cl_seqts})};
  wire [127:0] cl_mark = {102'd0, !cl_fcm, cl_dlen, cs_first, cs_flow};

  // STEP PLAN
  wire cl_keep = (cs_status == C_KEEP);
  wire [A_N-1:0] cl_plan;
  assign cl_plan[A_TAIL] = cl_keep && (cs_len[3:0] != 4'd0) && (cl_fcm || (cs_len[10:4] >= 7'd2));
  assign cl_plan[A_Z2]   = cl_keep && !cl_fcm && (cs_len <= 11'd32);
  assign cl_plan[A_Z3]   = cl_keep && !cl_fcm && (cs_len <= 11'd48);
  assign cl_plan[A_W1]   = cl_keep && !cl_fcm;
  assign cl_plan[A_W0]   = cl_keep && !cl_fcm;
  assign cl_plan[A_MARK] = cl_keep;
  assign cl_plan[A_DROP] = !cl_keep;

  reg [A_N-1:0] cl_todo;
  reg [127:0] cl_w0_q;
  reg [127:0] cl_w1_q;
  reg [127:0] cl_mark_q;
  wire cl_counted = (cs_status == C_NOPAGE) || (cs_status == C_CAP) || (cs_status == C_SHED);

  assign cs_busy = cs_load || (cl_todo != {A_N{1'b0}});
  assign cl_lk_we = cs_load && cs_pages;
  assign cl_lk_page = cs_cur;

  // One step per cycle; a drop needs the release slot and room for its event.
  wire cl_push_step = (cl_todo[A_MARK:A_TAIL] != 6'd0) && !wf_full;
  wire cl_drop_step = (cl_todo[A_MARK:A_TAIL] == 6'd0) && cl_todo[A_DROP] &&
      (!cs_pages || !dr_valid) && (!cl_counted || ev_room);

  reg [A_N-1:0] cl_first;
  always @(*) begin
    cl_first = {A_N{1'b0}};
    if (cl_todo[A_TAIL]) cl_first[A_TAIL] = 1'b1;
    else if (cl_todo[A_Z2]) cl_first[A_Z2] = 1'b1;
    else if (cl_todo[A_Z3]) cl_first[A_Z3] = 1'b1;
    else if (cl_todo[A_W1]) cl_first[A_W1] = 1'b1;
    else if (cl_todo[A_W0]) cl_first[A_W0] = 1'b1;
    else if (cl_todo[A_MARK]) cl_first[A_MARK] = 1'b1;
  end

  assign wf_push_c = cl_push_step;

  always @(*) begin
    wf_mark_c = 1'b0;
    wf_addr_c = {cs_first, 4'd0};
    wf_data_c = 128'd0;
    if (cl_first[A_TAIL]) begin
      wf_addr_c = {cs_cur, cs_len[7:4]};
      wf_data_c = cs_part;
    end else if (cl_first[A_Z2]) begin
      wf_addr_c = {cs_first, 4'd2};
    end else if (cl_first[A_Z3]) begin
      wf_addr_c = {cs_first, 4'd3};
    end else if (cl_first[A_W1]) begin
      wf_addr_c = {cs_first, 4'd1};
      wf_data_c = cl_w1_q;
    end else if (cl_first[A_W0]) begin
      wf_data_c = cl_w0_q;
    end else if (cl_first[A_MARK]) begin
      wf_mark_c = 1'b1;
      wf_data_c = cl_mark_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_todo <= {A_N{1'b0}};
      dr_valid <= 1'b0;
      dr_page <= 8'd0;
      cl_fev_valid <= 1'b0;
      cl_fev_flow <= 6'd0;
      cl_ev <= 3'd0;
    end else begin
      cl_fev_valid <= 1'b0;
      cl_ev <= 3'd0;
      if (dr_ready) begin
        dr_valid <= 1'b0;
      end
      if (cs_load) begin
        cl_todo <= cl_plan;
      end else if (cl_push_step) begin
        cl_todo <= cl_todo & ~cl_first;
      end else if (cl_drop_step) begin
        cl_todo[A_DROP] <= 1'b0;
        if (cs_pages) begin
          dr_valid <= 1'b1;
          dr_page  <= cs_first;
        end
        cl_fev_valid <= cl_counted;
        cl_fev_flow <= cs_flow;
        cl_ev[0] <= (cs_status == C_NOPAGE);
        cl_ev[1] <= (cs_status == C_CAP);
        cl_ev[2] <= (cs_status == C_SHED);
      end
    end
  end

  always @(posedge clk) begin
    if (cs_load) begin
      cl_w0_q   <= cl_w0;
      cl_w1_q   <= cl_w1;
      cl_mark_q <= cl_mark;
    end
  end

endmodule
