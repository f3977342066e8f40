// Unit testbench of the parser receive buffer: drop rules and frame alignment

`timescale 1ns / 1ps

module tb_rxq;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic [ 63:0] rx_tdata = '0;
  logic [  7:0] rx_tkeep = '0;
  logic         rx_tlast = 1'b0;
  logic         rx_tuser = 1'b0;
  logic         rx_tvalid = 1'b0;
  logic         rxq_tready;
  logic         rxq_ev_frame;
  logic         rxq_ev_crc;
  logic         rxq_ev_mac_err;
  logic         rxq_ev_overflow;
  logic [ 10:0] rxq_ev_len;
  logic         dsp_credit = 1'b1;
  logic         rxq_frame_start;
  logic         rxq_wq_valid;
  logic [ 63:0] rxq_wq_data;
  logic [  3:0] rxq_wq_count;
  logic         rxq_wq_last;
  logic         dsp_wq_pop;
  logic         rxq_hdr_valid;
  logic [255:0] rxq_hdr_data;
  logic [ 10:0] rxq_hdr_len;

  always #1 clk = ~clk;

  cj_prs_rxq dut (.*);

  assign dsp_wq_pop = rxq_wq_valid;

  // ETHERNET FCS
  function automatic logic [31:0] crc32(input byte unsigned data[$]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      crc ^= {24'd0, data[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  // EXPECTED AND RECEIVED FRAMES
  typedef byte unsigned frame_t[$];
  frame_t expected[$];
  frame_t got_cur;
  int errors = 0;
  int got_frames = 0;
  int ev_exp[4];
  int ev_seen[4];

  always @(posedge clk) begin
    if (rst_n) begin
      if (rxq_ev_frame) ev_seen[0]++;
      if (rxq_ev_crc) ev_seen[1]++;
      if (rxq_ev_mac_err) ev_seen[2]++;
      if (rxq_ev_overflow) ev_seen[3]++;
      if (rxq_wq_valid && dsp_wq_pop) begin
        for (int k = 0; k < rxq_wq_count; k++) got_cur.push_back(rxq_wq_data[8*k+:8]);
        if (rxq_wq_last) begin
          got_frames++;
          if (expected.size() == 0) begin
            $display("ERROR unexpected frame of %0d bytes", got_cur.size());
            errors++;
          end else if (expected[0] != got_cur) begin
            $display("ERROR frame %0d of %0d bytes, expected %0d bytes", got_frames, got_cur.size(),
                     expected[0].size());
            errors++;
            void'(expected.pop_front());
          end else begin
            void'(expected.pop_front());
          end
          got_cur = {};
        end
      end
    end
  end

  // STIMULUS
  // fault: 0 none, 1 bad FCS, 2 tuser on a beat, 3 last tkeep zero,
  // 4 last tkeep with a hole, 5 short beat before the last
  task automatic send(input int nbytes, input int fault);
    byte unsigned body[$];
    logic [31:0] fcs;
    int nbeats;
    for (int i = 0; i < nbytes - 4; i++) body.push_back($urandom_range(0, 255));
    fcs = crc32(body);
    if (fault == 1) fcs ^= 32'h0000_0100;
    for (int i = 0; i < 4; i++) body.push_back(fcs[8*i+:8]);
    nbeats = (body.size() + 7) / 8;
    for (int w = 0; w < nbeats; w++) begin
      int cnt = ((w == nbeats - 1) && (body.size() % 8 != 0)) ? body.size() % 8 : 8;
      @(negedge clk);
      rx_tvalid = 1'b1;
      rx_tdata  = '0;
      for (int k = 0; k < cnt; k++) rx_tdata[8*k+:8] = body[8*w+k];
      rx_tkeep = 8'hFF >> (8 - cnt);
      rx_tlast = (w == nbeats - 1) && (fault != 3);
      rx_tuser = (fault == 2) && (w == nbeats / 2);
      if (fault == 4 && rx_tlast) rx_tkeep = (cnt >= 2) ? (rx_tkeep & 8'hFE) : 8'h02;
      if (fault == 5 && w == 0 && nbeats > 1) rx_tkeep = 8'h7F;
    end
    if (fault == 3) begin
      @(negedge clk);
      rx_tdata = '0;
      rx_tkeep = 8'h00;
      rx_tlast = 1'b1;
      rx_tuser = 1'b0;
    end
    @(negedge clk);
    rx_tvalid = 1'b0;
    rx_tlast  = 1'b0;
    rx_tuser  = 1'b0;
    repeat ($urandom_range(0, 3)) @(negedge clk);

    if (fault == 0 && nbytes >= 64 && nbytes <= 1530) begin
      expected.push_back(body);
      ev_exp[0]++;
    end else if (nbytes > 1530) begin
      ev_exp[3]++;
    end else if (fault >= 2 || nbytes < 64) begin
      ev_exp[2]++;
    end else begin
      ev_exp[1]++;
    end
  endtask

  initial begin
    int seed = 11;
    void'($urandom(seed));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // Every fault, each followed by a good frame that must arrive whole
    for (int round = 0; round < 40; round++) begin
      int nbytes = $urandom_range(64, 300) + ((round % 2) ? 3 : 0);
      if (round % 6 == 3) nbytes = 8 * (nbytes / 8);
      send(nbytes, round % 6);
      send($urandom_range(64, 200), 0);
    end

    // Runts, the longest frame and one byte over it
    for (int n = 20; n < 64; n += 7) begin
      send(n, 0);
      send(64, 0);
    end
    send(1530, 0);
    send(1531, 0);
    send(70, 0);
    send(1600, 2);
    send(65, 0);

    repeat (4000) @(negedge clk);
    if (expected.size() != 0) begin
      $display("ERROR %0d frames missing", expected.size());
      errors++;
    end
    for (int i = 0; i < 4; i++) begin
      if (ev_seen[i] != ev_exp[i]) begin
        $display("ERROR event %0d counted %0d, expected %0d", i, ev_seen[i], ev_exp[i]);
        errors++;
      end
    end
    $display("frames %0d, events good %0d crc %0d mac %0d overflow %0d", got_frames, ev_seen[0],
             ev_seen[1], ev_seen[2], ev_seen[3]);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
