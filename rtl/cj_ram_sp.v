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

  // Deep arrays take fakeram7_2048x39, the rest fakeram_256x64
  localparam MACRO_AW = (AW >= 11) ? 11 : 8;
  localparam MACRO_W = (AW >= 11) ? 39 : 64;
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
      wire [FULL_AW-1:0] addr_full;
      wire [MACRO_AW-1:0] macro_addr;
      wire [BANK_SW-1:0] bank_addr;
      wire [BUS_W-1:0] bus_wdata;
      wire [BANKS*BUS_W-1:0] bank_rdata;
      reg [BUS_W-1:0] bus_rdata;
      reg [BANK_SW-1:0] rd_bank_q;
      reg rd_valid_q;
      reg [DW-1:0] hold_q;
      integer bank_sel;

      if (FULL_AW > AW) begin : g_pad
        assign addr_full = {{(FULL_AW - AW) {1'b0}}, addr};
      end else begin : g_nopad
        assign addr_full = addr;
      end

      assign macro_addr = addr_full[MACRO_AW-1:0];
      assign bank_addr  = addr_full[FULL_AW-1:MACRO_AW];

      for (bit_idx = 0; bit_idx < BUS_W; bit_idx = bit_idx + 1) begin : g_wbit
        if (bit_idx < DW) begin : g_used
          assign bus_wdata[bit_idx] = wdata[bit_idx];
        end else begin : g_spare
          assign bus_wdata[bit_idx] = 1'b0;
        end
      end

      // MACRO ARRAY
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        localparam [BANK_SW-1:0] BANK_ID = bank;
        wire bank_ce;
        wire [BUS_W-1:0] bank_rd;

        assign bank_ce = en & (bank_addr == BANK_ID);
        assign bank_rdata[bank*BUS_W+:BUS_W] = bank_rd;

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO_AW == 11) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (bus_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (bank_rd[col*MACRO_W+:MACRO_W])
            );
          end else begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (bus_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (bank_rd[col*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // READ MUX AND HOLD
      // The macro output is not specified on idle or write cycles, so the
      // last read word is held in flops to match the behavioural model.
      always @(posedge clk) begin
        rd_valid_q <= en & ~we;
        if (en & ~we) begin
          rd_bank_q <= bank_addr;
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
