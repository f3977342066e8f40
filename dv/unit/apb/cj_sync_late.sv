// Bench copy of cj_sync whose chosen bits pass one extra flop

module cj_sync #(
    parameter WIDTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  // Bits captured one edge late, set by the bench through a hierarchical name
  logic [WIDTH-1:0] late = '0;

  logic [WIDTH-1:0] sync_early;
  logic [WIDTH-1:0] sync_meta;
  logic [WIDTH-1:0] sync_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_early <= '0;
      sync_meta  <= '0;
      sync_out   <= '0;
    end else begin
      sync_early <= d;
      sync_meta  <= (d & ~late) | (sync_early & late);
      sync_out   <= sync_meta;
    end
  end

  assign q = sync_out;

endmodule
