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

  // MACRO SELECTION

`ifdef CJ_SYNTH_MACROS
  localparam ARRAY_BITS = DW * (1 << AW);
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACRO = (ARRAY_BITS > FLOP_MAX_BITS) ? 1 : 0;
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro

      // The fakeram has no write mask, so the mask input stays unused
      cj_ram_tile #(
          .DW      (DW),
          .AW      (AW),
          .LANE_AW (0),
          .ONE_PORT(1)
      ) u_tile (
          .clk      (clk),
          .wen      (en & we),
          .waddr    (addr),
          .row_wdata(wdata),
          .row_wmask({DW{1'b1}}),
          .ren      (en & ~we),
          .raddr    (addr),
          .rdata    (rdata)
      );

    end else begin : g_flop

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

    end
  endgenerate

endmodule
