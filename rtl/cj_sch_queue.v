// Descriptor queues and token buckets of the 36 flows of one link.

module cj_sch_queue (
    input wire clk,
    input wire rst_n,

    // ENQUEUE FROM THE PACKETIZER
    input  wire        desc_valid,
    output wire        desc_ready,
    input  wire [ 5:0] desc_flow,
    input  wire [ 7:0] desc_page,
    input  wire [10:0] desc_len,
    input  wire        desc_fcs,

    // DEQUEUE
    input  wire        dq_valid,
    input  wire [ 5:0] dq_flow,
    output wire        dq_ready,
    output wire        dq_idle,
    output wire [ 7:0] dq_page,
    output wire [10:0] dq_len,
    output wire        dq_fcs,

    // REQUEUE AT THE HEAD
    input  wire        rq_valid,
    output wire        rq_ready,
    input  wire [ 5:0] rq_flow,
    input  wire [ 7:0] rq_page,
    input  wire [10:0] rq_len,
    input  wire        rq_fcs,

    // TOKEN BUCKETS
    input wire               charge_valid,
    input wire        [ 5:0] charge_flow,
    input wire        [10:0] charge_len,
    input wire               refill_valid,
    input wire        [ 5:0] refill_flow,
    input wire        [15:0] refill_rate,
    input wire        [15:0] refill_burst,
    input wire signed [17:0] refill_room,

    // QUEUE STATE
    output wire [35:0] nonempty,
    output wire [35:0] tokens,
    output wire [43:0] ctl_len,
    output wire [ 3:0] ctl_fcs,
    output wire [ 3:0] ctl_head_change,
    output wire        charge_busy
);

  // The shared constant files define more names than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BUCKET_W = 18;
  localparam INFO_W = CJ_LEN_W + 1;
  localparam CTL_FIRST = 32;
  localparam CTL_N = 4;

  // HEAD AND TAIL REGISTER FILES
  reg        [CJ_PAGE_W-1:0] head                                                 [0:CJ_FLOWS-1];
  reg        [CJ_PAGE_W-1:0] tail                                                 [0:CJ_FLOWS-1];
  reg        [ CJ_LEN_W-1:0] head_len                                             [0:CJ_FLOWS-1];
  reg        [ CJ_FLOWS-1:0] head_fcs;
  reg        [ CJ_FLOWS-1:0] valid;
  reg signed [ BUCKET_W-1:0] bucket                                               [0:CJ_FLOWS-1];

  // INPUT REGISTER
  reg                        in_valid;
  reg                        alive;
  reg        [CJ_FLOW_W-1:0] in_flow;
  reg        [CJ_PAGE_W-1:0] in_page;
  reg        [ CJ_LEN_W-1:0] in_len;
  reg                        in_fcs;

  // DEQUEUE PIPELINE
  reg                        dq_s1;
  reg        [CJ_FLOW_W-1:0] dq_flow_s1;
  reg                        dq_s2;
  reg        [CJ_FLOW_W-1:0] dq_flow_s2;

  wire                       busy = dq_s1 || dq_s2;
  wire                       do_rq = rq_valid && !busy;
  wire                       do_dq = dq_valid && !busy && !rq_valid;
  wire                       do_enq = in_valid && !busy && !rq_valid && !dq_valid;

  assign rq_ready   = !busy;
  assign dq_ready   = !busy && !rq_valid;
  assign dq_idle    = !busy;
  assign desc_ready = alive && !in_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive    <= 1'b0;
      in_valid <= 1'b0;
      in_flow  <= {CJ_FLOW_W{1'b0}};
      in_page  <= {CJ_PAGE_W{1'b0}};
      in_len   <= {CJ_LEN_W{1'b0}};
      in_fcs   <= 1'b0;
    end else begin
      alive <= 1'b1;
      if (desc_valid && desc_ready) begin
        in_valid <= 1'b1;
        in_flow  <= desc_flow;
        in_page  <= desc_page;
        in_len   <= desc_len;
        in_fcs   <= desc_fcs;
      end else if (do_enq) begin
        in_valid <= 1'b0;
      end
    end
  end

  // LINK AND INFO RAMS
  wire [CJ_PAGE_W-1:0] next_rdata;
  wire [   INFO_W-1:0] info_rdata;
  wire                 next_wen = do_rq ? valid[rq_flow] : (do_enq && valid[in_flow]);
  wire [CJ_PAGE_W-1:0] next_waddr = do_rq ? rq_page : tail[in_flow];
  wire [CJ_PAGE_W-1:0] next_wdata = do_rq ? head[rq_flow] : in_page;

  cj_ram_dp #(
      .DW(CJ_PAGE_W),
      .AW(CJ_PAGE_W)
  ) u_next_ram (
      .clk  (clk),
      .wen  (next_wen),
      .waddr(next_waddr),
      .wdata(next_wdata),
      .ren  (do_dq),
      .raddr(head[dq_flow]),
      .rdata(next_rdata)
  );

  cj_ram_dp #(
      .DW(INFO_W),
      .AW(CJ_PAGE_W)
  ) u_info_ram (
      .clk  (clk),
      .wen  (do_enq),
      .waddr(in_page),
      .wdata({in_len, in_fcs}),
      .ren  (dq_s1),
      .raddr(next_rdata),
      .rdata(info_rdata)
  );

  // QUEUE UPDATE
  wire dq_last = (head[dq_flow] == tail[dq_flow]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_s1      <= 1'b0;
      dq_s2      <= 1'b0;
      dq_flow_s1 <= {CJ_FLOW_W{1'b0}};
      dq_flow_s2 <= {CJ_FLOW_W{1'b0}};
    end else begin
      dq_s1      <= do_dq && !dq_last;
      dq_flow_s1 <= dq_flow;
      dq_s2      <= dq_s1;
      dq_flow_s2 <= dq_flow_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_queue_update
    integer flow_idx;
    if (!rst_n) begin
      valid    <= {CJ_FLOWS{1'b0}};
      head_fcs <= {CJ_FLOWS{1'b0}};
      for (flow_idx = 0; flow_idx < CJ_FLOWS; flow_idx = flow_idx + 1) begin
        head[flow_idx]     <= {CJ_PAGE_W{1'b0}};
        tail[flow_idx]     <= {CJ_PAGE_W{1'b0}};
        head_len[flow_idx] <= {CJ_LEN_W{1'b0}};
      end
    end else begin
      if (dq_s1) begin
        head[dq_flow_s1] <= next_rdata;
      end
      if (dq_s2) begin
        head_len[dq_flow_s2] <= info_rdata[INFO_W-1:1];
        head_fcs[dq_flow_s2] <= info_rdata[0];
      end
      if (do_rq) begin
        head[rq_flow]     <= rq_page;
        head_len[rq_flow] <= rq_len;
        head_fcs[rq_flow] <= rq_fcs;
        valid[rq_flow]    <= 1'b1;
        if (!valid[rq_flow]) begin
          tail[rq_flow] <= rq_page;
        end
      end else if (do_dq) begin
        if (dq_last) begin
          valid[dq_flow] <= 1'b0;
        end
      end else if (do_enq) begin
        tail[in_flow]  <= in_page;
        valid[in_flow] <= 1'b1;
        if (!valid[in_flow]) begin
          head[in_flow]     <= in_page;
          head_len[in_flow] <= in_len;
          head_fcs[in_flow] <= in_fcs;
        end
      end
    end
  end

  assign dq_page = head[dq_flow];
  assign dq_len  = head_len[dq_flow];
  assign dq_fcs  = head_fcs[dq_flow];

  // TOKEN BUCKETS
  // A frame is charged when it leaves from a token group, so a bucket goes
  // below zero by at most one frame. The refill saturates at the depth.
  reg charge_q;
  reg [CJ_FLOW_W-1:0] charge_flow_q;
  reg [CJ_LEN_W-1:0] charge_len_q;
  wire charge_hit = refill_valid && (refill_flow == charge_flow_q);
  wire charge_apply = charge_q && !charge_hit;

  wire signed [BUCKET_W-1:0] refill_old = bucket[refill_flow];
  wire signed [BUCKET_W-1:0] refill_new = (refill_old > refill_room) ? $signed(
      {2'b00, refill_burst}
  ) : refill_old + $signed(
      {2'b00, refill_rate}
  );
  wire signed [BUCKET_W-1:0] charge_new = bucket[charge_flow_q] - $signed({7'd0, charge_len_q});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_q      <= 1'b0;
      charge_flow_q <= {CJ_FLOW_W{1'b0}};
      charge_len_q  <= {CJ_LEN_W{1'b0}};
    end else if (charge_valid) begin
      charge_q      <= 1'b1;
      charge_flow_q <= charge_flow;
      charge_len_q  <= charge_len;
    end else if (charge_apply) begin
      charge_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_bucket_update
    integer flow_idx;
    if (!rst_n) begin
      for (flow_idx = 0; flow_idx < CJ_FLOWS; flow_idx = flow_idx + 1) begin
        bucket[flow_idx] <= {BUCKET_W{1'b0}};
      end
    end else begin
      if (refill_valid) begin
        bucket[refill_flow] <= refill_new;
      end
      if (charge_apply) begin
        bucket[charge_flow_q] <= charge_new;
      end
    end
  end

  // STATE OUTPUTS
  genvar g;
  generate
    for (g = 0; g < CJ_FLOWS; g = g + 1) begin : g_tok
      assign tokens[g] = (bucket[g] > $signed({BUCKET_W{1'b0}}));
    end
    for (g = 0; g < CTL_N; g = g + 1) begin : g_ctl
      assign ctl_len[CJ_LEN_W*g+:CJ_LEN_W] = head_len[CTL_FIRST+g];
      assign ctl_fcs[g] = head_fcs[CTL_FIRST+g];
      assign ctl_head_change[g] = (do_rq && rq_flow == CTL_FIRST + g) ||
          (do_dq && dq_flow == CTL_FIRST + g);
    end
  endgenerate

  assign nonempty    = valid;
  assign charge_busy = charge_q;

endmodule
