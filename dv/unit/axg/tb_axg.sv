// Unit testbench of the AxC gather against a bit-level container model

module tb_axg;

  localparam int NC = 32;
  localparam int CPB = 150;  // core cycles per basic frame, rounded
  localparam int POS_MOD = 157286400;  // 4096 * 150 * 256 positions

  // ADDRESSES, word offsets in the link window
  localparam int A_AXC = 'h800 / 4;
  localparam int A_MASK = 'hC00 / 4;

  logic          clk = 0;
  logic          rst_n = 0;
  logic [1023:0] lcfg_b0 = '0;
  logic [1023:0] lcfg_b1 = '0;
  logic          tbl_we = 0;
  logic          tbl_re = 0;
  logic [   1:0] tbl_link = 0;
  logic [  11:0] tbl_addr = 0;
  logic [  31:0] tbl_wdata = 0;
  logic          tbl_bank = 0;
  wire  [  31:0] tbl_rdata;
  logic          iq_valid = 0;
  logic [  63:0] iq_data = 0;
  logic [   7:0] iq_mask = 0;
  logic          iq_sof = 0;
  logic [   2:0] iq_sof_lane = 0;
  logic [  27:0] iq_pos = 0;
  logic          iq_bank = 0;
  logic          resync = 0;
  wire           axg_valid;
  logic          axg_ready = 1;
  wire  [   4:0] axg_flow;
  wire  [  63:0] axg_data;
  wire  [   3:0] axg_count;
  wire           axg_last;
  wire           axg_drop;
  wire  [  27:0] axg_pos;
  wire           axg_bank;
  wire  [   8:0] axg_next_close;

  always #1 clk = ~clk;

  cj_axc_gather #(
      .LINK(1)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_lcfg_b0    (lcfg_b0),
      .reg_lcfg_b1    (lcfg_b1),
      .reg_tbl_we     (tbl_we),
      .reg_tbl_re     (tbl_re),
      .reg_tbl_link   (tbl_link),
      .reg_tbl_addr   (tbl_addr),
      .reg_tbl_wdata  (tbl_wdata),
      .reg_tbl_bank   (tbl_bank),
      .axg_tbl_rdata  (tbl_rdata),
      .trk_iq_valid   (iq_valid),
      .trk_iq_data    (iq_data),
      .trk_iq_mask    (iq_mask),
      .trk_iq_sof     (iq_sof),
      .trk_iq_sof_lane(iq_sof_lane),
      .trk_iq_pos     (iq_pos),
      .trk_iq_bank    (iq_bank),
      .trk_resync     (resync),
      .axg_valid      (axg_valid),
      .pkt_axg_ready  (axg_ready),
      .axg_flow       (axg_flow),
      .axg_data       (axg_data),
      .axg_count      (axg_count),
      .axg_last       (axg_last),
      .axg_drop       (axg_drop),
      .axg_pos        (axg_pos),
      .axg_bank       (axg_bank),
      .axg_next_close (axg_next_close)
  );

  // CONFIGURATION MODEL
  typedef struct {
    bit         en;
    bit         m3;
    int         first;
    int         nc;
    int         phase;
    int         klog2;
    int         nst;
    int sample;
    bit [255:0] mask;
  } cont_t;

  typedef struct {
    bit    ing;
    int    cwb;
    int    bbytes;
    int    nbf;
    cont_t c[NC];
  } bank_t;

  bank_t cfg[2];

  class Pkt;
    byte unsigned b[$];
    int pos;
    bit bank;
    bit drop;
  endclass

  // Packets as they left the gather, for checks that do not use the model
  typedef struct {
    int pos;
    bit bank;
    bit drop;
    int nbytes;
  } rx_t;

  rx_t rxlog[NC][$];

  Pkt expq[NC][$];
  Pkt curq[NC];
  bit cbits[NC][$];
  bit copen[NC];
  int cpos[NC];
  bit cbank[NC];
  int errors = 0;
  int checked = 0;
  int words = 0;
  int origin = 0;  // X 0 of the hyperframe where the count n starts
  int last_bank = -1;
  int exp_drops[NC];

  // BEAT STREAM
  typedef struct {
    byte unsigned v;
    bit iq;
    bit sof;
    int pos;
    bit bank;
  } sbyte_t;

  sbyte_t stream[$];

  // TABLE BUS
  task automatic tbl_write(input int addr, input bit [31:0] data, input bit bank);
    @(negedge clk);
    tbl_we    = 1;
    tbl_link  = 1;
    tbl_addr  = addr[11:0];
    tbl_wdata = data;
    tbl_bank  = bank;
    @(negedge clk);
    tbl_we = 0;
  endtask

  task automatic tbl_check(input int addr, input bit [31:0] exp, input bit bank);
    @(negedge clk);
    tbl_re   = 1;
    tbl_link = 1;
    tbl_addr = addr[11:0];
    tbl_bank = bank;
    @(negedge clk);
    tbl_re = 0;
    if (tbl_rdata !== 32'd0) begin
      $display("ERROR read data early at %0h", addr);
      errors++;
    end
    @(negedge clk);
    if (tbl_rdata !== 32'd0) begin
      $display("ERROR read data early at %0h", addr);
      errors++;
    end
    @(negedge clk);
    if (tbl_rdata !== exp) begin
      $display("ERROR readback %0h: %08h, expected %08h", addr, tbl_rdata, exp);
      errors++;
    end
    @(negedge clk);
    if (tbl_rdata !== 32'd0) begin
      $display("ERROR read data held at %0h", addr);
      errors++;
    end
  endtask

  function automatic bit [31:0] word_of(input cont_t c, input int w);
    bit [31:0] r = 0;
    case (w)
      0: begin
        r[0]     = c.en;
        r[1]     = c.m3;
        r[27:16] = c.first[11:0];
      end
      1: begin
        r[11:0]  = c.nc[11:0];
        r[23:16] = c.phase[7:0];
      end
      2: begin
        r[3:0]   = c.klog2[3:0];
        r[27:16] = c.nst[11:0];
      end
      default: r[5:0] = c.sample[5:0];
    endcase
    return r;
  endfunction

  task automatic program_bank(input int b, input bit masks = 1);
    for (int c = 0; c < NC; c++) begin
      for (int w = 0; w < 4; w++) tbl_write(A_AXC + 4 * c + w, word_of(cfg[b].c[c], w), b[0]);
      if (masks) begin
        for (int w = 0; w < 8; w++) begin
          tbl_write(A_MASK + 8 * c + w, cfg[b].c[c].mask[32*w+:32], b[0]);
        end
      end
    end
    if (b == 0) begin
      lcfg_b0[0] = cfg[b].ing;
      lcfg_b0[44:40] = cfg[b].cwb[4:0];
      lcfg_b0[34:32] = 3'(cfg[b].bbytes - 1);
      lcfg_b0[71:64] = 8'(cfg[b].nbf - 1);
    end else begin
      lcfg_b1[0] = cfg[b].ing;
      lcfg_b1[44:40] = cfg[b].cwb[4:0];
      lcfg_b1[34:32] = 3'(cfg[b].bbytes - 1);
      lcfg_b1[71:64] = 8'(cfg[b].nbf - 1);
    end
    // a sample of readbacks, container words and mask words
    for (int c = 0; c < NC; c += 7) begin
      for (int w = 0; w < 4; w++) tbl_check(A_AXC + 4 * c + w, word_of(cfg[b].c[c], w), b[0]);
      tbl_check(A_MASK + 8 * c + 3, cfg[b].c[c].mask[96+:32], b[0]);
    end
  endtask

  // CONTAINER MODEL
  task automatic emit(input int c, input bit drop = 0);
    Pkt p = new();
    int nbytes = (cbits[c].size() + 7) / 8;
    for (int i = 0; i < nbytes; i++) begin
      byte unsigned v = 0;
      for (int j = 0; j < 8; j++) begin
        int k = 8 * i + j;
        v = {v[6:0], (k < cbits[c].size()) ? cbits[c][k] : 1'b0};
      end
      p.b.push_back(v);
    end
    p.pos  = cpos[c];
    p.bank = cbank[c];
    p.drop = drop;
    if (nbytes > 0) expq[c].push_back(p);
    if (nbytes > 0 && drop) exp_drops[c]++;
    cbits[c].delete();
    copen[c] = 0;
  endtask

  function automatic int pmod(input int a, input int m);
    int r = a % m;
    return (r < 0) ? r + m : r;
  endfunction

  bit force_restart = 0;
  bit force_origin = 0;

  // A commit keeps a container whose enable, method, N_c, phase and method 1
  // block are the same in both banks. First bit, sample bits and mask come
  // from the bank of each basic frame.
  function automatic bit kept(input int c);
    cont_t a = cfg[0].c[c];
    cont_t b = cfg[1].c[c];
    return a.en == b.en && a.m3 == b.m3 && a.nc == b.nc && a.phase == b.phase &&
        a.klog2 == b.klog2 && a.nst == b.nst;
  endfunction

  // The count n runs by position from the origin, also across a
  // resynchronization, which discards every open packet. A bank change that
  // keeps N_bf, with ingress on in both banks, keeps the origin and discards
  // the open packets of the containers it changes. The first start, a change
  // of N_bf and a bank change after ingress was off set a new origin and
  // discard every open packet.
  task automatic model_bf(input byte unsigned iq[], input int pos, input int b);
    int seg_k;
    if (b != last_bank || force_restart || force_origin) begin
      bit new_origin = (last_bank < 0) || force_origin ||
          (b != last_bank && (cfg[0].nbf != cfg[1].nbf || !cfg[0].ing || !cfg[1].ing));
      for (int c = 0; c < NC; c++) begin
        if (copen[c] && (new_origin || force_restart || !kept(c))) emit(c, 1);
      end
      if (new_origin) origin = pos;
      force_restart = 0;
      force_origin = 0;
      last_bank = b;
    end
    seg_k = pmod(pos - origin, POS_MOD);
    for (int c = 0; c < NC; c++) begin
      cont_t ct = cfg[b].c[c];
      int nbf = cfg[b].nbf;
      if (!ct.en || ct.nc == 0) continue;
      if (pmod(seg_k - ct.phase, nbf) == 0) begin
        copen[c] = 1;
        cpos[c]  = pos;
        cbank[c] = b[0];
        cbits[c].delete();
      end
      if (!copen[c]) continue;
      for (int i = 0; i < ct.nc; i++) begin
        int ib = ct.first + i;
        bit v = iq[ib/8][7-ib%8];
        bit stuff;
        if (ct.m3) begin
          stuff = ct.mask[pos%256] && (i >= ct.nc - ct.sample);
        end else begin
          int blk = 1 << ct.klog2;
          int j = seg_k % blk;
          stuff = (j * ct.nc + i) >= (blk * ct.nc - ct.nst);
        end
        cbits[c].push_back(stuff ? 1'b0 : v);
      end
      if (pmod(seg_k + 1 - ct.phase, nbf) == 0) emit(c);
    end
  endtask

  // Generates basic frames from position pos0 into the byte stream and the model
  task automatic gen_bfs(input int pos0, input int count, input int bank_from,
                         input int switch_pos);
    for (int k = 0; k < count; k++) begin
      int pos = (pos0 + k) % POS_MOD;
      int b = (pos >= switch_pos) ? bank_from ^ 1 : bank_from;
      int cwb = cfg[b].cwb;
      byte unsigned iq[] = new[15 * cwb];
      foreach (iq[i]) iq[i] = 8'($urandom);
      for (int i = 0; i < cwb; i++) stream.push_back('{8'($urandom), 0, 0, pos, b[0]});
      foreach (iq[i]) stream.push_back('{iq[i], 1, i == 0, pos, b[0]});
      model_bf(iq, pos, b);
    end
  endtask

  // Puts the next beat of the stream on the ingress inputs
  task automatic put_beat(input int bbytes);
    iq_mask = 0;
    iq_sof  = 0;
    iq_data = {32'($urandom), 32'($urandom)};
    for (int l = 0; l < bbytes && stream.size() > 0; l++) begin
      sbyte_t s = stream.pop_front();
      iq_data[8*l+:8] = s.v;
      if (s.iq) begin
        iq_mask[l] = 1;
        iq_pos     = 28'(s.pos);
        iq_bank    = s.bank;
      end
      if (s.sof) begin
        iq_sof      = 1;
        iq_sof_lane = 3'(l);
      end
    end
    iq_valid = iq_mask != 0;
  endtask

  // Drives the stream at the given beats per basic frame, spread evenly
  // or, with burst set, back to back at the start of each basic frame period
  task automatic drive(input int bbytes, input int beats_per_bf, input bit burst = 0);
    int acc = 0;
    int cyc = 0;
    while (stream.size() > 0) begin
      bit go;
      @(negedge clk);
      acc += beats_per_bf;
      cyc = (cyc == CPB - 1) ? 0 : cyc + 1;
      iq_valid = 0;
      go = burst ? (cyc < beats_per_bf) : (acc >= CPB);
      if (go) begin
        if (!burst) acc -= CPB;
        put_beat(bbytes);
      end
    end
    @(negedge clk);
    iq_valid = 0;
  endtask

  // Drives the stream one basic frame at a time, its beats on consecutive
  // cycles from the start of its period. Periods are 149.74 cycles on
  // average. Frames number late and late2 of the run are sent at the end of
  // their period instead, so the next frame follows directly. A beat that
  // holds the end of one frame and the start of the next goes with the first.
  task automatic drive_bunch(input int bbytes, input int late = -1, input int late2 = -1);
    longint cyc = 0;
    longint beats = 0;
    int bf_bytes = 16 * cfg[0].cwb;
    for (int k = 0; stream.size() > 0; k++) begin
      longint start = (longint'(k) * 14974) / 100;
      longint stop = (longint'(k + 1) * 14974) / 100;
      longint need = (longint'(k + 1) * bf_bytes + bbytes - 1) / bbytes - beats;
      if ((k == late || k == late2) && stop - need > start) start = stop - need;
      while (cyc < start) begin
        @(negedge clk);
        iq_valid = 0;
        cyc++;
      end
      for (longint n = 0; n < need && stream.size() > 0; n++) begin
        @(negedge clk);
        put_beat(bbytes);
        cyc++;
        beats++;
      end
    end
    @(negedge clk);
    iq_valid = 0;
  endtask

  // OUTPUT CHECK
  always @(posedge clk) begin
    if (rst_n && axg_valid && axg_ready) begin
      int f;
      f = int'(axg_flow);
      words++;
      if (curq[f] == null) begin
        curq[f] = new();
        curq[f].pos = int'({4'd0, axg_pos});
        curq[f].bank = axg_bank;
      end
      if (axg_pos != 28'(curq[f].pos) || axg_bank != curq[f].bank) begin
        $display("ERROR flow %0d position or bank changed inside a packet", f);
        errors++;
      end
      if (!axg_last && axg_count != 4'd8) begin
        $display("ERROR flow %0d short word without last", f);
        errors++;
      end
      for (int i = 0; i < axg_count; i++) curq[f].b.push_back(axg_data[8*i+:8]);
      if (axg_last) begin
        Pkt e;
        rxlog[f].push_back('{curq[f].pos, curq[f].bank, axg_drop, curq[f].b.size()});
        if (expq[f].size() == 0) begin
          $display("ERROR flow %0d unexpected packet at %0d", f, curq[f].pos);
          errors++;
        end else begin
          e = expq[f].pop_front();
          if (e.pos != curq[f].pos || e.bank != curq[f].bank || e.b.size() != curq[f].b.size()) begin
            $display(
                "ERROR flow %0d packet at %0d bank %0d, %0d bytes; expected at %0d bank %0d, %0d bytes",
                f, curq[f].pos, curq[f].bank, curq[f].b.size(), e.pos, e.bank, e.b.size());
            errors++;
          end else if (axg_drop != e.drop) begin
            $display("ERROR flow %0d packet at %0d drop %0d, expected %0d", f, e.pos, axg_drop, e.drop);
            errors++;
          end else begin
            for (int i = 0; i < e.b.size(); i++) begin
              if (e.b[i] != curq[f].b[i]) begin
                $display("ERROR flow %0d packet at %0d byte %0d: %02h, expected %02h", f, e.pos, i,
                         curq[f].b[i], e.b[i]);
                errors++;
                break;
              end
            end
          end
          checked++;
        end
        curq[f] = null;
      end
    end
  end

  // Queue occupancy peaks, for the rate check
  int gq_peak = 0;
  int wq_peak = 0;
  always @(posedge clk) begin
    if (rst_n && int'(dut.axg_gq_count) > gq_peak) gq_peak = int'(dut.axg_gq_count);
    if (rst_n && int'(dut.axg_wq_count) > wq_peak) wq_peak = int'(dut.axg_wq_count);
  end

  // Longest restart held in the cut, in cycles
  int stall_now = 0;
  int stall_peak = 0;
  always @(posedge clk) begin
    if (rst_n && dut.u_cut.axg_in_restart) begin
      stall_now++;
      if (stall_now > stall_peak) stall_peak = stall_now;
    end else begin
      stall_now = 0;
    end
  end

  // Highest peaks over every test of the run
  int gq_top = 0;
  int stall_top = 0;

  // Restart hold, from the first cycle the cut holds a restart group to the
  // first piece cut after it, with the cycles in it that flush an open packet
  // and those in which the grid keeper is busy. The keeper starts as the
  // restart group is taken, so the flush must begin before the keeper ends.
  bit show_holds = 0;
  int hold_now = -1;
  int hold_pos;
  int hold_flush;
  int hold_busy;
  int hold_flush_first;
  int hold_flush_last;
  int hold_busy_first;
  int hold_busy_last;
  int hold_top = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_now = -1;
    end else begin
      if (hold_now < 0 && dut.u_cut.axg_in_restart) begin
        hold_now = 0;
        hold_pos = int'(dut.u_cut.axg_pos_g);
        hold_flush = 0;
        hold_busy = 0;
        hold_flush_first = -1;
        hold_flush_last = -1;
        hold_busy_first = -1;
        hold_busy_last = -1;
      end
      if (hold_now >= 0 && dut.u_cut.axg_do_piece) begin
        bit side = hold_flush == 0 || hold_busy == 0 ||
            (hold_busy_first <= hold_flush_last && hold_flush_first <= hold_busy_last);
        string how = side ? "side by side" : "one after the other";
        if (show_holds) begin
          $display("restart at %0d: cut held %0d cycles, %0d flushing to cycle %0d, keeper busy %0d to cycle %0d, %s",
                   hold_pos, hold_now, hold_flush, hold_flush_last + 1, hold_busy, hold_busy_last + 1,
                   how);
        end
        if (!side) begin
          $display("ERROR restart at %0d: the flush and the keeper ran in turn", hold_pos);
          errors++;
        end
        if (hold_now > hold_top) hold_top = hold_now;
        hold_now = -1;
      end else if (hold_now >= 0) begin
        if (dut.u_cut.axg_do_flush) begin
          hold_flush++;
          if (hold_flush_first < 0) hold_flush_first = hold_now;
          hold_flush_last = hold_now;
        end
        if (dut.axg_grid_busy) begin
          hold_busy++;
          if (hold_busy_first < 0) hold_busy_first = hold_now;
          hold_busy_last = hold_now;
        end
        hold_now++;
      end
    end
  end

  // Backpressure is only applied in the test that asks for it. With
  // ready_every n the packetizer takes a word in one cycle of every n, as its
  // round robin does when n sources are busy.
  bit bp_on = 0;
  int ready_every = 1;
  int ready_phase = 0;

  // PACKETIZER MODEL
  // With pkt_model set the ready comes from a model of the input arbiter of
  // cj_pkt_in and of the writer in cj_pkt_wr and cj_pkt_cls. The gather is
  // on arbiter slot 0. Fast C&M on slot 3 sends pkt_frames frames of 191
  // words back to back, from pkt_delay cycles after the first cycle of each
  // restart hold. With pkt_at_close the bursts start at the first beat of
  // every basic frame that closes the packets of phase 0 instead, and with
  // pkt_at_pos at the first beat of the basic frame at that position.
  //
  // Writer cycles per word, from its take to the next take: a data word 1, a
  // drop word 3 (take, close load, release step) and a closing word 2 plus
  // one cycle per close step. The steps are the tail (length not a multiple
  // of 16, and fast C&M or at least 32 bytes), zero words 2 and 3 (AxC up to
  // 32 and 48 bytes), header words 1 and 0 (not fast C&M) and the marker.
  // A T=160 AxC packet of 278 or 287 bytes closes in 6 cycles and a
  // 1,522-byte fast C&M frame in 4. The write queue is taken as never full,
  // a page as always free and the release walk as idle, so no word costs
  // more than this.
  localparam int PKT_CREDITS = 8;  // words issued and not yet in the writer stage
  localparam int PKT_STAGES = 6;  // HFN pipeline
  localparam int FCM_WORDS = 191;
  localparam int FCM_BYTES = 1522;
  localparam int AXC_HEAD = 24;

  bit pkt_model = 0;
  int pkt_frames = 1;
  int pkt_delay = 0;
  bit pkt_at_close = 0;
  int pkt_at_pos = -1;
  int pkt_close_nbf = 27;
  bit pkt_run;
  int pkt_rr;
  int pkt_credit;
  int pkt_pipe[PKT_STAGES];  // cost of each word, 0 for none
  int pkt_fifo[PKT_CREDITS];
  int pkt_fifo_rp;
  int pkt_fifo_wp;
  int pkt_fifo_n;
  int pkt_stage;  // cost of the word in the writer stage, 0 for none
  int pkt_busy;
  int pkt_len[NC];
  int pkt_fcm_left;
  int pkt_fcm_word;
  int pkt_fcm_sent;
  int pkt_bursts;
  bit pkt_hold_prev;
  longint pkt_cycle;
  longint pkt_starts[$];

  function automatic int close_cycles(input int len, input bit fcm);
    int steps = 1;
    if (!fcm) steps += 2;
    if (!fcm && len <= 32) steps++;
    if (!fcm && len <= 48) steps++;
    if (len % 16 != 0 && (fcm || len >= 32)) steps++;
    return 2 + steps;
  endfunction

  task automatic pkt_reset();
    pkt_run = 0;
    pkt_rr = 0;
    pkt_credit = 0;
    foreach (pkt_pipe[i]) pkt_pipe[i] = 0;
    pkt_fifo_rp = 0;
    pkt_fifo_wp = 0;
    pkt_fifo_n = 0;
    pkt_stage = 0;
    pkt_busy = 0;
    foreach (pkt_len[i]) pkt_len[i] = AXC_HEAD;
    pkt_fcm_left = 0;
    pkt_fcm_word = 0;
    pkt_hold_prev = 0;
    pkt_cycle = 0;
    pkt_starts.delete();
  endtask

  // One cycle, evaluated at the falling edge ahead of the rising edge that
  // takes the ready. The gather outputs and the flops read here are stable
  // by then.
  task automatic pkt_step();
    bit [3:0] req;
    int pick = -1;
    bit issue;
    bit take;
    bit pop;
    int cost = 0;
    bit start;

    // Burst starts
    if (pkt_at_close) begin
      start = dut.u_pack.axg_valid_s1 && dut.u_pack.axg_sof_s1 &&
          pmod(int'(dut.u_pack.axg_pos_s1) - origin, pkt_close_nbf) == pkt_close_nbf - 1;
    end else if (pkt_at_pos >= 0) begin
      start = dut.u_pack.axg_valid_s1 && dut.u_pack.axg_sof_s1 &&
          int'(dut.u_pack.axg_pos_s1) == pkt_at_pos;
    end else begin
      start = dut.u_cut.axg_in_restart && !pkt_hold_prev;
    end
    pkt_hold_prev = dut.u_cut.axg_in_restart;
    if (start && pkt_frames > 0) pkt_starts.push_back(pkt_cycle + pkt_delay);
    while (pkt_starts.size() > 0 && pkt_starts[0] <= pkt_cycle) begin
      void'(pkt_starts.pop_front());
      pkt_fcm_left += pkt_frames * FCM_WORDS;
      pkt_bursts++;
    end
    pkt_cycle++;

    // Arbiter
    req = {pkt_fcm_left > 0, 2'b00, axg_valid};
    for (int o = 0; o < 4 && pick < 0; o++) begin
      if (req[(pkt_rr+o)%4]) pick = (pkt_rr + o) % 4;
    end
    issue = pkt_run && pick >= 0 && pkt_credit < PKT_CREDITS;
    axg_ready = issue && pick == 0;

    // Writer stage and word FIFO
    take = pkt_stage != 0 && pkt_busy == 0;
    pop = pkt_fifo_n != 0 && (pkt_stage == 0 || take);
    if (take) pkt_busy = pkt_stage - 1;
    else if (pkt_busy > 0) pkt_busy--;
    if (pop) begin
      pkt_stage   = pkt_fifo[pkt_fifo_rp];
      pkt_fifo_rp = (pkt_fifo_rp + 1) % PKT_CREDITS;
      pkt_fifo_n--;
    end else if (take) begin
      pkt_stage = 0;
    end
    if (pkt_pipe[PKT_STAGES-1] != 0) begin
      pkt_fifo[pkt_fifo_wp] = pkt_pipe[PKT_STAGES-1];
      pkt_fifo_wp = (pkt_fifo_wp + 1) % PKT_CREDITS;
      pkt_fifo_n++;
    end
    for (int s = PKT_STAGES - 1; s > 0; s--) pkt_pipe[s] = pkt_pipe[s-1];

    // Cost of the word issued now
    if (issue && pick == 0) begin
      int f = int'(axg_flow);
      pkt_len[f] += int'(axg_count);
      if (axg_last && axg_drop) cost = 3;
      else if (axg_last) cost = close_cycles(pkt_len[f], 0);
      else cost = 1;
      if (axg_last) pkt_len[f] = AXC_HEAD;
    end else if (issue) begin
      pkt_fcm_word++;
      pkt_fcm_sent++;
      pkt_fcm_left--;
      cost = 1;
      if (pkt_fcm_word == FCM_WORDS) begin
        cost = close_cycles(FCM_BYTES, 1);
        pkt_fcm_word = 0;
      end
    end
    pkt_pipe[0] = cost;
    pkt_credit += int'(issue) - int'(pop);
    if (issue) pkt_rr = (pick + 1) % 4;
    pkt_run = 1;
  endtask

  // Ready source
  always @(negedge clk) begin
    ready_phase = (ready_phase + 1) % ready_every;
    if (!pkt_model) begin
      axg_ready = bp_on ? ($urandom % 16 != 0) : (ready_phase == 0);
    end else if (!rst_n) begin
      pkt_reset();
      axg_ready = 0;
    end else begin
      pkt_step();
    end
  end

  // TESTS
  task automatic clear_model();
    for (int c = 0; c < NC; c++) begin
      expq[c].delete();
      curq[c] = null;
      cbits[c].delete();
      copen[c] = 0;
      rxlog[c].delete();
      exp_drops[c] = 0;
    end
    stream.delete();
    origin       = 0;
    last_bank    = -1;
    force_origin = 0;
  endtask

  // The register unit refuses table accesses for 4096 cycles after a core
  // reset, and the bench waits as long
  task automatic do_reset();
    rst_n = 0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (4096) @(negedge clk);
  endtask

  function automatic cont_t plain(input int first, input int nc, input int phase);
    cont_t c;
    c.en = 1;
    c.m3 = 0;
    c.first = first;
    c.nc = nc;
    c.phase = phase;
    c.klog2 = 0;
    c.nst = 0;
    c.sample = 0;
    c.mask = '0;
    return c;
  endfunction

  task automatic finish_test(input string name);
    int left = 0;
    repeat (3000) @(negedge clk);
    for (int c = 0; c < NC; c++) left += expq[c].size();
    if (left != 0) begin
      $display("ERROR %s: %0d expected packets never came", name, left);
      errors++;
    end
    $display("%s: %0d packets checked, %0d words, queue peaks %0d and %0d, restart held %0d cycles, errors so far %0d",
             name, checked, words, gq_peak, wq_peak, stall_peak, errors);
    if (pkt_model) begin
      $display("%s: packetizer model, %0d bursts, %0d fast C&M words", name, pkt_bursts,
               pkt_fcm_sent);
    end
    pkt_bursts   = 0;
    pkt_fcm_sent = 0;
    if (gq_peak > gq_top) gq_top = gq_peak;
    if (stall_peak > stall_top) stall_top = stall_peak;
    gq_peak = 0;
    wq_peak = 0;
    stall_peak = 0;
  endtask

  // Full IQ area of 32 containers, mixed methods; slots of width nc
  task automatic full_area(input int b, input int cwb, input int bbytes, input int nbf,
                           input int nc);
    cfg[b].ing = 1;
    cfg[b].cwb = cwb;
    cfg[b].bbytes = bbytes;
    cfg[b].nbf = nbf;
    for (int c = 0; c < NC; c++) begin
      cfg[b].c[c] = plain(c * nc, nc, (c * nbf) / NC);
      if (c % 4 == 1) begin
        cfg[b].c[c].klog2 = 2;
        cfg[b].c[c].nst   = 6 + c;
      end else if (c % 4 == 2) begin
        cfg[b].c[c].m3 = 1;
        cfg[b].c[c].sample = 15;
        for (int w = 0; w < 8; w++) cfg[b].c[c].mask[32*w+:32] = $urandom;
      end else if (c % 4 == 3) begin
        cfg[b].c[c].klog2 = 8;
        cfg[b].c[c].nst   = nc * 3 + 5;
      end
    end
  endtask

  // Loses the framer between two runs of basic frames
  task automatic resync_pulse();
    repeat (200) @(negedge clk);
    resync = 1;
    @(negedge clk);
    resync = 0;
    force_restart = 1;
  endtask

  // Two resynchronizations, the second landing a hyperframe later than the
  // first run's end, over 25 containers of 37 bits
  task automatic resync_grid(input int nbf, input int pos0, input string name);
    clear_model();
    do_reset();
    full_area(0, 8, 8, nbf, 37);
    for (int c = 25; c < NC; c++) cfg[0].c[c].en = 0;
    program_bank(0);
    gen_bfs(pos0, 300, 0, 1 << 30);
    drive(8, 40);
    resync_pulse();
    gen_bfs((pos0 + 5 * 256) % POS_MOD, 400, 0, 1 << 30);
    drive(8, 40);
    resync_pulse();
    gen_bfs((pos0 + 9 * 256 + 256 * 150 * 3) % POS_MOD, 300, 0, 1 << 30);
    drive(8, 40);
    finish_test(name);
  endtask

  // Tables left at their reset value: every mask word reads zero, and method
  // 3 containers whose masks were never written carry no stuffing
  task automatic reset_tables(input string name);
    clear_model();
    do_reset();
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < 256; w++) tbl_check(A_MASK + w, 32'd0, b[0]);
    end
    full_area(0, 8, 8, 6, 37);
    for (int c = 0; c < NC; c++) begin
      cfg[0].c[c].en = (c < 25);
      cfg[0].c[c].m3 = 1;
      cfg[0].c[c].klog2 = 0;
      cfg[0].c[c].nst = 0;
      cfg[0].c[c].sample = 9;
      cfg[0].c[c].mask = '0;
    end
    program_bank(0, 0);
    gen_bfs(0, 300, 0, 1 << 30);
    drive(8, 40);
    finish_test(name);
  endtask

  // A packet that closes at X 255 before a bank change, over beats that are
  // aligned to the basic frame (B=64) or straddle it (B=56, where 4096 mod 7
  // puts the hyperframe start at every lane in turn). Container 0 closes its
  // packet at X 255 and container 1 is open at each change and discarded.
  // Bank 1 cuts other bits, so a piece of X 255 cut with it shows up.
  task automatic bank_edge(input int bbytes, input string name);
    /*verilator no_inline_task*/
    clear_model();
    do_reset();
    for (int b = 0; b < 2; b++) begin
      full_area(b, 1, bbytes, 8, 0);
      for (int c = 0; c < NC; c++) cfg[b].c[c].en = 0;
    end
    cfg[0].c[0] = plain(104, 16, 0);
    cfg[0].c[1] = plain(0, 24, 3);
    cfg[1].nbf = 5;
    cfg[1].c[0] = plain(8, 40, 0);
    cfg[1].c[1] = plain(64, 56, 2);
    program_bank(0);
    program_bank(1);
    for (int h = 0; h < 9; h++) gen_bfs(256 * h, 256, h % 2, 1 << 30);
    drive(bbytes, 16);
    finish_test(name);
  endtask

  // The tracker takes data again at X 0 of hyperframe 5 with the new bank,
  // after the last basic frame at position 299 under the old one. With N_bf
  // kept the count goes on across the loss (n = 20 at position 1280 for
  // N_bf 28), and with N_bf changed position 1280 is the new origin.
  task automatic resync_bank(input int nbf_new, input string name);
    /*verilator no_inline_task*/
    clear_model();
    do_reset();
    full_area(0, 8, 8, 28, 37);
    full_area(1, 8, 8, nbf_new, 36);
    for (int c = 25; c < NC; c++) begin
      cfg[0].c[c].en = 0;
      cfg[1].c[c].en = 0;
    end
    program_bank(0);
    program_bank(1);
    gen_bfs(0, 300, 0, 1 << 30);
    drive(8, 40);
    resync_pulse();
    gen_bfs(5 * 256, 400, 1, 1 << 30);
    drive(8, 40);
    finish_test(name);
  endtask

  // KEPT CONTAINERS
  // Received packet of flow c at or after position from
  function automatic int rx_first_after(input int c, input int from, input bit drop);
    foreach (rxlog[c][i]) begin
      if (rxlog[c][i].pos >= from && rxlog[c][i].drop == drop) return rxlog[c][i].pos;
    end
    return -1;
  endfunction

  function automatic int rx_drops(input int c);
    int n = 0;
    foreach (rxlog[c][i]) n += rxlog[c][i].drop;
    return n;
  endfunction

  // First boundary of phase p at or after position from, counted from org
  function automatic int boundary(input int from, input int org, input int p, input int nbf);
    int pos = from;
    while (pmod(pos - org - p, nbf) != 0) pos++;
    return pos;
  endfunction

  // A flow that must pass every commit whole: no drop, every packet N_bf
  // basic frames on the grid of origin 0
  task automatic expect_whole(input int c, input int nbf, input int phase);
    int nbytes = (nbf * cfg[0].c[c].nc + 7) / 8;
    if (rx_drops(c) != 0) begin
      $display("ERROR flow %0d: %0d packets dropped at commits that keep it", c, rx_drops(c));
      errors++;
    end
    foreach (rxlog[c][i]) begin
      if (pmod(rxlog[c][i].pos - phase, nbf) != 0 || rxlog[c][i].nbytes != nbytes) begin
        $display("ERROR flow %0d packet at %0d, %0d bytes: off the grid of phase %0d or not %0d bytes",
                 c, rxlog[c][i].pos, rxlog[c][i].nbytes, phase, nbytes);
        errors++;
      end
    end
  endtask

  // Six live commits at the X 0 of hyperframes 1 to 6 between two banks at
  // N_bf 7, T=64, B=64. Containers 0 (plain), 2 (method 1, blocks of 512),
  // 3 (method 3, other masks and sample bits in bank 1) and 6 (moved to
  // another first bit in bank 1) are kept.
  // Container 1 changes its phase from 2 to 5, and with nc_change its N_c
  // from 24 to 16 as well. Container 4 (method 1, blocks of 1024) changes
  // its phase, container 5 is enabled in bank 1 only. With nbf_new other
  // than 7 every container changes.
  task automatic keep_live(input bit nc_change, input int nbf_new, input string name);
    /*verilator no_inline_task*/
    int hf = 7;
    clear_model();
    do_reset();
    for (int b = 0; b < 2; b++) begin
      full_area(b, 8, 8, 7, 0);
      for (int c = 0; c < NC; c++) cfg[b].c[c].en = 0;
      cfg[b].c[0] = plain(0, 40, 0);
      cfg[b].c[1] = plain(40, 24, 2);
      cfg[b].c[2] = plain(64, 20, 3);
      cfg[b].c[2].klog2 = 9;
      cfg[b].c[2].nst = 37;
      cfg[b].c[3] = plain(84, 12, 1);
      cfg[b].c[3].m3 = 1;
      cfg[b].c[3].sample = 5;
      for (int w = 0; w < 8; w++) cfg[b].c[3].mask[32*w+:32] = $urandom;
      cfg[b].c[4] = plain(96, 16, 4);
      cfg[b].c[4].klog2 = 10;
      cfg[b].c[4].nst = 50;
      cfg[b].c[5] = plain(112, 8, 1);
      cfg[b].c[6] = plain(120, 75, 6);
    end
    cfg[0].c[5].en = 0;
    cfg[1].c[3].sample = 7;
    cfg[1].c[6].first = 200;
    cfg[1].nbf = nbf_new;
    cfg[1].c[1].phase = 5;
    if (nc_change) cfg[1].c[1].nc = 16;
    cfg[1].c[4].phase = 6;
    program_bank(0);
    program_bank(1);
    for (int h = 0; h < hf; h++) gen_bfs(256 * h, 256, h % 2, 1 << 30);
    drive(8, 16);
    finish_test(name);

    if (nbf_new == 7) begin
      // Kept flows pass whole on the grid of origin 0
      expect_whole(0, 7, 0);
      expect_whole(2, 7, 3);
      expect_whole(3, 7, 1);
      expect_whole(6, 7, 6);
      // Changed flows lose the packet open at h and start on the new phase
      begin
        int open1 = 0;
        int open4 = 0;
        for (int h = 1; h < hf; h++) begin
          int p1 = (h % 2) ? 5 : 2;
          int p4 = (h % 2) ? 6 : 4;
          int got1 = rx_first_after(1, 256 * h, 0);
          int got4 = rx_first_after(4, 256 * h, 0);
          open1 += pmod(256 * h - ((h % 2) ? 2 : 5), 7) != 0;
          open4 += pmod(256 * h - ((h % 2) ? 4 : 6), 7) != 0;
          if (got1 != boundary(256 * h, 0, p1, 7) || got4 != boundary(256 * h, 0, p4, 7)) begin
            $display("ERROR hyperframe %0d: flows 1 and 4 start at %0d and %0d, expected %0d and %0d",
                     h, got1, got4, boundary(256 * h, 0, p1, 7), boundary(256 * h, 0, p4, 7));
            errors++;
          end
        end
        if (rx_drops(1) != open1 || rx_drops(4) != open4) begin
          $display("ERROR flows 1 and 4 dropped %0d and %0d packets, expected %0d and %0d",
                   rx_drops(1), rx_drops(4), open1, open4);
          errors++;
        end
      end
    end else begin
      // A new origin at every h: flow 0 restarts at X 0 of h
      for (int h = 1; h < hf; h++) begin
        if (rx_first_after(0, 256 * h, 0) != 256 * h) begin
          $display("ERROR hyperframe %0d: flow 0 starts at %0d, expected %0d", h,
                   rx_first_after(0, 256 * h, 0), 256 * h);
          errors++;
        end
      end
      if (rx_drops(0) == 0) begin
        $display("ERROR flow 0: no packet dropped at commits that change N_bf");
        errors++;
      end
    end
  endtask

  // Bank change where the tracker takes data again after a resynchronization,
  // with N_bf kept at 28. Containers 0 to 11 keep their words, the others
  // change phase. Every open packet is lost to the resynchronization, and
  // each container starts at its first boundary after position 1280 counted
  // from origin 0.
  task automatic keep_resync(input string name);
    /*verilator no_inline_task*/
    clear_model();
    do_reset();
    full_area(0, 8, 8, 28, 37);
    full_area(1, 8, 8, 28, 37);
    for (int c = 25; c < NC; c++) begin
      cfg[0].c[c].en = 0;
      cfg[1].c[c].en = 0;
    end
    for (int c = 12; c < 25; c++) cfg[1].c[c].phase = (cfg[0].c[c].phase + 11) % 28;
    program_bank(0);
    program_bank(1);
    gen_bfs(0, 300, 0, 1 << 30);
    drive(8, 40);
    resync_pulse();
    gen_bfs(5 * 256, 400, 1, 1 << 30);
    drive(8, 40);
    finish_test(name);
    for (int c = 0; c < 25; c++) begin
      int exp_pos = boundary(1280, 0, cfg[1].c[c].phase, 28);
      if (rx_first_after(c, 1280, 0) != exp_pos) begin
        $display("ERROR flow %0d starts at %0d after the resume, expected %0d", c,
                 rx_first_after(c, 1280, 0), exp_pos);
        errors++;
      end
    end
  endtask

  // Ingress off between two runs of the same bank (bank 1 in force with
  // ingress disabled): the second run sets a new origin at position 1280
  // although N_bf is the same.
  task automatic keep_ingress(input string name);
    /*verilator no_inline_task*/
    clear_model();
    do_reset();
    full_area(0, 8, 8, 28, 37);
    full_area(1, 8, 8, 28, 37);
    cfg[1].ing = 0;
    for (int c = 25; c < NC; c++) begin
      cfg[0].c[c].en = 0;
      cfg[1].c[c].en = 0;
    end
    program_bank(0);
    program_bank(1);
    gen_bfs(0, 300, 0, 1 << 30);
    drive(8, 40);
    repeat (200) @(negedge clk);
    iq_bank = 1;
    resync = 1;
    @(negedge clk);
    resync = 0;
    repeat (300) @(negedge clk);
    iq_bank = 0;
    force_origin = 1;
    gen_bfs(5 * 256, 400, 0, 1 << 30);
    drive(8, 40);
    finish_test(name);
    for (int c = 0; c < 25; c++) begin
      int exp_pos = boundary(1280, 1280, cfg[0].c[c].phase, 28);
      if (rx_first_after(c, 1280, 0) != exp_pos) begin
        $display("ERROR flow %0d starts at %0d after ingress came back, expected %0d", c,
                 rx_first_after(c, 1280, 0), exp_pos);
        errors++;
      end
    end
  endtask

  // Queue room at the highest beat rate: T=160, B=64, every frame's 40 beats
  // back to back, 32 containers of 75 bits at N_bf 27, live commits at each
  // hyperframe. Bank 1 moves the phase of the containers in chg. Commits
  // that discard every open packet are run with the bunched beats below.
  task automatic keep_rate(input bit [31:0] chg, input int nbf_new, input string name);
    /*verilator no_inline_task*/
    clear_model();
    do_reset();
    full_area(0, 20, 8, 27, 75);
    full_area(1, 20, 8, nbf_new, 75);
    for (int w = 0; w < 8; w++) begin
      for (int c = 0; c < NC; c++) cfg[1].c[c].mask[32*w+:32] = $urandom;
    end
    for (int c = 0; c < NC; c++) begin
      if (chg[c]) cfg[1].c[c].phase = (cfg[0].c[c].phase + 1) % nbf_new;
    end
    program_bank(0);
    program_bank(1);
    for (int h = 0; h < 4; h++) gen_bfs(256 * h, 256, h % 2, 1 << 30);
    drive(8, 40, 1);
    finish_test(name);
  endtask

  // BUNCHED BEATS
  // Restart kinds: resume after a resynchronization, a live commit that
  // moves the phase of every container by 14, a commit from N_bf 28 to 27,
  // the first start after ingress was off in the bank in force, and a
  // resume followed by the phase commit a hyperframe later
  localparam int K_RESYNC = 0;
  localparam int K_PHASE = 1;
  localparam int K_NBF = 2;
  localparam int K_INGRESS = 3;
  localparam int K_BOTH = 4;

  // Frame sent at the end of its period, next to the restart frame
  localparam int L_NONE = 0;
  localparam int L_RESTART = 1;  // the restart frame, the next one early
  localparam int L_BEFORE = 2;  // the frame ahead of it, the restart frame early

  // Cases of +MODE=bunch, chosen one at a time with +CASE
  localparam int BUNCH_CASES = 10;
  localparam int BUNCH_KIND[BUNCH_CASES] = '{
      K_RESYNC, K_RESYNC, K_PHASE, K_PHASE, K_PHASE, K_NBF, K_NBF, K_INGRESS, K_INGRESS, K_BOTH
  };
  localparam int BUNCH_LAG[BUNCH_CASES] = '{
      L_NONE, L_RESTART, L_NONE, L_RESTART, L_BEFORE, L_RESTART, L_BEFORE, L_NONE, L_RESTART, L_RESTART
  };
  localparam int BUNCH_PRE[BUNCH_CASES] = '{300, 300, 256, 256, 256, 256, 256, 300, 300, 300};
  function automatic string bunch_name(input int k);
    case (k)
      0: return "resume after a resync";
      1: return "resume after a resync, restart frame late";
      2: return "commit of every phase";
      3: return "commit of every phase, restart frame late";
      4: return "commit of every phase, frame ahead late";
      5: return "commit of N_bf, restart frame late";
      6: return "commit of N_bf, frame ahead late";
      7: return "ingress off and on again";
      8: return "ingress off and on again, restart frame late";
      9: return "resume and a commit a hyperframe later, both late";
      default: return "?";
    endcase
  endfunction

  // 32 containers that fill the IQ area from bit 0, container c on phase
  // 13c/32, with the mixed methods of full_area kept in range for short
  // containers
  task automatic bunch_area(input int b, input int cwb, input int bbytes, input int nbf);
    int nc = 15 * 8 * cwb / NC;
    full_area(b, cwb, bbytes, nbf, nc);
    for (int c = 0; c < NC; c++) begin
      cfg[b].c[c].phase = 13 * c / NC;
      if (cfg[b].c[c].m3 && cfg[b].c[c].sample >= nc) cfg[b].c[c].sample = nc / 2;
      if (cfg[b].c[c].nst >= (nc << cfg[b].c[c].klog2)) begin
        cfg[b].c[c].nst = (nc << cfg[b].c[c].klog2) / 3;
      end
    end
  endtask

  // Every frame's beats on consecutive cycles, with pre frames ahead of the
  // restart and post frames from it. The restart frame is at X 0, and the
  // commits take effect there. A live commit needs pre 256, because the
  // first start is at X 0 as well.
  task automatic bunch(input int kind, input int cwb, input int bbytes, input int lag,
                       input int pre, input int post, input string name);
    /*verilator no_inline_task*/
    int late_run = (lag == L_BEFORE) ? pre - 1 : -1;
    int late_resume = (lag == L_RESTART) ? 0 : -1;
    clear_model();
    do_reset();
    bunch_area(0, cwb, bbytes, 28);
    bunch_area(1, cwb, bbytes, (kind == K_NBF) ? 27 : 28);
    if (kind == K_PHASE || kind == K_BOTH) begin
      for (int c = 0; c < NC; c++) cfg[1].c[c].phase = (cfg[0].c[c].phase + 14) % 28;
    end
    if (kind == K_INGRESS) cfg[1].ing = 0;
    program_bank(0);
    program_bank(1);

    if (kind == K_PHASE || kind == K_NBF) begin
      if (lag == L_RESTART) late_run = pre;
      gen_bfs(256 - pre, pre + post, 0, 256);
      drive_bunch(bbytes, late_run);
    end else begin
      gen_bfs(0, pre, 0, 1 << 30);
      drive_bunch(bbytes, late_run);
      if (kind == K_INGRESS) begin
        repeat (200) @(negedge clk);
        iq_bank = 1;
        resync = 1;
        @(negedge clk);
        resync = 0;
        repeat (300) @(negedge clk);
        iq_bank = 0;
        force_origin = 1;
      end else begin
        resync_pulse();
      end
      if (kind == K_BOTH) begin
        gen_bfs(512, 256 + post, 0, 768);
        drive_bunch(bbytes, late_resume, (lag == L_RESTART) ? 256 : -1);
      end else begin
        gen_bfs(512, post, 0, 1 << 30);
        drive_bunch(bbytes, late_resume);
      end
    end

    $display("%s: group queue peak %0d of %0d, restart held %0d cycles", name, gq_peak,
             1 << dut.GQ_AW, stall_peak);
    finish_test(name);
  endtask

  // Resume after a resynchronization, then a live commit of every container,
  // each restart frame sent late, at every T and B of at most 149 beats per
  // basic frame with T/8 from cwb_lo to cwb_hi
  task automatic bunch_sweep(input int cwb_lo, input int cwb_hi);
    for (int cwb = cwb_lo; cwb <= cwb_hi; cwb++) begin
      for (int bbytes = 1; bbytes <= 8; bbytes++) begin
        if (16 * cwb > 149 * bbytes) continue;
        bunch(K_BOTH, cwb, bbytes, L_RESTART, 40, 100,
              $sformatf("T=%0d B=%0d resume and commit", 8 * cwb, 8 * bbytes));
      end
    end
  endtask

  // Every container on phase 0 at N_bf 27, so all 32 packets close in the
  // same basic frame, over the bunched T=160 B=64 beats above. With frames
  // above 0 fast C&M sends as many frames from each such basic frame.
  task automatic close_all(input int frames, input string name);
    /*verilator no_inline_task*/
    clear_model();
    do_reset();
    bunch_area(0, 20, 8, 27);
    for (int c = 0; c < NC; c++) cfg[0].c[c].phase = 0;
    program_bank(0);
    pkt_frames = frames;
    pkt_at_close = 1;
    pkt_close_nbf = 27;
    gen_bfs(0, 300, 0, 1 << 30);
    drive_bunch(8);
    $display("%s: group queue peak %0d of %0d, restart held %0d cycles", name, gq_peak,
             1 << dut.GQ_AW, stall_peak);
    finish_test(name);
    pkt_at_close = 0;
  endtask

  initial begin
    string mode;
    process::self().srandom(7);
    void'($value$plusargs("PKT_MODEL=%d", pkt_model));
    void'($value$plusargs("PKT_FRAMES=%d", pkt_frames));
    void'($value$plusargs("PKT_DELAY=%d", pkt_delay));
    void'($value$plusargs("PKT_POS=%d", pkt_at_pos));

    // Power-up content first, then masks written before a core reset
    if ($value$plusargs("MODE=%s", mode) && mode == "reset") begin
      reset_tables("masks at power-up");
      for (int b = 0; b < 2; b++) begin
        for (int w = 0; w < 256; w++) tbl_write(A_MASK + w, $urandom, b[0]);
      end
      reset_tables("masks written before a core reset");
      if (errors == 0 && checked > 0) $display("PASS");
      else $display("FAIL");
      $finish;
    end

    if (mode == "bank") begin
      bank_edge(8, "T=8 B=64 N_bf=8 bank changes on a beat edge");
      bank_edge(7, "T=8 B=56 N_bf=8 bank changes inside a beat");
      resync_bank(28, "T=64 B=64 N_bf=28 bank change where data resumes, N_bf kept");
      resync_bank(27, "T=64 B=64 N_bf=28 to 27 bank change where data resumes");
      if (errors == 0 && checked > 0) $display("PASS");
      else $display("FAIL");
      $finish;
    end

    if (mode == "keep") begin
      keep_live(0, 7, "T=64 B=64 N_bf=7 commits that change the phase of container 1");
      keep_live(1, 7, "T=64 B=64 N_bf=7 commits that change the phase and N_c of container 1");
      keep_live(0, 9, "T=64 B=64 commits between N_bf 7 and 9");
      keep_resync("T=64 B=64 N_bf=28 bank change where data resumes, 12 containers kept");
      keep_ingress("T=64 B=64 N_bf=28 ingress off and on again");
      keep_rate(32'h0000_0000, 27, "T=160 B=64 bursts, commits that keep every container");
      keep_rate(32'h5555_5555, 27, "T=160 B=64 bursts, commits that change 16 containers");
      if (errors == 0 && checked > 0) $display("PASS");
      else $display("FAIL");
      $finish;
    end

    if (mode == "bunch") begin
      int only = -1;
      show_holds = 1;
      void'($value$plusargs("CASE=%d", only));
      void'($value$plusargs("READY_EVERY=%d", ready_every));
      for (int k = 0; k < BUNCH_CASES; k++) begin
        if (only < 0 || only == k) begin
          bunch(BUNCH_KIND[k], 20, 8, BUNCH_LAG[k], BUNCH_PRE[k], 300,
                {"T=160 B=64 bunched, ", bunch_name(k)});
        end
      end
      $display("bunched: highest group queue peak %0d, longest restart %0d cycles, longest hold %0d",
               gq_top, stall_top, hold_top);
      if (errors == 0 && checked > 0) $display("PASS");
      else $display("FAIL");
      $finish;
    end

    if (mode == "close_all") begin
      pkt_model = 1;
      close_all(0, "T=160 B=64 N_bf=27 bunched, every packet closing in one basic frame");
      close_all(1, "T=160 B=64 N_bf=27 bunched, every packet closing, one fast C&M frame");
      close_all(2, "T=160 B=64 N_bf=27 bunched, every packet closing, two fast C&M frames");
      if (errors == 0 && checked > 0) $display("PASS");
      else $display("FAIL");
      $finish;
    end

    if (mode == "bunch_sweep") begin
      int lo = 1;
      int hi = 20;
      show_holds = 1;
      void'($value$plusargs("CWB_LO=%d", lo));
      void'($value$plusargs("CWB_HI=%d", hi));
      bunch_sweep(lo, hi);
      $display("sweep T/8 %0d to %0d: highest group queue peak %0d, longest restart %0d cycles, longest hold %0d",
               lo, hi, gq_top, stall_top, hold_top);
      if (errors == 0 && checked > 0) $display("PASS");
      else $display("FAIL");
      $finish;
    end

    // T=160, B=64, 32 containers of 75 bits, N_bf=27
    clear_model();
    do_reset();
    full_area(0, 20, 8, 27, 75);
    program_bank(0);
    gen_bfs(0, 300, 0, 1 << 30);
    drive(8, 40);
    finish_test("T=160 B=64 Nc=75 Nbf=27");

    // T=128, B=16, 32 containers of 60 bits, N_bf=4
    clear_model();
    do_reset();
    full_area(0, 16, 2, 4, 60);
    program_bank(0);
    gen_bfs(0, 300, 0, 1 << 30);
    drive(2, 128);
    finish_test("T=128 B=16 Nc=60 Nbf=4");

    // T=8, B=24, odd containers and N_bf=1, with backpressure
    clear_model();
    do_reset();
    full_area(0, 1, 3, 1, 0);
    for (int c = 0; c < NC; c++) cfg[0].c[c].en = 0;
    cfg[0].c[3] = plain(0, 24, 0);
    cfg[0].c[7] = plain(27, 75, 0);
    cfg[0].c[7].klog2 = 3;
    cfg[0].c[7].nst = 100;
    cfg[0].c[9] = plain(104, 13, 0);
    cfg[0].c[9].m3 = 1;
    cfg[0].c[9].sample = 5;
    cfg[0].c[9].mask = {8{32'h5A3C_9671}};
    program_bank(0);
    bp_on = 1;
    gen_bfs(0, 300, 0, 1 << 30);
    drive(3, 6);
    bp_on = 0;
    finish_test("T=8 B=24 Nbf=1");

    // T=32, B=32, bank switch at the second hyperframe with open packets
    clear_model();
    do_reset();
    full_area(0, 4, 4, 27, 15);
    full_area(1, 4, 4, 5, 16);
    for (int c = 16; c < NC; c++) cfg[0].c[c].en = 0;
    cfg[1].c[0].en  = 0;
    cfg[1].c[30].en = 0;
    cfg[1].c[31].en = 0;
    program_bank(0);
    program_bank(1);
    gen_bfs(0, 400, 0, 256);
    drive(4, 16);
    finish_test("T=32 B=32 bank switch");

    // T=160, B=40, 32 containers of 75 bits with N_bf=256
    clear_model();
    do_reset();
    full_area(0, 20, 5, 256, 75);
    program_bank(0);
    gen_bfs(0, 560, 0, 1 << 30);
    drive(5, 64);
    finish_test("T=160 B=40 Nbf=256");

    // T=64, B=48, resynchronization between frames with open packets
    clear_model();
    do_reset();
    full_area(0, 8, 6, 10, 37);
    for (int c = 25; c < NC; c++) cfg[0].c[c].en = 0;
    program_bank(0);
    gen_bfs(0, 150, 0, 1 << 30);
    drive(6, 64);
    repeat (200) @(negedge clk);
    resync = 1;
    @(negedge clk);
    resync = 0;
    force_restart = 1;
    gen_bfs(512, 150, 0, 1 << 30);
    drive(6, 64);
    finish_test("T=64 B=48 resync");

    // T=16, B=64, method 1 blocks of 2^9 to 2^15 basic frames over 4200 frames
    clear_model();
    do_reset();
    full_area(0, 2, 8, 8, 0);
    for (int c = 0; c < NC; c++) cfg[0].c[c].en = 0;
    begin
      int nc[7] = '{15, 16, 12, 24, 1, 20, 3};
      int klog2[7] = '{9, 9, 10, 12, 12, 15, 15};
      int nst[7] = '{7, 40, 100, 13, 4095, 5, 4000};
      int phase[7] = '{0, 5, 0, 3, 0, 1, 0};
      int first = 0;
      for (int c = 0; c < 7; c++) begin
        cfg[0].c[2*c] = plain(first, nc[c], phase[c]);
        cfg[0].c[2*c].klog2 = klog2[c];
        cfg[0].c[2*c].nst = nst[c];
        first += nc[c];
      end
    end
    program_bank(0);
    gen_bfs(0, 4200, 0, 1 << 30);
    drive(8, 16);
    finish_test("T=16 B=64 method 1 blocks above 256");

    // Grid of the activation hyperframe kept across resynchronizations
    resync_grid(28, 0, "T=64 B=64 resync at Nbf=28");
    resync_grid(32, 0, "T=64 B=64 resync at Nbf=32");
    resync_grid(28, POS_MOD - 3 * 256, "T=64 B=64 resync across the position wrap");

    // Method 1 blocks of 2^9 to 2^15 basic frames across a resynchronization
    clear_model();
    do_reset();
    full_area(0, 2, 8, 28, 0);
    for (int c = 0; c < NC; c++) cfg[0].c[c].en = 0;
    begin
      int nc[7] = '{15, 16, 12, 24, 1, 20, 3};
      int klog2[7] = '{9, 9, 10, 12, 12, 15, 15};
      int nst[7] = '{7, 40, 100, 13, 4095, 5, 4000};
      int phase[7] = '{0, 5, 0, 3, 27, 1, 0};
      int first = 0;
      for (int c = 0; c < 7; c++) begin
        cfg[0].c[2*c+1] = plain(first, nc[c], phase[c]);
        cfg[0].c[2*c+1].klog2 = klog2[c];
        cfg[0].c[2*c+1].nst = nst[c];
        first += nc[c];
      end
    end
    program_bank(0);
    gen_bfs(0, 700, 0, 1 << 30);
    drive(8, 16);
    resync_pulse();
    gen_bfs(5 * 256, 3100, 0, 1 << 30);
    drive(8, 16);
    finish_test("T=16 B=64 method 1 blocks across a resync");

    // T=160, B=64 again, with each frame's beats back to back
    clear_model();
    do_reset();
    full_area(0, 20, 8, 27, 75);
    program_bank(0);
    gen_bfs(0, 300, 0, 1 << 30);
    drive(8, 40, 1);
    finish_test("T=160 B=64 bursts");

    if (errors == 0 && checked > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
