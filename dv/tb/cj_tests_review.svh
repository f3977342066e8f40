  // WIRE MONITOR
  // Lengths with the FCS of the frames leaving each port, by kind
  int       rv_len[2];
  bit [7:0] rv_head[2][4];            // bytes 12 to 15 of the frame
  int       rv_fcm_len[$];            // fast C&M frames
  int       rv_roe_len[2][64][$];     // RoE frames by port and flow_id
  longint   rv_fci_end[$];            // cycle of each fci_last of link 0
  int       rv_h = -1;
  localparam int RV_PAIRS = 24;
  localparam int RV_MARGIN = 300;     // cycles after h in which either burst may judge a frame
  longint   rv_h_cycle = -1;

  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (tx_tvalid[p] && tx_tready[p]) begin
        for (int j = 0; j < 8; j++) begin
          if (tx_tkeep[8*p+j]) begin
            if (rv_len[p] >= 12 && rv_len[p] < 16) rv_head[p][rv_len[p]-12] = tx_tdata[64*p+8*j+:8];
            rv_len[p]++;
          end
        end
        if (tx_tlast[p]) begin
          if (!tx_tuser[p]) rv_frame_done(p);
          rv_len[p] = 0;
        end
      end
    end
    if (fci_valid[0] && fci_last[0]) rv_fci_end.push_back(longint'(cycle));
    if (rv_h >= 0 && rv_h_cycle < 0 && (fr_pos[0] / 256) % HF_MOD == rv_h) rv_h_cycle = longint'(cycle);
  end

  function automatic void rv_frame_done(int p);
    if (rv_head[p][0] == 8'h88 && rv_head[p][1] == 8'hB5) rv_fcm_len.push_back(rv_len[p]);
    else if ({rv_head[p][0], rv_head[p][1]} == 16'(cfg[0].etype)) rv_roe_len[p][rv_head[p][3] & 8'h3F].push_back(rv_len[p]);
  endfunction

  function automatic bit rv_on_wire(int length);
    foreach (rv_fcm_len[i]) if (rv_fcm_len[i] == length) return 1;
    return 0;
  endfunction

  task automatic rv_wait_commit(int l, output bit [31:0] status);
    for (int i = 0; i < 2000; i++) begin
      rd(lbase(l) + L_STATUS, status);
      if (!status[0]) return;
    end
    fail($sformatf("link %0d commit still busy", l));
  endtask

  // PORT TIME OF A 1529-BYTE FRAME
  // Eight containers of 150 bits at one phase are padded packets, so the run
  // is charged 11 beats each. A 1529-byte VSD segment is the longest frame.
  task automatic test_dr41_port_time();
    link_cfg none[$];
    bit [31:0] status;
    real port_time;
    int low = -1;
    int reason = 0;
    full_link(0, 2, 30, 38, 18);
    for (int a = 0; a < 32; a++) begin
      cfg[0].axc_en[a] = a < 8;
      cfg[0].flow_en[a] = a < 8;
      cfg[0].axc_phase[a] = 0;
    end
    cfg[0].port_pri = 0;
    cfg[0].port_bak = 1;
    cfg[0].alloc_rings();
    print_link(0);

    // Doc figure first, then the lowest GUARD the model accepts
    port_time = real'((1529 + 20 + 7) / 8) * mdl_port_rate[0] / 256.0;
    $display("port time of a 1529-byte frame %0.2f cycles, model %0.2f", port_time, gap_port_time(1529, 0));
    if (gap_port_time(1529, 0) != port_time) fail("model port time differs from the interface chapter");
    if (gap_frame_bytes(cfg[0]) != 1529) fail($sformatf("longest frame %0d bytes, expected 1529", gap_frame_bytes(cfg[0])));
    for (int guard = 0; guard < 256 && low < 0; guard++) begin
      mdl_guard = guard;
      reason = commit_reason(cfg[0], 0, 0, 0, 0, 0, 0, none);
      if (reason == 0) low = guard;
    end
    if (low <= 0) begin
      fail($sformatf("no GUARD boundary for this link (lowest accepted %0d)", low));
      return;
    end
    mdl_guard = low - 1;
    reason = commit_reason(cfg[0], 0, 0, 0, 0, 0, 0, none);
    $display("GUARD %0d: model reason %0d, run %0.2f, free %0.2f, gaps need %0.2f, C_max %0.2f", low - 1, reason,
             gap_run(cfg[0], 0), gap_free, gap_need, gap_cmax);
    mdl_guard = low;
    void'(commit_reason(cfg[0], 0, 0, 0, 0, 0, 0, none));
    $display("GUARD %0d: accepted by the model, free %0.2f, gaps need %0.2f", low, gap_free, gap_need);

    // Just below the boundary, then at it
    mdl_guard = low - 1;
    global_setup();
    program_link(0);
    ld_commit(0, 0, 0, status);
    if (status[0]) rv_wait_commit(0, status);
    $display("GUARD %0d: STATUS 0x%03x", low - 1, status);
    if (!status[2] || status[7:4] != reason) fail($sformatf("GUARD %0d: STATUS 0x%03x, the model refuses with reason %0d",
                                                            low - 1, status, reason));
    mdl_guard = low;
    wr(R_GUARD, 32'(mdl_guard));
    ld_commit(0, 0, 0, status);
    if (status[0]) rv_wait_commit(0, status);
    $display("GUARD %0d: STATUS 0x%03x", low, status);
    if (status[2]) fail($sformatf("GUARD %0d: refused with reason %0d, the model accepts", low, status[7:4]));
    expect_link_counter(0, LCNT_CMT_REFUSED, 1, "CMT_REFUSED");
    mdl_guard = 200;
  endtask

  // VSD PAYLOAD BELOW THE MAP
  // Link 0: the map steers 1500 VSD bytes per hyperframe to a flow with V 640,
  // and Ctrl_AxC has V 0. Link 1: the same VSD map with K_hf 0. Words of 20
  // bytes need the real basic-frame period to stay within 10 Gb/s.
  function automatic void rv_vsd_link(int l, int vsd_v, int vsd_khf, int ctrl_v);
    link_cfg c = cfg[l];
    c.cwb = 20;
    c.beat_bytes = 8;
    c.port_pri = l;
    c.port_bak = 1 - l;
    c.default_map();
    for (int xs = 0; xs < 4; xs++) begin
      for (int ns = 16; ns < 39; ns++) begin
        int x = 64 * xs + ns;
        if (ns < 35 && !(xs == 3 && ns == 34)) c.map_cls[x] = CLS_VSD;
        else if (ns >= 35) c.map_cls[x] = CLS_CTRL;
        c.map_y0[x] = 0;
        c.map_y1[x] = c.cwb - 1;
      end
    end
    c.delay = delay_cycles(32);
    c.lag = 2;
    axc_flow(l, 0, 32, 0, 0, 0, 1);
    for (int f = 32; f < 34; f++) begin
      c.flow_en[f] = 1;
      c.flow_id[f] = f;
      c.ring_hf[f] = 4;
    end
    c.vbytes[32] = vsd_v;
    c.khf[32] = vsd_khf;
    c.vbytes[33] = ctrl_v;
    c.khf[33] = 1;
  endfunction

  task automatic test_dr43_vsd_surplus();
    int expect_len = 29 + 640;
    rv_vsd_link(0, 640, 1, 0);
    rv_vsd_link(1, 640, 0, 640);
    cfg[1].flow_en[33] = 0;
    for (int l = 0; l < 2; l++) begin
      $display("link %0d: map steers %0d VSD and %0d Ctrl_AxC bytes per hyperframe, V %0d and %0d, K_hf %0d", l,
               cfg[l].class_bytes(CLS_VSD), cfg[l].class_bytes(CLS_CTRL), cfg[l].vbytes[32], cfg[l].vbytes[33], cfg[l].khf[32]);
      if (cfg[l].class_bytes(CLS_VSD) != 1500) fail("map does not steer 1500 VSD bytes");
    end

    // The far end plays V bytes of each hyperframe, so egress is not compared
    eg_skip[0] = 1;
    eg_skip[1] = 1;
    global_setup();
    for (int l = 0; l < 2; l++) configure_link(l, 0, 0);
    for (int l = 0; l < 2; l++) start_framer(l, 0, 0);
    run_hyperframes(0, 8);
    freeze_far_end();

    $display("link 0 VSD: %0d frames on the wire, model %0d", rv_roe_len[0][32].size(), mdl_pkts[0][32]);
    $display("link 0 Ctrl_AxC (V 0): %0d frames; link 1 VSD (K_hf 0): %0d frames", rv_roe_len[0][33].size(),
             rv_roe_len[1][32].size());
    if (rv_roe_len[0][32].size() < 5) fail("fewer than five VSD packets of link 0");
    foreach (rv_roe_len[0][32][i]) begin
      if (rv_roe_len[0][32][i] != expect_len) begin
        fail($sformatf("VSD frame %0d of link 0 is %0d bytes, expected %0d", i, rv_roe_len[0][32][i], expect_len));
      end
    end
    if (rv_roe_len[0][33].size() != 0) fail("Ctrl_AxC with V 0 sent packets");
    if (rv_roe_len[1][32].size() != 0) fail("VSD with K_hf 0 sent packets");
    expect_flow_counter(0, 32, FEV_TX_PKTS, rv_roe_len[0][32].size(), "VSD TX_PKTS");
    expect_flow_counter(0, 33, FEV_TX_PKTS, 0, "Ctrl_AxC TX_PKTS");
    expect_flow_counter(1, 32, FEV_TX_PKTS, 0, "VSD TX_PKTS");
    check_flow_counters(0, 0, 0);
    check_flow_counters(1, 0, 0);
  endtask

  // FAST C&M POLICER
  function automatic void rv_fcm_link(int rate, int burst);
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(32);
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    cfg[0].flow_en[35] = 1;
    cfg[0].flow_id[35] = 35;
    cfg[0].fcm_rate = rate;
    cfg[0].fcm_burst = burst;
    cfg[0].fcm_rate_egr = 'hFFFF;
    cfg[0].fcm_burst_egr = 'hFFFF;
  endfunction

  // Burst 500 and one byte per 64 cycles. The 600-byte frame must take no
  // tokens, so the 400-byte frame right behind it finds a full bucket; the
  // second 400-byte frame then finds about 100.
  task automatic test_dr46_fcm_over_burst();
    int sizes[4] = '{600, 400, 400, 600};
    bit admit[4] = '{0, 1, 0, 0};
    int passed = 0;
    bf_period_milli = 40000;
    rv_fcm_link('h0400, 500);
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 4);

    for (int i = 0; i < 3; i++) begin
      fcm_send(0, 48'h02_BB_00_00_00_01, cfg[0].fsa, sizes[i]);
      if (!admit[i]) void'(fcm_expect[0].pop_back());
    end
    for (int i = 0; i < 200000 && fcm_queue[0].size() + fcm_cur[0].size() > 0; i++) @(posedge clk);

    // A full bucket again, and a frame above the burst
    run_hyperframes(0, 4);
    fcm_send(0, 48'h02_BB_00_00_00_01, cfg[0].fsa, sizes[3]);
    void'(fcm_expect[0].pop_back());
    for (int i = 0; i < 200000 && fcm_queue[0].size() + fcm_cur[0].size() > 0; i++) @(posedge clk);
    run_hyperframes(0, 1);
    freeze_far_end();

    foreach (sizes[i]) begin
      bit seen = rv_on_wire(sizes[i] + 4);
      $display("frame %0d of %0d bytes: %s on the wire", i, sizes[i] + 4, seen ? "seen" : "not");
    end
    foreach (rv_fcm_len[i]) if (rv_fcm_len[i] == 404) passed++;
    if (passed != 1) fail($sformatf("%0d frames of 404 bytes on the wire, expected 1", passed));
    if (rv_on_wire(604)) fail("a frame longer than the burst was admitted");
    if (fcm_tx_idx[0] != 1) fail($sformatf("%0d expected fast C&M frames on the wire, expected 1", fcm_tx_idx[0]));
    if (fco_frames[0] != 1) fail($sformatf("%0d fast C&M frames at the far framer, expected 1", fco_frames[0]));
    check_link(0, 256);
    expect_link_counter(0, LEV_FCI_FRAMES, 1, "FCI_FRAMES");
    expect_link_counter(0, LEV_FCI_POLICE, 3, "FCI_POLICE");
    expect_link_counter(0, LEV_FCO_POLICE, 0, "FCO_POLICE");
  endtask

  // Burst 1518 at full rate, lowered to 512 by a commit while pairs of large
  // (900 to 946 bytes) and small (100 to 146 bytes) frames flow. Every length
  // is used once, so each frame is known on the wire.
  task automatic test_dr47_policer_burst_change();
    link_cfg next;
    bit [31:0] value;
    bit [31:0] status;
    int sizes[$];
    int judged_new = 0;
    int dropped = 0;
    int passed = 0;
    bf_period_milli = 40000;
    rv_fcm_link('hFFFF, 1518);
    fcm_far_gaps[0] = 1;
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 1);

    // New bank with the lower burst, committed two hyperframes ahead
    next = new cfg[0];
    next.fcm_burst = 512;
    program_link(0, next);
    rd(lbase(0) + L_ING_HF, value);
    rv_h = (value[19:0] + 2) % HF_MOD;
    cfg_new[0] = next;
    grid_origin_new[0] = longint'(rv_h) * 256;
    cfg_switch_hf[0] = rv_h;
    for (int k = 0; k < RV_PAIRS; k++) begin
      sizes.push_back(900 + 2 * k);
      sizes.push_back(100 + 2 * k);
    end
    foreach (sizes[i]) fcm_send(0, 48'h02_BB_00_00_00_01, cfg[0].fsa, sizes[i]);
    $display("link 0: commit at hyperframe %0d, ingress at %0d", rv_h, value[19:0]);
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | ((rv_h % 150) << 16) | (rv_h / 150));
    rv_wait_commit(0, status);
    if (status[2]) fail($sformatf("commit refused, STATUS 0x%03x", status));
    for (int i = 0; i < 400000 && fcm_queue[0].size() + fcm_cur[0].size() > 0; i++) @(posedge clk);
    run_hyperframes(0, 1);
    freeze_far_end();

    // Judge each frame by where its last byte fell against h
    $display("hyperframe %0d reached the framer at cycle %0d", rv_h, rv_h_cycle);
    if (rv_h_cycle < 0) fail("activation hyperframe never reached");
    if (rv_fci_end.size() != sizes.size()) fail($sformatf("%0d frames ended at fci, %0d sent", rv_fci_end.size(), sizes.size()));
    foreach (sizes[i]) begin
      int length = sizes[i] + 4;
      bit seen = rv_on_wire(length);
      longint ended = (i < rv_fci_end.size()) ? rv_fci_end[i] : -1;
      if (seen) passed++;
      else dropped++;
      if (ended > rv_h_cycle + RV_MARGIN) begin
        if (length > 512) judged_new++;
        if (length > 512 && seen) fail($sformatf("frame of %0d bytes ended %0d cycles after h and was admitted", length,
                                               ended - rv_h_cycle));
        if (length <= 512 && !seen) fail($sformatf("frame of %0d bytes after h was dropped", length));
      end else if (ended < rv_h_cycle && !seen) begin
        fail($sformatf("frame of %0d bytes ended %0d cycles before h and was dropped", length, rv_h_cycle - ended));
      end
    end
    $display("%0d frames admitted, %0d dropped, %0d above the new burst ended after h", passed, dropped, judged_new);
    if (judged_new == 0) fail("no large frame was judged under the new burst");
    check_link(0, 256);
    expect_link_counter(0, LEV_FCI_FRAMES, passed, "FCI_FRAMES");
    expect_link_counter(0, LEV_FCI_POLICE, dropped, "FCI_POLICE");
    if (fco_frames[0] != passed) fail($sformatf("%0d frames at the far framer, %0d admitted", fco_frames[0], passed));
  endtask

  // SLOW C&M THIRD-FRAME LIMIT
  // With P_cm 1400 the window has two places. The second of four short frames
  // is delayed, so the fourth finds no place while the head waits for it.
  task automatic test_dr27_third_frame();
    int first_seq = 200;
    int matched;
    bf_period_milli = 40000;
    cfg[0].default_map();
    wide_scm_map(0);
    cfg[0].pcm = 1400;
    cfg[0].scm_max = 1400;
    cfg[0].delay = delay_cycles(40);
    axc_flow(0, 0, 32, 0, 0, 0, 5);
    scm_flow(0, first_seq);
    scm_random[0] = 0;
    global_setup();
    start_link(0, 0, 0);
    rules.push_back('{34, first_seq + 1, IMP_DELAY, 6000});
    run_hyperframes(0, 1);

    // One frame to open the window, then three behind the delayed one
    scm_enable[0] = 1;
    scm_send(0, 40 * 8);
    run_hyperframes(0, 1);
    for (int i = 0; i < 3; i++) scm_send(0, 40 * 8);
    run_hyperframes(0, 4);
    matched = check_scm(0);
    $display("link 0: %0d HDLC frames matched of %0d sent, window of %0d places", matched, scm_sent[0].size(),
             4096 / cfg[0].pcm);
    if (mdl_pkts[0][34] != 4) fail($sformatf("%0d slow C&M packets sent, expected 4", mdl_pkts[0][34]));
    if (scm_got[0].exists(1)) fail("the delayed frame reached the far framer");
    for (int i = 0; i < 4; i++) begin
      if (i != 1 && !scm_got[0].exists(i)) fail($sformatf("frame %0d did not reach the far framer", i));
    end
    freeze_far_end();
    check_link(0, 256);
    check_flow_counters(0, 0, 0);
    expect_link_counter(0, LEV_HDI_FRAMES, 4, "HDI_FRAMES");
    expect_link_counter(0, LEV_HDO_FRAMES, 3, "HDO_FRAMES");
    expect_link_counter(0, LEV_HDO_REASM, 1, "HDO_REASM");
    expect_link_counter(0, LEV_HDO_DUP, 1, "HDO_DUP");
  endtask

  task automatic run_test_review(string name, output bit found);
    found = 1;
    case (name)
      "dr27_third_frame": test_dr27_third_frame();
      "dr41_port_time": test_dr41_port_time();
      "dr43_vsd_surplus": test_dr43_vsd_surplus();
      "dr46_fcm_over_burst": test_dr46_fcm_over_burst();
      "dr47_policer_burst_change": test_dr47_policer_burst_change();
      default: found = 0;
    endcase
  endtask
