// Pick of the next frame for each port: released control, AxC in close order, then control in turn.

module cj_sch_pick (
    input wire clk,
    input wire rst_n,

    // AXC HEADS, link L in slice L
    input wire [ 3:0] axc_valid,
    input wire [ 3:0] axc_ok,
    input wire [ 3:0] axc_busy,
    input wire [ 3:0] axc_port,
    input wire [19:0] axc_flow,
    input wire [ 5:0] axc_first,  // per link pair, the lower link is older

    // CONTROL BITMAPS, link L in slice L
    input wire [15:0] ctl_rel,
    input wire [15:0] ctl_tok,
    input wire [15:0] ctl_idle,
    input wire [ 3:0] link_port,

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

  localparam CTL_GROUPS = 3;
  localparam CTL_TOK = 0;
  localparam CTL_REL = 1;
  localparam CTL_IDLE = 2;
  localparam [1:0] GRP_AXC = 2'd0;
  localparam [1:0] GRP_CTL_TOK = 2'd1;
  localparam [1:0] GRP_CTL_REL = 2'd2;
  localparam [1:0] GRP_CTL_IDLE = 2'd3;
  localparam [5:0] CTL_BASE = 6'd32;
  localparam AXC_FLOW_W = 5;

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

  // link a goes before link b
  function automatic first_of;
    input [5:0] first;
    input integer a;
    input integer b;
    integer lo;
    integer hi;
    reg [2:0] pair;
    begin
      lo = (a < b) ? a : b;
      hi = (a < b) ? b : a;
      case (4 * lo + hi)
        1: pair = 3'd0;
        2: pair = 3'd1;
        3: pair = 3'd2;
        6: pair = 3'd3;
        7: pair = 3'd4;
        default: pair = 3'd5;
      endcase
      first_of = (a < b) ? first[pair] : !first[pair];
    end
  endfunction

  function automatic [1:0] group_of;
    input integer c;
    begin
      if (c == CTL_TOK) begin
        group_of = GRP_CTL_TOK;
      end else if (c == CTL_REL) begin
        group_of = GRP_CTL_REL;
      end else if (c == CTL_IDLE) begin
        group_of = GRP_CTL_IDLE;
      end else begin
        group_of = GRP_AXC;
      end
    end
  endfunction

  // ROUND-ROBIN POINTERS OF THE CONTROL CLASSES
  reg [1:0] flow_last[0:CJ_LINKS*CTL_GROUPS-1];  // per link and class
  reg [1:0] link_last[0:CJ_PORTS*CTL_GROUPS-1];  // per port and class

  // STAGE 2, CONTROL FLOW PICK PER LINK AND CLASS
  reg [CJ_LINKS*CTL_GROUPS-1:0] any_s2;
  reg [1:0] flow_s2[0:CJ_LINKS*CTL_GROUPS-1];
  reg [CJ_LINKS*CTL_GROUPS-1:0] any_next;
  reg [1:0] flow_next[0:CJ_LINKS*CTL_GROUPS-1];
  reg [2:0] pick_c;

  always @(*) begin : b_flow_pick
    integer l;
    integer c;
    for (l = 0; l < CJ_LINKS; l = l + 1) begin
      for (c = 0; c < CTL_GROUPS; c = c + 1) begin
        if (c == CTL_TOK) begin
          pick_c = pick4(ctl_tok[4*l+:4], flow_last[CTL_GROUPS*l+c]);
        end else if (c == CTL_REL) begin
          pick_c = pick4(ctl_rel[4*l+:4], flow_last[CTL_GROUPS*l+c]);
        end else begin
          pick_c = pick4(ctl_idle[4*l+:4], flow_last[CTL_GROUPS*l+c]);
        end
        any_next[CTL_GROUPS*l+c]  = pick_c[2];
        flow_next[CTL_GROUPS*l+c] = pick_c[1:0];
      end
    end
  end

  // STAGE 2, OLDEST AXC HEAD PER PORT
  // A port offers no AxC head while the oldest one cannot be taken or any
  // of its links is reloading, so a younger packet never overtakes it. The
  // port of each link comes from the same cycle as its head state.
  reg [1:0] axc_any_s2;
  reg [1:0] axc_link_s2  [0:CJ_PORTS-1];
  reg [4:0] axc_flow_s2  [0:CJ_PORTS-1];
  reg [1:0] axc_any_next;
  reg [1:0] axc_link_next[0:CJ_PORTS-1];
  reg [4:0] axc_flow_next[0:CJ_PORTS-1];
  reg [3:0] on_port;
  reg [3:0] wins;
  reg       win_found;
  reg [1:0] win_link;

  always @(*) begin : b_axc_pick
    integer p;
    integer l;
    integer j;
    for (p = 0; p < CJ_PORTS; p = p + 1) begin
      for (l = 0; l < CJ_LINKS; l = l + 1) begin
        on_port[l] = (axc_port[l] == p[0]);
      end
      for (l = 0; l < CJ_LINKS; l = l + 1) begin
        wins[l] = axc_valid[l] && on_port[l];
        for (j = 0; j < CJ_LINKS; j = j + 1) begin
          if (j != l && axc_valid[j] && on_port[j] && !first_of(axc_first, l, j)) begin
            wins[l] = 1'b0;
          end
        end
      end
      win_found = 1'b0;
      win_link  = 2'd0;
      for (l = CJ_LINKS - 1; l >= 0; l = l - 1) begin
        if (wins[l]) begin
          win_found = 1'b1;
          win_link  = l[1:0];
        end
      end
      axc_any_next[p]  = win_found && axc_ok[win_link] && !(|(axc_busy & on_port));
      axc_link_next[p] = win_link;
      axc_flow_next[p] = axc_flow[AXC_FLOW_W*win_link+:AXC_FLOW_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_stage2
    integer i;
    if (!rst_n) begin
      any_s2     <= {CJ_LINKS * CTL_GROUPS{1'b0}};
      axc_any_s2 <= 2'b00;
      for (i = 0; i < CJ_LINKS * CTL_GROUPS; i = i + 1) begin
        flow_s2[i] <= 2'd0;
      end
      for (i = 0; i < CJ_PORTS; i = i + 1) begin
        axc_link_s2[i] <= 2'd0;
        axc_flow_s2[i] <= 5'd0;
      end
    end else begin
      any_s2     <= any_next;
      axc_any_s2 <= axc_any_next;
      for (i = 0; i < CJ_LINKS * CTL_GROUPS; i = i + 1) begin
        flow_s2[i] <= flow_next[i];
      end
      for (i = 0; i < CJ_PORTS; i = i + 1) begin
        axc_link_s2[i] <= axc_link_next[i];
        axc_flow_s2[i] <= axc_flow_next[i];
      end
    end
  end

  // STAGE 3, CLASS AND LINK PICK PER PORT
  reg [1:0] cand_valid_s3;
  reg [1:0] cand_link_s3    [0:CJ_PORTS-1];
  reg [5:0] cand_flow_s3    [0:CJ_PORTS-1];
  reg [1:0] cand_group_s3   [0:CJ_PORTS-1];
  reg [1:0] cand_valid_next;
  reg [1:0] cand_link_next  [0:CJ_PORTS-1];
  reg [5:0] cand_flow_next  [0:CJ_PORTS-1];
  reg [1:0] cand_group_next [0:CJ_PORTS-1];

  reg [3:0] link_mask;
  reg [2:0] pick_l;
  reg       ctl_found;
  reg [1:0] ctl_group;
  reg [1:0] ctl_link;
  reg [1:0] ctl_flow;
  reg       rel_found;
  reg [1:0] rel_link;

  always @(*) begin : b_port_pick
    integer l;
    integer c;
    integer p;
    for (p = 0; p < CJ_PORTS; p = p + 1) begin
      // control classes, idle first so that tokens win
      ctl_found = 1'b0;
      ctl_group = GRP_CTL_IDLE;
      ctl_link  = 2'd0;
      rel_found = 1'b0;
      rel_link  = 2'd0;
      ctl_flow  = 2'd0;
      for (c = CTL_GROUPS - 1; c >= 0; c = c - 1) begin
        for (l = 0; l < CJ_LINKS; l = l + 1) begin
          link_mask[l] = any_s2[CTL_GROUPS*l+c] && (link_port[l] == p[0]);
        end
        pick_l = pick4(link_mask, link_last[CTL_GROUPS*p+c]);
        if (c == CTL_REL) begin
          rel_found = pick_l[2];
          rel_link  = pick_l[1:0];
        end else if (pick_l[2]) begin
          ctl_found = 1'b1;
          ctl_group = group_of(c);
          ctl_link  = pick_l[1:0];
        end
      end

      if (rel_found) begin
        cand_valid_next[p] = 1'b1;
        cand_group_next[p] = GRP_CTL_REL;
        cand_link_next[p]  = rel_link;
      end else if (axc_any_s2[p]) begin
        cand_valid_next[p] = 1'b1;
        cand_group_next[p] = GRP_AXC;
        cand_link_next[p]  = axc_link_s2[p];
      end else begin
        cand_valid_next[p] = ctl_found;
        cand_group_next[p] = ctl_group;
        cand_link_next[p]  = ctl_link;
      end

      if (cand_group_next[p] == GRP_AXC) begin
        cand_flow_next[p] = {1'b0, axc_flow_s2[p]};
      end else begin
        for (c = 0; c < CTL_GROUPS; c = c + 1) begin
          if (cand_group_next[p] == group_of(c)) begin
            ctl_flow = flow_s2[CTL_GROUPS*cand_link_next[p]+c];
          end
        end
        cand_flow_next[p] = CTL_BASE + {4'd0, ctl_flow};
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

  // POINTER UPDATE, control takes only
  reg [3:0] flow_slot  [0:CJ_PORTS-1];
  reg [2:0] link_slot  [0:CJ_PORTS-1];
  reg [1:0] take_class;

  always @(*) begin : b_slot
    integer p;
    for (p = 0; p < CJ_PORTS; p = p + 1) begin
      take_class   = take_group[2*p+:2] - 2'd1;
      flow_slot[p] = {take_link[2*p+:2], 1'b0} + {2'd0, take_link[2*p+:2]} + {2'd0, take_class};
      link_slot[p] = (p[0] ? 3'd3 : 3'd0) + {1'b0, take_class};
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_pointer
    integer l;
    integer p;
    if (!rst_n) begin
      for (l = 0; l < CJ_LINKS * CTL_GROUPS; l = l + 1) begin
        flow_last[l] <= 2'd3;
      end
      for (p = 0; p < CJ_PORTS * CTL_GROUPS; p = p + 1) begin
        link_last[p] <= 2'd3;
      end
    end else begin
      for (p = 0; p < CJ_PORTS; p = p + 1) begin
        if (take[p] && take_group[2*p+:2] != GRP_AXC) begin
          flow_last[flow_slot[p]] <= take_flow[6*p+:2];
          link_last[link_slot[p]] <= take_link[2*p+:2];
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
