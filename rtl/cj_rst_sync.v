// Reset synchronizer, asserted asynchronously and released on the clock

module cj_rst_sync (
    input  wire clk,
    input  wire arst_n,
    output wire rst_n_out
);

  // Waived because the pipe is cleared asynchronously and shifts on the clock by design
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] rst_pipe;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      rst_pipe <= 2'b00;
    end else begin
      rst_pipe <= {rst_pipe[0], 1'b1};
    end
  end

  assign rst_n_out = rst_pipe[1];

endmodule
