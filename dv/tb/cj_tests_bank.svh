  // AXC PACKETS OPEN AT A BANK CHANGE

  function automatic int bank_open_count(link_cfg c, longint origin, int h);
    int count = 0;
    for (int f = 0; f < 32; f++) begin
      if (c.axc_en[f] && (longint'(h) * 256 - origin - c.axc_phase[f] + POS_MOD) % POS_MOD % c.nbf != 0) count++;
    end
    return count;
  endfunction

  // Model of a commit of link 0 for label h, and its fold once the commit is done
  function automatic void bank_expect(link_cfg next, int h);
    cfg_new[0] = next;
    grid_origin_new[0] = longint'(h) * 256;
    cfg_switch_hf[0] = h;
  endfunction

  function automatic void bank_fold(link_cfg next);
    cfg[0] = next;
    grid_origin[0] = grid_origin_new[0];
    cfg_switch_hf[0] = -1;
    foreach (mdl_new_side[0][f]) mdl_new_side[0][f] = 0;
    foreach (iq_keep[0][i]) begin
      iq_keep[0][i] = next.iq_keep[i];
      iq_owner[0][i] = next.iq_owner[i];
    end
  endfunction

  // Commit the next bank at the first hyperframe two or more ahead of the
  // ingress where a packet is open, and fold it into the model once done.
  // Every bank of these tests has the same zero table words, so fast
  // programming stays valid for the bank written two commits ago.
  task automatic bank_commit(link_cfg next);
    bit [31:0] value;
    bit [31:0] status;
    int h;
    program_link(0, next);
    rd(lbase(0) + L_ING_HF, value);
    h = value[19:0] + 2;
    for (int k = 0; k < 8 && bank_open_count(cfg[0], grid_origin[0], h) == 0; k++) h++;
    h %= HF_MOD;
    bank_expect(next, h);
    $display("link 0: commit at hyperframe %0d (ingress at %0d), N_bf %0d to %0d, phases %0d %0d to %0d %0d, msb_first %0d",
             h, value[19:0], cfg[0].nbf, next.nbf, cfg[0].axc_phase[0], cfg[0].axc_phase[1], next.axc_phase[0],
             next.axc_phase[1], next.msb_first);
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | ((h % 150) << 16) | (h / 150));
    read_status(0, status);
    if (status[2] || !status[0]) fail($sformatf("link 0 commit at hyperframe %0d not accepted, STATUS 0x%08x", h, status));
    wait_commit_done(0, 4000);
    bank_fold(next);
  endtask

  // Live commits of one link with two containers off byte boundaries: one
  // that changes only the slow C&M bit order, one that changes N_bf, the
  // phases and the width of the second container, and one more bit order
  // change. Each setting is N_bf and the two phases.
  task automatic test_bank_open(int first[3], int second[3]);
    /*verilator no_inline_task*/
    link_cfg next;
    bf_period_milli = 40000;
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(32);
    cfg[0].nbf = first[0];
    axc_flow(0, 0, 30, 0, first[1], 0, 1);
    axc_flow(0, 1, 44, 40, first[2], 0, 2);
    fast_program = 1;
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 1);

    for (int i = 0; i < 3; i++) begin
      next = new cfg[0];
      next.msb_first = !cfg[0].msb_first;
      if (i == 1) begin
        next.msb_first = cfg[0].msb_first;
        next.nbf = second[0];
        next.axc_phase[0] = second[1];
        next.axc_phase[1] = second[2];
        next.axc_nc[1] = 36;
        next.alloc_rings();
        for (int f = 0; f < 2; f++) next.ring_base[f] += rings_end(cfg[0]);
      end
      bank_commit(next);
    end
    run_hyperframes(0, 1);
    fast_program = 0;
    freeze_far_end();
    bank_check('{first[1], first[2]});
  endtask

  // Wire, egress and counters after the last commit, phases being the first
  // phases of the two containers
  task automatic bank_check(int phases[2]);
    /*verilator no_inline_task*/
    int open = 0;
    check_link(0, 2048);
    for (int f = 0; f < 2; f++) begin
      $display("link 0 flow %0d: %0d packets discarded at bank changes, %0d kept across them, %0d positions lost there, %0d gaps at the far end",
               f, mdl_discards[0][f], mdl_kept_open[0][f], mdl_bank_lost[0][f], exp_gap[0][f]);
      open += mdl_discards[0][f] + mdl_kept_open[0][f];
      if (exp_gap[0][f] != mdl_discards[0][f]) fail($sformatf("link 0 flow %0d: %0d sequence gaps at the far end, %0d discards",
                                                             f, exp_gap[0][f], mdl_discards[0][f]));
      check_flow_counters(0, f, phases[f] + mdl_bank_lost[0][f]);
      expect_flow_counter(0, f, FEV_TX_PKTS, mdl_pkts[0][f], "TX_PKTS");
      expect_flow_counter(0, f, FEV_TX_DROP, 0, "TX_DROP");
      expect_flow_counter(0, f, FEV_RX_PKTS, rx_all_pkts[0][f], "RX_PKTS");
    end
    if (open == 0) fail("no packet was open at a bank change");
    for (int p = 0; p < 2; p++) begin
      expect_port_counter(p, PEV_RX_BAD_HDR, 0, "RX_BAD_HDR");
      expect_port_counter(p, PEV_RX_UNKNOWN, 0, "RX_UNKNOWN");
      expect_port_counter(p, PEV_TX_FRAMES, tx_frames[p], "TX_FRAMES");
    end
    expect_link_counter(0, LEV_PKT_NOPAGE, 0, "PKT_NOPAGE");
    expect_link_counter(0, LEV_PKT_CAP, 0, "PKT_CAP");
    expect_link_counter(0, LEV_PKT_SHED, 0, "PKT_SHED");
    expect_link_counter(0, LEV_CMT_REFUSED, 0, "CMT_REFUSED");
  endtask

  task automatic run_test_bank(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "bank_open_n3_n6": test_bank_open('{3, 2, 1}, '{6, 1, 4});
      "bank_open_n5_n7": test_bank_open('{5, 3, 0}, '{7, 2, 5});
      "bank_open_n7_n4": test_bank_open('{7, 6, 2}, '{4, 3, 0});
      default: found = 0;
    endcase
  endtask
