  // BUNCHED FRAMER BEATS AT A GRID RESTART

  localparam int BUNCH_SKIP_X = 10;
  localparam int BUNCH_SKIP = 90;
  localparam int BUNCH_PHASE_MOVE = 14;

  // Link 0 alone with the load tests' link: T/8 20, B/8 8, N_bf 28, 32
  // containers of 75 bits from bit 0 on the staggered phases, AxC only.
  // +PACE picks the framer pacing, bunched unless told.
  task automatic bunch_setup();
    /*verilator no_inline_task*/
    string pace = "bunch";
    int last_phase = 0;
    full_link(0, 28, 8, 28 + 16 + 20, 28 + 16, -2);
    for (int x = 0; x < 256; x++) if (cfg[0].map_cls[x] inside {CLS_SCM, CLS_FCM, CLS_VSD, CLS_CTRL}) cfg[0].map_cls[x] = CLS_NONE;
    for (int f = 32; f < 36; f++) cfg[0].flow_en[f] = 0;
    for (int a = 0; a < 32; a++) last_phase = imax(last_phase, cfg[0].axc_phase[a]);
    if (last_phase != 12) fail($sformatf("containers placed up to phase %0d, expected 12", last_phase));
    ld_links = 1;
    ld_guard_by_rule(1);
    print_link(0);

    void'($value$plusargs("PACE=%s", pace));
    case (pace)
      "even": fr_pace[0] = PACE_EVEN;
      "bunch": fr_pace[0] = PACE_BUNCH;
      "meet": fr_pace[0] = PACE_MEET;
      default: fail($sformatf("unknown framer pacing %s", pace));
    endcase
    $display("framer 0 pacing %s", pace);

    global_setup();
    start_link(0, 0, 0);
    bunch_mark_start(grid_origin[0]);

    // Played past the first packet of every container, whose phase is counted lost at the start
    while (!eg_locked[0] || eg_pos[0] < grid_origin[0] + cfg[0].nbf + 4) @(posedge clk);
  endtask

  // Cycle of the first beat of the basic frame where the grid restarts
  task automatic bunch_mark_start(longint p);
    while (!src_time[0].exists(p)) @(posedge clk);
    $display("framer 0 @%0d: first beat of HFN %0d X %0d, where the packet grid restarts", src_time[0][p], p / 256 % 150,
             p % 256);
  endtask

  task automatic bunch_counters(int f, int code, output int value);
    bit [31:0] data;
    flow_counter(0, f, code, data);
    value = data;
  endtask

  // Counters that no event of these tests moves, and the sent and received packets
  task automatic bunch_check_common();
    /*verilator no_inline_task*/
    $display("link 0: %0d egress basic frames compared, delay %0d..%0d cycles", eg_compared[0], delay_min[0], delay_max[0]);
    if (eg_compared[0] < 512) fail($sformatf("link 0: only %0d egress basic frames compared", eg_compared[0]));
    expect_link_counter(0, LEV_BLD_UNDERRUN, 0, "BLD_UNDERRUN");
    expect_link_counter(0, LEV_PKT_NOPAGE, 0, "PKT_NOPAGE");
    expect_link_counter(0, LEV_PKT_CAP, 0, "PKT_CAP");
    expect_link_counter(0, LEV_CMT_REFUSED, 0, "CMT_REFUSED");
    for (int f = 0; f < 32; f++) begin
      if (mdl_pkts[0][f] == 0) fail($sformatf("link 0 flow %0d sent nothing", f));
      expect_flow_counter(0, f, FEV_TX_PKTS, mdl_pkts[0][f], "TX_PKTS");
      expect_flow_counter(0, f, FEV_TX_DROP, 0, "TX_DROP");
      expect_flow_counter(0, f, FEV_RX_PKTS, rx_all_pkts[0][f], "RX_PKTS");
    end
    for (int p = 0; p < 2; p++) begin
      expect_port_counter(p, PEV_RX_BAD_HDR, 0, "RX_BAD_HDR");
      expect_port_counter(p, PEV_RX_UNKNOWN, 0, "RX_UNKNOWN");
      expect_port_counter(p, PEV_TX_FRAMES, tx_frames[p], "TX_FRAMES");
    end
  endtask

  // RESYNCHRONIZATION
  // After X 9 the framer's next beat is X 100 of the same hyperframe, sent
  // when X 100 falls due. The tracker takes data again at X 0 of the next
  // hyperframe, on the grid counted from the origin.
  task automatic test_resync_bunch();
    /*verilator no_inline_task*/
    longint origin;
    longint jump_from;
    longint resume;
    longint open_from[32];
    longint first[32];
    int discarded = 0;
    bunch_setup();
    if (errors > 0) return;

    origin = grid_origin[0];
    while (fr_pos[0] % 256 != BUNCH_SKIP_X || fr_off[0] != 0) @(posedge clk);
    jump_from = fr_pos[0];
    resume = (jump_from / 256 + 1) * 256;
    for (int f = 0; f < 32; f++) begin
      rg_span(f, origin, jump_from, resume, open_from[f], first[f]);
      for (longint p = open_from[f]; p < first[f]; p++) ld_lost_pos[0][f][p] = 1;
      mdl_watch_first[0][f] = -1;
      mdl_watch_prior[0][f] = -1;
      discarded += open_from[f] < jump_from;
    end
    ld_any_lost = 1;
    mdl_watch_from[0] = resume;
    allow_gaps_link[0] = 1;
    framer_skip(0, BUNCH_SKIP);
    $display("framer 0 @%0d: jumps from HFN %0d X %0d to X %0d, %0d containers have a packet open, resume %0d hyperframes after the origin",
             cycle, jump_from / 256 % 150, jump_from % 256, jump_from % 256 + BUNCH_SKIP, discarded, (resume - origin) / 256);
    bunch_mark_start(resume);
    run_hyperframes(0, 2);
    freeze_far_end();

    bunch_check_common();
    expect_link_counter(0, LEV_TRK_RESYNC, 1, "TRK_RESYNC");
    for (int f = 0; f < 32; f++) begin
      int skipped = (open_from[f] < jump_from && !cfg[0].flow_ts[f]) ? 1 : 0;
      if (mdl_watch_first[0][f] != first[f]) begin
        fail($sformatf("link 0 flow %0d: first packet after the resynchronization at HFN %0d X %0d, expected HFN %0d X %0d", f,
                       mdl_watch_first[0][f] / 256 % 150, mdl_watch_first[0][f] % 256, first[f] / 256 % 150, first[f] % 256));
      end
      if (mdl_watch_prior[0][f] != open_from[f]) begin
        fail($sformatf("link 0 flow %0d: last packet before the resynchronization ends at HFN %0d X %0d, expected HFN %0d X %0d", f,
                       mdl_watch_prior[0][f] / 256 % 150, mdl_watch_prior[0][f] % 256, open_from[f] / 256 % 150,
                       open_from[f] % 256));
      end
      if (mdl_seq_skipped[0][f] != skipped) begin
        fail($sformatf("link 0 flow %0d: %0d sequence numbers skipped, expected %0d", f, mdl_seq_skipped[0][f], skipped));
      end
      expect_flow_counter(0, f, FEV_LOST, cfg[0].axc_phase[f] + int'(first[f] - open_from[f]), "LOST");
      expect_flow_counter(0, f, FEV_SEQ_GAP, skipped, "SEQ_GAP");
      expect_flow_counter(0, f, FEV_OOO, 0, "OOO");
      expect_flow_counter(0, f, FEV_LATE, 0, "LATE");
      expect_flow_counter(0, f, FEV_EARLY, 0, "EARLY");
      expect_flow_counter(0, f, FEV_DUP, 0, "DUP");
      expect_flow_counter(0, f, FEV_ALIGN, 0, "ALIGN");
    end
  endtask

  // LIVE COMMIT
  // Every container open at X 0 of h, counted from the origin of the grid
  function automatic bit bunch_all_open(link_cfg c, int h);
    for (int f = 0; f < 32; f++) if (c.axc_en[f] && keep_open(c, grid_origin[0], f, h) == 0) return 0;
    return 1;
  endfunction

  // Commit the pending bank for h = ING_HF + 3, read when every container
  // has a packet open at h
  task automatic bunch_commit(link_cfg next, output int h);
    bit [31:0] value;
    bit [31:0] status;
    program_link(0, next);
    for (int tries = 0; tries < 8; tries++) begin
      rd(lbase(0) + L_ING_HF, value);
      h = (value[19:0] + 3) % HF_MOD;
      if (bunch_all_open(cfg[0], h)) break;
      run_hyperframes(0, 1);
    end
    if (!bunch_all_open(cfg[0], h)) fail($sformatf("no label with every container open found up to hyperframe %0d", h));
    bank_expect(next, h);
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | ((h % 150) << 16) | (h / 150));
    read_status(0, status);
    if (status[2] || !status[0]) fail($sformatf("link 0 commit at hyperframe %0d not accepted, STATUS 0x%08x", h, status));
    rd(lbase(0) + L_EGR_HF, value);
    $display("link 0 @%0d: commit at hyperframe %0d, ING_HF %0d, EGR_HF %0d, %0d hyperframes after the origin", cycle, h,
             (h + HF_MOD - 3) % HF_MOD, value[19:0], h - grid_origin[0] / 256);
  endtask

  // Every container changes at h. With the same N_bf the grid keeps its
  // origin, so container f loses its open packet and the basic frames of h
  // before its first new boundary. A new N_bf sets the origin at h.
  task automatic test_commit_bunch(bit nbf_change);
    /*verilator no_inline_task*/
    link_cfg old_bank;
    link_cfg next;
    longint origin;
    int h;
    int open[32];
    int lead[32];
    int lost_before[32];
    int gaps_before[32];
    bunch_setup();
    if (errors > 0) return;

    old_bank = cfg[0];
    next = new cfg[0];
    if (nbf_change) next.nbf = 24;
    else for (int f = 0; f < 32; f++) next.axc_phase[f] = cfg[0].axc_phase[f] + BUNCH_PHASE_MOVE;
    for (int f = 0; f < 32; f++) begin
      bunch_counters(f, FEV_LOST, lost_before[f]);
      bunch_counters(f, FEV_SEQ_GAP, gaps_before[f]);
    end
    origin = grid_origin[0];
    bunch_commit(next, h);
    for (int f = 0; f < 32; f++) begin
      open[f] = keep_open(old_bank, origin, f, h);
      lead[f] = nbf_change ? next.axc_phase[f] : keep_lead(next, origin, f, h);
      mdl_watch_first[0][f] = -1;
    end
    mdl_watch_from[0] = longint'(h) * 256 - old_bank.nbf + 1;
    bunch_mark_start(longint'(h) * 256);
    wait_commit_done(0, 4000);
    bank_fold(next);
    run_hyperframes(0, 2);
    freeze_far_end();

    bunch_check_common();
    expect_link_counter(0, LEV_TRK_RESYNC, 0, "TRK_RESYNC");
    if (grid_origin[0] != (nbf_change ? longint'(h) * 256 : origin)) fail("the model placed the grid origin elsewhere");
    for (int f = 0; f < 32; f++) begin
      int lost;
      int gaps;
      int gaps_expected = old_bank.flow_ts[f] ? 0 : 1;
      longint first_expected = longint'(h) * 256 + lead[f];
      bunch_counters(f, FEV_LOST, lost);
      bunch_counters(f, FEV_SEQ_GAP, gaps);
      $display("link 0 flow %0d: open for %0d basic frames at h, lead %0d, first packet from h at HFN %0d X %0d, LOST %0d SEQ_GAP %0d across h",
               f, open[f], lead[f], mdl_watch_first[0][f] / 256 % 150, mdl_watch_first[0][f] % 256, lost - lost_before[f],
               gaps - gaps_before[f]);
      if (mdl_discards[0][f] != 1 || mdl_bank_lost[0][f] != open[f] + lead[f]) begin
        fail($sformatf("link 0 flow %0d: the model discards %0d packets and loses %0d positions, expected 1 and %0d", f,
                       mdl_discards[0][f], mdl_bank_lost[0][f], open[f] + lead[f]));
      end
      if (mdl_watch_first[0][f] != first_expected) begin
        fail($sformatf("link 0 flow %0d: first packet from h at HFN %0d X %0d, expected HFN %0d X %0d", f,
                       mdl_watch_first[0][f] / 256 % 150, mdl_watch_first[0][f] % 256, first_expected / 256 % 150,
                       first_expected % 256));
      end
      // The model steps over the number of the discarded packet itself, so it counts no skip
      if (mdl_seq_skipped[0][f] != 0) begin
        fail($sformatf("link 0 flow %0d: %0d sequence numbers skipped beyond the discarded packet", f, mdl_seq_skipped[0][f]));
      end
      if (lost - lost_before[f] != open[f] + lead[f]) begin
        fail($sformatf("link 0 flow %0d LOST %0d across h, expected %0d", f, lost - lost_before[f], open[f] + lead[f]));
      end
      if (gaps - gaps_before[f] != gaps_expected) begin
        fail($sformatf("link 0 flow %0d SEQ_GAP %0d across h, expected %0d", f, gaps - gaps_before[f], gaps_expected));
      end
      check_flow_counters(0, f, old_bank.axc_phase[f] + open[f] + lead[f]);
    end
  endtask

  task automatic run_test_bunch(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "resync_bunch": test_resync_bunch();
      "commit_bunch": test_commit_bunch(0);
      "bunch_nbf_change": test_commit_bunch(1);
      default: found = 0;
    endcase
  endtask
