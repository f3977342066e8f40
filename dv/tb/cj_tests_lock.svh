  // LOCK TWO CYCLES AFTER A BFN CHANGE
  // The link starts at hyperframe n - 4 and n is the hyperframe where the
  // counted BFN changes, at the HFN wrap or by taking back the correct BFN
  // after a flip in n - 2. The framer sends X 0 of n, a break beat in the next
  // cycle and X 0 of n + 1 in the cycle after. A live commit for h = n + 1
  // raises N_bf and moves both phases, so the tracker must switch at its lock.
  // The plain case keeps the BFN at n, as a reference for the other two.
  localparam int LOCK_WRAP = 0;
  localparam int LOCK_BFN_FIX = 1;
  localparam int LOCK_PLAIN = 2;
  localparam int LOCK_WINDOW = 400;   // the source runs a hyperframe ahead after the lock
  localparam int LOCK_DELAY = 48;

  task automatic test_lock_bank(int mode);
    /*verilator no_inline_task*/
    link_cfg next;
    int seed = 1;
    int cwb;
    int nbf;
    int nc[2];
    int first[2];
    int phase[2];
    int lost[2];
    int break_x;
    longint bfn;
    longint n;
    longint h;
    longint origin;
    longint at;
    longint label;
    longint latency;
    longint ahead;
    longint spread;
    longint beat_cycles;
    bit [31:0] status;
    bit [31:0] value;
    bit bfn_fix = mode == LOCK_BFN_FIX;
    int bfn_errors = bfn_fix ? 2 : 0;
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(seed);

    // DRAW
    cwb = $urandom_range(8, 20);
    nbf = $urandom_range(3, 6);
    nc[0] = $urandom_range(8, 64);
    nc[1] = $urandom_range(8, 64);
    first[0] = $urandom_range(0, 64);
    first[1] = first[0] + nc[0] + $urandom_range(0, 100);
    break_x = $urandom_range(20, 200);
    if (mode == LOCK_PLAIN) begin
      bfn = $urandom_range(1, 4000);
      n = bfn * 150 + $urandom_range(4, 144);
    end else if (bfn_fix) begin
      // An odd BFN with bit 0 flipped counts one lower, so n - 1 is labelled 150 hyperframes back
      bfn = 2 * $urandom_range(0, 1999) + 1;
      n = bfn * 150 + $urandom_range(4, 144);
    end else begin
      bfn = $urandom_range(1, 4000);
      n = (bfn + 1) * 150;
    end
    h = n + 1;
    origin = (n - 3) * 256;

    // The packet open at the break must hold basic frames of n - 1, so that it was open
    // before the tracker lost X 0 of n
    for (int c = 0; c < 2; c++) begin
      phase[c] = $urandom_range(0, nbf - 1);
      if ((n * 256 - origin - phase[c]) % nbf == 0) phase[c] = (phase[c] + 1) % nbf;
    end

    // SET-UP
    bf_period_milli = (2 * cwb + 4) * 1000;
    beat_cycles = (bf_period_milli / 1000 + 2 * cwb - 1) / (2 * cwb);
    cfg[0].cwb = cwb;
    cfg[0].beat_bytes = 8;
    cfg[0].default_map();
    cfg[0].nbf = nbf;
    cfg[0].win = LOCK_WINDOW;
    cfg[0].delay = delay_cycles(LOCK_DELAY);
    for (int c = 0; c < 2; c++) axc_flow(0, c, nc[c], first[c], phase[c], 0, c + 1);
    cfg[0].alloc_rings();
    next = new cfg[0];
    next.nbf = nbf + $urandom_range(1, 4);
    for (int c = 0; c < 2; c++) next.axc_phase[c] = $urandom_range(0, next.nbf - 1);
    $display("link 0: T/8 %0d, %0d cycles per basic frame, containers of %0d and %0d bits at %0d and %0d",
             cwb, bf_period_milli / 1000, nc[0], nc[1], first[0], first[1]);
    $display("link 0: N_bf %0d to %0d, phases %0d %0d to %0d %0d, n at BFN %0d HFN %0d, break at X %0d",
             nbf, next.nbf, phase[0], phase[1], next.axc_phase[0], next.axc_phase[1], n / 150, n % 150, break_x);

    fast_program = 1;
    global_setup();
    dr95_tod_watch = 1;
    start_link(0, int'((n - 4) / 150), int'((n - 4) % 150));
    program_link(0, next);
    fast_program = 0;
    if (fr_pos[0] / 256 >= n - 3) begin
      fail($sformatf("pending bank written only at hyperframe %0d", fr_pos[0] / 256));
      return;
    end

    if (bfn_fix) fr_bad_bfn_hf[0] = n - 2;
    fr_burst_x[0] = break_x;
    fr_burst_hf[0] = n;
    allow_gaps_link[0] = 1;
    mdl_watch_from[0] = h * 256;
    for (int c = 0; c < 2; c++) begin
      longint open_from = n * 256 - (n * 256 - origin - phase[c]) % nbf;
      for (longint q = open_from; q <= n * 256; q++) axc_gone[0][q*32+c] = 1;
      lost[c] = phase[c] + int'(n * 256 - open_from) + 256 + next.axc_phase[c];
      mdl_watch_first[0][c] = -1;
    end

    // COMMIT
    // EGR_HF is more than ceil(D/256) + 1 hyperframes before h
    while (fr_pos[0] / 256 != n - 3 || fr_pos[0] % 256 < LOCK_DELAY + 32) @(posedge clk);
    bank_expect(next, int'(h));
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | 32'((h % 150) << 16) | 32'(h / 150));
    read_status(0, status);
    if (status[2] || !status[0]) fail($sformatf("link 0 commit at hyperframe %0d not accepted, STATUS 0x%08x", h, status));
    rd(lbase(0) + L_EGR_HF, value);
    $display("link 0: commit for hyperframe %0d (BFN %0d HFN %0d) at EGR_HF %0d", h, h / 150, h % 150, value[19:0]);
    if (h - longint'(value[19:0]) <= (LOCK_WINDOW + 255) / 256 + 1) fail($sformatf("commit at EGR_HF %0d", value[19:0]));

    // A start without a break gives the delay from its beat to the ToD capture
    while (fr_pos[0] / 256 != n - 1 || fr_pos[0] % 256 < 16) @(posedge clk);
    dr95_read_tod(at, label);
    latency = at - src_time[0][(n - 1) * 256];
    link_counter(0, LEV_TRK_BFN_ERR, value);
    $display("link 0: start of BFN %0d HFN %0d captured %0d cycles after its beat, TOD_HF %0d, TRK_BFN_ERR %0d",
             (n - 1) / 150, (n - 1) % 150, latency, label, value);
    if (label != (bfn_fix ? n - 1 - 150 : n - 1)) fail($sformatf("TOD_HF %0d at hyperframe %0d", label, n - 1));
    if (value != bfn_errors / 2) fail($sformatf("TRK_BFN_ERR %0d before the break, expected %0d", value, bfn_errors / 2));

    // LOCK
    while (fr_burst_hf[0] >= 0) @(posedge clk);
    while (fr_pos[0] % 256 < 16) @(posedge clk);
    if (fr_burst_at[0].size() != 3 || fr_burst_at[0][2] - fr_burst_at[0][0] != 2) begin
      fail($sformatf("framer sent the %0d burst beats over %0d cycles", fr_burst_at[0].size(),
                     fr_burst_at[0][$] - fr_burst_at[0][0]));
    end
    dr95_read_tod(at, label);
    read_status(0, status);
    rd(lbase(0) + L_ING_HF, value);
    $display("link 0: start captured as the beat of cycle %0d, TOD_HF %0d, ING_HF %0d, h %0d", at - latency, label,
             value[19:0], h);
    $display("link 0: STATUS 0x%03x in hyperframe h, BUSY %0d, ACT_BANK %0d, ING_BANK %0d", status[10:0], status[0],
             status[1], status[9]);
    if (label != h) fail($sformatf("TOD_HF %0d after the lock, expected h %0d", label, h));
    if (at - latency != fr_burst_at[0][2]) fail($sformatf("start captured for the beat of cycle %0d, the lock beat was at %0d",
                                                          at - latency, fr_burst_at[0][2]));
    if (value[19:0] != h) fail($sformatf("ING_HF %0d after the lock, expected h %0d", value[19:0], h));
    if (!status[0]) fail("commit no longer busy in hyperframe h");
    if (status[9] == status[1]) fail($sformatf("ingress on the active bank %0d in hyperframe h", status[1]));

    wait_commit_done(0, 4000);
    bank_fold(next);
    run_hyperframes(0, 2);
    freeze_far_end();
    dr95_tod_watch = 0;

    // RESULTS
    // The source runs ahead of the egress by the basic frames it skipped
    ahead = longint'(256) * bf_period_milli / 1000 - 2;
    spread = delay_max[0] - delay_min[0];
    $display("link 0: %0d egress basic frames compared, delay %0d..%0d cycles, source %0d cycles ahead after the lock",
             eg_compared[0], delay_min[0], delay_max[0], ahead);
    if (eg_compared[0] < 1024) fail($sformatf("link 0: only %0d egress basic frames compared", eg_compared[0]));
    if (spread < ahead - beat_cycles - 2 || spread > ahead + beat_cycles + 3) begin
      fail($sformatf("link 0: egress delay %0d..%0d cycles", delay_min[0], delay_max[0]));
    end
    for (int c = 0; c < 2; c++) begin
      $display("link 0 flow %0d: %0d packets sent, %0d received, %0d sequence numbers skipped, first packet from h at X %0d, %0d positions lost",
               c, mdl_pkts[0][c], rx_all_pkts[0][c], mdl_seq_skipped[0][c], mdl_watch_first[0][c] - h * 256, lost[c]);
      if (mdl_watch_first[0][c] != h * 256 + next.axc_phase[c]) begin
        fail($sformatf("flow %0d: first packet of the new bank at X %0d of h, expected X %0d", c,
                       mdl_watch_first[0][c] - h * 256, next.axc_phase[c]));
      end
      if (exp_gap[0][c] != 1) fail($sformatf("flow %0d: %0d sequence gaps at the far end, expected 1", c, exp_gap[0][c]));
      check_flow_counters(0, c, lost[c]);
      expect_flow_counter(0, c, FEV_TX_PKTS, mdl_pkts[0][c], "TX_PKTS");
      expect_flow_counter(0, c, FEV_TX_DROP, 0, "TX_DROP");
      expect_flow_counter(0, c, FEV_RX_PKTS, rx_all_pkts[0][c], "RX_PKTS");
    end

    expect_link_counter(0, LEV_TRK_RESYNC, 1, "TRK_RESYNC");
    expect_link_counter(0, LEV_TRK_BFN_ERR, bfn_errors, "TRK_BFN_ERR");
    expect_link_counter(0, LEV_TRK_HFN_ERR, 0, "TRK_HFN_ERR");
    expect_link_counter(0, LEV_BLD_UNDERRUN, 0, "BLD_UNDERRUN");
    expect_link_counter(0, LEV_CMT_REFUSED, 0, "CMT_REFUSED");
    expect_link_counter(0, LEV_PKT_NOPAGE, 0, "PKT_NOPAGE");
    for (int p = 0; p < 2; p++) begin
      expect_port_counter(p, PEV_RX_BAD_HDR, 0, "RX_BAD_HDR");
      expect_port_counter(p, PEV_RX_UNKNOWN, 0, "RX_UNKNOWN");
      expect_port_counter(p, PEV_TX_FRAMES, tx_frames[p], "TX_FRAMES");
    end
  endtask

  task automatic run_test_lock(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "lock_bank_wrap": test_lock_bank(LOCK_WRAP);
      "lock_bank_bfn_fix": test_lock_bank(LOCK_BFN_FIX);
      "lock_bank_plain": test_lock_bank(LOCK_PLAIN);
      default: found = 0;
    endcase
  endtask
