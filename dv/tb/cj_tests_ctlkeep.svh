  // CONTROL PACKETS ACROSS A LIVE COMMIT

  // One control class on whole control words from X first on, beside the
  // default map. Returns the X after the last word used.
  function automatic int ctl_class_fill(link_cfg c, int cls, int v, int first);
    int left = v;
    int x = first;
    for (; x < 256 && left > 0; x++) begin
      if (x % 64 < 2) continue;
      c.map_cls[x] = cls;
      c.map_y0[x] = 0;
      c.map_y1[x] = ((left < c.cwb) ? left : c.cwb) - 1;
      left -= c.map_y1[x] + 1;
    end
    return x;
  endfunction

  // Control bytes of one class that link 0 played for a source hyperframe,
  // with the X and Y of each
  function automatic bit ctl_played(int cls, longint hf, ref byte unsigned bytes[$], ref int xs[$], ref int ys[$]);
    longint first = ((hf + cfg[0].lag) % HF_MOD) * 256;
    for (int x = 0; x < 256; x++) begin
      if (cfg[0].map_cls[x] != cls) continue;
      if (!eg_tapped[0].exists(first + x)) return 0;
      for (int y = cfg[0].map_y0[x]; y <= cfg[0].map_y1[x]; y++) begin
        bytes.push_back(eg_tapped[0][first+x][8*y+:8]);
        xs.push_back(x);
        ys.push_back(y);
      end
    end
    return 1;
  endfunction

  // Played control bytes of hyperframes first to last against their source,
  // or against zeros from cut_from to cut_to. Returns the hyperframes that
  // differ and reports the first differing byte.
  function automatic int ctl_compare(int f, longint first, longint last, longint cut_from, longint cut_to);
    int cls = (f == 32) ? CLS_VSD : CLS_CTRL;
    int differ = 0;
    for (longint hf = first; hf <= last; hf++) begin
      byte unsigned played[$];
      byte unsigned source[$];
      int xs[$];
      int ys[$];
      int zeros = 0;
      int from_source = 0;
      bit cut = hf >= cut_from && hf <= cut_to;
      string expectation = cut ? "zeros" : "as sent";
      if (!ctl_played(cls, hf, played, xs, ys)) begin
        fail($sformatf("link 0 flow %0d: egress of hyperframe %0d not seen", f, hf));
        differ++;
        continue;
      end
      if (!ctrl_bytes(0, cls, hf, source) || source.size() != played.size()) begin
        fail($sformatf("link 0 flow %0d: source of hyperframe %0d has %0d bytes, %0d played", f, hf, source.size(),
                       played.size()));
        differ++;
        continue;
      end
      foreach (played[i]) begin
        if (played[i] == 0) zeros++;
        if (played[i] == source[i]) from_source++;
      end
      $display("link 0 flow %0d hyperframe %0d (HFN %0d): %0d bytes, %0d as sent, %0d zero, expected %s", f, hf, hf % 150,
               played.size(), from_source, zeros, expectation);
      foreach (played[i]) begin
        byte unsigned expected;
        expected = cut ? 8'h00 : source[i];
        if (played[i] != expected) begin
          string msg = $sformatf("link 0 flow %0d hyperframe %0d (HFN %0d) X %0d byte %0d (payload byte %0d): played %02x, expected %02x",
                                 f, hf, hf % 150, xs[i], ys[i], i, played[i], expected);

          // The egress comparison may have used up the error print limit
          if (errors >= error_print_limit) $display("first mismatch: %s", msg);
          fail(msg);
          differ++;
          break;
        end
      end
    end
    return differ;
  endfunction

  // One link looped back with one container, VSD and in half the seeds
  // Ctrl_AxC, both with K_hf 2 or 3 and L = K_hf. The commit moves the
  // container's phase and rewrites everything else, and its h falls in the
  // second or third hyperframe of a control packet. With cut set it also
  // adds ring slots to the VSD flow, so the VSD packet over h loses its
  // hyperframes from h on, and Ctrl_AxC has K_hf 1 and loses nothing.
  task automatic test_ctl_commit(bit cut);
    /*verilator no_inline_task*/
    link_cfg next;
    int seed = 1;
    int khf;
    int offset;
    bit ctrl_on;
    int nc;
    int phase;
    int x;
    int grow = 0;
    longint live_hf;
    longint h;
    longint start[2];
    longint first_hf;
    longint last_hf;
    link_cfg none[$];
    int cut_expected[2];
    bit [31:0] value;
    bit [31:0] status;
    bit [31:0] lost_before[2];
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(cut ? seed + 16 : seed);

    // Drawn setting
    khf = 2 + (seed + 1) % 2;
    ctrl_on = seed % 4 >= 2;
    offset = (khf == 3 && seed % 4 == 0) ? 1 : khf - 1;
    if (cut) begin
      ctrl_on = seed % 2 == 0;
      offset = 1;
    end
    bf_period_milli = 40000;
    cfg[0].cwb = $urandom_range(12, 20);
    cfg[0].beat_bytes = 8;
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(32);
    cfg[0].nbf = 8;
    cfg[0].lag = khf;
    nc = $urandom_range(16, 240);
    phase = $urandom_range(0, cfg[0].nbf - 1);
    axc_flow(0, 0, nc, $urandom_range(0, 120 * cfg[0].cwb - nc), phase, 0, 1);
    x = 2;
    for (int f = 32; f < 34; f++) begin
      if (f == 33 && !ctrl_on) continue;
      cfg[0].flow_en[f] = 1;
      cfg[0].flow_id[f] = f;
      cfg[0].flow_seq[f] = int'($urandom_range(0, 32'h7FFF_FFFF));
      cfg[0].vbytes[f] = $urandom_range(64, 1500 / khf);
      cfg[0].khf[f] = (cut && f == 33) ? 1 : khf;
      cfg[0].ring_hf[f] = khf + 3;
      x = ctl_class_fill(cfg[0], (f == 32) ? CLS_VSD : CLS_CTRL, cfg[0].vbytes[f], x);
    end
    for (int f = 32; f < 34; f++) begin
      if (cfg[0].flow_en[f] && cfg[0].class_bytes((f == 32) ? CLS_VSD : CLS_CTRL) != cfg[0].vbytes[f]) begin
        fail($sformatf("map gives flow %0d %0d bytes, expected V %0d", f, cfg[0].class_bytes((f == 32) ? CLS_VSD : CLS_CTRL),
                       cfg[0].vbytes[f]));
      end
    end

    // Rings with room for three more VSD slots
    cfg[0].alloc_rings();
    cfg[0].ring_base[33] = (cfg[0].ring_base[32] + (cfg[0].ring_hf[32] + 3) * cfg[0].vbytes[32] + 7) / 8 * 8;
    $display("link 0: seed %0d, T/8 %0d, N_bf %0d, container of %0d bits at bit %0d, phase %0d, K_hf and L %0d", seed,
             cfg[0].cwb, cfg[0].nbf, nc, cfg[0].axc_first[0], phase, khf);
    for (int f = 32; f < 34; f++) begin
      if (cfg[0].flow_en[f]) $display("link 0 flow %0d: V %0d, ring of %0d slots at byte %0d", f, cfg[0].vbytes[f],
                                      cfg[0].ring_hf[f], cfg[0].ring_base[f]);
    end
    if (port_gap_margin(cfg[0], none) < 0) fail("the drawn setting fails the port gap check");
    fast_program = 1;
    global_setup();
    program_link(0);
    commit_link(0, 0, 0);
    start_framer(0, 0, 0);
    live_hf = grid_origin[0] / 256;

    // Egress has played control hyperframes
    while (!eg_locked[0] || eg_pos[0] / 256 <= live_hf + cfg[0].lag + khf) @(posedge clk);

    // Pending bank with only the phase of container 0 changed, and with cut
    // set more VSD ring slots
    next = new cfg[0];
    next.axc_phase[0] = (phase + $urandom_range(1, cfg[0].nbf - 1)) % cfg[0].nbf;
    if (cut) begin
      grow = $urandom_range(1, 3);
      next.ring_hf[32] += grow;
    end
    $display("link 0: container 0 to phase %0d, VSD ring to %0d slots", next.axc_phase[0], next.ring_hf[32]);
    program_link(0, next);
    for (int f = 32; f < 34; f++) flow_counter(0, f, FEV_LOST, lost_before[f-32]);

    // Label in the packet grid
    rd(lbase(0) + L_ING_HF, value);
    h = value[19:0] + 3;
    for (int f = 32; f < 34; f++) start[f-32] = cfg[0].flow_en[f] ? mdl_pos_next[0][f] / 256 : -1;
    if (start[0] < 0) fail("no VSD packet seen before the commit");
    while ((h - start[0] + HF_MOD) % khf != offset) h++;
    h %= HF_MOD;
    for (int k = 0; k < 2; k++) begin
      if (start[k] < 0) continue;
      start[k] = h - (h - start[k] + HF_MOD) % cfg[0].khf[32+k];
      $display("link 0 flow %0d: packet from hyperframe %0d holds hyperframes up to %0d, h %0d", 32 + k, start[k],
               start[k] + cfg[0].khf[32+k] - 1, h);
    end
    if (start[0] != h - offset) fail($sformatf("VSD packet over h starts at hyperframe %0d, expected %0d", start[0], h - offset));
    first_hf = start[0] - khf;
    last_hf = start[0] + 2 * khf - 1;
    if (start[1] >= 0 && start[1] < start[0]) first_hf = start[1] - khf;
    if (start[1] >= 0 && start[1] > start[0]) last_hf = start[1] + 2 * khf - 1;
    for (longint hf = first_hf; hf <= last_hf; hf++) eg_tap_hf[0][(hf + cfg[0].lag) % HF_MOD] = 1;

    // Live commit
    bank_expect(next, int'(h));
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | 32'(((h % 150) << 16) | (h / 150)));
    read_status(0, status);
    if (status[2] || !status[0]) fail($sformatf("link 0 commit at hyperframe %0d not accepted, STATUS 0x%08x", h, status));
    rd(lbase(0) + L_EGR_HF, value);
    $display("link 0: commit at hyperframe %0d, ING_HF %0d, EGR_HF %0d", h, h - 3, value[19:0]);
    wait_commit_done(0, 4000);
    bank_fold(next);
    while (eg_pos[0] / 256 <= last_hf + cfg[0].lag) @(posedge clk);
    run_hyperframes(0, 1);
    fast_program = 0;
    freeze_far_end();

    // Model against the rule
    for (int k = 0; k < 2; k++) begin
      cut_expected[k] = (cut && k == 0) ? khf - offset : 0;
      if (start[k] < 0) continue;
      $display("link 0 flow %0d: model has the packet open for %0d hyperframes before h and cuts %0d, expected %0d and %0d",
               32 + k, mdl_ctrl_open[0][k], mdl_ctrl_cut[0][k], h - start[k], cut_expected[k]);
      if (mdl_ctrl_open[0][k] != h - start[k] || mdl_ctrl_cut[0][k] != cut_expected[k]) begin
        fail($sformatf("the model has flow %0d open for %0d hyperframes and cuts %0d, expected %0d and %0d", 32 + k,
                       mdl_ctrl_open[0][k], mdl_ctrl_cut[0][k], h - start[k], cut_expected[k]));
      end
    end

    // Played bytes from the packet before the one over h to the one after it
    for (int k = 0; k < 2; k++) begin
      int differ;
      if (start[k] < 0) continue;
      differ = ctl_compare(32 + k, start[k] - khf, start[k] + 2 * khf - 1, (cut && k == 0) ? h : -1,
                           (cut && k == 0) ? start[k] + khf - 1 : -2);
      $display("link 0 flow %0d: %0d of %0d hyperframes around h played otherwise than expected", 32 + k, differ, 3 * khf);
    end

    // Counters
    check_link(0, 1024);
    $display("link 0 flow 0: %0d packets discarded at the commit, %0d positions lost there, %0d gaps at the far end",
             mdl_discards[0][0], mdl_bank_lost[0][0], exp_gap[0][0]);
    if (exp_gap[0][0] != mdl_discards[0][0]) fail($sformatf("link 0 flow 0: %0d sequence gaps at the far end, %0d discards",
                                                            exp_gap[0][0], mdl_discards[0][0]));
    check_flow_counters(0, 0, phase + mdl_bank_lost[0][0]);
    for (int k = 0; k < 2; k++) begin
      if (start[k] < 0) continue;
      flow_counter(0, 32 + k, FEV_LOST, value);
      $display("link 0 flow %0d: LOST %0d before the commit, %0d after, expected %0d more", 32 + k, lost_before[k], value,
               cut_expected[k]);
      check_flow_counters(0, 32 + k, lost_before[k] + cut_expected[k]);
      expect_flow_counter(0, 32 + k, FEV_RX_PKTS, rx_all_pkts[0][32+k], "RX_PKTS");
    end
    for (int p = 0; p < 2; p++) begin
      expect_port_counter(p, PEV_RX_BAD_HDR, 0, "RX_BAD_HDR");
      expect_port_counter(p, PEV_RX_UNKNOWN, 0, "RX_UNKNOWN");
    end
    expect_link_counter(0, LEV_CMT_REFUSED, 0, "CMT_REFUSED");
  endtask

  task automatic run_test_ctlkeep(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "ctl_keep": test_ctl_commit(0);
      "ctl_cut": test_ctl_commit(1);
      default: found = 0;
    endcase
  endtask
