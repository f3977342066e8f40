// Descriptor queues and token buckets of the flows of one link.

module cj_sch_queue #(
    parameter FLOWS  = 36,
    parameter FLOW_W = 6,
    parameter PAGE_W = 8,
    parameter LEN_W  = 11
) (
    input wire clk,
    input wire rst_n,

    // ENQUEUE FROM THE PACKETIZER
    input  wire              desc_valid,
    output wire              desc_ready,
    input  wire [FLOW_W-1:0] desc_flow,
    input  wire [PAGE_W-1:0] desc_page,
    input  wire [ LEN_W-1:0] desc_len,
    input  wire              desc_fcs,

    // DEQUEUE
    input  wire              dq_valid,
    input  wire [FLOW_W-1:0] dq_flow,
    output wire              dq_ready,
    output wire              dq_idle,
    output wire [PAGE_W-1:0] dq_page,
    output wire [ LEN_W-1:0] dq_len,
    output wire              dq_fcs,

    // REQUEUE AT THE HEAD
    input  wire              rq_valid,
    output wire              rq_ready,
    input  wire [FLOW_W-1:0] rq_flow,
    input  wire [PAGE_W-1:0] rq_page,
    input  wire [ LEN_W-1:0] rq_len,
    input  wire              rq_fcs,

    // TOKEN BUCKETS
    input wire                     charge_valid,
    input wire        [FLOW_W-1:0] charge_flow,
    input wire        [ LEN_W-1:0] charge_len,
    input wire                     refill_valid,
    input wire        [FLOW_W-1:0] refill_flow,
    input wire        [      15:0] refill_rate,
    input wire        [      15:0] refill_burst,
    input wire signed [      17:0] refill_room,

    // QUEUE STATE, the last four flows are the control flows
    output wire [  FLOWS-1:0] nonempty,
    output wire [  FLOWS-1:0] tokens,
    output wire [4*LEN_W-1:0] ctl_len,
    output wire [        3:0] ctl_fcs,
    output wire [        3:0] ctl_head_change,
    output wire               charge_busy,

    // OPERATIONS DONE, for the order queue
    output wire              enq_done,
    output wire [FLOW_W-1:0] enq_flow,
    output wire              dq_done,
    output wire              rq_done
);

  localparam BUCKET_W = 18;
  localparam INFO_W = LEN_W + 1;
  localparam CTL_N = 4;
  localparam CTL_AW = 2;  // one bucket per control flow
  localparam CTL_FIRST = FLOWS - CTL_N;
  localparam [FLOW_W-1:0] CTL_BASE = CTL_FIRST;
  localparam [CTL_AW-1:0] LAST_BUCKET = {CTL_AW{1'b1}};
  localparam CHARGE_AW = 3;
  localparam CHARGE_W = FLOW_W + LEN_W;
  localparam [CHARGE_AW:0] CHARGE_LIMIT = 4'd6;

  genvar g;

  // HEAD REGISTER FILES
  // Heads stay in flops because a take reads one head while a requeue reads
  // another, and the guard reads the four control heads in every cycle.
  reg  [PAGE_W-1:0] head                                                                [0:FLOWS-1];
  reg  [ LEN_W-1:0] head_len                                                            [0:FLOWS-1];
  reg  [ FLOWS-1:0] head_fcs;
  reg  [ FLOWS-1:0] valid;
  reg  [ FLOWS-1:0] single;  // exactly one descriptor queued

  // INPUT REGISTER
  reg               in_valid;
  reg               alive;
  reg  [FLOW_W-1:0] in_flow;
  reg  [PAGE_W-1:0] in_page;
  reg  [ LEN_W-1:0] in_len;
  reg               in_fcs;

  // DEQUEUE PIPELINE
  reg               dq_s1;
  reg  [FLOW_W-1:0] dq_flow_s1;
  reg               dq_s2;
  reg  [FLOW_W-1:0] dq_flow_s2;

  // TAIL READ
  reg               tail_for_in;  // tail read data belongs to in_flow
  reg               tail_wr_q;
  reg  [FLOW_W-1:0] tail_wr_flow_q;
  reg  [PAGE_W-1:0] tail_wr_page_q;
  wire [PAGE_W-1:0] tail_rdata;

  wire              busy = dq_s1 || dq_s2;
  wire              do_rq = rq_valid && !busy;
  wire              do_dq = dq_valid && !busy && !rq_valid;
  wire              do_enq = in_valid && tail_for_in && !busy && !rq_valid && !dq_valid;

  assign rq_ready   = !busy;
  assign dq_ready   = !busy && !rq_valid;
  assign dq_idle    = !busy;
  assign desc_ready = alive && !in_valid;

  // BUCKET CLEAR AFTER RESET
  reg              clearing;
  reg [CTL_AW-1:0] clear_bucket;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing     <= 1'b1;
      clear_bucket <= {CTL_AW{1'b0}};
      alive        <= 1'b0;
    end else begin
      if (clearing) begin
        clear_bucket <= clear_bucket + 1'b1;
        if (clear_bucket == LAST_BUCKET) begin
          clearing <= 1'b0;
        end
      end
      alive <= !clearing;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_flow  <= {FLOW_W{1'b0}};
      in_page  <= {PAGE_W{1'b0}};
      in_len   <= {LEN_W{1'b0}};
      in_fcs   <= 1'b0;
    end else begin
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

  // TAIL RAM
  // The tail is read ahead for the waiting descriptor, except in the cycle
  // after a dequeue, when it is read to see whether one descriptor is left.
  wire              tail_wen = (do_rq && !valid[rq_flow]) || do_enq;
  wire [FLOW_W-1:0] tail_waddr = do_rq ? rq_flow : in_flow;
  wire [PAGE_W-1:0] tail_wdata = do_rq ? rq_page : in_page;
  wire [FLOW_W-1:0] tail_raddr = dq_s1 ? dq_flow_s1 : in_flow;

  cj_ram_dp #(
      .DW(PAGE_W),
      .AW(FLOW_W)
  ) u_tail_ram (
      .clk  (clk),
      .wen  (tail_wen),
      .waddr(tail_waddr),
      .wdata(tail_wdata),
      .ren  (1'b1),
      .raddr(tail_raddr),
      .rdata(tail_rdata)
  );

  // A read of the address written in the same cycle returns the old word,
  // so the last write is kept and forwarded.
  wire tail_fwd_in = tail_wr_q && (tail_wr_flow_q == in_flow);
  wire tail_fwd_dq = tail_wr_q && (tail_wr_flow_q == dq_flow_s2);
  wire [PAGE_W-1:0] tail_in = tail_fwd_in ? tail_wr_page_q : tail_rdata;
  wire [PAGE_W-1:0] tail_dq = tail_fwd_dq ? tail_wr_page_q : tail_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_for_in    <= 1'b0;
      tail_wr_q      <= 1'b0;
      tail_wr_flow_q <= {FLOW_W{1'b0}};
      tail_wr_page_q <= {PAGE_W{1'b0}};
    end else begin
      tail_for_in    <= in_valid && !dq_s1 && !(desc_valid && desc_ready);
      tail_wr_q      <= tail_wen;
      tail_wr_flow_q <= tail_waddr;
      tail_wr_page_q <= tail_wdata;
    end
  end

  // LINK AND INFO RAMS
  wire [PAGE_W-1:0] next_rdata;
  wire [INFO_W-1:0] info_rdata;
  wire              next_wen = do_rq ? valid[rq_flow] : (do_enq && valid[in_flow]);
  wire [PAGE_W-1:0] next_waddr = do_rq ? rq_page : tail_in;
  wire [PAGE_W-1:0] next_wdata = do_rq ? head[rq_flow] : in_page;

  cj_ram_dp #(
      .DW(PAGE_W),
      .AW(PAGE_W)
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
      .AW(PAGE_W)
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
  wire dq_last = single[dq_flow];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_s1      <= 1'b0;
      dq_s2      <= 1'b0;
      dq_flow_s1 <= {FLOW_W{1'b0}};
      dq_flow_s2 <= {FLOW_W{1'b0}};
    end else begin
      dq_s1      <= do_dq && !dq_last;
      dq_flow_s1 <= dq_flow;
      dq_s2      <= dq_s1;
      dq_flow_s2 <= dq_flow_s1;
    end
  end

  generate
    for (g = 0; g < FLOWS; g = g + 1) begin : g_flow
      wire rq_hit = do_rq && (rq_flow == g);
      wire dq_hit = do_dq && (dq_flow == g);
      wire enq_hit = do_enq && (in_flow == g);
      wire s1_hit = dq_s1 && (dq_flow_s1 == g);
      wire s2_hit = dq_s2 && (dq_flow_s2 == g);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid[g]    <= 1'b0;
          single[g]   <= 1'b0;
          head_fcs[g] <= 1'b0;
          head[g]     <= {PAGE_W{1'b0}};
          head_len[g] <= {LEN_W{1'b0}};
        end else begin
          if (s1_hit) begin
            head[g] <= next_rdata;
          end
          if (s2_hit) begin
            head_len[g] <= info_rdata[INFO_W-1:1];
            head_fcs[g] <= info_rdata[0];
            single[g]   <= (head[g] == tail_dq);
          end
          if (rq_hit) begin
            head[g]     <= rq_page;
            head_len[g] <= rq_len;
            head_fcs[g] <= rq_fcs;
            valid[g]    <= 1'b1;
            single[g]   <= !valid[g];
          end else if (dq_hit) begin
            if (single[g]) begin
              valid[g]  <= 1'b0;
              single[g] <= 1'b0;
            end
          end else if (enq_hit) begin
            valid[g]  <= 1'b1;
            single[g] <= !valid[g];
            if (!valid[g]) begin
              head[g]     <= in_page;
              head_len[g] <= in_len;
              head_fcs[g] <= in_fcs;
            end
          end
        end
      end
    end
  endgenerate

  assign dq_page = head[dq_flow];
  assign dq_len  = head_len[dq_flow];
  assign dq_fcs  = head_fcs[dq_flow];

  // TOKEN BUCKETS
  // Only the control flows have a bucket, because AxC is served in close
  // order. Refills of AxC flows from the sweep are ignored. A bucket is read
  // in one cycle and written in the next. Refills take the read port first,
  // and charges wait in a small FIFO for a free cycle, so a bucket can go
  // below zero by the few frames taken while its charges wait. The refill
  // saturates at the depth.
  wire                refill_ctl = refill_valid && (refill_flow >= CTL_BASE);
  wire                charge_empty;
  wire                charge_full;
  wire [ CHARGE_AW:0] charge_count;
  wire [CHARGE_W-1:0] charge_head;
  wire                charge_pop = !charge_empty && !refill_ctl && !clearing;

  // Only the low bits of the offsets name a bucket
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  FLOW_W-1:0] refill_offset = refill_flow - CTL_BASE;
  wire [  FLOW_W-1:0] charge_offset = charge_head[CHARGE_W-1:LEN_W] - CTL_BASE;
  /* verilator lint_on UNUSEDSIGNAL */

  cj_fifo #(
      .DW(CHARGE_W),
      .AW(CHARGE_AW)
  ) u_charge_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .clr  (1'b0),
      .push (charge_valid),
      .din  ({charge_flow, charge_len}),
      .pop  (charge_pop),
      .dout (charge_head),
      .empty(charge_empty),
      .full (charge_full),
      .count(charge_count)
  );

  reg bk_refill_q;
  reg bk_charge_q;
  reg [CTL_AW-1:0] bk_bucket_q;
  reg [15:0] bk_rate_q;
  reg [15:0] bk_burst_q;
  reg signed [17:0] bk_room_q;
  reg [LEN_W-1:0] bk_len_q;
  reg bk_wr_q;
  reg [CTL_AW-1:0] bk_wr_bucket_q;
  reg signed [BUCKET_W-1:0] bk_wr_data_q;
  wire [BUCKET_W-1:0] bucket_rdata;

  wire bk_read = (refill_ctl || charge_pop) && !clearing;
  wire [CTL_AW-1:0] bk_raddr = refill_ctl ? refill_offset[CTL_AW-1:0] : charge_offset[CTL_AW-1:0];

  wire signed [BUCKET_W-1:0] bk_old = (bk_wr_q && bk_wr_bucket_q == bk_bucket_q) ? bk_wr_data_q :
      $signed(
      bucket_rdata
  );
  wire signed [BUCKET_W-1:0] refill_new = (bk_old > bk_room_q) ? $signed(
      {2'b00, bk_burst_q}
  ) : bk_old + $signed(
      {2'b00, bk_rate_q}
  );
  wire signed [BUCKET_W-1:0] charge_new = bk_old - $signed({{(BUCKET_W - LEN_W) {1'b0}}, bk_len_q});

  wire bk_wen = clearing || bk_refill_q || bk_charge_q;
  wire [CTL_AW-1:0] bk_waddr = clearing ? clear_bucket : bk_bucket_q;
  wire signed [BUCKET_W-1:0] bk_wdata = clearing ? {BUCKET_W{1'b0}} :
      (bk_refill_q ? refill_new : charge_new);

  cj_ram_dp #(
      .DW(BUCKET_W),
      .AW(CTL_AW)
  ) u_bucket_ram (
      .clk  (clk),
      .wen  (bk_wen),
      .waddr(bk_waddr),
      .wdata(bk_wdata),
      .ren  (bk_read),
      .raddr(bk_raddr),
      .rdata(bucket_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_refill_q    <= 1'b0;
      bk_charge_q    <= 1'b0;
      bk_bucket_q    <= {CTL_AW{1'b0}};
      bk_rate_q      <= 16'd0;
      bk_burst_q     <= 16'd0;
      bk_room_q      <= 18'sd0;
      bk_len_q       <= {LEN_W{1'b0}};
      bk_wr_q        <= 1'b0;
      bk_wr_bucket_q <= {CTL_AW{1'b0}};
      bk_wr_data_q   <= {BUCKET_W{1'b0}};
    end else begin
      bk_refill_q    <= refill_ctl && !clearing;
      bk_charge_q    <= charge_pop;
      bk_bucket_q    <= bk_raddr;
      bk_rate_q      <= refill_rate;
      bk_burst_q     <= refill_burst;
      bk_room_q      <= refill_room;
      bk_len_q       <= charge_head[LEN_W-1:0];
      bk_wr_q        <= bk_wen;
      bk_wr_bucket_q <= bk_waddr;
      bk_wr_data_q   <= bk_wdata;
    end
  end

  // TOKEN FLAGS
  assign tokens[CTL_FIRST-1:0] = {CTL_FIRST{1'b0}};

  generate
    for (g = 0; g < CTL_N; g = g + 1) begin : g_tok
      reg token_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          token_q <= 1'b0;
        end else if (bk_wen && bk_waddr == g) begin
          token_q <= (bk_wdata > $signed({BUCKET_W{1'b0}}));
        end
      end

      assign tokens[CTL_FIRST+g] = token_q;
    end
  endgenerate

  // STATE OUTPUTS
  generate
    for (g = 0; g < CTL_N; g = g + 1) begin : g_ctl
      assign ctl_len[LEN_W*g+:LEN_W] = head_len[CTL_FIRST+g];
      assign ctl_fcs[g] = head_fcs[CTL_FIRST+g];
      assign ctl_head_change[g] = (do_rq && rq_flow == CTL_FIRST + g) ||
          (do_dq && dq_flow == CTL_FIRST + g);
    end
  endgenerate

  assign enq_done    = do_enq;
  assign enq_flow    = in_flow;
  assign dq_done     = do_dq;
  assign rq_done     = do_rq;
  assign nonempty    = valid;
  assign charge_busy = (charge_count >= CHARGE_LIMIT) || charge_full;

endmodule
