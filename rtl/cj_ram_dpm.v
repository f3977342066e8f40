// One-write one-read RAM wrapper with byte write enables and registered read data

module cj_ram_dpm #(
    parameter DW = 64,  // a multiple of 8
    parameter AW = 9
) (
    input  wire            clk,
    input  wire            wen,
    input  wire [DW/8-1:0] wbe,
    input  wire [  AW-1:0] waddr,
    input  wire [  DW-1:0] wdata,
    input  wire            ren,
    input  wire [  AW-1:0] raddr,
    output wire [  DW-1:0] rdata
);

  localparam BYTES = DW / 8;

`ifdef CJ_SYNTH_MACROS
  localparam ARRAY_BITS = DW * (1 << AW);
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACRO = (ARRAY_BITS > FLOP_MAX_BITS) ? 1 : 0;
`else
  localparam USE_MACRO = 0;
`endif

  genvar byte_num;

  generate
    if (USE_MACRO) begin : g_macro

      // BYTE ENABLES TO BIT MASK
      wire [DW-1:0] row_wmask;

      for (byte_num = 0; byte_num < BYTES; byte_num = byte_num + 1) begin : g_byte
        assign row_wmask[8*byte_num+:8] = {8{wbe[byte_num]}};
      end

      cj_ram_tile #(
          .DW     (DW),
          .AW     (AW),
          .LANE_AW(0)
      ) u_tile (
          .clk      (clk),
          .wen      (wen),
          .waddr    (waddr),
          .row_wdata(wdata),
          .row_wmask(row_wmask),
          .ren      (ren),
          .raddr    (raddr),
          .rdata    (rdata)
      );

    end else begin : g_flop

      // SIMULATION MODEL
      reg [DW-1:0] mem[0:(1<<AW)-1];
      reg [DW-1:0] rdata_q;
      integer byte_idx;

      // A read of the address being written returns the old word
      always @(posedge clk) begin
        if (wen) begin
          for (byte_idx = 0; byte_idx < BYTES; byte_idx = byte_idx + 1) begin
            if (wbe[byte_idx]) begin
              mem[waddr][8*byte_idx+:8] <= wdata[8*byte_idx+:8];
            end
          end
        end
        if (ren) begin
          rdata_q <= mem[raddr];
        end
      end

      assign rdata = rdata_q;

    end
  endgenerate

endmodule
