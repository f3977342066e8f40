// Unit testbench of the constant-row CRC-32 against the byte-serial cj_crc32_d64

`timescale 1ns / 1ps

module tb_crc32_rows;

  `include "cj_crc32_rows.vh"

  logic [31:0] crc_in;
  logic [63:0] data;
  logic [ 3:0] count;
  logic [31:0] crc_out;

  cj_crc32_d64 u_ref (
      .crc_in (crc_in),
      .data   (data),
      .count  (count),
      .crc_out(crc_out)
  );

  function automatic logic [63:0] lanes_below(logic [63:0] word, int bytes);
    logic [63:0] masked = '0;
    for (int lane = 0; lane < bytes; lane++) masked[8*lane+:8] = word[8*lane+:8];
    return masked;
  endfunction

  // REFERENCE FCS, bit-serial
  function automatic logic [31:0] fcs32(byte unsigned bytes[$]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      crc ^= {24'd0, bytes[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  int errors = 0;
  int checks = 0;
  int frames_good = 0;
  int frames_bad = 0;

  initial begin
    void'($urandom(7));
    for (int round = 0; round < 5000; round++) begin
      crc_in = $urandom();
      data   = {$urandom(), $urandom()};
      count  = 4'($urandom_range(1, 8));
      #1;

      // Eight bytes with zeroed upper lanes equal the serial CRC of count
      // bytes followed by 8 - count zero bytes
      if ((crc_step(crc_in) ^ crc_load(lanes_below(data, count)))
          != crc_shift(crc_out, 8 * (8 - count))) begin
        $display("ERROR crc %08h data %016h count %0d", crc_in, data, count);
        errors++;
      end
      checks++;

    end

    // Whole frames with their FCS, half of them with one bit flipped
    for (int frame = 0; frame < 2000; frame++) begin
      byte unsigned bytes[$];
      int nbytes;
      int flip;
      bit corrupt;
      logic [31:0] fcs;
      logic [31:0] crc;
      logic [63:0] word;
      int last_count;
      bit verdict;
      bytes = {};
      nbytes = $urandom_range(1, 120);
      corrupt = frame % 2;
      crc = CRC32_INIT;
      for (int i = 0; i < nbytes; i++) bytes.push_back(8'($urandom()));
      fcs = fcs32(bytes);
      for (int i = 0; i < 4; i++) bytes.push_back(fcs[8*i+:8]);
      if (corrupt) begin
        flip = $urandom_range(0, 8 * bytes.size() - 1);
        bytes[flip/8] ^= 8'(1 << (flip % 8));
      end
      for (int base = 0; base < bytes.size(); base += 8) begin
        word = '0;
        last_count = 0;
        for (int lane = 0; lane < 8 && base + lane < bytes.size(); lane++) begin
          word[8*lane+:8] = bytes[base+lane];
          last_count++;
        end
        crc = crc_step(crc) ^ crc_load(lanes_below(word, last_count));
      end
      verdict = (crc == CRC32_RES[32*last_count+:32]);
      if (verdict == corrupt) begin
        $display("ERROR frame %0d of %0d bytes judged %0s", frame, bytes.size(), verdict ? "good" : "bad");
        errors++;
      end
      if (verdict) frames_good++;
      else frames_bad++;
    end

    $display("word checks %0d, frames judged good %0d, bad %0d", checks, frames_good, frames_bad);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
