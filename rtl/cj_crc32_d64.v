// CRC-32 of IEEE 802.3 over up to eight bytes of one lane-ordered word

module cj_crc32_d64 (
    input  wire [31:0] crc_in,
    input  wire [63:0] data,
    input  wire [ 3:0] count,
    output wire [31:0] crc_out
);

  // Reflected polynomial, bytes taken from lane 0 up. The register is kept
  // without the final inversion, so callers start from all ones and invert
  // the result to get the FCS.
  localparam [31:0] POLY = 32'hEDB88320;

  function [31:0] crc_byte;
    input [31:0] crc;
    input [7:0] value;
    integer bit_idx;
    reg [31:0] next;
    begin
      next = crc ^ {24'd0, value};
      for (bit_idx = 0; bit_idx < 8; bit_idx = bit_idx + 1) begin
        next = next[0] ? ((next >> 1) ^ POLY) : (next >> 1);
      end
      crc_byte = next;
    end
  endfunction

  reg [31:0] crc_lane[0:8];

  integer lane;
  always @(*) begin
    crc_lane[0] = crc_in;
    for (lane = 0; lane < 8; lane = lane + 1) begin
      crc_lane[lane+1] = crc_byte(crc_lane[lane], data[8*lane+:8]);
    end
  end

  assign crc_out = (count == 4'd0) ? crc_in : crc_lane[count];

endmodule
