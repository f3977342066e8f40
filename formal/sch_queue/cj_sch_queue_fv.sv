// Formal wrapper of the scheduler flow queues: order, requeue and no loss.

module cj_sch_queue_fv #(
    parameter int FLOWS  = 6,
    parameter int FLOW_W = 3,
    parameter int PAGE_W = 4
) (
    input logic              clk,
    input logic              desc_valid,
    input logic [FLOW_W-1:0] desc_flow,
    input logic [PAGE_W-1:0] desc_page,
    input logic [      10:0] desc_len,
    input logic              desc_fcs,
    input logic              dq_valid,
    input logic [FLOW_W-1:0] dq_flow,
    input logic              rq_valid
);

  localparam int PAGES = 1 << PAGE_W;

  // RESET
  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  // Registers without reset or initial value hold an arbitrary constant
  logic [PAGE_W-1:0] first;  // tracked pages
  logic [PAGE_W-1:0] second;
  logic [FLOW_W-1:0] flow;  // their flow

  always @(posedge clk) begin
    first  <= first;
    second <= second;
    flow   <= flow;
  end

  // LAST DEQUEUED DESCRIPTOR, the only one the engine can hand back
  logic              out_valid;
  logic [FLOW_W-1:0] out_flow;
  logic [PAGE_W-1:0] out_page;
  logic [      10:0] out_len;
  logic              out_fcs;

  logic              desc_ready;
  logic              dq_ready;
  logic              dq_idle;
  logic [PAGE_W-1:0] dq_page;
  logic [      10:0] dq_len;
  logic              dq_fcs;
  logic              rq_ready;
  logic [ FLOWS-1:0] nonempty;
  logic [ FLOWS-1:0] tokens;
  logic [      43:0] ctl_len;
  logic [       3:0] ctl_fcs;
  logic [       3:0] ctl_head_change;
  logic              charge_busy;

  cj_sch_queue #(
      .FLOWS (FLOWS),
      .FLOW_W(FLOW_W),
      .PAGE_W(PAGE_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .desc_valid     (desc_valid),
      .desc_ready     (desc_ready),
      .desc_flow      (desc_flow),
      .desc_page      (desc_page),
      .desc_len       (desc_len),
      .desc_fcs       (desc_fcs),
      .dq_valid       (dq_valid),
      .dq_flow        (dq_flow),
      .dq_ready       (dq_ready),
      .dq_idle        (dq_idle),
      .dq_page        (dq_page),
      .dq_len         (dq_len),
      .dq_fcs         (dq_fcs),
      .rq_valid       (rq_valid),
      .rq_ready       (rq_ready),
      .rq_flow        (out_flow),
      .rq_page        (out_page),
      .rq_len         (out_len),
      .rq_fcs         (out_fcs),
      .charge_valid   (1'b0),
      .charge_flow    ('0),
      .charge_len     (11'd0),
      .refill_valid   (1'b0),
      .refill_flow    ('0),
      .refill_rate    (16'd0),
      .refill_burst   (16'd0),
      .refill_room    (18'sd0),
      .nonempty       (nonempty),
      .tokens         (tokens),
      .ctl_len        (ctl_len),
      .ctl_fcs        (ctl_fcs),
      .ctl_head_change(ctl_head_change),
      .charge_busy    (charge_busy)
  );

  wire enq = desc_valid && desc_ready;
  wire deq = dq_valid && dq_ready;
  wire req = rq_valid && rq_ready;

  // ENVIRONMENT
  // A page sits in the unit or with the engine at most once, because the
  // packetizer owns it until the engine frees it
  logic [PAGES-1:0] present;

  always @(*) begin
    if (rst_n) begin
      assume (first != second);
      assume (flow < FLOWS);
      assume (!desc_valid || (desc_flow < FLOWS && !present[desc_page] &&
                              !(out_valid && out_page == desc_page)));
      assume (!dq_valid || (dq_ready && dq_flow < FLOWS && nonempty[dq_flow]));
      assume (!rq_valid || out_valid);
      assume (!(desc_valid && (desc_page == first || desc_page == second)) || desc_flow == flow);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      present    <= '0;
      out_valid <= 1'b0;
      out_flow  <= '0;
      out_page  <= '0;
      out_len   <= 11'd0;
      out_fcs   <= 1'b0;
    end else begin
      if (enq) present[desc_page] <= 1'b1;
      if (deq) present[dq_page] <= 1'b0;
      if (req) present[out_page] <= 1'b1;
      if (deq) begin
        out_valid <= 1'b1;
        out_flow  <= dq_flow;
        out_page  <= dq_page;
        out_len   <= dq_len;
        out_fcs   <= dq_fcs;
      end else if (req) begin
        out_valid <= 1'b0;
      end
    end
  end

  // SHADOW OF THE TRACKED FLOW
  logic        first_in;
  logic        second_in;
  logic        first_ahead;  // first leaves before second
  logic [10:0] first_len;
  logic        first_fcs;
  logic [ 8:0] count;  // descriptors of the tracked flow

  wire enq_flow = enq && desc_flow == flow;
  wire req_flow = req && out_flow == flow;
  wire deq_flow = deq && dq_flow == flow;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_in    <= 1'b0;
      second_in   <= 1'b0;
      first_ahead <= 1'b0;
      first_len   <= 11'd0;
      first_fcs   <= 1'b0;
      count       <= 9'd0;
    end else begin
      count <= count + {8'd0, enq_flow} + {8'd0, req_flow} - {8'd0, deq_flow};

      if (enq_flow && desc_page == first) begin
        first_in    <= 1'b1;
        first_ahead <= !second_in;
        first_len   <= desc_len;
        first_fcs   <= desc_fcs;
      end
      if (enq_flow && desc_page == second) begin
        second_in   <= 1'b1;
        first_ahead <= first_in;
      end
      if (req_flow && out_page == first) begin
        first_in    <= 1'b1;
        first_ahead <= 1'b1;
        first_len   <= out_len;
        first_fcs   <= out_fcs;
      end
      if (req_flow && out_page == second) begin
        second_in   <= 1'b1;
        first_ahead <= 1'b0;
      end
      if (deq && dq_page == first) first_in <= 1'b0;
      if (deq && dq_page == second) second_in <= 1'b0;
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (rst_n) begin
      a_first_real : assert (!(deq && dq_page == first) || first_in);
      a_first_data : assert (!(deq && dq_page == first && first_in) ||
                             (dq_flow == flow && dq_len == first_len && dq_fcs == first_fcs));
      a_order : assert (!(deq && dq_page == second && second_in && first_in && first_ahead));
      a_second_flow : assert (!(deq && dq_page == second && second_in) || dq_flow == flow);
      a_no_loss : assert (nonempty[flow] || count == 9'd0 || u_dut.in_valid);
      a_no_gain : assert (!(deq_flow && count == 9'd0));
    end
  end

endmodule
