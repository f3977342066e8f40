// Macro tiling shared by the RAM wrappers

module cj_ram_tile #(
    parameter DW       = 64,  // read word
    parameter AW       = 10,
    parameter LANE_AW  = 0,   // low address bits that pick a word within a row
    parameter ONE_PORT = 0    // one-port fakeram, no write mask
) (
    input  wire                     clk,
    input  wire                     wen,
    input  wire [           AW-1:0] waddr,
    input  wire [(DW<<LANE_AW)-1:0] row_wdata,
    input  wire [(DW<<LANE_AW)-1:0] row_wmask,
    input  wire                     ren,
    input  wire [           AW-1:0] raddr,
    output wire [           DW-1:0] rdata
);

  localparam LANE_SW = (LANE_AW > 0) ? LANE_AW : 1;
  localparam LANES = 1 << LANE_AW;
  localparam WORD_W = DW * LANES;
  localparam ROW_AW = AW - LANE_AW;

  // MACRO KIND
  // One-port arrays take fakeram7_2048x39 when deep and fakeram_256x64
  // otherwise. Register-file arrays take fakeregfile_64x64 when shallow and
  // fakeregfile_128x64 otherwise.
  localparam MACRO_AW = ONE_PORT ? ((ROW_AW >= 11) ? 11 : 8) : ((ROW_AW <= 6) ? 6 : 7);
  localparam MACRO_W = (ONE_PORT && (ROW_AW >= 11)) ? 39 : 64;
  localparam COLS = (WORD_W + MACRO_W - 1) / MACRO_W;
  localparam BUS_W = COLS * MACRO_W;
  localparam BANK_AW = (ROW_AW > MACRO_AW) ? (ROW_AW - MACRO_AW) : 0;
  localparam BANK_SW = (BANK_AW > 0) ? BANK_AW : 1;
  localparam BANKS = 1 << BANK_AW;
  localparam FULL_AW = LANE_SW + MACRO_AW + BANK_SW;

  genvar bank;
  genvar col;

  // ADDRESS SPLIT
  wire [ FULL_AW-1:0] wr_full;
  wire [ FULL_AW-1:0] rd_full;
  wire [ LANE_SW-1:0] rd_lane;
  wire [MACRO_AW-1:0] wr_row;
  wire [MACRO_AW-1:0] rd_row;
  wire [ BANK_SW-1:0] wr_bank;
  wire [ BANK_SW-1:0] rd_bank;

  // Lane, row and bank fields each get at least one bit, padded with zeros
  // where the array has none.
  generate
    if (LANE_AW > 0) begin : g_lane_field
      assign wr_full[LANE_SW-1:0] = waddr[LANE_AW-1:0];
      assign rd_full[LANE_SW-1:0] = raddr[LANE_AW-1:0];
    end else begin : g_no_lane_field
      assign wr_full[0] = 1'b0;
      assign rd_full[0] = 1'b0;
    end

    if (ROW_AW >= MACRO_AW + BANK_SW) begin : g_upper_full
      assign wr_full[FULL_AW-1:LANE_SW] = waddr[AW-1:LANE_AW];
      assign rd_full[FULL_AW-1:LANE_SW] = raddr[AW-1:LANE_AW];
    end else begin : g_upper_pad
      assign wr_full[FULL_AW-1:LANE_SW] = {
        {(MACRO_AW + BANK_SW - ROW_AW) {1'b0}}, waddr[AW-1:LANE_AW]
      };
      assign rd_full[FULL_AW-1:LANE_SW] = {
        {(MACRO_AW + BANK_SW - ROW_AW) {1'b0}}, raddr[AW-1:LANE_AW]
      };
    end
  endgenerate

  assign rd_lane = rd_full[LANE_SW-1:0];
  assign wr_row  = wr_full[LANE_SW+MACRO_AW-1:LANE_SW];
  assign rd_row  = rd_full[LANE_SW+MACRO_AW-1:LANE_SW];
  assign wr_bank = wr_full[FULL_AW-1:LANE_SW+MACRO_AW];
  assign rd_bank = rd_full[FULL_AW-1:LANE_SW+MACRO_AW];

  // A one-port macro takes the write address when writing. Register files
  // leave this unused, and one-port macros leave the write mask unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MACRO_AW-1:0] port_row = wen ? wr_row : rd_row;

  // MACRO BUS
  wire [BUS_W-1:0] bus_wdata;
  wire [BUS_W-1:0] bus_wmask;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (BUS_W > WORD_W) begin : g_bus_pad
      assign bus_wdata = {{(BUS_W - WORD_W) {1'b0}}, row_wdata};
      assign bus_wmask = {{(BUS_W - WORD_W) {1'b0}}, row_wmask};
    end else begin : g_bus_full
      assign bus_wdata = row_wdata;
      assign bus_wmask = row_wmask;
    end
  endgenerate

  // MACRO ARRAY
  wire [BANKS*BUS_W-1:0] bank_rdata;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_SW-1:0] BANK_ID = bank;
      wire             bank_wen;
      wire             bank_ren;
      wire [BUS_W-1:0] bank_rd;

      assign bank_wen = wen & (wr_bank == BANK_ID);
      assign bank_ren = ren & (rd_bank == BANK_ID);
      assign bank_rdata[bank*BUS_W+:BUS_W] = bank_rd;

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        if (ONE_PORT && (MACRO_AW == 11)) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (bank_wen | bank_ren),
              .we_in  (wen),
              .addr_in(port_row),
              .wd_in  (bus_wdata[col*MACRO_W+:MACRO_W]),
              .rd_out (bank_rd[col*MACRO_W+:MACRO_W])
          );
        end else if (ONE_PORT) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (bank_wen | bank_ren),
              .we_in  (wen),
              .addr_in(port_row),
              .wd_in  (bus_wdata[col*MACRO_W+:MACRO_W]),
              .rd_out (bank_rd[col*MACRO_W+:MACRO_W])
          );
        end else if (MACRO_AW == 6) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (bank_wen),
              .waddr_in (wr_row),
              .wdata_in (bus_wdata[col*MACRO_W+:MACRO_W]),
              .wmask_in (bus_wmask[col*MACRO_W+:MACRO_W]),
              .rclk     (clk),
              .ren_in   (bank_ren),
              .raddr_in (rd_row),
              .rdata_out(bank_rd[col*MACRO_W+:MACRO_W])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (bank_wen),
              .waddr_in (wr_row),
              .wdata_in (bus_wdata[col*MACRO_W+:MACRO_W]),
              .wmask_in (bus_wmask[col*MACRO_W+:MACRO_W]),
              .rclk     (clk),
              .ren_in   (bank_ren),
              .raddr_in (rd_row),
              .rdata_out(bank_rd[col*MACRO_W+:MACRO_W])
          );
        end
      end
    end
  endgenerate

  // READ MUX AND HOLD
  // The macro output is not specified on cycles without a read, so the last
  // read word is held in flops to match the behavioural model.
  reg     [  BUS_W-1:0] bus_rdata;
  wire    [ WORD_W-1:0] lane_rdata;
  reg     [     DW-1:0] word_rdata;
  reg     [BANK_SW-1:0] rd_bank_q;
  reg     [LANE_SW-1:0] rd_lane_q;
  reg                   rd_valid_q;
  reg     [     DW-1:0] hold_q;
  integer               bank_sel;
  integer               lane_sel;

  always @(posedge clk) begin
    rd_valid_q <= ren;
    if (ren) begin
      rd_bank_q <= rd_bank;
      rd_lane_q <= rd_lane;
    end
    if (rd_valid_q) begin
      hold_q <= word_rdata;
    end
  end

  always @(*) begin
    bus_rdata = {BUS_W{1'b0}};
    for (bank_sel = 0; bank_sel < BANKS; bank_sel = bank_sel + 1) begin
      if (rd_bank_q == bank_sel[BANK_SW-1:0]) begin
        bus_rdata = bus_rdata | bank_rdata[bank_sel*BUS_W+:BUS_W];
      end
    end
  end

  assign lane_rdata = bus_rdata[WORD_W-1:0];

  always @(*) begin
    word_rdata = {DW{1'b0}};
    for (lane_sel = 0; lane_sel < LANES; lane_sel = lane_sel + 1) begin
      if (rd_lane_q == lane_sel[LANE_SW-1:0]) begin
        word_rdata = word_rdata | lane_rdata[lane_sel*DW+:DW];
      end
    end
  end

  assign rdata = rd_valid_q ? word_rdata : hold_q;

endmodule
