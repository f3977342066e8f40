// Netlist testbench of the slow C&M transmitter, also run on the RTL

`timescale 1ns / 1ps

module tb_hdlc_egr_gl;

  `include "cj_regmap.vh"

  localparam PCM = 64;  // segment bytes
  localparam FRAMES = 12;
  localparam MAX_BITS = 8 * 300 + 7;
  localparam SWAP_FRAME = 4;  // its second and third segments arrive swapped
  localparam SEQ_BASE = 1000;
  localparam DONE_CYCLES = 200000;
  localparam WORD_CYCLES = 20000;  // longest wait for one input word
  localparam RUN_CYCLES = 1000000;

  reg           clk = 1'b0;
  reg           rst_n = 1'b0;
  reg  [1023:0] reg_lcfg_b0;
  reg  [1023:0] reg_lcfg_b1;
  reg  [  23:0] reg_reorder_wait;
  reg           bld_bank;
  reg           prs_cm_valid;
  reg  [  63:0] prs_cm_data;
  reg  [   3:0] prs_cm_count;
  reg           prs_cm_first;
  reg           prs_cm_last;
  reg  [  30:0] prs_cm_seq;
  reg           prs_cm_fseg;
  reg           prs_cm_end;
  reg           prs_cm_abort;
  reg  [   2:0] prs_cm_last_bits;
  reg           prs_cm_cut;
  reg  [   1:0] prs_cm_lost;
  reg           prs_cm_idle;
  reg           bld_cm_take;
  reg           bld_run;
  wire          hdo_cm_ready;
  wire [   7:0] hdo_byte;
  wire [   2:0] hdo_ev;

  always #1 clk = ~clk;

  cj_hdlc_egr dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_lcfg_b0     (reg_lcfg_b0),
      .reg_lcfg_b1     (reg_lcfg_b1),
      .reg_reorder_wait(reg_reorder_wait),
      .bld_bank        (bld_bank),
      .prs_cm_valid    (prs_cm_valid),
      .hdo_cm_ready    (hdo_cm_ready),
      .prs_cm_data     (prs_cm_data),
      .prs_cm_count    (prs_cm_count),
      .prs_cm_first    (prs_cm_first),
      .prs_cm_last     (prs_cm_last),
      .prs_cm_seq      (prs_cm_seq),
      .prs_cm_fseg     (prs_cm_fseg),
      .prs_cm_end      (prs_cm_end),
      .prs_cm_abort    (prs_cm_abort),
      .prs_cm_last_bits(prs_cm_last_bits),
      .prs_cm_cut      (prs_cm_cut),
      .prs_cm_lost     (prs_cm_lost),
      .prs_cm_idle     (prs_cm_idle),
      .hdo_byte        (hdo_byte),
      .bld_cm_take     (bld_cm_take),
      .bld_run         (bld_run),
      .hdo_ev          (hdo_ev)
  );

  integer                seed = 20261221;
  integer                errors = 0;
  integer                x_cycles = 0;
  integer                cycles = 0;

  // FRAMES AND THEIR SEGMENTS
  reg     [MAX_BITS-1:0] body            [0:FRAMES-1];
  integer                body_bits       [0:FRAMES-1];

  function [15:0] fcs_step(input [15:0] crc, input b);
    fcs_step = (crc[0] ^ b) ? ((crc >> 1) ^ 16'h8408) : (crc >> 1);
  endfunction

  // LSB first, a partial last byte keeps its bits at the top
  function [7:0] body_byte(input integer f, input integer k);
    integer j;
    integer rem;
    begin
      body_byte = 8'd0;
      rem = body_bits[f] - 8 * k;
      if (rem >= 8) begin
        for (j = 0; j < 8; j = j + 1) body_byte[j] = body[f][8*k+j];
      end else begin
        for (j = 0; j < rem; j = j + 1) body_byte[8-rem+j] = body[f][8*k+j];
      end
    end
  endfunction

  task make_body(input integer f, input integer nbits);
    integer i;
    integer j;
    begin
      body[f] = {MAX_BITS{1'b0}};
      body_bits[f] = nbits;
      i = 0;
      while (i < nbits) begin
        // Runs of ones exercise stuffing
        if ((i % 8) == 0 && ($random(seed) & 3) == 0) begin
          for (j = 0; j < 8 && i < nbits; j = j + 1) begin
            body[f][i] = 1'b1;
            i = i + 1;
          end
        end else begin
          body[f][i] = $random(seed);
          i = i + 1;
        end
      end
    end
  endtask

  // Ready sampled at the clock edge the word was taken on. An unknown ready
  // counts as not taken, so it ends at the watchdog.
  reg taken_q = 1'b0;
  always @(posedge clk) taken_q <= prs_cm_valid && hdo_cm_ready;

  task send_seg(input integer f, input integer s, input integer seq);
    integer nbytes;
    integer nseg;
    integer first_byte;
    integer seg_bytes;
    integer nw;
    integer w;
    integer k;
    integer cnt;
    integer stall;
    begin
      nbytes = (body_bits[f] + 7) / 8;
      nseg = (nbytes + PCM - 1) / PCM;
      first_byte = s * PCM;
      seg_bytes = (nbytes - first_byte < PCM) ? nbytes - first_byte : PCM;
      nw = (seg_bytes + 7) / 8;
      for (w = 0; w < nw; w = w + 1) begin
        prs_cm_data = 64'd0;
        cnt = 0;
        for (k = 0; k < 8 && 8 * w + k < seg_bytes; k = k + 1) begin
          prs_cm_data[8*k+:8] = body_byte(f, first_byte + 8 * w + k);
          cnt = cnt + 1;
        end
        prs_cm_valid = 1'b1;
        prs_cm_count = cnt;
        prs_cm_first = (w == 0);
        prs_cm_last = (w == nw - 1);
        prs_cm_seq = seq;
        prs_cm_fseg = (s == 0);
        prs_cm_end = (s == nseg - 1);
        prs_cm_abort = 1'b0;
        prs_cm_last_bits = (s == nseg - 1) ? body_bits[f] % 8 : 0;
        @(negedge clk);
        stall = 0;
        while (taken_q !== 1'b1) begin
          if (stall == WORD_CYCLES) begin
            $display("ERROR no hdo_cm_ready in %0d cycles for word %0d of segment %0d of frame %0d",
                     WORD_CYCLES, w, s, f);
            $display("ERROR ready %b ev %b byte %b at %0t", hdo_cm_ready, hdo_ev, hdo_byte, $time);
            finish_fail;
          end
          stall = stall + 1;
          @(negedge clk);
        end
      end
      prs_cm_valid = 1'b0;
      repeat ($unsigned($random(seed)) % 20) @(negedge clk);
    end
  endtask

  // LINE DECODER OF THE BUILDER SIDE, bit serial
  reg     [MAX_BITS+31:0] dec_data;
  integer                 dec_count = 0;
  integer                 dec_ones = 0;
  reg                     dec_hunt = 1'b1;
  integer                 frames_ok = 0;
  integer                 frames_seen = 0;
  integer                 ev_seen         [0:2];

  // The closing flag leaves its first seven bits after the FCS
  task dec_frame;
    integer        n;
    integer        i;
    reg     [15:0] crc;
    reg            bad;
    begin
      n   = dec_count - 22;
      crc = 16'hFFFF;
      for (i = 0; i < n; i = i + 1) crc = fcs_step(crc, dec_data[i]);
      crc = ~crc;
      bad = 1'b0;
      for (i = 0; i < 16; i = i + 1) if (dec_data[n+i] !== crc[i]) bad = 1'b1;
      if (bad) begin
        $display("ERROR transmit FCS of frame %0d (%0d bits)", frames_seen, n);
        errors = errors + 1;
      end
      if (frames_seen >= FRAMES) begin
        $display("ERROR unexpected frame of %0d bits", n);
        errors = errors + 1;
      end else if (n != body_bits[frames_seen]) begin
        $display("ERROR frame %0d has %0d bits, expected %0d", frames_seen, n,
                 body_bits[frames_seen]);
        errors = errors + 1;
      end else begin
        for (i = 0; i < n; i = i + 1) if (dec_data[i] !== body[frames_seen][i]) bad = 1'b1;
        if (bad) begin
          $display("ERROR frame %0d differs from its body", frames_seen);
          errors = errors + 1;
        end else begin
          frames_ok = frames_ok + 1;
        end
      end
      frames_seen = frames_seen + 1;
    end
  endtask

  task dec_bit(input b);
    begin
      if (b === 1'b1) begin
        dec_ones = dec_ones + 1;
        if (dec_ones >= 7) begin
          if (!dec_hunt) begin
            $display("ERROR abort on the transmit line at %0t", $time);
            errors = errors + 1;
          end
          dec_hunt = 1'b1;
        end else if (dec_ones < 6 && !dec_hunt) begin
          dec_data[dec_count] = 1'b1;
          dec_count = dec_count + 1;
        end
      end else begin
        if (dec_ones == 6) begin
          if (!dec_hunt && dec_count > 6) dec_frame;
          dec_hunt  = 1'b0;
          dec_count = 0;
        end else if (dec_ones != 5 && !dec_hunt) begin
          dec_data[dec_count] = 1'b0;
          dec_count = dec_count + 1;
        end
        dec_ones = 0;
      end
    end
  endtask

  // WATCHDOG
  task finish_fail;
    begin
      $display("frames %0d of %0d, events sent %0d reassembly %0d duplicate %0d", frames_ok,
               FRAMES, ev_seen[0], ev_seen[1], ev_seen[2]);
      $display("FAIL");
      $finish;
    end
  endtask

  always @(posedge clk) begin
    cycles = cycles + 1;
    if (cycles == RUN_CYCLES) begin
      $display("ERROR run not finished in %0d cycles, %0d of %0d frames on the line", RUN_CYCLES,
               frames_seen, FRAMES);
      finish_fail;
    end
  end

  // MONITOR
  // Once reset is released the ready, events and every taken byte must be known
  integer i_bit;
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if ((^{hdo_cm_ready, hdo_ev}) === 1'bx || (bld_cm_take && (^hdo_byte) === 1'bx)) begin
        if (x_cycles < 5)
          $display(
              "ERROR unknown output at %0t: ready %b ev %b byte %b",
              $time,
              hdo_cm_ready,
              hdo_ev,
              hdo_byte
          );
        x_cycles = x_cycles + 1;
      end
      for (i_bit = 0; i_bit < 3; i_bit = i_bit + 1)
      if (hdo_ev[i_bit] === 1'b1) ev_seen[i_bit] = ev_seen[i_bit] + 1;
      if (bld_cm_take) for (i_bit = 0; i_bit < 8; i_bit = i_bit + 1) dec_bit(hdo_byte[i_bit]);
    end
  end

  always @(negedge clk) if (rst_n === 1'b1) bld_cm_take = (($unsigned($random(seed)) % 6) == 0);

  initial begin
    if ($test$plusargs("vcd")) begin
      $dumpfile("tb_hdlc_egr_gl.vcd");
      $dumpvars(0, tb_hdlc_egr_gl);
    end
  end

  // SEQUENCE
  integer f;
  integer s;
  integer nseg;
  integer seq;
  integer wait_cycles;
  initial begin
    ev_seen[0] = 0;
    ev_seen[1] = 0;
    ev_seen[2] = 0;

    // Every input unknown for the first cycles of reset
    repeat (4) @(negedge clk);
    reg_lcfg_b0 = 1024'd0;
    reg_lcfg_b0[CJ_LC_CM_MSB_FIRST] = 1'b0;
    reg_lcfg_b0[CJ_LC_PCM_LSB+:11] = PCM;
    reg_lcfg_b1 = reg_lcfg_b0;
    reg_reorder_wait = 24'd3000;
    bld_bank = 1'b0;
    prs_cm_valid = 1'b0;
    prs_cm_data = 64'd0;
    prs_cm_count = 4'd0;
    prs_cm_first = 1'b0;
    prs_cm_last = 1'b0;
    prs_cm_seq = 31'd0;
    prs_cm_fseg = 1'b0;
    prs_cm_end = 1'b0;
    prs_cm_abort = 1'b0;
    prs_cm_last_bits = 3'd0;
    prs_cm_cut = 1'b0;
    prs_cm_lost = 2'd0;
    prs_cm_idle = 1'b1;
    bld_cm_take = 1'b0;
    bld_run = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);
    if (x_cycles == 0) $display("outputs known after reset");

    // Byte and bit lengths, one to five segments
    for (f = 0; f < FRAMES; f = f + 1) begin
      if (f == SWAP_FRAME) make_body(f, 8 * 150 + 3);
      else if (f == 0) make_body(f, 8 * 20 + 1);
      else make_body(f, 8 * (1 + $unsigned($random(seed)) % 300) + (f % 3 == 0 ? f % 8 : 0));
    end

    seq = SEQ_BASE;
    for (f = 0; f < FRAMES; f = f + 1) begin
      nseg = ((body_bits[f] + 7) / 8 + PCM - 1) / PCM;
      for (s = 0; s < nseg; s = s + 1) begin
        if (f == SWAP_FRAME && s == 1) send_seg(f, 2, seq + 2);
        else if (f == SWAP_FRAME && s == 2) send_seg(f, 1, seq + 1);
        else send_seg(f, s, seq + s);
      end
      seq = seq + nseg;
    end

    wait_cycles = 0;
    while (frames_seen < FRAMES && wait_cycles < DONE_CYCLES) begin
      @(negedge clk);
      wait_cycles = wait_cycles + 1;
    end
    repeat (2000) @(negedge clk);

    if (frames_seen != FRAMES) begin
      $display("ERROR %0d of %0d frames on the line", frames_seen, FRAMES);
      errors = errors + 1;
    end
    if (ev_seen[0] != FRAMES || ev_seen[1] != 0 || ev_seen[2] != 0) begin
      $display("ERROR events sent %0d reassembly %0d duplicate %0d, expected %0d 0 0", ev_seen[0],
               ev_seen[1], ev_seen[2], FRAMES);
      errors = errors + 1;
    end
    if (x_cycles != 0) begin
      $display("ERROR %0d cycles with an unknown output", x_cycles);
      errors = errors + 1;
    end
    $display("frames %0d of %0d, events sent %0d reassembly %0d duplicate %0d", frames_ok, FRAMES,
             ev_seen[0], ev_seen[1], ev_seen[2]);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
