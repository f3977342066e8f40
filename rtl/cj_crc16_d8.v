// FCS-16 of HDLC (x^16 + x^12 + x^5 + 1) over one to eight bits

module cj_crc16_d8 (
    input  wire [15:0] crc_in,
    input  wire [ 7:0] bits,
    input  wire [ 3:0] count,
    output wire [15:0] crc_out
);

  // Reflected polynomial; bits[0] is the first bit on the line
  localparam [15:0] POLY = 16'h8408;

  reg [15:0] crc_step[0:8];

  integer step;
  always @(*) begin
    crc_step[0] = crc_in;
    for (step = 0; step < 8; step = step + 1) begin
      crc_step[step+1] = (crc_step[step][0] ^ bits[step]) ? ((crc_step[step] >> 1) ^ POLY)
                                                          : (crc_step[step] >> 1);
    end
  end

  assign crc_out = (count > 4'd8) ? crc_step[8] : crc_step[count];

endmodule
