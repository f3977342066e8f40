// Unit testbench of the fast C&M bridge toward Ethernet

`timescale 1ns / 1ps

module tb_fcm_ing;

  `include "cj_regmap.vh"

  localparam int RATE_FULL = 'hFFFF;  // just under one byte per cycle
  localparam int BURST_WIDE = 4000;
  localparam int BURST_LOW = 100;
  localparam int PAD_BYTES = 60;
  localparam int MAX_BYTES = 1514;
  localparam int MIN_BYTES = 14;
  localparam int EV_FRAMES = 0;
  localparam int EV_ERROR = 1;
  localparam int EV_POLICE = 2;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic [1023:0] reg_lcfg_b0 = '0;
  logic [1023:0] reg_lcfg_b1 = '0;
  logic          trk_bank = 1'b0;
  logic          fci_valid = 1'b0;
  logic [   7:0] fci_data = '0;
  logic          fci_last = 1'b0;
  logic          fci_error = 1'b0;
  wire           fci_pk_valid;
  logic          pkt_fci_ready = 1'b1;
  wire  [  63:0] fci_pk_data;
  wire  [   3:0] fci_pk_count;
  wire           fci_pk_last;
  wire           fci_pk_drop;
  wire  [   2:0] fci_ev;

  always #1 clk = ~clk;

  cj_fcm_ing dut (.*);

  typedef struct {
    byte unsigned data[$];
    bit optional;  // may be dropped for lack of room
  } frame_t;

  int errors = 0;
  int ev_count[3];
  frame_t sent[$];
  byte unsigned got[$];
  int delivered = 0;
  int ready_pct = 100;  // packetizer ready, percent of cycles
  int sent_total = 0;

  // REFERENCE CRC-32
  function automatic bit [31:0] crc32(byte unsigned data[$]);
    bit [31:0] crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      crc ^= {24'd0, data[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // POLICER CONFIGURATION
  task automatic set_bank(int bank, int rate, int burst);
    if (bank == 0) begin
      reg_lcfg_b0[CJ_LC_FPI_RATE_LSB+:16]  = 16'(rate);
      reg_lcfg_b0[CJ_LC_FPI_BURST_LSB+:16] = 16'(burst);
    end else begin
      reg_lcfg_b1[CJ_LC_FPI_RATE_LSB+:16]  = 16'(rate);
      reg_lcfg_b1[CJ_LC_FPI_BURST_LSB+:16] = 16'(burst);
    end
  endtask

  // FRAMER SIDE
  // Sends n bytes, one a cycle or with idle cycles when gaps is set, and
  // raises fci_error on byte err_at. An admitted frame is expected with zero
  // padding to 60 bytes and its FCS.
  task automatic send_frame(int n, bit admit, int err_at = -1, bit gaps = 0, bit optional = 0);
    frame_t expect_frame;
    byte unsigned frame[$];
    bit [31:0] fcs;
    for (int i = 0; i < n; i++) frame.push_back(8'($urandom));
    if (admit) begin
      expect_frame.data = frame;
      while (expect_frame.data.size() < PAD_BYTES) expect_frame.data.push_back(8'd0);
      fcs = crc32(expect_frame.data);
      for (int i = 0; i < 4; i++) expect_frame.data.push_back(fcs[8*i+:8]);
      expect_frame.optional = optional;
      sent.push_back(expect_frame);
    end
    for (int i = 0; i < n; i++) begin
      @(posedge clk);
      fci_valid <= 1'b1;
      fci_data  <= frame[i];
      fci_last  <= (i == n - 1);
      fci_error <= (i == err_at);
      if (gaps && ($urandom % 4 == 0)) begin
        @(posedge clk);
        fci_valid <= 1'b0;
        fci_last  <= 1'b0;
        fci_error <= 1'b0;
      end
    end
    @(posedge clk);
    fci_valid <= 1'b0;
    fci_last  <= 1'b0;
    fci_error <= 1'b0;
    sent_total++;
  endtask

  // PACKETIZER SIDE
  always @(posedge clk) begin
    pkt_fci_ready <= ($urandom % 100) < ready_pct;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < 3; e++) if (fci_ev[e]) ev_count[e]++;
      if (fci_pk_valid && pkt_fci_ready) begin
        if (fci_pk_count == 0 || fci_pk_count > 8 || (!fci_pk_last && fci_pk_count != 8)) begin
          $display("ERROR: word of count %0d, last %0d", fci_pk_count, fci_pk_last);
          errors++;
        end
        for (int j = 0; j < fci_pk_count && j < 8; j++) got.push_back(fci_pk_data[8*j+:8]);
        if (fci_pk_last) begin
          if (fci_pk_drop) begin
            $display("ERROR: frame %0d delivered with drop", delivered);
            errors++;
          end
          while (sent.size() > 1 && sent[0].optional && got != sent[0].data) void'(sent.pop_front());
          if (sent.size() == 0) begin
            $display("ERROR: frame of %0d bytes delivered, none expected", got.size());
            errors++;
          end else begin
            if (got != sent[0].data) begin
              $display("ERROR: frame %0d delivered as %0d bytes, %0d expected or data differs", delivered, got.size(),
                       sent[0].data.size());
              errors++;
            end
            void'(sent.pop_front());
          end
          delivered++;
          got.delete();
        end
      end
    end
  end

  task automatic expect_events(string step, int frames, int error, int police);
    repeat (400) @(posedge clk);
    $display("%s: FCI_FRAMES %0d, FCI_ERROR %0d, FCI_POLICE %0d", step, ev_count[EV_FRAMES], ev_count[EV_ERROR],
             ev_count[EV_POLICE]);
    if (ev_count[EV_FRAMES] != frames || ev_count[EV_ERROR] != error || ev_count[EV_POLICE] != police) begin
      $display("ERROR: %s: expected FCI_FRAMES %0d, FCI_ERROR %0d and FCI_POLICE %0d", step, frames, error, police);
      errors++;
    end
  endtask

  task automatic wait_drained();
    int idle = 0;
    while (sent.size() != 0 && idle < 1000) begin
      @(posedge clk);
      idle = fci_pk_valid ? 0 : idle + 1;
    end
    while (sent.size() != 0 && sent[0].optional) void'(sent.pop_front());
    if (sent.size() != 0) begin
      $display("ERROR: %0d frames not delivered", sent.size());
      errors++;
      sent.delete();
    end
  endtask

  // SEQUENCE
  int frames = 0;
  int error = 0;
  int police = 0;
  int lengths[$];

  initial begin
    process::self().srandom(71);
    set_bank(0, RATE_FULL, BURST_WIDE);
    set_bank(1, RATE_FULL, BURST_LOW);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2000) @(posedge clk);

    // Every padding and FCS alignment, admitted with a full bucket
    for (int n = 14; n <= 22; n++) lengths.push_back(n);
    for (int n = 59; n <= 68; n++) lengths.push_back(n);
    for (int n = 100; n <= 103; n++) lengths.push_back(n);
    lengths   = {lengths, 45, 55, 256, 1000, 1507, 1510, 1513, 1514};
    ready_pct = 70;
    foreach (lengths[i]) begin
      send_frame(lengths[i], 1, -1, i % 2);
      frames++;
      repeat (lengths[i] + 100) @(posedge clk);
    end
    expect_events("length sweep", frames, error, police);
    wait_drained();

    // Frames the bridge must drop before the policer
    send_frame(MIN_BYTES - 1, 0);
    send_frame(1, 0);
    send_frame(MAX_BYTES + 1, 0);
    send_frame(1600, 0, -1, 1);
    send_frame(2100, 0);
    send_frame(80, 0, 0);
    send_frame(80, 0, 40);
    send_frame(80, 0, 79);
    send_frame(MAX_BYTES, 0, MAX_BYTES - 1);
    error += 9;
    repeat (2000) @(posedge clk);
    send_frame(70, 1);
    frames++;
    expect_events("length and error drops", frames, error, police);
    wait_drained();

    // Burst 100 on bank 1: 97 bytes take 101 tokens, 96 bytes exactly 100
    trk_bank <= 1'b1;
    repeat (400) @(posedge clk);
    send_frame(97, 0);
    police++;
    expect_events("97 bytes at burst 100", frames, error, police);
    send_frame(96, 1);
    frames++;
    expect_events("96 bytes at burst 100", frames, error, police);
    repeat (400) @(posedge clk);

    // No refill: a full bucket of 100 takes one padded frame of 64, not two
    set_bank(1, 0, BURST_LOW);
    send_frame(40, 1);
    frames++;
    send_frame(30, 0);
    police++;
    expect_events("rate 0 with 100 tokens", frames, error, police);
    set_bank(1, RATE_FULL, BURST_LOW);
    repeat (400) @(posedge clk);
    send_frame(30, 1);
    frames++;
    expect_events("refilled at rate full", frames, error, police);
    wait_drained();

    // Lack of room: 4 KB take two frames of 1518 bytes, not three
    trk_bank <= 1'b0;
    repeat (4000) @(posedge clk);
    ready_pct = 0;
    send_frame(MAX_BYTES, 1);
    repeat (2000) @(posedge clk);
    send_frame(MAX_BYTES, 1);
    repeat (2000) @(posedge clk);
    send_frame(MAX_BYTES, 0);
    frames += 2;
    error++;
    expect_events("three frames of 1518 bytes held", frames, error, police);
    ready_pct = 80;
    wait_drained();

    // Short frames while held: each is admitted or dropped for room, and
    // every admitted one arrives whole
    repeat (2000) @(posedge clk);
    ready_pct = 0;
    for (int i = 0; i < 8; i++) begin
      send_frame(60, 1, -1, 0, 1);
      repeat (80) @(posedge clk);
    end
    repeat (400) @(posedge clk);
    ready_pct = 100;
    wait_drained();
    repeat (400) @(posedge clk);
    if (ev_count[EV_FRAMES] + ev_count[EV_ERROR] != frames + error + 8 || ev_count[EV_POLICE] != police ||
        ev_count[EV_FRAMES] != delivered) begin
      $display("ERROR: held short frames: FCI_FRAMES %0d, FCI_ERROR %0d, %0d delivered", ev_count[EV_FRAMES],
               ev_count[EV_ERROR], delivered);
      errors++;
    end

    // Room again after the drain
    frames = ev_count[EV_FRAMES] + 1;
    error  = ev_count[EV_ERROR];
    send_frame(200, 1, -1, 1);
    expect_events("after the drain", frames, error, police);
    wait_drained();

    $display("%0d frames sent, %0d delivered", sent_total, delivered);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL: time-out");
    $finish;
  end

endmodule
