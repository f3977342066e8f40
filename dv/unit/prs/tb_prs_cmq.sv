// Unit testbench of the slow C&M input queues of one link

`timescale 1ns / 1ps

module tb_prs_cmq;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic [  1:0] dsp_cm_valid = '0;
  logic [127:0] dsp_cm_data = '0;
  logic [  7:0] dsp_cm_count = '0;
  logic [  1:0] dsp_cm_first = '0;
  logic [  1:0] dsp_cm_last = '0;
  logic [ 21:0] dsp_cm_len = '0;
  logic [ 61:0] dsp_cm_seq = '0;
  logic [  1:0] dsp_cm_fseg = '0;
  logic [  1:0] dsp_cm_end = '0;
  logic [  1:0] dsp_cm_abort = '0;
  logic [  5:0] dsp_cm_last_bits = '0;
  logic [  1:0] cmq_lost;
  logic         cmq_idle;
  logic         cmq_valid;
  logic         hdo_cm_ready = 1'b0;
  logic [ 63:0] cmq_data;
  logic [  3:0] cmq_count;
  logic         cmq_first;
  logic         cmq_last;
  logic [ 30:0] cmq_seq;
  logic         cmq_fseg;
  logic         cmq_end;
  logic         cmq_abort;
  logic [  2:0] cmq_last_bits;
  logic         cmq_cut;

  always #1 clk = ~clk;

  cj_prs_cmq dut (.*);

  // SEGMENTS
  typedef struct {
    byte unsigned data[$];
    int seq;
    bit f;
    bit e;
    bit abort;
    int last_bits;
    int id;
    int oc;
  } seg_t;

  // Outcome expected for each segment, in the order of its port
  localparam int WHOLE = 0;
  localparam int CUT = 1;
  localparam int LOST = 2;
  localparam int ANY = 3;

  seg_t sent[2][$];
  int sent_count[2];
  int first_id[2] = '{-1, -1};  // segment whose first word is shown
  int first_id_q[2] = '{-1, -1};
  int errors = 0;
  int got_whole[2];
  int got_cut[2];
  int got_lost[2];
  int ready_pct = 100;
  int next_seq[2] = '{1000, 500000};

  function automatic seg_t make_seg(input int port, input int len);
    seg_t sg;
    sg.data = {};
    for (int k = 0; k < len; k++) sg.data.push_back(byte'($urandom));
    sg.seq = next_seq[port];
    next_seq[port]++;
    sg.f = $urandom_range(0, 1);
    sg.e = $urandom_range(0, 1);
    sg.abort = sg.e && ($urandom_range(0, 7) == 0);
    sg.last_bits = sg.e ? $urandom_range(0, 7) : 0;
    return sg;
  endfunction

  // Words as the dispatcher makes them: full words, the count on the last,
  // one word of count zero for an empty payload
  task automatic send(input int port, input seg_t sg, input int gap_max, input int expect_outcome);
    int nw = (sg.data.size() + 7) / 8;
    if (nw == 0) nw = 1;
    sg.id = sent_count[port];
    sg.oc = expect_outcome;
    sent_count[port]++;
    sent[port].push_back(sg);
    for (int w = 0; w < nw; w++) begin
      logic [63:0] d = '0;
      int cnt = 0;
      for (int k = 0; k < 8 && 8 * w + k < sg.data.size(); k++) begin
        d[8*k+:8] = sg.data[8*w+k];
        cnt++;
      end
      dsp_cm_valid[port] = 1'b1;
      dsp_cm_data[64*port+:64] = d;
      dsp_cm_count[4*port+:4] = cnt[3:0];
      dsp_cm_first[port] = (w == 0);
      dsp_cm_last[port] = (w == nw - 1);
      dsp_cm_len[11*port+:11] = sg.data.size();
      dsp_cm_seq[31*port+:31] = sg.seq[30:0];
      dsp_cm_fseg[port] = sg.f;
      dsp_cm_end[port] = sg.e;
      dsp_cm_abort[port] = sg.abort;
      dsp_cm_last_bits[3*port+:3] = sg.last_bits[2:0];
      first_id[port] = (w == 0) ? sg.id : -1;
      @(negedge clk);
      dsp_cm_valid[port] = 1'b0;
      first_id[port] = -1;
      repeat ($urandom_range(0, gap_max)) @(negedge clk);
    end
  endtask

  // RECEIVED SEGMENTS
  // The port of a received segment is found by its sequence number, which the
  // two ports draw from ranges far apart
  byte unsigned cur_data[$];
  bit cur_open = 1'b0;
  bit cur_cut;
  int cur_words;
  logic [30:0] cur_seq;

  function automatic int port_of(input logic [30:0] seq);
    return (seq >= 31'd500000) ? 1 : 0;
  endfunction

  // The lost pulse follows the first word of its segment by one cycle
  task automatic take_lost(input int port);
    int at = -1;
    foreach (sent[port][i]) if (sent[port][i].id == first_id_q[port]) at = i;
    if (at < 0) begin
      $display("ERROR port %0d lost pulse without a segment at %0t", port, $time);
      errors++;
      return;
    end
    if (sent[port][at].oc == WHOLE || sent[port][at].oc == CUT) begin
      $display("ERROR port %0d segment %0d lost, expected %s", port, sent[port][at].seq,
               (sent[port][at].oc == WHOLE) ? "whole" : "cut");
      errors++;
    end
    sent[port].delete(at);
    got_lost[port]++;
  endtask

  task automatic check_seg(input bit cut, input byte unsigned data[$], input logic [30:0] seq,
                           input bit f, input bit e, input bit abort, input logic [2:0] lbits);
    int   port = port_of(seq);
    seg_t exp;
    // Segments lost at the queue leave the expected list at their pulse, so
    // the next expected one is the one received
    if (sent[port].size() == 0) begin
      $display("ERROR unexpected segment %0d", seq);
      errors++;
      return;
    end
    exp = sent[port].pop_front();
    if (exp.seq[30:0] != seq) begin
      $display("ERROR port %0d received segment %0d, expected %0d", port, seq, exp.seq);
      errors++;
      return;
    end
    if (f != exp.f || e != exp.e || abort != exp.abort || (e && lbits != exp.last_bits[2:0])) begin
      $display("ERROR segment %0d header fields", seq);
      errors++;
    end
    if (cut) begin
      got_cut[port]++;
      if (exp.oc == WHOLE || exp.oc == LOST) begin
        $display("ERROR segment %0d cut, expected %s", seq, (exp.oc == WHOLE) ? "whole" : "lost");
        errors++;
      end
    end else begin
      got_whole[port]++;
      if (exp.oc == CUT || exp.oc == LOST) begin
        $display("ERROR segment %0d whole, expected %s", seq, (exp.oc == CUT) ? "cut" : "lost");
        errors++;
      end
      if (data != exp.data) begin
        $display("ERROR segment %0d data of %0d bytes, expected %0d", seq, data.size(),
                 exp.data.size());
        errors++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 2; p++) if (cmq_lost[p]) take_lost(p);
      first_id_q <= first_id;
      if (cmq_valid && hdo_cm_ready) begin
        if (cmq_first == cur_open) begin
          $display("ERROR first flag %0d with a segment %s at %0t", cmq_first,
                   cur_open ? "open" : "closed", $time);
          errors++;
        end
        if (cmq_first) begin
          cur_open  = 1'b1;
          cur_data  = {};
          cur_cut   = cmq_cut;
          cur_seq   = cmq_seq;
          cur_words = 0;
        end
        if (cmq_seq != cur_seq || cmq_cut != cur_cut) begin
          $display("ERROR header changed inside segment %0d", cur_seq);
          errors++;
        end
        cur_words++;
        if (!cmq_last && cmq_count != 4'd8) begin
          $display("ERROR word of %0d bytes before the last of segment %0d", cmq_count, cur_seq);
          errors++;
        end
        for (int k = 0; k < cmq_count && k < 8; k++) cur_data.push_back(cmq_data[8*k+:8]);
        if (cmq_last) begin
          cur_open = 1'b0;
          if (cur_cut && (cur_words != 1 || cmq_count != 4'd0)) begin
            $display("ERROR cut segment %0d of %0d words", cur_seq, cur_words);
            errors++;
          end
          check_seg(cur_cut, cur_data, cmq_seq, cmq_fseg, cmq_end, cmq_abort, cmq_last_bits);
        end
      end
    end
  end

  // The reader can also pause after every last word, as reassembly does
  int reader_gap = 0;
  int reader_hold = 0;
  always @(negedge clk) begin
    if (reader_hold > 0) begin
      reader_hold--;
      hdo_cm_ready = 1'b0;
    end else begin
      hdo_cm_ready = ($urandom_range(1, 100) <= ready_pct);
    end
  end
  always @(posedge clk) begin
    if (rst_n && cmq_valid && hdo_cm_ready && cmq_last) reader_hold <= reader_gap;
  end

  // Held output
  logic         held_valid = 1'b0;
  logic [107:0] held_word;
  always @(posedge clk) begin
    if (rst_n && held_valid && !cmq_valid) begin
      $display("ERROR output valid dropped without a take at %0t", $time);
      errors++;
    end
    if (rst_n && held_valid && cmq_valid && held_word != {cmq_data, cmq_count, cmq_first,
        cmq_last, cmq_seq, cmq_fseg, cmq_end, cmq_abort, cmq_last_bits, cmq_cut}) begin
      $display("ERROR output changed without a take at %0t", $time);
      errors++;
    end
    held_valid <= rst_n && cmq_valid && !hdo_cm_ready;
    held_word <= {
      cmq_data,
      cmq_count,
      cmq_first,
      cmq_last,
      cmq_seq,
      cmq_fseg,
      cmq_end,
      cmq_abort,
      cmq_last_bits,
      cmq_cut
    };
  end

  task automatic drain(input int cycles);
    ready_pct = 100;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic check_empty(input string phase);
    for (int p = 0; p < 2; p++) begin
      if (sent[p].size() != 0) begin
        $display("ERROR %s: %0d segments of port %0d not received", phase, sent[p].size(), p);
        errors++;
      end
      sent[p] = {};
    end
  endtask

  task automatic pulse_reset();
    @(negedge clk);
    rst_n = 1'b0;
    dsp_cm_valid = '0;
    repeat (3) @(negedge clk);
    for (int p = 0; p < 2; p++) sent[p] = {};
    cur_open = 1'b0;
    rst_n = 1'b1;
  endtask

  // PHASES
  // Reader stopped: the first segment is being read, the next 48 are queued
  // whole, the next 16 as their headers, and the rest are lost. Six words
  // each keep the first one open while the output holds four of its words.
  task automatic phase_fill(input int port);
    ready_pct = 0;
    repeat (4) @(negedge clk);
    for (int i = 0; i < 73; i++) begin
      send(port, make_seg(port, 45), 2, (i < 49) ? WHOLE : (i < 65) ? CUT : LOST);
      repeat (2) @(negedge clk);
    end
    repeat (10) @(negedge clk);
    if (got_lost[port] != 8) begin
      $display("ERROR port %0d lost %0d segments with the reader stopped, expected 8", port,
               got_lost[port]);
      errors++;
    end
    drain(1500);
    check_empty("fill");
  endtask

  // Reader stopped: two segments of 188 words leave fewer free words than a
  // third one needs, so it is cut, and a one-word segment still fits
  task automatic phase_data_room(input int port);
    ready_pct = 0;
    repeat (4) @(negedge clk);
    send(port, make_seg(port, 1500), 0, WHOLE);
    send(port, make_seg(port, 1497), 0, WHOLE);
    send(port, make_seg(port, 1500), 0, CUT);
    send(port, make_seg(port, 3), 0, WHOLE);
    drain(1000);
    check_empty("data room");
  endtask

  // Segments of P_cm 1500 sent at their wire time of 285 cycles, starting at
  // the given cycles on each port, against a reader that takes a segment of
  // n words in n + 6 cycles
  task automatic paced_pair(input int count[2], input int start[2], input int whole_min);
    reader_gap = 6;
    ready_pct  = 100;
    fork
      for (int i = 0; i < count[0]; i++) begin
        automatic int p0 = 0;
        wait_until(base_cycle + start[0] + 285 * i);
        send(p0, make_seg(p0, 1500), 0, (i < whole_min) ? WHOLE : ANY);
      end
      for (int i = 0; i < count[1]; i++) begin
        automatic int p1 = 1;
        wait_until(base_cycle + start[1] + 285 * i);
        send(p1, make_seg(p1, 1500), 0, (i < whole_min) ? WHOLE : ANY);
      end
    join
    drain(4000);
    reader_gap = 0;
  endtask

  longint cycle = 0;
  longint base_cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic wait_until(input longint at);
    while (cycle < at) @(negedge clk);
  endtask

  // One port at its line rate with a reader that always takes: every segment
  // is queued whole
  task automatic phase_line_rate(input int port, input int count);
    ready_pct = 100;
    for (int i = 0; i < count; i++) begin
      int len = $urandom_range(0, 1500);
      int nw = (len + 7) / 8;
      // 25 header bytes, FCS, preamble and gap at 5.43 bytes a cycle
      int wire_bytes = ((len + 25 < 60) ? 60 : len + 25) + 24;
      send(port, make_seg(port, len), 0, WHOLE);
      repeat ((wire_bytes * 100 + 542) / 543 - ((nw == 0) ? 1 : nw)) @(negedge clk);
    end
    drain(400);
    check_empty("line rate");
  endtask

  // Both ports at random rates against a stalling reader. Outcomes depend on
  // timing, so only conservation, order and data are checked.
  task automatic phase_random(input int count);
    fork
      for (int i = 0; i < count; i++) begin
        send(0, make_seg(0, $urandom_range(0, 400)), 1, ANY);
        repeat ($urandom_range(0, 40)) @(negedge clk);
      end
      for (int i = 0; i < count; i++) begin
        send(1, make_seg(1, $urandom_range(0, 1500)), 1, ANY);
        repeat ($urandom_range(0, 60)) @(negedge clk);
      end
      begin
        repeat (count * 6) begin
          ready_pct = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(10, 100);
          repeat ($urandom_range(20, 400)) @(negedge clk);
        end
      end
    join
    drain(3000);
    check_empty("random");
  endtask

  initial begin
    int seed = 11;
    void'($urandom(seed));
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // An access in the first cycle after reset
    send(0, make_seg(0, 20), 0, WHOLE);
    drain(50);
    check_empty("first cycle");

    phase_fill(0);
    phase_fill(1);
    for (int p = 0; p < 2; p++) got_lost[p] = 0;
    phase_data_room(1);
    phase_data_room(0);
    // A0 on port 0, B0 and B1 on port 1 a cycle later, then the same-cycle
    // case with a follower on each port, then eight segments on each port,
    // of which the first four are queued whole
    base_cycle = cycle;
    paced_pair('{1, 2}, '{0, 1}, 2);
    check_empty("A0, B0, B1");
    base_cycle = cycle;
    paced_pair('{2, 2}, '{0, 0}, 2);
    check_empty("followers on both ports");
    base_cycle = cycle;
    paced_pair('{8, 8}, '{0, 0}, 4);
    check_empty("both ports at line rate");
    $display("both ports at line rate: whole %0d/%0d cut %0d/%0d so far", got_whole[0],
             got_whole[1], got_cut[0], got_cut[1]);

    phase_line_rate(0, 200);
    phase_line_rate(1, 60);
    phase_random(300);

    // Reset in mid-traffic, then a segment in the first cycle after it
    fork
      begin
        ready_pct = 30;
        for (int i = 0; i < 20; i++) send(0, make_seg(0, $urandom_range(40, 400)), 1, ANY);
      end
      begin
        repeat (300) @(negedge clk);
      end
    join_any
    disable fork;
    pulse_reset();
    send(1, make_seg(1, 64), 0, WHOLE);
    send(0, make_seg(0, 1500), 0, WHOLE);
    drain(400);
    check_empty("after reset");

    $display("whole %0d/%0d cut %0d/%0d lost %0d/%0d", got_whole[0], got_whole[1], got_cut[0],
             got_cut[1], got_lost[0], got_lost[1]);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
