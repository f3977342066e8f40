// Checker of the port gap check request and done handshake, bound into cj_sch_gap.

module cj_sch_gap_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       gap_start,
    input logic [1:0] gap_link,
    input logic       gap_done,
    input logic [1:0] done_link,
    input logic [2:0] state
);

  // Done follows a start within this many cycles (register chapter)
  localparam int DONE_MAX = 1280;
  localparam logic [2:0] G_IDLE = 3'd0;

  // OPEN REQUEST
  logic       pending;
  logic [1:0] pending_link;
  int         age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending      <= 1'b0;
      pending_link <= 2'd0;
      age          <= 0;
    end else if (gap_start) begin
      pending      <= 1'b1;
      pending_link <= gap_link;
      age          <= 0;
    end else begin
      if (gap_done) pending <= 1'b0;
      if (pending) age <= age + 1;
    end
  end

  a_done_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> age < DONE_MAX);

  // A start cancels a done due in the next cycle, so every done answers the
  // latest start.
  a_done_needs_start :
  assert property (@(posedge clk) disable iff (!rst_n) gap_done |-> pending && !$past(gap_start));

  a_done_link :
  assert property (@(posedge clk) disable iff (!rst_n) gap_done |-> done_link == pending_link);

  a_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) gap_done |=> !gap_done);

  a_idle_without_request :
  assert property (@(posedge clk) disable iff (!rst_n) !pending |-> state == G_IDLE);

  c_restart :
  cover property (@(posedge clk) disable iff (!rst_n) gap_start && pending);

endmodule

bind cj_sch_gap cj_sch_gap_sva u_cj_sch_gap_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .gap_start(gap_start),
    .gap_link (gap_link),
    .gap_done (gap_done),
    .done_link(done_link),
    .state    (state)
);
