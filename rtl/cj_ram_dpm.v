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
  localparam MACRO_W = 64;

`ifdef CJ_SYNTH_MACROS
  localparam ARRAY_BITS = DW * (1 << AW);
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACRO = (ARRAY_BITS > FLOP_MAX_BITS) ? 1 : 0;
`else
  localparam USE_MACRO = 0;
`endif

  // Shallow arrays take fakeregfile_64x64, the rest fakeregfile_128x64
  localparam MACRO_AW = (AW <= 6) ? 6 : 7;
  localparam COLS = (DW + MACRO_W - 1) / MACRO_W;
  localparam BUS_W = COLS * MACRO_W;
  localparam BANK_AW = (AW > MACRO_AW) ? (AW - MACRO_AW) : 0;
  localparam BANK_SW = (BANK_AW > 0) ? BANK_AW : 1;
  localparam BANKS = 1 << BANK_AW;
  localparam FULL_AW = MACRO_AW + BANK_SW;

  genvar bank;
  genvar col;
  genvar bit_idx;

  generate
    if (USE_MACRO) begin : g_macro

      // ADDRESS SPLIT
      wire [FULL_AW-1:0] wr_full;
      wire [FULL_AW-1:0] rd_full;
      wire [MACRO_AW-1:0] wr_row;
      wire [MACRO_AW-1:0] rd_row;
      wire [BANK_SW-1:0] wr_bank;
      wire [BANK_SW-1:0] rd_bank;
      wire [BUS_W-1:0] bus_wdata;
      wire [BUS_W-1:0] bus_wmask;
      wire [BANKS*BUS_W-1:0] bank_rdata;
      reg [BUS_W-1:0] bus_rdata;
      reg [BANK_SW-1:0] rd_bank_q;
      reg rd_valid_q;
      reg [DW-1:0] hold_q;
      integer bank_sel;

      if (AW >= FULL_AW) begin : g_addr_full
        assign wr_full = waddr[FULL_AW-1:0];
        assign rd_full = raddr[FULL_AW-1:0];
      end else begin : g_addr_pad
        assign wr_full = {{(FULL_AW - AW) {1'b0}}, waddr};
        assign rd_full = {{(FULL_AW - AW) {1'b0}}, raddr};
      end

      assign wr_row  = wr_full[MACRO_AW-1:0];
      assign rd_row  = rd_full[MACRO_AW-1:0];
      assign wr_bank = wr_full[FULL_AW-1:MACRO_AW];
      assign rd_bank = rd_full[FULL_AW-1:MACRO_AW];

      // BYTE ENABLES TO BIT MASK
      for (bit_idx = 0; bit_idx < BUS_W; bit_idx = bit_idx + 1) begin : g_wbit
        if (bit_idx < DW) begin : g_used
          assign bus_wdata[bit_idx] = wdata[bit_idx];
          assign bus_wmask[bit_idx] = wbe[bit_idx/8];
        end else begin : g_spare
          assign bus_wdata[bit_idx] = 1'b0;
          assign bus_wmask[bit_idx] = 1'b0;
        end
      end

      // MACRO ARRAY
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        localparam [BANK_SW-1:0] BANK_ID = bank;
        wire bank_wen;
        wire bank_ren;
        wire [BUS_W-1:0] bank_rd;

        assign bank_wen = wen & (wr_bank == BANK_ID);
        assign bank_ren = ren & (rd_bank == BANK_ID);
        assign bank_rdata[bank*BUS_W+:BUS_W] = bank_rd;

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO_AW == 6) begin : g_64x64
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

      // READ MUX AND HOLD
      // The macro output is not specified on cycles without a read, so the
      // last read word is held in flops to match the behavioural model.
      always @(posedge clk) begin
        rd_valid_q <= ren;
        if (ren) begin
          rd_bank_q <= rd_bank;
        end
        if (rd_valid_q) begin
          hold_q <= bus_rdata[DW-1:0];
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

      assign rdata = rd_valid_q ? bus_rdata[DW-1:0] : hold_q;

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
