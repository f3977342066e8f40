// Simulation model of the ASAP7 fakeregfile_128x64 one-read one-write macro

module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out
);

  reg [63:0] mem[0:127];

  // Power-up contents are arbitrary. Netlist simulation fills them with
  // random words (+cj_ram_random) so that unwritten words read as values.
  integer word;
  initial begin
    if ($test$plusargs("cj_ram_random")) begin
      for (word = 0; word < 128; word = word + 1) mem[word] = {$random, $random};
    end
  end

  // Same-address read and write in one cycle returns the old word
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // Read data is undefined on cycles without a read
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
