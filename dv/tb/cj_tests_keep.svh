  // CONTAINERS KEPT ACROSS A LIVE COMMIT

  // Packet of a container open at X=0 of h, as basic frames of it before h
  function automatic int keep_open(link_cfg c, longint origin, int f, int h);
    longint rel = (longint'(h) * 256 - origin - c.axc_phase[f] + 2 * POS_MOD) % POS_MOD;
    return int'(rel % c.nbf);
  endfunction

  // Basic frames of h ahead of the first boundary of a container in the new bank
  function automatic int keep_lead(link_cfg c, longint origin, int f, int h);
    longint rel = (longint'(h) * 256 - origin + POS_MOD) % POS_MOD;
    return int'((c.axc_phase[f] - rel % c.nbf + c.nbf) % c.nbf);
  endfunction

  // Label choice. Every mode needs a packet of both containers open at h.
  // same_grid: the grid from X=0 of h lies on the grid from the origin.
  // off_grid: it does not, and h is an odd number of hyperframes after the
  // origin, so that blocks of 512 basic frames from h would end elsewhere.
  typedef enum int {
    KEEP_SAME_GRID,
    KEEP_OFF_GRID,
    KEEP_ANY
  } keep_label_e;

  function automatic bit keep_label_ok(link_cfg c, int h, keep_label_e mode);
    longint origin = grid_origin[0];
    longint hyperframes = (longint'(h) - origin / 256 + HF_MOD) % HF_MOD;
    bit same = (hyperframes * 256) % c.nbf == 0;
    if (keep_open(c, origin, 0, h) == 0 || keep_open(c, origin, 1, h) == 0) return 0;
    case (mode)
      KEEP_SAME_GRID: return same;
      KEEP_OFF_GRID: return !same && hyperframes % 2 == 1;
      default: return 1;
    endcase
  endfunction

  // Write the pending bank, wait for a label ING_HF + 3 that suits the mode,
  // and commit live
  task automatic keep_commit(link_cfg next, keep_label_e mode, output int h);
    bit [31:0] value;
    bit [31:0] status;
    program_link(0, next);
    for (int tries = 0; tries < 16; tries++) begin
      rd(lbase(0) + L_ING_HF, value);
      h = (value[19:0] + 3) % HF_MOD;
      if (keep_label_ok(cfg[0], h, mode)) break;
      run_hyperframes(0, 1);
    end
    if (!keep_label_ok(cfg[0], h, mode)) fail($sformatf("no label of mode %s found up to hyperframe %0d", mode.name(), h));
    bank_expect(next, h);
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | ((h % 150) << 16) | (h / 150));
    read_status(0, status);
    if (status[2] || !status[0]) fail($sformatf("link 0 commit at hyperframe %0d not accepted, STATUS 0x%08x", h, status));
    rd(lbase(0) + L_EGR_HF, value);
    $display("link 0: commit at hyperframe %0d, EGR_HF %0d, %0d hyperframes after the origin", h, value[19:0],
             h - grid_origin[0] / 256);
  endtask

  // Counters of the two containers across h, from their values before the
  // commit. Container 0 is kept and container 1 is changed.
  task automatic keep_check(link_cfg old_bank, link_cfg next, int h, int lost_before[2], int gaps_before[2]);
    /*verilator no_inline_task*/
    longint origin = grid_origin[0];
    int open[2];
    int lead;
    int lost_expected[2];
    longint first_expected[2];
    for (int f = 0; f < 2; f++) open[f] = keep_open(old_bank, origin, f, h);
    lead = keep_lead(next, origin, 1, h);
    lost_expected[0] = 0;
    lost_expected[1] = open[1] + lead;
    first_expected[0] = longint'(h) * 256 - open[0];
    first_expected[1] = longint'(h) * 256 + lead;
    $display("link 0: container 0 kept with %0d basic frames open before h, container 1 open for %0d and %0d more in h",
             open[0], open[1], lead);

    // Model against the rule
    if (grid_origin_new[0] != origin) fail("the model moved the origin on a commit that keeps N_bf");
    if (mdl_discards[0][0] != 0 || mdl_bank_lost[0][0] != 0) fail("the model discards the kept container");
    if (mdl_discards[0][1] != 1 || mdl_bank_lost[0][1] != lost_expected[1]) begin
      fail($sformatf("the model discards %0d packets and loses %0d positions of container 1, expected 1 and %0d",
                     mdl_discards[0][1], mdl_bank_lost[0][1], lost_expected[1]));
    end

    // First packet from the open one on
    for (int f = 0; f < 2; f++) begin
      $display("link 0 flow %0d: first packet from HFN %0d X %0d at HFN %0d X %0d, expected HFN %0d X %0d", f,
               mdl_watch_from[0] / 256 % 150, mdl_watch_from[0] % 256, mdl_watch_first[0][f] / 256 % 150,
               mdl_watch_first[0][f] % 256, first_expected[f] / 256 % 150, first_expected[f] % 256);
      if (mdl_watch_first[0][f] != first_expected[f]) fail($sformatf("link 0 flow %0d first packet from the open one", f));
    end

    // Far end across h
    for (int f = 0; f < 2; f++) begin
      bit [31:0] lost;
      bit [31:0] gaps;
      flow_counter(0, f, FEV_LOST, lost);
      flow_counter(0, f, FEV_SEQ_GAP, gaps);
      $display("link 0 flow %0d: LOST %0d and SEQ_GAP %0d across h, expected %0d and %0d", f, lost - lost_before[f],
               gaps - gaps_before[f], lost_expected[f], f);
      if (lost - lost_before[f] != lost_expected[f]) fail($sformatf("link 0 flow %0d LOST %0d across h, expected %0d", f,
                                                                   lost - lost_before[f], lost_expected[f]));
      if (gaps - gaps_before[f] != f) fail($sformatf("link 0 flow %0d SEQ_GAP %0d across h, expected %0d", f,
                                                      gaps - gaps_before[f], f));
    end
  endtask

  // One link looped back with two containers. The commit changes the phase of
  // container 1, in half the seeds also its N_c within its ring, and writes
  // everything else again unchanged. With m1 set, container 0 carries method
  // 1 stuffing in blocks of 512 basic frames and the grid from h lies off the
  // grid from the origin.
  task automatic test_keep(bit m1);
    /*verilator no_inline_task*/
    link_cfg old_bank;
    link_cfg next;
    int seed = 1;
    int h;
    int nc[2];
    int phases[2];
    int lost_before[2];
    int gaps_before[2];
    bit shrink;
    void'($value$plusargs("SEED=%d", seed));
    // $urandom(seed) alone does not reseed the process in Verilator
    process::self().srandom(seed);

    // Drawn setting
    bf_period_milli = 64000;
    cfg[0].cwb = m1 ? 8 : $urandom_range(8, 20);
    cfg[0].beat_bytes = 8;
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(32);
    cfg[0].nbf = m1 ? 5 : $urandom_range(3, 7);
    for (int f = 0; f < 2; f++) begin
      nc[f] = m1 ? 30 + 14 * f : $urandom_range(4, 200);

      // On the same grid from h a packet of phase 0 is never open at h
      phases[f] = m1 ? 1 + 2 * f : $urandom_range(1, cfg[0].nbf - 1);
    end
    begin
      int spare = 120 * cfg[0].cwb - nc[0] - nc[1];
      int first = m1 ? 0 : $urandom_range(0, spare);
      axc_flow(0, 0, nc[0], first, phases[0], 0, 1);
      first += nc[0] + (m1 ? 10 : $urandom_range(0, spare - first));
      axc_flow(0, 1, nc[1], first, phases[1], 0, 2);
    end
    if (m1) begin
      cfg[0].axc_blk_log2[0] = 9;
      cfg[0].axc_nst[0] = 100;
    end
    shrink = !m1 && seed % 2 == 0;
    $display("link 0: seed %0d, T/8 %0d, N_bf %0d, containers of %0d and %0d bits at bits %0d and %0d, phases %0d %0d", seed,
             cfg[0].cwb, cfg[0].nbf, nc[0], nc[1], cfg[0].axc_first[0], cfg[0].axc_first[1], phases[0], phases[1]);
    fast_program = 1;
    global_setup();
    start_link(0, 0, 0);
    while (!eg_locked[0]) @(posedge clk);
    run_hyperframes(0, 2);

    // Pending bank
    old_bank = cfg[0];
    next = new cfg[0];
    next.axc_phase[1] = (phases[1] + $urandom_range(1, cfg[0].nbf - 1)) % cfg[0].nbf;
    if (shrink) next.axc_nc[1] = $urandom_range(1, nc[1] - 1);
    $display("link 0: container 1 to phase %0d and %0d bits", next.axc_phase[1], next.axc_nc[1]);

    // Counters before the commit
    for (int f = 0; f < 2; f++) begin
      bit [31:0] value;
      flow_counter(0, f, FEV_LOST, value);
      lost_before[f] = value;
      flow_counter(0, f, FEV_SEQ_GAP, value);
      gaps_before[f] = value;
    end
    keep_commit(next, m1 ? KEEP_OFF_GRID : KEEP_SAME_GRID, h);
    mdl_watch_from[0] = longint'(h) * 256 - cfg[0].nbf + 1;
    for (int f = 0; f < 2; f++) mdl_watch_first[0][f] = -1;
    wait_commit_done(0, 4000);
    bank_fold(next);
    run_hyperframes(0, m1 ? 3 : 2);
    fast_program = 0;
    freeze_far_end();

    bank_check(phases);
    keep_check(old_bank, next, h, lost_before, gaps_before);
  endtask

  // A commit that changes N_bf moves the origin to h, so both containers lose
  // their open packets and start at their phase in h
  task automatic test_keep_nbf_change();
    /*verilator no_inline_task*/
    link_cfg next;
    int h;
    int open[2];
    bf_period_milli = 64000;
    cfg[0].cwb = 8;
    cfg[0].beat_bytes = 8;
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(32);
    cfg[0].nbf = 5;
    axc_flow(0, 0, 30, 0, 1, 0, 1);
    axc_flow(0, 1, 44, 40, 3, 0, 2);
    fast_program = 1;
    global_setup();
    start_link(0, 0, 0);
    while (!eg_locked[0]) @(posedge clk);
    run_hyperframes(0, 2);

    next = new cfg[0];
    next.nbf = 7;
    keep_commit(next, KEEP_OFF_GRID, h);
    for (int f = 0; f < 2; f++) open[f] = keep_open(cfg[0], grid_origin[0], f, h);
    mdl_watch_from[0] = longint'(h) * 256;
    for (int f = 0; f < 2; f++) mdl_watch_first[0][f] = -1;
    wait_commit_done(0, 4000);
    bank_fold(next);
    run_hyperframes(0, 2);
    fast_program = 0;
    freeze_far_end();

    bank_check('{1, 3});
    if (grid_origin[0] != longint'(h) * 256) fail("the model kept the origin on a commit that changes N_bf");
    for (int f = 0; f < 2; f++) begin
      longint first_expected = longint'(h) * 256 + next.axc_phase[f];
      $display("link 0 flow %0d: open for %0d basic frames before h, first packet from h at HFN %0d X %0d", f, open[f],
               mdl_watch_first[0][f] / 256 % 150, mdl_watch_first[0][f] % 256);
      if (mdl_discards[0][f] != 1 || mdl_bank_lost[0][f] != open[f] + next.axc_phase[f]) begin
        fail($sformatf("link 0 flow %0d: the model discards %0d packets and loses %0d positions, expected 1 and %0d", f,
                       mdl_discards[0][f], mdl_bank_lost[0][f], open[f] + next.axc_phase[f]));
      end
      if (mdl_watch_first[0][f] != first_expected) fail($sformatf("link 0 flow %0d first packet from h", f));
    end
  endtask

  task automatic run_test_keep(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "keep_phase": test_keep(0);
      "keep_m1_k9": test_keep(1);
      "keep_nbf_change": test_keep_nbf_change();
      default: found = 0;
    endcase
  endtask
