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

  // MACRO SELECTION
  localparam MACRO_W = 64;

`ifdef CJ_SYNTH_MACROS
  localparam ARRAY_BITS = DW * (1 << AW);
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACRO = (ARRAY_BITS > FLOP_MAX_BITS) ? 1 : 0;
`else
  localparam USE_MACRO = 0;
`endif

  // Narrow words are packed several to a macro word and written through the
  // bit mask, which cuts the macro count of deep narrow arrays.
  function integer pack_aw;
    input integer width;
    input integer depth_aw;
    integer shift;
    begin
      pack_aw = 0;
      for (shift = 1; shift <= depth_aw; shift = shift + 1) begin
        if ((width << shift) <= MACRO_W) begin
          pack_aw = shift;
        end
      end
    end
  endfunction

  localparam LANE_AW = pack_aw(DW, AW);
  localparam LANE_SW = (LANE_AW > 0) ? LANE_AW : 1;
  localparam LANES = 1 << LANE_AW;
  localparam WORD_W = DW * LANES;

  genvar lane;

  generate
    if (USE_MACRO) begin : g_macro

      // LANE WRITE MASK
      wire [ WORD_W-1:0] row_wdata;
      wire [ WORD_W-1:0] row_wmask;
      wire [LANE_SW-1:0] wr_lane;

      if (LANE_AW > 0) begin : g_lane_field
        assign wr_lane = waddr[LANE_AW-1:0];
      end else begin : g_no_lane_field
        assign wr_lane = 1'b0;
      end

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam [LANE_SW-1:0] LANE_ID = lane;
        assign row_wdata[lane*DW+:DW] = wdata;
        assign row_wmask[lane*DW+:DW] = {DW{wr_lane == LANE_ID}};
      end

      cj_ram_tile #(
          .DW     (DW),
          .AW     (AW),
          .LANE_AW(LANE_AW)
      ) u_tile (
          .clk      (clk),
          .wen      (wen),
          .waddr    (waddr),
          .row_wdata(row_wdata),
          .row_wmask(row_wmask),
          .ren      (ren),
          .raddr    (raddr),
          .rdata    (rdata)
      );

    end else begin : g_flop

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

    end
  endgenerate

endmodule
