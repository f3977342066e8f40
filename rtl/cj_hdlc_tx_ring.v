// Slow C&M transmitter: reassembly ring in two banks with byte enables

module cj_hdlc_tx_ring #(
    parameter BYTE_AW = 14  // ring of 16 KB
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_wr,
    input  wire [BYTE_AW-1:0] in_addr,
    input  wire [       63:0] in_data,
    input  wire [        3:0] in_count,
    input  wire               rd_en,
    input  wire [BYTE_AW-1:0] rd_addr,
    output wire [        7:0] rd_byte
);

  localparam WORD_AW = BYTE_AW - 3;

  // RING WRITE STAGE
  reg               wr_v;
  reg [BYTE_AW-1:0] wr_addr;
  reg [       63:0] wr_data;
  reg [        3:0] wr_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_v <= 1'b0;
    end else begin
      wr_v <= in_wr;
    end
  end

  always @(posedge clk) begin
    if (in_wr) begin
      wr_addr  <= in_addr;
      wr_data  <= in_data;
      wr_count <= in_count;
    end
  end

  // RING RAMS
  // The ring is two banks of 64-bit words, even and odd word addresses. An
  // unaligned word of input spans two neighbouring words, one in each bank,
  // so both halves are written in the same cycle with byte enables.
  wire    [        2:0] wr_lane = wr_addr[2:0];
  wire    [WORD_AW-1:0] wr_word = wr_addr[BYTE_AW-1:3];
  reg     [       63:0] wr_rot;
  reg     [        7:0] wr_low;  // lanes of the first word
  reg     [        7:0] wr_high;  // lanes that wrap into the next word
  reg     [        2:0] wr_from;  // input lane of each ring lane
  integer               lane;

  // The input lane is kept in a 3-bit variable so that it wraps modulo 8.
  // Inside the part-select the difference would be 32 bits wide, and a
  // wrapping lane would index past the word, which synthesis leaves undefined.
  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      wr_from = lane[2:0] - wr_lane;
      wr_rot[8*lane+:8] = wr_data[8*wr_from+:8];
      wr_low[lane] = wr_v && (lane[2:0] >= wr_lane) && ({1'b0, lane[2:0] - wr_lane} < wr_count);
      wr_high[lane] = wr_v && (lane[2:0] < wr_lane) && ({1'b0, lane[2:0] - wr_lane} < wr_count);
    end
  end

  // RING READ
  reg  [ 3:0] rd_sel_s1;  // bank and lane of the byte in flight
  wire [63:0] rd_bank_data                                      [0:1];

  always @(posedge clk) begin
    if (rd_en) begin
      rd_sel_s1 <= rd_addr[3:0];
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      // The first word goes to its own bank and the wrapped lanes to the other
      wire bk_own = (wr_word[0] == bank[0]);
      wire [WORD_AW-2:0] bk_row = wr_word[WORD_AW-1:1] + {{(WORD_AW - 2) {1'b0}}, !bk_own && (bank == 0)};
      wire [7:0] bk_wbe = bk_own ? wr_low : wr_high;

      cj_ram_dpm #(
          .DW(64),
          .AW(WORD_AW - 1)
      ) u_ring (
          .clk  (clk),
          .wen  (bk_wbe != 8'd0),
          .wbe  (bk_wbe),
          .waddr(bk_row),
          .wdata(wr_rot),
          .ren  (rd_en && (rd_addr[3] == bank[0])),
          .raddr(rd_addr[BYTE_AW-1:4]),
          .rdata(rd_bank_data[bank])
      );
    end
  endgenerate

  wire [63:0] rd_word = rd_bank_data[rd_sel_s1[3]];
  assign rd_byte = rd_word[8*rd_sel_s1[2:0]+:8];

endmodule
