// Two-level round-robin pick of the next frame for each port, over link and flow ready bitmaps.

module cj_sch_pick (
    input wire clk,
    input wire rst_n,

    // READY BITMAPS, link L in slice L
    input wire [127:0] axc_tok,
    input wire [127:0] axc_idle,
    input wire [ 15:0] ctl_tok,
    input wire [ 15:0] ctl_idle,
    input wire [  3:0] link_port,

    // TAKES, port P in slice P
    input wire [ 1:0] take,
    input wire [ 3:0] take_link,
    input wire [11:0] take_flow,
    input wire [ 3:0] take_group,

    // CANDIDATES
    output wire [ 1:0] cand_valid,
    output wire [ 3:0] cand_link,
    output wire [11:0] cand_flow,
    output wire [ 3:0] cand_group
);

  // The shared constant files define more names than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GROUPS = 4;
  localparam GRP_AXC_TOK = 0;
  localparam GRP_CTL_TOK = 1;
  localparam GRP_AXC_IDLE = 2;
  localparam GRP_CTL_IDLE = 3;
  localparam [5:0] CTL_BASE = 6'd32;

  // first set bit after position last, wrapping; {found, index}
  function automatic [5:0] pick32;
    input [31:0] bits;
    input [4:0] last;
    reg [31:0] upper;
    reg found;
    reg [4:0] index;
    integer i;
    begin
      upper = bits & ~((32'd2 << last) - 32'd1);
      found = 1'b0;
      index = 5'd0;
      for (i = 31; i >= 0; i = i - 1) begin
        if (upper[i]) begin
          found = 1'b1;
          index = i[4:0];
        end
      end
      if (!found) begin
        for (i = 31; i >= 0; i = i - 1) begin
          if (bits[i]) begin
            found = 1'b1;
            index = i[4:0];
          end
        end
      end
      pick32 = {found, index};
    end
  endfunction

  function automatic [2:0] pick4;
    input [3:0] bits;
    input [1:0] last;
    reg [3:0] upper;
    reg found;
    reg [1:0] index;
    integer i;
    begin
      upper = bits & ~((4'd2 << last) - 4'd1);
      found = 1'b0;
      index = 2'd0;
      for (i = 3; i >= 0; i = i - 1) begin
        if (upper[i]) begin
          found = 1'b1;
          index = i[1:0];
        end
      end
      if (!found) begin
        for (i = 3; i >= 0; i = i - 1) begin
          if (bits[i]) begin
            found = 1'b1;
            index = i[1:0];
          end
        end
      end
      pick4 = {found, index};
    end
  endfunction

  // ROUND-ROBIN POINTERS
  reg [                4:0] flow_last[0:CJ_LINKS*GROUPS-1];  // per link and group
  reg [                1:0] link_last[0:CJ_PORTS*GROUPS-1];  // per port and group

  // STAGE 2, FLOW PICK PER LINK AND GROUP
  reg [CJ_LINKS*GROUPS-1:0] any_s2;
  reg [                4:0] flow_s2  [0:CJ_LINKS*GROUPS-1];
  reg [CJ_LINKS*GROUPS-1:0] any_next;
  reg [                4:0] flow_next[0:CJ_LINKS*GROUPS-1];

  reg [                5:0] pick_a;
  reg [                5:0] pick_b;
  reg [                2:0] pick_c;
  reg [                2:0] pick_d;

  always @(*) begin : b_flow_pick
    integer l;
    for (l = 0; l < CJ_LINKS; l = l + 1) begin
      pick_a = pick32(axc_tok[32*l+:32], flow_last[GROUPS*l+GRP_AXC_TOK]);
      pick_b = pick32(axc_idle[32*l+:32], flow_last[GROUPS*l+GRP_AXC_IDLE]);
      pick_c = pick4(ctl_tok[4*l+:4], flow_last[GROUPS*l+GRP_CTL_TOK][1:0]);
      pick_d = pick4(ctl_idle[4*l+:4], flow_last[GROUPS*l+GRP_CTL_IDLE][1:0]);
      any_next[GROUPS*l+GRP_AXC_TOK] = pick_a[5];
      flow_next[GROUPS*l+GRP_AXC_TOK] = pick_a[4:0];
      any_next[GROUPS*l+GRP_AXC_IDLE] = pick_b[5];
      flow_next[GROUPS*l+GRP_AXC_IDLE] = pick_b[4:0];
      any_next[GROUPS*l+GRP_CTL_TOK] = pick_c[2];
      flow_next[GROUPS*l+GRP_CTL_TOK] = {3'd0, pick_c[1:0]};
      any_next[GROUPS*l+GRP_CTL_IDLE] = pick_d[2];
      flow_next[GROUPS*l+GRP_CTL_IDLE] = {3'd0, pick_d[1:0]};
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_flow_reg
    integer l;
    if (!rst_n) begin
      any_s2 <= {CJ_LINKS * GROUPS{1'b0}};
      for (l = 0; l < CJ_LINKS * GROUPS; l = l + 1) begin
        flow_s2[l] <= 5'd0;
      end
    end else begin
      any_s2 <= any_next;
      for (l = 0; l < CJ_LINKS * GROUPS; l = l + 1) begin
        flow_s2[l] <= flow_next[l];
      end
    end
  end

  // STAGE 3, GROUP AND LINK PICK PER PORT
  // Groups in priority order: AxC with tokens, control with tokens, AxC
  // without, control without.
  reg [1:0] cand_valid_s3;
  reg [1:0] cand_link_s3   [0:CJ_PORTS-1];
  reg [5:0] cand_flow_s3   [0:CJ_PORTS-1];
  reg [1:0] cand_group_s3  [0:CJ_PORTS-1];
  reg [1:0] cand_valid_next;
  reg [1:0] cand_link_next [0:CJ_PORTS-1];
  reg [5:0] cand_flow_next [0:CJ_PORTS-1];
  reg [1:0] cand_group_next[0:CJ_PORTS-1];

  reg [3:0] link_mask;
  reg [2:0] pick_l;
  reg [4:0] flow_sel;

  always @(*) begin : b_port_pick
    integer l;
    integer g;
    integer p;
    for (p = 0; p < CJ_PORTS; p = p + 1) begin
      cand_valid_next[p] = 1'b0;
      cand_group_next[p] = 2'd0;
      cand_link_next[p]  = 2'd0;
      for (g = GROUPS - 1; g >= 0; g = g - 1) begin
        for (l = 0; l < CJ_LINKS; l = l + 1) begin
          link_mask[l] = any_s2[GROUPS*l+g] && (link_port[l] == p[0]);
        end
        pick_l = pick4(link_mask, link_last[GROUPS*p+g]);
        if (pick_l[2]) begin
          cand_valid_next[p] = 1'b1;
          cand_group_next[p] = g[1:0];
          cand_link_next[p]  = pick_l[1:0];
        end
      end
      flow_sel = flow_s2[GROUPS*cand_link_next[p]+cand_group_next[p]];
      if (cand_group_next[p][0]) begin
        cand_flow_next[p] = CTL_BASE + {1'b0, flow_sel};
      end else begin
        cand_flow_next[p] = {1'b0, flow_sel};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_port_reg
    integer p;
    if (!rst_n) begin
      cand_valid_s3 <= 2'b00;
      for (p = 0; p < CJ_PORTS; p = p + 1) begin
        cand_link_s3[p]  <= 2'd0;
        cand_flow_s3[p]  <= 6'd0;
        cand_group_s3[p] <= 2'd0;
      end
    end else begin
      cand_valid_s3 <= cand_valid_next;
      for (p = 0; p < CJ_PORTS; p = p + 1) begin
        cand_link_s3[p]  <= cand_link_next[p];
        cand_flow_s3[p]  <= cand_flow_next[p];
        cand_group_s3[p] <= cand_group_next[p];
      end
    end
  end

  // POINTER UPDATE
  always @(posedge clk or negedge rst_n) begin : b_pointer
    integer l;
    integer p;
    if (!rst_n) begin
      for (l = 0; l < CJ_LINKS * GROUPS; l = l + 1) begin
        flow_last[l] <= 5'd31;
      end
      for (p = 0; p < CJ_PORTS * GROUPS; p = p + 1) begin
        link_last[p] <= 2'd3;
      end
    end else begin
      for (p = 0; p < CJ_PORTS; p = p + 1) begin
        if (take[p]) begin
          flow_last[{take_link[2*p+:2], take_group[2*p+:2]}] <= take_flow[6*p+:5];
          link_last[{p[0], take_group[2*p+:2]}] <= take_link[2*p+:2];
        end
      end
    end
  end

  genvar q;
  generate
    for (q = 0; q < CJ_PORTS; q = q + 1) begin : g_out
      assign cand_valid[q] = cand_valid_s3[q];
      assign cand_link[2*q+:2] = cand_link_s3[q];
      assign cand_flow[6*q+:6] = cand_flow_s3[q];
      assign cand_group[2*q+:2] = cand_group_s3[q];
    end
  endgenerate

endmodule
