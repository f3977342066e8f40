// CRC-32 of IEEE 802.3 over eight-byte words as constant XOR rows

localparam [31:0] CRC32_POLY = 32'hEDB8_8320;
localparam [31:0] CRC32_INIT = 32'hFFFF_FFFF;
localparam [31:0] CRC32_RESIDUE = 32'hDEBB_20E3;

function [31:0] crc_shift;
  input [31:0] crc;
  input integer bits;
  integer bit_idx;
  begin
    crc_shift = crc;
    for (bit_idx = 0; bit_idx < bits; bit_idx = bit_idx + 1) begin
      crc_shift = crc_shift[0] ? ((crc_shift >> 1) ^ CRC32_POLY) : (crc_shift >> 1);
    end
  end
endfunction

// Row i holds the register bits that feed bit i after eight zero bytes
function [32*32-1:0] crc_state_rows;
  input integer unused;
  integer row;
  integer col;
  reg [31:0] column;
  begin
    crc_state_rows = {32 * 32{1'b0}};
    for (col = 0; col < 32; col = col + 1) begin
      column = crc_shift(32'd1 << col, 64);
      for (row = 0; row < 32; row = row + 1) begin
        crc_state_rows[32*row+col] = column[row];
      end
    end
  end
endfunction

// Row i holds the data bits that feed bit i, from a zero register
function [32*64-1:0] crc_data_rows;
  input integer unused;
  integer row;
  integer col;
  reg [31:0] column;
  begin
    crc_data_rows = {32 * 64{1'b0}};
    for (col = 0; col < 64; col = col + 1) begin
      column = crc_shift(32'd1 << (col % 8), 64 - 8 * (col / 8));
      for (row = 0; row < 32; row = row + 1) begin
        crc_data_rows[64*row+col] = column[row];
      end
    end
  end
endfunction

// Residue after 8 - k zero bytes, for a last beat of k bytes
function [9*32-1:0] crc_residues;
  input integer unused;
  integer bytes;
  begin
    crc_residues = {9 * 32{1'b0}};
    for (bytes = 1; bytes <= 8; bytes = bytes + 1) begin
      crc_residues[32*bytes+:32] = crc_shift(CRC32_RESIDUE, 8 * (8 - bytes));
    end
  end
endfunction

localparam [32*32-1:0] CRC32_STATE_ROWS = crc_state_rows(0);
localparam [32*64-1:0] CRC32_DATA_ROWS = crc_data_rows(0);
localparam [9*32-1:0] CRC32_RES = crc_residues(0);
localparam [31:0] CRC32_INIT_STEP = crc_shift(CRC32_INIT, 64);

function [31:0] crc_step;
  input [31:0] crc;
  integer row;
  begin
    crc_step = 32'd0;
    for (row = 0; row < 32; row = row + 1) begin
      crc_step[row] = ^(crc & CRC32_STATE_ROWS[32*row+:32]);
    end
  end
endfunction

function [31:0] crc_load;
  input [63:0] data;
  integer row;
  begin
    crc_load = 32'd0;
    for (row = 0; row < 32; row = row + 1) begin
      crc_load[row] = ^(data & CRC32_DATA_ROWS[64*row+:64]);
    end
  end
endfunction
