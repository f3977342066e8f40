// Small flop FIFO with a registered storage array and a synchronous clear.

module cj_fifo #(
    parameter DW = 8,
    parameter AW = 2
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          clr,
    input  wire          push,
    input  wire [DW-1:0] din,
    input  wire          pop,
    output wire [DW-1:0] dout,
    output wire          empty,
    output wire          full,
    output wire [  AW:0] count
);

  localparam DEPTH = 1 << AW;

  reg  [DW-1:0] fifo_mem     [0:DEPTH-1];
  reg  [  AW:0] fifo_wptr;
  reg  [  AW:0] fifo_rptr;

  wire          fifo_do_push;
  wire          fifo_do_pop;

  assign count = fifo_wptr - fifo_rptr;
  assign empty = (fifo_wptr == fifo_rptr);
  assign full = (fifo_wptr[AW] != fifo_rptr[AW]) && (fifo_wptr[AW-1:0] == fifo_rptr[AW-1:0]);
  assign dout = fifo_mem[fifo_rptr[AW-1:0]];
  assign fifo_do_push = push && !full;
  assign fifo_do_pop = pop && !empty;

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wptr <= {(AW + 1) {1'b0}};
      fifo_rptr <= {(AW + 1) {1'b0}};
    end else if (clr) begin
      fifo_wptr <= {(AW + 1) {1'b0}};
      fifo_rptr <= {(AW + 1) {1'b0}};
    end else begin
      if (fifo_do_push) begin
        fifo_wptr <= fifo_wptr + 1'b1;
      end
      if (fifo_do_pop) begin
        fifo_rptr <= fifo_rptr + 1'b1;
      end
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (fifo_do_push) begin
      fifo_mem[fifo_wptr[AW-1:0]] <= din;
    end
  end

endmodule
