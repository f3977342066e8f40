// One-port RAM wrapper with registered read data, no write mask

module cj_ram_sp #(
    parameter DW = 64,
    parameter AW = 10
) (
    input  wire          clk,
    input  wire          en,
    input  wire          we,
    input  wire [AW-1:0] addr,
    input  wire [DW-1:0] wdata,
    output wire [DW-1:0] rdata
);

  // SIMULATION MODEL
  reg [DW-1:0] mem[0:(1<<AW)-1];
  reg [DW-1:0] rdata_q;

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata_q <= mem[addr];
      end
    end
  end

  assign rdata = rdata_q;

endmodule
