// One-write one-read RAM wrapper with registered read data

module cj_ram_dp #(
    parameter DW = 64,
    parameter AW = 10
) (
    input  wire          clk,
    input  wire          wen,
    input  wire [AW-1:0] waddr,
    input  wire [DW-1:0] wdata,
    input  wire          ren,
    input  wire [AW-1:0] raddr,
    output wire [DW-1:0] rdata
);

  // SIMULATION MODEL
  reg [DW-1:0] mem[0:(1<<AW)-1];
  reg [DW-1:0] rdata_q;

  // A read of the address being written returns the old word
  always @(posedge clk) begin
    if (wen) begin
      mem[waddr] <= wdata;
    end
    if (ren) begin
      rdata_q <= mem[raddr];
    end
  end

  assign rdata = rdata_q;

endmodule
