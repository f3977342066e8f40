// Unit testbench of the slow C&M HDLC engine, receive and transmit

`timescale 1ns / 1ps

module tb_hdlc;

  localparam int LC_MSB = 3;
  localparam int LC_PCM = 128;
  localparam int LC_MAX = 144;

  localparam int KIND_GOOD = 0;
  localparam int KIND_CRC = 1;
  localparam int KIND_ABORT = 2;
  localparam int KIND_LONG = 3;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic [1023:0] reg_lcfg_b0 = '0;
  logic [1023:0] reg_lcfg_b1 = '0;
  logic          trk_resync = 1'b0;
  logic          cwd_cm_valid = 1'b0;
  logic [  63:0] cwd_cm_data = '0;
  logic [   3:0] cwd_cm_count = '0;
  logic          cwd_cm_bank = 1'b0;
  logic          hdi_valid;
  logic          pkt_hdi_ready = 1'b1;
  logic [  63:0] hdi_data;
  logic [   3:0] hdi_count;
  logic          hdi_last;
  logic          hdi_drop;
  logic          hdi_end;
  logic          hdi_abort;
  logic [   2:0] hdi_last_bits;
  logic          hdi_fseg;
  logic          hdi_bank;
  logic [   3:0] hdi_ev;

  always #1 clk = ~clk;

  cj_hdlc_ing dut (.*);

  // SETTINGS OF THE RUNNING PHASE
  int pcm;
  int max_bytes;
  bit msb_first;
  int ready_pct = 100;

  task automatic set_cfg(input bit msb, input int p, input int mx);
    msb_first = msb;
    pcm = p;
    max_bytes = mx;
    reg_lcfg_b0[LC_MSB] = msb;
    reg_lcfg_b0[LC_PCM+:11] = p[10:0];
    reg_lcfg_b0[LC_MAX+:16] = mx[15:0];
    reg_lcfg_b1 = reg_lcfg_b0;
  endtask

  // FCS-16 MODEL, bit serial
  function automatic logic [15:0] fcs_step(input logic [15:0] crc, input bit b);
    fcs_step = (crc[0] ^ b) ? ((crc >> 1) ^ 16'h8408) : (crc >> 1);
  endfunction

  function automatic logic [15:0] fcs_of(input bit bits[$]);
    logic [15:0] crc = 16'hFFFF;
    foreach (bits[i]) crc = fcs_step(crc, bits[i]);
    return crc;
  endfunction

  // LINE STREAM BUILT BY THE TRANSMITTER MODEL
  bit line[$];

  task automatic put_flag();
    bit f[8] = '{0, 1, 1, 1, 1, 1, 1, 0};
    foreach (f[i]) line.push_back(f[i]);
  endtask

  task automatic put_stuffed(input bit bits[$]);
    int ones = 0;
    foreach (bits[i]) begin
      line.push_back(bits[i]);
      if (bits[i]) begin
        ones++;
        if (ones == 5) begin
          line.push_back(1'b0);
          ones = 0;
        end
      end else begin
        ones = 0;
      end
    end
  endtask

  function automatic void rand_body(ref bit body[$], input int nbits);
    body = {};
    for (int i = 0; i < nbits; i++) begin
      // Long runs of ones exercise stuffing
      if ((i % 8) == 0 && $urandom_range(0, 3) == 0) begin
        for (int j = 0; j < 8 && i < nbits; j++, i++) body.push_back(1'b1);
        i--;
      end else begin
        body.push_back($urandom_range(0, 1));
      end
    end
  endfunction

  // kind: 0 good, 1 bad FCS, 2 abort sequence
  task automatic put_frame(input int nbits, input int kind);
    bit body[$];
    bit content[$];
    logic [15:0] crc;
    rand_body(body, nbits);
    content = body;
    if (kind == 2) begin
      // Content ends in a zero, so the abort run starts cleanly
      content[content.size()-1] = 1'b0;
      put_stuffed(content);
      repeat (7 + $urandom_range(0, 3)) line.push_back(1'b1);
    end else begin
      crc = ~fcs_of(body);
      if (kind == 1) crc[$urandom_range(0, 15)] ^= 1'b1;
      for (int i = 0; i < 16; i++) content.push_back(crc[i]);
      put_stuffed(content);
    end
    repeat ($urandom_range(1, 3)) put_flag();
  endtask

  // REFERENCE RECEIVER, bit serial
  typedef struct {
    int kind;
    bit body[$];
  } frame_t;

  frame_t ref_frames[$];
  int ref_ones = 0;
  bit ref_hunt = 1'b1;
  bit ref_data[$];

  task automatic ref_finish(input int kind);
    frame_t fr;
    fr.kind = kind;
    fr.body = {};
    for (int i = 0; i + 22 < ref_data.size(); i++) fr.body.push_back(ref_data[i]);
    ref_frames.push_back(fr);
    expect_frames();
  endtask

  task automatic ref_bit(input bit b);
    if (b) begin
      ref_ones++;
      if (ref_ones >= 7) begin
        if (!ref_hunt && ref_data.size() > 6) ref_finish(KIND_ABORT);
        ref_hunt = 1'b1;
      end else if (ref_ones < 6 && !ref_hunt) begin
        ref_data.push_back(1'b1);
      end
    end else begin
      if (ref_ones == 6) begin
        if (!ref_hunt && ref_data.size() > 6) begin
          if (ref_data.size() <= 22) begin
            ref_finish(KIND_CRC);
          end else begin
            bit body[$];
            logic [15:0] crc;
            logic [15:0] rx;
            for (int i = 0; i + 22 < ref_data.size(); i++) body.push_back(ref_data[i]);
            crc = ~fcs_of(body);
            for (int i = 0; i < 16; i++) rx[i] = ref_data[body.size()+i];
            ref_finish((rx == crc) ? KIND_GOOD : KIND_CRC);
          end
        end
        ref_hunt = 1'b0;
        ref_data = {};
      end else if (ref_ones != 5 && !ref_hunt) begin
        ref_data.push_back(1'b0);
      end
      ref_ones = 0;
    end
    if (!ref_hunt && (ref_data.size() - 22 > 8 * max_bytes)) begin
      ref_finish(KIND_LONG);
      ref_hunt = 1'b1;
    end
  endtask

  task automatic ref_resync();
    if (!ref_hunt && ref_data.size() > 6) ref_finish(KIND_ABORT);
    ref_hunt = 1'b1;
    ref_ones = 0;
  endtask

  // EXPECTED SEGMENTS
  typedef struct {
    byte unsigned data[$];
    bit f;
    bit e;
    bit abort;
    int last_bits;
    bit loose;
  } seg_t;

  seg_t exp_segs[$];
  int   exp_ev  [4];

  function automatic void pack_bytes(input bit body[$], input bit keep_partial,
                                     ref byte unsigned out[$], output int last_bits);
    int n = body.size();
    int nfull = n / 8;
    int rem = n % 8;
    out = {};
    for (int k = 0; k < nfull; k++) begin
      byte unsigned v = 0;
      for (int j = 0; j < 8; j++) if (body[8*k+j]) v[msb_first?7-j : j] = 1'b1;
      out.push_back(v);
    end
    last_bits = 0;
    if (keep_partial && rem != 0) begin
      byte unsigned v = 0;
      for (int j = 0; j < rem; j++) if (body[8*nfull+j]) v[msb_first?7-j : j] = 1'b1;
      if (!msb_first) v = v << (8 - rem);
      out.push_back(v);
      last_bits = rem;
    end
  endfunction

  task automatic expect_frames();
    while (ref_frames.size() > 0) begin
      frame_t fr = ref_frames.pop_front();
      byte unsigned bytes[$];
      int lb;
      int nseg;
      exp_ev[fr.kind]++;
      pack_bytes(fr.body, (fr.kind == KIND_GOOD) || (fr.kind == KIND_CRC), bytes, lb);
      nseg = (bytes.size() + pcm - 1) / pcm;
      if (fr.kind != KIND_GOOD && nseg < 2) continue;
      for (int s = 0; s < nseg; s++) begin
        seg_t sg;
        sg.data = {};
        for (int k = s * pcm; k < bytes.size() && k < (s + 1) * pcm; k++)
        sg.data.push_back(bytes[k]);
        sg.f = (s == 0);
        sg.e = (s == nseg - 1);
        sg.abort = sg.e && (fr.kind != KIND_GOOD);
        sg.last_bits = sg.e ? lb : 0;
        sg.loose = (fr.kind == KIND_LONG) && (s >= nseg - 2);
        exp_segs.push_back(sg);
      end
    end
  endtask

  // STIMULUS
  task automatic feed_line();
    while (line.size() >= 8) begin
      int n = $urandom_range(1, 4);
      logic [63:0] d = '0;
      int got = 0;
      for (int k = 0; k < n && line.size() >= 8; k++) begin
        byte unsigned v = 0;
        for (int i = 0; i < 8; i++) begin
          bit b = line.pop_front();
          ref_bit(b);
          if (b) v[msb_first?7-i : i] = 1'b1;
        end
        d[8*k+:8] = v;
        got++;
      end
      @(negedge clk);
      cwd_cm_valid = 1'b1;
      cwd_cm_data  = d;
      cwd_cm_count = got[3:0];
      cwd_cm_bank  = $urandom_range(0, 1);
      @(negedge clk);
      cwd_cm_valid = 1'b0;
      repeat (3 * got + $urandom_range(0, 8)) @(negedge clk);
    end
  endtask

  // SCOREBOARD
  typedef struct {
    byte unsigned data[$];
    bit f;
    bit e;
    bit abort;
    int last_bits;
  } got_seg_t;

  got_seg_t got_segs[$];

  int errors = 0;
  int segs_seen = 0;
  int ev_seen[4];
  byte unsigned cur[$];
  bit cur_f;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < 4; i++) if (hdi_ev[i]) ev_seen[i]++;
      if (hdi_valid && pkt_hdi_ready) begin
        int cnt;
        cnt = hdi_last ? int'(hdi_count) : 8;
        if (!hdi_last && hdi_count != 8) begin
          $display("ERROR count %0d on a middle word", hdi_count);
          errors++;
        end
        if (hdi_drop) begin
          $display("ERROR unexpected drop");
          errors++;
        end
        if (cur.size() == 0) cur_f = hdi_fseg;
        else if (hdi_fseg != cur_f) begin
          $display("ERROR first-segment bit changes inside a segment");
          errors++;
        end
        for (int k = 0; k < cnt; k++) cur.push_back(hdi_data[8*k+:8]);
        if (hdi_last) begin
          got_seg_t g;
          g.data = cur;
          g.f = cur_f;
          g.e = hdi_end;
          g.abort = hdi_abort;
          g.last_bits = hdi_last_bits;
          got_segs.push_back(g);
          cur = {};
        end
      end
    end
  end

  task automatic compare_all();
    while (got_segs.size() > 0 && exp_segs.size() > 0) check_seg();
  endtask

  task automatic check_seg();
    seg_t sg;
    got_seg_t g;
    bit bad = 0;
    byte unsigned cur[$];
    bit hdi_end;
    bit hdi_abort;
    int hdi_last_bits;
    bit hdi_fseg;
    segs_seen++;
    g = got_segs.pop_front();
    cur = g.data;
    hdi_end = g.e;
    hdi_abort = g.abort;
    hdi_last_bits = g.last_bits;
    hdi_fseg = g.f;
    sg = exp_segs.pop_front();
    if (hdi_fseg != sg.f) bad = 1;
    if (sg.loose) begin
      for (int k = 0; k < cur.size() && k < sg.data.size(); k++) if (cur[k] != sg.data[k]) bad = 1;
      if (sg.e != hdi_end || (sg.e && !hdi_abort)) bad = 1;
      if (!hdi_end && sg.e == 0 && cur.size() != pcm) bad = 1;
      // The overlong frame may end one segment earlier or later than the model
      if (bad && !sg.e && hdi_end && hdi_abort) begin
        bad = 0;
        while (exp_segs.size() > 0 && exp_segs[0].loose) void'(exp_segs.pop_front());
      end
    end else begin
      if (cur.size() != sg.data.size()) bad = 1;
      else foreach (cur[k]) if (cur[k] != sg.data[k]) bad = 1;
      if (hdi_end != sg.e || hdi_abort != sg.abort || hdi_last_bits != sg.last_bits) bad = 1;
    end
    if (bad) begin
      $display(
          "ERROR segment %0d: got %0d bytes F %0d end %0d abort %0d bits %0d, expected %0d bytes F %0d end %0d abort %0d bits %0d",
          segs_seen, cur.size(), hdi_fseg, hdi_end, hdi_abort, hdi_last_bits, sg.data.size(), sg.f,
          sg.e, sg.abort, sg.last_bits);
      errors++;
    end
  endtask

  always @(negedge clk) pkt_hdi_ready = ($urandom_range(1, 100) <= ready_pct);

  task automatic drain(input int cycles);
    repeat (cycles) @(negedge clk);
    expect_frames();
    compare_all();
  endtask

  // TRANSMIT SIDE
  logic        prs_cm_valid = 1'b0;
  logic        hdo_cm_ready;
  logic [63:0] prs_cm_data = '0;
  logic [ 3:0] prs_cm_count = '0;
  logic        prs_cm_first = 1'b0;
  logic        prs_cm_last = 1'b0;
  logic [30:0] prs_cm_seq = '0;
  logic        prs_cm_fseg = 1'b0;
  logic        prs_cm_end = 1'b0;
  logic        prs_cm_abort = 1'b0;
  logic [ 2:0] prs_cm_last_bits = '0;
  logic        prs_cm_cut = 1'b0;
  logic [ 1:0] prs_cm_lost = '0;
  logic        queue_idle = 1'b1;  // the input queues hold nothing beyond the shown word
  wire         prs_cm_idle = queue_idle && !prs_cm_valid;
  logic [ 7:0] hdo_byte;
  logic        bld_cm_take = 1'b0;
  logic        egr_run = 1'b1;
  logic [ 2:0] hdo_ev;
  logic [23:0] reg_reorder_wait = 24'd3000;

  cj_hdlc_egr dut_egr (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_lcfg_b0     (reg_lcfg_b0),
      .reg_lcfg_b1     (reg_lcfg_b1),
      .reg_reorder_wait(reg_reorder_wait),
      .bld_bank        (1'b0),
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
      .bld_run         (egr_run),
      .hdo_ev          (hdo_ev)
  );

  typedef struct {
    byte unsigned data[$];
    bit f;
    bit e;
    bit abort;
    int last_bits;
    int seq;
    bit cut;
  } tx_seg_t;

  typedef bit bitq_t[$];
  bitq_t tx_expect[$];
  int    tx_ev_exp[3];
  int    tx_ev_seen[3];
  int    tx_frames_ok = 0;
  int    tx_seq = 1000;
  int    take_gap = 6;
  // Frames may be lost: a decoded frame skips the expected ones before it
  bit    tx_lossy = 1'b0;
  int    tx_lost = 0;
  int    tx_sent_unseen = 0;  // frames the line made but the builder never took

  // Line decoder of the builder side, bit serial
  int    dec_ones = 0;
  bit    dec_hunt = 1'b1;
  bit    dec_data[$];

  task automatic dec_frame();
    bit body[$];
    logic [15:0] crc;
    logic [15:0] rx;
    bitq_t exp;
    for (int i = 0; i + 22 < dec_data.size(); i++) body.push_back(dec_data[i]);
    crc = ~fcs_of(body);
    for (int i = 0; i < 16; i++) rx[i] = dec_data[body.size()+i];
    if (rx != crc) begin
      $display("ERROR transmit FCS of a %0d-bit frame at %0t", body.size(), $time);
      errors++;
    end
    if (tx_expect.size() == 0) begin
      $display("ERROR unexpected transmitted frame of %0d bits", body.size());
      errors++;
      return;
    end
    if (tx_lossy) begin
      int at = -1;
      foreach (tx_expect[i]) begin
        if (tx_expect[i] == body) begin
          at = i;
          break;
        end
      end
      if (at < 0) begin
        $display("ERROR transmitted frame of %0d bits is none of those sent", body.size());
        errors++;
        return;
      end
      tx_lost += at;
      repeat (at) void'(tx_expect.pop_front());
    end
    exp = tx_expect.pop_front();
    if (exp != body) begin
      $display("ERROR transmitted frame of %0d bits, expected %0d", body.size(), exp.size());
      foreach (body[i]) begin
        if (i < exp.size() && body[i] != exp[i]) begin
          $display("  first difference at bit %0d, time %0t", i, $time);
          break;
        end
      end
      errors++;
    end else begin
      tx_frames_ok++;
    end
  endtask

  task automatic dec_bit(input bit b);
    if (b) begin
      dec_ones++;
      if (dec_ones >= 7) begin
        if (!dec_hunt) begin
          $display("ERROR abort on the transmit line");
          errors++;
        end
        dec_hunt = 1'b1;
      end else if (dec_ones < 6 && !dec_hunt) begin
        dec_data.push_back(1'b1);
      end
    end else begin
      if (dec_ones == 6) begin
        if (!dec_hunt && dec_data.size() > 6) dec_frame();
        dec_hunt = 1'b0;
        dec_data = {};
      end else if (dec_ones != 5 && !dec_hunt) begin
        dec_data.push_back(1'b0);
      end
      dec_ones = 0;
    end
  endtask

  // A reset restarts the line on a byte boundary, so the decoder hunts again
  always @(posedge clk) begin
    if (!rst_n) begin
      dec_hunt = 1'b1;
      dec_ones = 0;
    end else begin
      for (int i = 0; i < 3; i++) if (hdo_ev[i]) tx_ev_seen[i]++;
      if (bld_cm_take) begin
        for (int i = 0; i < 8; i++) dec_bit(hdo_byte[msb_first?7-i : i]);
      end
    end
  end

  bit line_stop = 1'b0;
  always @(negedge clk) bld_cm_take = !line_stop && ($urandom_range(1, take_gap) == 1);

  // INPUT STALL MONITOR
  // A segment must be taken within IN_WAIT_MAX cycles whatever the line does
  localparam int IN_WAIT_MAX = 256;
  int in_wait = 0;
  int in_wait_max = 0;
  int in_wait_all = 0;
  always @(posedge clk) begin
    if (rst_n && prs_cm_valid && !hdo_cm_ready) begin
      in_wait++;
      if (in_wait == IN_WAIT_MAX + 1) begin
        $display("ERROR input held for more than %0d cycles at sequence %0d, time %0t",
                 IN_WAIT_MAX, prs_cm_seq, $time);
        errors++;
      end
    end else begin
      in_wait = 0;
    end
    if (in_wait > in_wait_max) in_wait_max = in_wait;
    if (in_wait > in_wait_all) in_wait_all = in_wait;
  end

  task automatic make_segs(input bit body[$], ref tx_seg_t segs[$]);
    byte unsigned bytes[$];
    int lb;
    int nseg;
    pack_bytes(body, 1'b1, bytes, lb);
    nseg = (bytes.size() + pcm - 1) / pcm;
    segs = {};
    for (int s = 0; s < nseg; s++) begin
      tx_seg_t sg;
      sg.data = {};
      for (int k = s * pcm; k < bytes.size() && k < (s + 1) * pcm; k++) sg.data.push_back(bytes[k]);
      sg.f = (s == 0);
      sg.e = (s == nseg - 1);
      sg.abort = 1'b0;
      sg.last_bits = sg.e ? lb : 0;
      sg.seq = tx_seq + s;
      segs.push_back(sg);
    end
    tx_seq += nseg;
  endtask

  task automatic send_seg(input tx_seg_t sg);
    send_seg_now(sg);
    repeat ($urandom_range(0, 30)) @(negedge clk);
  endtask

  task automatic send_seg_now(input tx_seg_t sg);
    int nw = (sg.data.size() + 7) / 8;
    if (sg.cut) begin
      send_cut_now(sg);
      return;
    end
    for (int w = 0; w < nw; w++) begin
      logic [63:0] d = '0;
      int cnt = 0;
      for (int k = 0; k < 8 && 8 * w + k < sg.data.size(); k++) begin
        d[8*k+:8] = sg.data[8*w+k];
        cnt++;
      end
      prs_cm_valid = 1'b1;
      prs_cm_data = d;
      prs_cm_count = cnt[3:0];
      prs_cm_first = (w == 0);
      prs_cm_last = (w == nw - 1);
      prs_cm_seq = sg.seq[30:0];
      prs_cm_fseg = sg.f;
      prs_cm_end = sg.e;
      prs_cm_abort = sg.abort;
      prs_cm_last_bits = sg.last_bits[2:0];
      do @(negedge clk); while (!hdo_cm_ready_q);
    end
    prs_cm_valid = 1'b0;
  endtask

  // A cut segment is its header alone, one word of no bytes with the payload
  // length in the data
  task automatic send_cut_now(input tx_seg_t sg);
    prs_cm_valid = 1'b1;
    prs_cm_data = 64'(sg.data.size());
    prs_cm_count = 4'd0;
    prs_cm_first = 1'b1;
    prs_cm_last = 1'b1;
    prs_cm_seq = sg.seq[30:0];
    prs_cm_fseg = sg.f;
    prs_cm_end = sg.e;
    prs_cm_abort = sg.abort;
    prs_cm_last_bits = sg.last_bits[2:0];
    prs_cm_cut = 1'b1;
    do @(negedge clk); while (!hdo_cm_ready_q);
    prs_cm_valid = 1'b0;
    prs_cm_cut   = 1'b0;
  endtask

  // Ready sampled at the clock edge the word was taken on
  bit hdo_cm_ready_q;
  always @(posedge clk) hdo_cm_ready_q <= prs_cm_valid && hdo_cm_ready;

  // mode: 0 in order, 1 swap two segments, 2 duplicate, 3 lose a middle
  // segment, 4 abort, 5 lose the last segment
  task automatic tx_frame(input int nbits, input int mode_in, input bit next_lost);
    int mode = mode_in;
    bit body[$];
    tx_seg_t segs[$];
    rand_body(body, nbits);
    make_segs(body, segs);
    if ((mode == 1 || mode == 5) && segs.size() < 2) mode = 0;
    if (mode == 3 && segs.size() < 3) mode = 0;
    case (mode)
      1:
      if (segs.size() > 1) begin
        tx_seg_t t = segs[0];
        segs[0] = segs[1];
        segs[1] = t;
      end
      2: begin
        segs.insert(1, segs[0]);
        tx_ev_exp[2]++;
      end
      3: segs.delete(1);
      4: segs[segs.size()-1].abort = 1'b1;
      5: segs.delete(segs.size() - 1);
      default: ;
    endcase
    if (mode < 3 && !next_lost) tx_expect.push_back(body);
    if (mode >= 3) tx_ev_exp[1]++;
    foreach (segs[i]) send_seg(segs[i]);
    if (mode == 3) repeat (int'(reg_reorder_wait) + 200) @(negedge clk);
  endtask

  // Two frames whose segments arrive in the given order, both expected whole
  task automatic tx_pair(input int nbits_first, input int nbits_second, input int order[$]);
    bit body_first[$];
    bit body_second[$];
    tx_seg_t segs_first[$];
    tx_seg_t segs_second[$];
    tx_seg_t segs[$];
    rand_body(body_first, nbits_first);
    make_segs(body_first, segs_first);
    rand_body(body_second, nbits_second);
    make_segs(body_second, segs_second);
    segs = {segs_first, segs_second};
    tx_expect.push_back(body_first);
    tx_expect.push_back(body_second);
    foreach (order[i]) send_seg(segs[order[i]]);
  endtask

  // Frames whose segments arrive at a steady body rate, some of them late.
  // Segment i is due when the bytes before it have arrived at bytes_per_kcycle,
  // plus late_cycles for the listed segments, and segments go in due order.
  task automatic paced_send(input int sizes[$], input int bytes_per_kcycle, input int late[$],
                            input int late_cycles);
    tx_seg_t segs[$];
    longint due[$];
    longint start = longint'($time / 2);
    longint bytes = 0;
    foreach (sizes[i]) begin
      bit body[$];
      tx_seg_t fs[$];
      rand_body(body, 8 * sizes[i]);
      make_segs(body, fs);
      tx_expect.push_back(body);
      foreach (fs[k]) begin
        bytes += fs[k].data.size();
        segs.push_back(fs[k]);
        due.push_back(start + bytes * 1000 / bytes_per_kcycle);
      end
    end
    foreach (late[i]) due[late[i]] += late_cycles;
    while (segs.size() > 0) begin
      int pick = 0;
      foreach (due[i]) if (due[i] < due[pick]) pick = i;
      while (longint'($time / 2) < due[pick]) @(negedge clk);
      send_seg_now(segs[pick]);
      segs.delete(pick);
      due.delete(pick);
    end
  endtask

  // Several frames as one pool of segments, sent in a chosen order
  tx_seg_t pool[$];
  bitq_t pool_body[$];

  task automatic pool_add(input int nbits);
    bit body[$];
    tx_seg_t segs[$];
    rand_body(body, nbits);
    make_segs(body, segs);
    pool_body.push_back(body);
    foreach (segs[i]) pool.push_back(segs[i]);
  endtask

  task automatic pool_send(input int order[$]);
    foreach (order[i]) send_seg(pool[order[i]]);
  endtask

  task automatic pool_expect(input int frames[$]);
    foreach (frames[i]) tx_expect.push_back(pool_body[frames[i]]);
  endtask

  task automatic pool_clear();
    pool = {};
    pool_body = {};
  endtask

  task automatic pulse_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
  endtask

  task automatic tx_wait_idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Closes the frame in flight before a configuration change
  task automatic flush_line();
    repeat (2) put_flag();
    feed_line();
    drain(600);
  endtask

  // PHASES
  task automatic run_random(input int frames);
    for (int f = 0; f < frames; f++) begin
      automatic int r = $urandom_range(0, 9);
      int kind = (r < 7) ? 0 : (r < 9) ? 1 : 2;
      int nbits = 8 * $urandom_range(
          1, 300
      ) + (($urandom_range(
          0, 2
      ) == 0) ? $urandom_range(
          1, 7
      ) : 0);
      put_frame(nbits, kind);
      feed_line();
      expect_frames();
    end
  endtask

  // SINGLE CASES
  // Frames sent with the line stopped until the queue is full
  task automatic fill_queue();
    int sent = 0;
    while (!dut_egr.dq_full && sent < 40) begin
      tx_frame(64, 0, 0);
      tx_wait_idle(20);
      sent++;
    end
  endtask

  // Line stopped from the start, as before the egress timeline starts. Once
  // the queue and the window are full, every later one-segment frame is
  // discarded and counted at once. Two discards ahead of a stored frame
  // count twice, and the stored frame is sent.
  task automatic case_discard_stopped();
    set_cfg(1'b0, 64, 2000);
    line_stop = 1'b1;
    fill_queue();
    for (int i = 0; i < 32; i++) tx_frame(64, 0, 0);
    for (int i = 0; i < 36; i++) begin
      tx_frame(64, 0, 1);
      tx_ev_exp[1]++;
    end
    tx_wait_idle(200);
    if (tx_ev_seen[1] != 36) begin
      $display("ERROR %0d of 36 discarded frames counted while the line was stopped",
               tx_ev_seen[1]);
      errors++;
    end
    line_stop = 1'b0;
    tx_wait_idle(12000);
    for (int i = 0; i < 4; i++) tx_frame(64, 0, 0);
    tx_wait_idle(2000);

    line_stop = 1'b1;
    fill_queue();
    for (int i = 0; i < 32; i++) tx_frame(64, 0, 0);
    for (int i = 0; i < 2; i++) begin
      tx_frame(64, 0, 1);
      tx_ev_exp[1]++;
    end
    tx_wait_idle(200);
    line_stop = 1'b0;
    tx_wait_idle(12000);
    tx_frame(64, 0, 0);
    tx_wait_idle(int'(reg_reorder_wait) + 4000);
  endtask

  // One count per lost frame. After a reset 500 F, 501 and 502 E arrive as
  // 501, 500, 502. Then a frame of six segments holds only its first and
  // third when the reorder time ends, and of the next frame only the last
  // segment arrives, after the drop.
  task automatic case_reasm_once();
    set_cfg(1'b0, 64, 2000);
    pulse_reset();
    pool_clear();
    pool_add(8 * 150);
    pool_add(8 * 40);
    pool_expect('{1});
    tx_ev_exp[1]++;
    pool_send('{1, 0, 2, 3});
    tx_wait_idle(int'(reg_reorder_wait) + 2000);
    if (tx_ev_seen[1] != tx_ev_exp[1]) begin
      $display("ERROR frame overtaken after a reset counted %0d times", tx_ev_seen[1]);
      errors++;
    end

    pool_clear();
    pool_add(8 * 330);
    pool_add(8 * 100);
    pool_add(8 * 40);
    pool_expect('{2});
    tx_ev_exp[1] += 2;
    pool_send('{0, 2});
    tx_wait_idle(int'(reg_reorder_wait) + 500);
    pool_send('{7, 8});
    tx_wait_idle(4000);
    if (tx_ev_seen[1] != tx_ev_exp[1]) begin
      $display("ERROR %0d counts for two frames lost across a drop",
               tx_ev_seen[1] - tx_ev_exp[1] + 2);
      errors++;
    end
  endtask

  // The last segment of a three-segment frame is discarded for a full queue.
  // Once the line runs, that frame is dropped as soon as it is the head, so
  // the frame behind it goes out well inside the reorder time.
  task automatic case_discard_head();
    int start;
    set_cfg(1'b0, 64, 2000);
    reg_reorder_wait = 24'd40000;
    line_stop = 1'b1;
    fill_queue();
    for (int i = 0; i < 30; i++) tx_frame(64, 0, 0);
    pool_clear();
    pool_add(8 * 150);
    pool_add(8 * 40);
    pool_send('{0, 1, 2});
    tx_ev_exp[1]++;
    tx_wait_idle(200);
    take_gap = 5;
    line_stop = 1'b0;
    start = $time / 2;
    tx_wait_idle(2000);
    pool_send('{3});
    pool_expect('{1});
    tx_wait_idle(15000);
    if (tx_expect.size() != 0) begin
      $display(
          "ERROR %0d frames not sent %0d cycles after the line started under a reorder time of %0d",
          tx_expect.size(), $time / 2 - start, reg_reorder_wait);
      errors++;
    end
    tx_wait_idle(int'(reg_reorder_wait) + 4000);
    reg_reorder_wait = 24'd3000;
    take_gap = 6;
  endtask

  // Egress stops with frames queued, one on the line, three complete ones in
  // the window and a partial one. Each counts once, and after the restart
  // reassembly waits for a first segment.
  task automatic case_egress_stop();
    int sent = 0;
    set_cfg(1'b0, 64, 2000);
    line_stop = 1'b1;
    while (!dut_egr.dq_full && sent < 40) begin
      tx_frame(64, 0, 1);
      tx_wait_idle(20);
      sent++;
    end
    repeat (3) tx_frame(64, 0, 1);
    sent += 3;
    pool_clear();
    pool_add(8 * 150);
    pool_send('{0, 1});
    sent++;
    tx_wait_idle(200);
    // Frames already made into line bytes count as sent and are lost unseen
    tx_sent_unseen = tx_ev_seen[0];
    tx_ev_exp[1] += sent - tx_sent_unseen;
    $display("egress stopped with %0d frames held, %0d of them in line bytes", sent,
             tx_sent_unseen);
    egr_run = 1'b0;
    tx_wait_idle(500);
    if (tx_ev_seen[1] != sent - tx_sent_unseen) begin
      $display("ERROR %0d of %0d held frames counted at the egress stop", tx_ev_seen[1],
               sent - tx_sent_unseen);
      errors++;
    end
    egr_run   = 1'b1;
    line_stop = 1'b0;
    tx_wait_idle(2000);
    tx_seq += 20;
    tx_frame(8 * 100, 0, 0);
    tx_frame(8 * 30 + 3, 1, 0);
    tx_wait_idle(6000);
  endtask

  // Frames come in order faster than the line sends them, so segments meet
  // a full queue while the line frees entries at random cycles. Every frame
  // is sent whole or counted once.
  task automatic case_queue_race();
    set_cfg(1'b0, 64, 2000);
    tx_lossy = 1'b1;
    take_gap = 9;
    for (int i = 0; i < 300; i++) begin
      tx_frame(8 * $urandom_range(1, 20), 0, 0);
      if ($urandom_range(0, 9) == 0) tx_frame(8 * $urandom_range(65, 150), 0, 0);
    end
    take_gap = 5;
    tx_wait_idle(int'(reg_reorder_wait) + 30000);
    tx_lost += tx_expect.size();
    tx_expect = {};
    tx_ev_exp[1] = tx_lost;
    $display("%0d frames sent whole, %0d lost", tx_frames_ok, tx_lost);
    if (tx_lost == 0) begin
      $display("ERROR no frame met a full queue");
      errors++;
    end
  endtask

  // Segments cut at the input queue. A cut middle segment loses its frame
  // once, a cut repeat counts as a repeat, a cut first segment after a reset
  // counts once with the rest of its run, a cut segment beyond the window
  // counts its own frame and the incomplete head, and segments lost at the
  // queue count one each. A cut segment never waits at the input.
  task automatic case_cut();
    set_cfg(1'b0, 64, 2000);
    in_wait_max = 0;

    pool_clear();
    pool_add(8 * 150);
    pool_add(8 * 40);
    pool[1].cut = 1'b1;
    pool_expect('{1});
    tx_ev_exp[1]++;
    pool_send('{0, 1, 2, 3});
    tx_wait_idle(2000);
    if (tx_ev_seen[1] != tx_ev_exp[1] || tx_expect.size() != 0) begin
      $display("ERROR cut middle segment: %0d counts, %0d frames not sent", tx_ev_seen[1],
               tx_expect.size());
      errors++;
    end

    pool_clear();
    pool_add(8 * 100);
    pool_expect('{0});
    pool_send('{0, 1});
    tx_wait_idle(1000);
    pool[0].cut = 1'b1;
    tx_ev_exp[2]++;
    pool_send('{0});
    tx_wait_idle(200);

    pulse_reset();
    pool_clear();
    pool_add(8 * 150);
    pool_add(8 * 20);
    pool[0].cut = 1'b1;
    pool_expect('{1});
    tx_ev_exp[1]++;
    pool_send('{0, 1, 2, 3});
    tx_wait_idle(2000);

    pool_clear();
    pool_add(8 * 150);
    pool_send('{0, 2});
    tx_seq += 40;
    pool_add(8 * 30);
    pool[3].cut = 1'b1;
    tx_ev_exp[1] += 2;
    pool_send('{3});
    tx_wait_idle(2000);
    if (tx_ev_seen[1] != tx_ev_exp[1]) begin
      $display("ERROR cut segment beyond the window: %0d counts, expected %0d", tx_ev_seen[1],
               tx_ev_exp[1]);
      errors++;
    end
    tx_frame(8 * 70 + 1, 0, 0);
    tx_wait_idle(2000);

    @(negedge clk);
    prs_cm_lost = 2'b11;
    @(negedge clk);
    prs_cm_lost = 2'b01;
    @(negedge clk);
    prs_cm_lost = 2'b10;
    @(negedge clk);
    prs_cm_lost = 2'b00;
    tx_ev_exp[1] += 4;
    tx_wait_idle(200);

    // Losses on both ports in the cycles around a counted cut segment
    pool_clear();
    pool_add(8 * 150);
    pool[1].cut = 1'b1;
    pool_send('{0});
    tx_wait_idle(100);
    fork
      pool_send('{1});
      begin
        repeat (12) begin
          prs_cm_lost = 2'b11;
          @(negedge clk);
        end
        prs_cm_lost = 2'b00;
      end
    join
    pool_send('{2});
    tx_ev_exp[1] += 1 + 24;
    tx_wait_idle(300);
    if (tx_ev_seen[1] != tx_ev_exp[1]) begin
      $display("ERROR %0d counts for 24 losses and a cut segment, expected %0d",
               tx_ev_seen[1] - tx_ev_exp[1] + 25, 25);
      errors++;
    end

    // A cut middle segment of a wrong length is not stored, and its frame is
    // counted when the reorder time ends
    pool_clear();
    pool_add(8 * 150);
    pool_add(8 * 20);
    pool[1].cut  = 1'b1;
    pool[1].data = pool[1].data[0:39];
    pool_send('{0, 1, 2});
    tx_wait_idle(int'(reg_reorder_wait) / 2);
    if (tx_ev_seen[1] != tx_ev_exp[1]) begin
      $display("ERROR cut segment of a wrong length counted before the reorder time");
      errors++;
    end
    tx_ev_exp[1]++;
    pool_expect('{1});
    pool_send('{3});
    tx_wait_idle(int'(reg_reorder_wait) + 2000);

    // Egress stops with a frame held and segments still queued. The queued
    // continuation of the held frame is not counted again, a whole frame
    // queued behind it is discarded and counted, and neither reaches the
    // line after the restart.
    pool_clear();
    pool_add(8 * 150);
    pool_add(8 * 30);
    pool_send('{0});
    tx_wait_idle(2000);
    line_stop = 1'b1;
    tx_wait_idle(20);
    queue_idle = 1'b0;
    egr_run = 1'b0;
    tx_ev_exp[1] += 2;
    pool_send('{1, 2, 3});
    tx_wait_idle(200);
    if (tx_ev_seen[1] != tx_ev_exp[1]) begin
      $display("ERROR egress stop with queued segments: %0d counts, expected %0d", tx_ev_seen[1],
               tx_ev_exp[1]);
      errors++;
    end
    queue_idle = 1'b1;
    tx_wait_idle(20);
    // The line restarts on a byte boundary after what it had cut, which a
    // receiver drops as a short frame, so the decoder hunts again
    dec_hunt  = 1'b1;
    egr_run   = 1'b1;
    line_stop = 1'b0;
    tx_wait_idle(200);
    tx_frame(8 * 90 + 2, 0, 0);
    tx_wait_idle(3000);
    if (in_wait_max > 16) begin
      $display("ERROR a cut segment or its neighbours waited %0d cycles at the input", in_wait_max);
      errors++;
    end
  endtask

  task automatic run_case(input string name);
    case (name)
      "cut": case_cut();
      "egress_stop": case_egress_stop();
      "queue_race": case_queue_race();
      "discard_stopped": case_discard_stopped();
      "reasm_once": case_reasm_once();
      "discard_head": case_discard_head();
      default: begin
        $display("ERROR unknown case %s", name);
        errors++;
      end
    endcase
  endtask

  initial begin
    int seed = 7;
    string case_name = "";
    void'($urandom(seed));
    void'($value$plusargs("CASE=%s", case_name));
    set_cfg(1'b0, 64, 2000);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    if (case_name != "") begin
      run_case(case_name);
    end else begin

      // Idle flags, then the three-packet frame ending off a byte boundary
      repeat (4) put_flag();
      put_frame(150 * 8 + 3, 0);
      repeat (2) put_flag();
      feed_line();
      repeat (200) @(negedge clk);
      if (exp_segs.size() != 3 || got_segs.size() != 3) begin
        $display("ERROR three-packet frame gave %0d segments, model %0d", got_segs.size(),
                 exp_segs.size());
        errors++;
      end
      drain(1);

      // Random frames, LSB first, with backpressure
      ready_pct = 70;
      run_random(60);
      flush_line();

      // MSB first and a segment size off the word grid
      set_cfg(1'b1, 100, 2000);
      repeat (3) put_flag();
      run_random(60);
      drain(400);

      // Short frames and runts
      for (int n = 1; n <= 24; n++) begin
        put_frame(n, 0);
        feed_line();
      end
      for (int n = 0; n < 6; n++) begin
        bit b[$];
        for (int i = 0; i < n; i++) line.push_back(1'b0);
        put_flag();
      end
      flush_line();

      // Overlong frames
      set_cfg(1'b0, 64, 200);
      ready_pct = 100;
      put_frame(8 * 250, 0);
      put_frame(8 * 200, 0);
      put_frame(8 * 201 + 1, 0);
      put_frame(8 * 100 + 5, 0);
      flush_line();

      // Resync inside a frame
      set_cfg(1'b0, 64, 2000);
      put_frame(8 * 180, 0);
      begin
        bit keep[$];
        repeat (900) keep.push_back(line.pop_front());
        line = keep;
      end
      feed_line();
      drain(300);
      @(negedge clk);
      trk_resync = 1'b1;
      ref_resync();
      @(negedge clk);
      trk_resync = 1'b0;
      repeat (2) put_flag();
      put_frame(8 * 70 + 2, 0);
      repeat (2) put_flag();
      feed_line();
      drain(400);

      // Transmit side: reassembly and line
      set_cfg(1'b0, 64, 2000);
      tx_frame(8 * 150 + 3, 0, 0);
      tx_frame(8 * 20 + 1, 0, 0);

      // Segments of the next frame overtake a middle or last segment
      tx_pair(8 * 150 + 3, 8 * 40, '{0, 2, 3, 1});
      tx_pair(8 * 150 + 3, 8 * 40, '{0, 1, 3, 2});
      tx_pair(8 * 150 + 3, 8 * 100, '{0, 2, 3, 4, 1});
      for (int f = 0; f < 30; f++) begin
        automatic int r = $urandom_range(0, 9);
        automatic int mode = (r < 5) ? 0 : (r < 7) ? 1 : (r < 8) ? 2 : (r < 9) ? 3 : 4;
        tx_frame(8 * $urandom_range(1, 300) + $urandom_range(0, 7), mode, 0);
      end
      tx_frame(8 * 200, 5, 0);
      tx_frame(8 * 130, 0, 0);
      tx_frame(8 * 90 + 6, 0, 0);
      tx_wait_idle(60000);

      // Third and fourth frames overtake the second segment of the first
      pool_clear();
      pool_add(8 * 100);
      pool_add(8 * 20);
      pool_add(8 * 30);
      pool_add(8 * 10);
      pool_expect('{0, 1, 2, 3});
      pool_send('{0, 2, 3, 4, 1});
      tx_wait_idle(8000);

      // Lost middle segment: the next frame keeps its own places
      pool_clear();
      pool_add(8 * 150);
      pool_add(8 * 70);
      pool_expect('{1});
      tx_ev_exp[1]++;
      pool_send('{0, 2, 3, 4});
      tx_wait_idle(int'(reg_reorder_wait) + 4000);

      // Lost middle segment, and the next first segment comes after the drop
      pool_clear();
      pool_add(8 * 150);
      pool_add(8 * 70);
      pool_expect('{1});
      tx_ev_exp[1]++;
      pool_send('{0, 2, 4});
      tx_wait_idle(int'(reg_reorder_wait) + 200);
      pool_send('{3});
      tx_wait_idle(4000);

      // Segment of a frame without its first segment is never sent
      pool_clear();
      pool_add(8 * 150);
      pool_add(8 * 40);
      pool.delete(0);
      pool_expect('{1});
      tx_ev_exp[1] += 1;
      pool_send('{0, 1, 2});
      tx_wait_idle(int'(reg_reorder_wait) + 4000);

      // Forty numbers skipped into an idle window
      tx_seq += 40;
      tx_frame(8 * 50, 0, 0);
      tx_wait_idle(4000);

      // Late frame overtaken while the line holds most of the ring
      // Ten long frames on a slow line leave room for five places of 256 bytes,
      // so the first segment of the frame after the late one finds no place in
      // an empty window. The empty window is dropped and counted, that segment
      // becomes the head, and the late segments come in as repeats.
      set_cfg(1'b0, 256, 2000);
      take_gap = 200;
      pool_clear();
      for (int i = 0; i < 10; i++) pool_add(8 * 1500);
      pool_add(8 * 1100);
      pool_add(8 * 100);
      pool_expect('{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 11});
      tx_ev_exp[1]++;
      tx_ev_exp[2] += 5;
      begin
        int order[$];
        for (int i = 0; i < 60; i++) order.push_back(i);
        order.push_back(65);
        for (int i = 60; i < 65; i++) order.push_back(i);
        pool_send(order);
      end
      take_gap = 5;
      tx_wait_idle(80000);
      take_gap = 6;
      set_cfg(1'b0, 64, 2000);

      // Far-end restart far below the head, then within the repeat range
      tx_seq -= 5000;
      tx_frame(8 * 50 + 3, 0, 0);
      tx_wait_idle(4000);
      begin
        automatic int head = tx_seq;
        tx_seq -= 100;
        tx_ev_exp[2]++;
        tx_frame(8 * 20, 0, 1);
        tx_seq = head;
      end
      tx_frame(8 * 60, 0, 0);
      tx_wait_idle(4000);

      // Frames of exactly 32 and 33 segments
      // The 33rd segment forces the drop of the other 32 and then follows the
      // dropped run, so the frame counts once
      tx_frame(8 * 32 * 64, 0, 0);
      tx_wait_idle(30000);
      tx_ev_exp[1] += 1;
      tx_frame(8 * 33 * 64, 0, 1);
      tx_frame(8 * 40, 0, 0);
      tx_wait_idle(30000);

      // Reset between the first and second segments of a frame
      pool_clear();
      pool_add(8 * 150);
      pool_add(8 * 30);
      pool_expect('{1});
      pool_send('{0});
      tx_wait_idle(200);
      pulse_reset();
      // The two tail segments are one run, counted once
      tx_ev_exp[1] += 1;
      pool_send('{1, 2, 3});
      tx_wait_idle(4000);

      // Frame across the sequence number wrap
      tx_seq = 32'h7FFF_FFFE;
      tx_frame(8 * 150 + 5, 0, 0);
      tx_frame(8 * 30, 1, 0);
      tx_wait_idle(6000);
      set_cfg(1'b1, 100, 2000);
      for (int f = 0; f < 20; f++) begin
        automatic int r = $urandom_range(0, 9);
        automatic int mode = (r < 6) ? 0 : (r < 8) ? 1 : 2;
        tx_frame(8 * $urandom_range(1, 300) + $urandom_range(0, 7), mode, 0);
      end
      tx_frame(8 * 300, 0, 0);
      tx_wait_idle(30000);

      // Line stopped with 32 frames queued and a complete frame at the head
      // A segment 32 numbers ahead is lost at once instead of holding the input
      // until the line starts its next frame. The frames before it are sent,
      // and its own frame is dropped and counted once when the head reaches it.
      set_cfg(1'b0, 64, 2000);
      line_stop = 1'b1;
      begin
        int sent = 0;
        int lost_seq;
        int resume;
        while (!dut_egr.dq_full && sent < 40) begin
          tx_frame(64, 0, 0);
          sent++;
        end
        tx_frame(64, 0, 0);
        tx_wait_idle(20);
        $display("line stopped after %0d frames", sent + 1);
        in_wait_max = 0;
        resume = tx_seq;
        lost_seq = tx_seq + 31;
        tx_seq = lost_seq;
        fork
          begin
            tx_wait_idle(5000);
            line_stop = 1'b0;
          end
        join_none
        tx_frame(64, 0, 1);
        $display("segment %0d ahead of a full line queue taken after %0d cycles",
                 lost_seq - resume + 1, in_wait_max);
        wait (!line_stop);
        take_gap = 5;
        tx_wait_idle(3000);
        tx_seq = resume;
        for (int i = 0; i < 31; i++) tx_frame(64, 0, 0);
        tx_seq = lost_seq + 1;
        tx_ev_exp[1]++;
        tx_frame(64, 0, 0);
        tx_wait_idle(int'(reg_reorder_wait) + 4000);
        take_gap = 6;
      end

      // Forty microseconds of delay near the line's own limit
      // The line makes two bits a cycle, so the builder takes one byte in five
      // cycles here and the segments come at 0.17 bytes a cycle. One segment
      // is 23000 cycles late under a reorder time of 24000, the frames behind
      // it take 8 KB of places, and none is lost.
      set_cfg(1'b0, 1024, 2000);
      take_gap = 5;
      reg_reorder_wait = 24'd24000;
      begin
        int sizes[$];
        repeat (12) sizes.push_back(2000);
        paced_send(sizes, 170, '{3}, 23000);
      end
      tx_wait_idle(40000);

      // The scm_fast frames at its rate of about 0.1 bytes a cycle
      set_cfg(1'b0, 256, 2000);
      take_gap = 10;
      paced_send('{64, 1500, 200, 999, 65, 1200, 128, 1499, 777, 64}, 90, '{2}, 23000);
      tx_wait_idle(80000);
      take_gap = 6;
      reg_reorder_wait = 24'd3000;
    end
    tx_ev_exp[0] = tx_frames_ok + tx_sent_unseen;
    if (tx_expect.size() != 0) begin
      $display("ERROR %0d transmitted frames missing", tx_expect.size());
      errors++;
    end
    for (int i = 0; i < 3; i++) begin
      if (tx_ev_seen[i] != tx_ev_exp[i]) begin
        $display("ERROR transmit event %0d counted %0d, expected %0d", i, tx_ev_seen[i],
                 tx_ev_exp[i]);
        errors++;
      end
    end
    $display("transmit frames %0d, events sent %0d reassembly %0d duplicate %0d", tx_frames_ok,
             tx_ev_seen[0], tx_ev_seen[1], tx_ev_seen[2]);
    $display("longest input wait %0d cycles", in_wait_all);
    if (exp_segs.size() != 0 || got_segs.size() != 0) begin
      $display("ERROR %0d segments missing, %0d extra", exp_segs.size(), got_segs.size());
      foreach (got_segs[i]) begin
        $display("  extra: %0d bytes end %0d abort %0d bits %0d", got_segs[i].data.size(),
                 got_segs[i].e, got_segs[i].abort, got_segs[i].last_bits);
      end
      errors++;
    end
    for (int i = 0; i < 4; i++) begin
      if (ev_seen[i] != exp_ev[i]) begin
        $display("ERROR event %0d counted %0d, expected %0d", i, ev_seen[i], exp_ev[i]);
        errors++;
      end
    end
    $display("segments %0d, events good %0d crc %0d abort %0d long %0d", segs_seen, ev_seen[0],
             ev_seen[1], ev_seen[2], ev_seen[3]);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
