// Checker of the per-port hold bound of the slow C&M path at the parser output

module cj_prs_hold_sva #(
    parameter int HOLD_MAX = 0  // cycles a slow C&M word may wait at a port's output
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] dsp_out_valid,
    input logic [3:0] dsp_out_kind,
    input logic [1:0] arb_out_ready
);

  localparam logic [1:0] ACT_CM = 2'd3;

  // PER-PORT HOLD
  for (genvar p = 0; p < 2; p++) begin : g_port
    wire cm_shown = dsp_out_valid[p] && (dsp_out_kind[2*p+:2] == ACT_CM);
    int  held;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) held <= 0;
      else if (cm_shown && !arb_out_ready[p]) held <= held + 1;
      else held <= 0;
    end

    a_cm_hold_bound :
    assert property (@(posedge clk) disable iff (!rst_n) held <= HOLD_MAX);

    a_cm_taken :
    assert property (@(posedge clk) disable iff (!rst_n) HOLD_MAX == 0 && cm_shown |->
        arb_out_ready[p]);
  end

endmodule

bind cj_prs cj_prs_hold_sva u_cj_prs_hold_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .dsp_out_valid(dsp_out_valid),
    .dsp_out_kind (dsp_out_kind),
    .arb_out_ready(arb_out_ready)
);
