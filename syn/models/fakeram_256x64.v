// Simulation model of the ASAP7 fakeram_256x64 one-port macro

module fakeram_256x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [63:0] wd_in,
    output reg  [63:0] rd_out
);

  reg [63:0] mem[0:255];

  // Power-up contents are arbitrary. Netlist simulation fills them with
  // random words (+cj_ram_random) so that unwritten words read as values.
  integer word;
  initial begin
    if ($test$plusargs("cj_ram_random")) begin
      for (word = 0; word < 256; word = word + 1) mem[word] = {$random, $random};
    end
  end

  // Read data is undefined on write and idle cycles
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {64{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {64{1'bx}};
    end
  end

endmodule
