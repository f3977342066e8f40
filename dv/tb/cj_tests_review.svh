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
    /*verilator no_inline_task*/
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
    expect_link_counter(0, LEV_CMT_REFUSED, 1, "CMT_REFUSED");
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
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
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

  // SLOW C&M PLACE LIMIT
  // With P_cm 1500 and nothing on the line side the window has
  // floor(16384/1500) = 10 places. The second frame is delayed, and the tenth
  // short frame behind it finds no place while the head waits for it.
  localparam int DR27_RING = 16384;
  localparam int DR27_PCM = 1500;
  localparam int DR27_PLACES = DR27_RING / DR27_PCM;
  localparam int DR27_FRAMES = DR27_PLACES + 2;

  task automatic test_dr27_third_frame();
    /*verilator no_inline_task*/
    int first_seq = 200;
    int matched;
    bf_period_milli = 40000;
    cfg[0].default_map();
    wide_scm_map(0);
    cfg[0].pcm = DR27_PCM;
    cfg[0].scm_max = DR27_PCM;
    cfg[0].delay = delay_cycles(40);
    axc_flow(0, 0, 32, 0, 0, 0, 5);
    scm_flow(0, first_seq);
    scm_random[0] = 0;
    global_setup();
    start_link(0, 0, 0);
    rules.push_back('{34, first_seq + 1, IMP_DELAY, 20000});
    run_hyperframes(0, 1);

    // One frame to open the window, then a place's worth behind the delayed one
    scm_enable[0] = 1;
    scm_send(0, 40 * 8);
    run_hyperframes(0, 1);
    for (int i = 1; i < DR27_FRAMES; i++) scm_send(0, 40 * 8);
    run_hyperframes(0, 6);
    matched = check_scm(0);
    $display("link 0: %0d HDLC frames matched of %0d sent, window of %0d places", matched, scm_sent[0].size(),
             DR27_PLACES);
    if (mdl_pkts[0][34] != DR27_FRAMES) fail($sformatf("%0d slow C&M packets sent, expected %0d", mdl_pkts[0][34],
                                                       DR27_FRAMES));
    if (scm_got[0].exists(1)) fail("the delayed frame reached the far framer");
    for (int i = 0; i < DR27_FRAMES; i++) begin
      if (i != 1 && !scm_got[0].exists(i)) fail($sformatf("frame %0d did not reach the far framer", i));
    end
    freeze_far_end();
    check_link(0, 256);
    check_flow_counters(0, 0, 0);
    expect_link_counter(0, LEV_HDI_FRAMES, DR27_FRAMES, "HDI_FRAMES");
    expect_link_counter(0, LEV_HDO_FRAMES, DR27_FRAMES - 1, "HDO_FRAMES");
    expect_link_counter(0, LEV_HDO_REASM, 1, "HDO_REASM");
    expect_link_counter(0, LEV_HDO_DUP, 1, "HDO_DUP");
  endtask

  // BFN FLIP ACROSS THE BFN STEP
  // Links 2 and 3 run the tracker alone. Each flips the low BFN byte in the
  // hyperframe with HFN 149, just before the BFN count steps.
  localparam int DR59_ERRORS_PER_FLIP = 2;

  task automatic test_dr59_bfn_flip_step();
    /*verilator no_inline_task*/
    int start_bfn[4] = '{0, 0, 4095, 255};
    bf_period_milli = 40000;
    for (int l = 2; l < 4; l++) begin
      cfg[l].default_map();
      cfg[l].egr_en = 0;
      cfg[l].port_pri = 1;
      cfg[l].port_bak = 0;
    end
    global_setup();
    for (int l = 2; l < 4; l++) configure_link(l, start_bfn[l], 146);
    for (int l = 2; l < 4; l++) begin
      start_framer(l, start_bfn[l], 146);
      eg_run[l] = 0;
      fr_bad_bfn_hf[l] = pos_of(start_bfn[l], 149, 0) / 256;
    end
    run_hyperframes(3, 7);
    freeze_far_end();

    for (int l = 2; l < 4; l++) begin
      bit [31:0] value;
      link_counter(l, LEV_TRK_BFN_ERR, value);
      $display("link %0d: BFN low byte flipped at BFN %0d HFN 149, TRK_BFN_ERR %0d", l, start_bfn[l], value);
      if (value != DR59_ERRORS_PER_FLIP) fail($sformatf("link %0d TRK_BFN_ERR %0d, expected %0d", l, value,
                                                        DR59_ERRORS_PER_FLIP));
      expect_link_counter(l, LEV_TRK_HFN_ERR, 0, "TRK_HFN_ERR");
      expect_link_counter(l, LEV_TRK_RESYNC, 0, "TRK_RESYNC");
    end
  endtask

  // SHARED LOCAL MAC AND ROE ETHERTYPE
  // Link 1 has the local MAC and EtherType of link 0, egress alone and its
  // AxC flow under flow_id 2. Every frame of the pair goes to link 0, where
  // flow_id 2 is not valid.
  localparam int DR50_FRAMES = 3;   // per port

  task automatic test_dr50_shared_pair();
    /*verilator no_inline_task*/
    byte unsigned d[$];
    byte unsigned plain[$];
    int fco_outcomes[3] = '{LEV_FCO_FRAMES, LEV_FCO_POLICE, LEV_FCO_OVERFLOW};
    bit [31:0] taken;
    bit [31:0] value;
    bf_period_milli = 40000;
    fast_link(0);
    cfg[1].default_map();
    cfg[1].ing_en = 0;
    cfg[1].port_pri = 1;
    cfg[1].port_bak = 0;
    cfg[1].lmac = cfg[0].lmac;
    cfg[1].pmac = cfg[0].pmac;
    axc_flow(1, 0, 32, 0, 0, 0, 2);
    cfg[1].flow_en[35] = 1;
    cfg[1].flow_id[35] = 35;
    global_setup();
    configure_link(0, 0, 0);
    configure_link(1, 0, 0);
    start_framer(0, 0, 0);
    run_hyperframes(0, 2);

    // Link 1 packets on both ports
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < DR50_FRAMES; i++) begin
        craft_axc(1, 0, 10 * p + i, 3, 8 * i, 1'b0, d);
        rx_inject(p, d, RX_GOOD, longint'(cycle) + 20 * i);
      end
    end

    // The RoE pair with the fast C&M source address of link 1, then a plain frame from that address
    craft_axc(1, 0, 20, 3, 0, 1'b0, d);
    for (int i = 0; i < 6; i++) d[6+i] = cfg[1].fsa[47-8*i-:8];
    rx_inject(1, d, RX_GOOD, longint'(cycle) + 200);
    craft_plain(48'h02_BB_00_00_00_01, cfg[1].fsa, 'h88B5, 64, plain);
    fcm_expect[1].push_back(plain);
    rx_inject(1, plain, RX_GOOD, longint'(cycle) + 400);
    run_hyperframes(0, 2);
    freeze_far_end();

    check_link(0, 512);
    check_flow_counters(0, 0, 0);
    expect_flow_counter(0, 0, FEV_RX_PKTS, rx_all_pkts[0][0], "RX_PKTS");
    expect_port_counter(0, PEV_RX_BAD_HDR, DR50_FRAMES, "RX_BAD_HDR");
    expect_port_counter(1, PEV_RX_BAD_HDR, DR50_FRAMES + 1, "RX_BAD_HDR");
    expect_port_counter(0, PEV_RX_UNKNOWN, 0, "RX_UNKNOWN");
    expect_port_counter(1, PEV_RX_UNKNOWN, 0, "RX_UNKNOWN");
    for (int code = FEV_RX_PKTS; code <= FEV_ALIGN; code++) expect_flow_counter(1, 0, code, 0, "receive");

    // Link 1 takes the plain frame as fast C&M and nothing else
    taken = 0;
    foreach (fco_outcomes[i]) begin
      link_counter(1, fco_outcomes[i], value);
      taken += value;
    end
    $display("link 1: %0d fast C&M frames taken, %0d at the framer", taken, fco_frames[1]);
    if (taken != 1) fail($sformatf("link 1 took %0d fast C&M frames, expected 1", taken));
    if (fco_frames[0] != 0) fail("a frame reached the fast C&M framer port of link 0");
  endtask

  // FAST C&M PAGES
  // tready is held low, so no page returns. Two 252-byte frames take one
  // page each and 127 of 253 bytes two each, which fills the 256 pages.
  task automatic test_dr51_fcm_pages();
    /*verilator no_inline_task*/
    bit [47:0] sa = 48'h02_CC_00_00_00_01;    // no link's fast C&M address, counted unknown on return
    int sizes[$];
    int one_page = 0;
    int two_pages = 0;
    bit [31:0] value;
    bf_period_milli = 40000;
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(32);
    cfg[0].flow_en[35] = 1;
    cfg[0].flow_id[35] = 35;
    eg_skip[0] = 1;
    global_setup();
    wr(R_PORT_STALL, 32'd0);
    start_link(0, 0, 0);
    run_hyperframes(0, 1);

    ready_pct[0] = 0;
    sizes = '{252, 252};
    repeat (127) sizes.push_back(253);
    sizes.push_back(252);
    sizes.push_back(253);
    foreach (sizes[i]) fcm_send(0, 48'h02_BB_00_00_00_01, sa, sizes[i]);
    for (int i = 0; i < 400000 && fcm_queue[0].size() + fcm_cur[0].size() > 0; i++) @(posedge clk);
    repeat (2000) @(posedge clk);
    link_counter(0, LEV_PKT_NOPAGE, value);
    $display("link 0: %0d frames from the framer, PKT_NOPAGE %0d with tready low, %0d frames taken by the MAC", sizes.size(),
             value, tx_frames[0]);
    if (value != 2) fail($sformatf("PKT_NOPAGE %0d with tready low, expected 2", value));

    // Release the port
    ready_pct[0] = 100;
    for (int i = 0; i < 100000 && fcm_tx_idx[0] < sizes.size() - 2; i++) @(posedge clk);
    run_hyperframes(0, 1);
    freeze_far_end();
    foreach (rv_fcm_len[i]) begin
      if (rv_fcm_len[i] == 256) one_page++;
      else if (rv_fcm_len[i] == 257) two_pages++;
    end
    $display("link 0: %0d frames of 256 bytes and %0d of 257 bytes on the wire", one_page, two_pages);
    if (one_page != 2 || two_pages != 127) fail("frames on the wire differ from the page rule");
    if (fcm_tx_idx[0] != sizes.size() - 2) fail($sformatf("%0d fast C&M frames in order on the wire, expected %0d",
                                                           fcm_tx_idx[0], sizes.size() - 2));
    expect_link_counter(0, LEV_PKT_NOPAGE, 2, "PKT_NOPAGE");
    expect_link_counter(0, LEV_PKT_CAP, 0, "PKT_CAP");
    expect_link_counter(0, LEV_FCI_POLICE, 0, "FCI_POLICE");
    expect_flow_counter(0, 35, FEV_TX_DROP, 2, "fast C&M TX_DROP");
    expect_flow_counter(0, 35, FEV_TX_PKTS, sizes.size() - 2, "fast C&M TX_PKTS");
  endtask

  // LINK COUNTER INDEX
  // Link 0 delivers three fast C&M frames to its framer and is then shed by
  // a failure of port 0. Every one of the 24 counters is read.
  localparam int DR52_LINK_COUNTERS = 24;
  localparam int DR52_FCM_FRAMES = 3;

  task automatic test_dr52_link_cnt_index();
    /*verilator no_inline_task*/
    int expected[DR52_LINK_COUNTERS];
    bit [31:0] value;
    bit err;
    longint closed;
    longint started;
    longint ingress_end;
    int starts;
    bf_period_milli = 40000;
    fast_link(0);
    cfg[0].flow_en[35] = 1;
    cfg[0].flow_id[35] = 35;
    global_setup();
    wr(R_SHED, 32'h1);
    start_link(0, 0, 0);
    run_hyperframes(0, 1);

    for (int i = 0; i < DR52_FCM_FRAMES; i++) fcm_send(0, 48'h02_BB_00_00_00_01, cfg[0].fsa, 100);
    for (int i = 0; i < 100000 && fco_frames[0] < DR52_FCM_FRAMES; i++) @(posedge clk);
    run_hyperframes(0, 1);

    // Fail port 0 between frames
    for (int quiet = 0; quiet < 20; quiet++) begin
      @(posedge clk);
      if (tx_tvalid[0]) quiet = 0;
    end
    eth_link_up[0] <= 1'b0;
    eg_run[0] = 0;
    run_hyperframes(0, 1);
    freeze_far_end();

    closed = live_frames(0) / cfg[0].nbf;
    started = eg_bf_count[0] + ((eg_off[0] > 0) ? 1 : 0);
    ingress_end = (fr_pos[0] + ((fr_off[0] > 0) ? 1 : 0) - grid_origin[0] + POS_MOD) % POS_MOD;
    starts = int'((ingress_end + 255) / 256);
    foreach (expected[i]) expected[i] = 0;
    expected[LEV_FCI_FRAMES] = DR52_FCM_FRAMES;
    expected[LEV_PKT_SHED] = int'(closed - mdl_pkts[0][0]);
    expected[LEV_FCO_FRAMES] = DR52_FCM_FRAMES;
    expected[21] = int'((started + 255) / 256);
    expected[22] = starts;
    $display("link 0: %0d packets closed, %0d on the wire, %0d egress and %0d ingress basic frames", closed,
             mdl_pkts[0][0], started, ingress_end);
    for (int i = 0; i < DR52_LINK_COUNTERS; i++) begin
      link_counter(0, i, value);
      $display("LINK_CNT %2d: %0d, expected %0d", i, value, expected[i]);

      // TRK_HF may or may not count the start at which the link went live
      if (i == 22 && (value == expected[i] || value + 1 == expected[i])) continue;
      if (value != expected[i]) fail($sformatf("LINK_CNT %0d is %0d, expected %0d", i, value, expected[i]));
    end
    if (expected[LEV_PKT_SHED] == 0) fail("no packet was shed");
    apb_read(lbase(0) + L_LINK_CNT + 4 * DR52_LINK_COUNTERS, value, err);
    if (!err) fail("LINK_CNT 24 answered without PSLVERR");
  endtask

  // FIFTH FAST C&M FRAME AGAINST THE HEAD FRAME
  // Four 64-byte frames wait in the FIFO toward the framer of link 0 with
  // fco_ready low. A fifth arrives on port 1 and fco_ready rises at a cycle
  // that moves against its arrival in steps of DR55_STEP.
  localparam int DR55_STEPS = 40;
  localparam int DR55_STEP = 6;
  localparam int DR55_FIRST = -150;   // release minus the due cycle of the fifth frame

  longint rv_rx_last[2][$];         // cycle of every rx_tlast, by port
  longint rv_fco_last[4][$];        // cycle of every fco_last taken, by link

  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) if (rx_tvalid[p] && rx_tlast[p]) rv_rx_last[p].push_back(longint'(cycle));
    for (int l = 0; l < 4; l++) if (fco_valid[l] && fco_ready[l] && fco_last[l]) rv_fco_last[l].push_back(longint'(cycle));
  end

  task automatic test_dr55_fco_head();
    /*verilator no_inline_task*/
    byte unsigned d[$];
    bit kept[DR55_STEPS];
    longint margin[DR55_STEPS];
    int drops = 0;
    int changes = 0;
    bit [31:0] value;
    bf_period_milli = 40000;
    fast_link(0);
    cfg[0].flow_en[35] = 1;
    cfg[0].flow_id[35] = 35;
    fcm_far_gaps[0] = 1;
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 2);

    for (int k = 0; k < DR55_STEPS; k++) begin
      int offset = DR55_FIRST + DR55_STEP * k;
      int delivered = fco_frames[0];
      int head = rv_fco_last[0].size();
      int arrivals;
      longint due;
      longint released;
      longint fifth_end;

      // Four frames queued
      fco_ready_pct = 0;
      repeat (20) @(posedge clk);
      for (int i = 0; i < 4; i++) begin
        craft_plain(48'h02_BB_00_00_00_01, cfg[0].fsa, 'h88B5, 64, d);
        fcm_expect[0].push_back(d);
        rx_inject(1, d, RX_GOOD, longint'(cycle) + i);
      end
      repeat (400) @(posedge clk);

      // The fifth frame and the release of fco_ready
      craft_plain(48'h02_BB_00_00_00_01, cfg[0].fsa, 'h88B5, 64, d);
      fcm_expect[0].push_back(d);
      arrivals = rv_rx_last[1].size();
      due = longint'(cycle) + 200;
      rx_inject(1, d, RX_GOOD, due);
      while (longint'(cycle) < due + offset) @(posedge clk);
      fco_ready_pct = 100;
      released = longint'(cycle) + 1;
      for (int i = 0; i < 3000 && rv_rx_last[1].size() == arrivals; i++) @(posedge clk);
      repeat (1000) @(posedge clk);
      fifth_end = (rv_rx_last[1].size() > arrivals) ? rv_rx_last[1][arrivals] : -1;
      if (fifth_end < 0 || rv_fco_last[0].size() <= head) begin
        fail($sformatf("step %0d: the fifth frame or the head frame did not end", k));
        continue;
      end
      kept[k] = fco_frames[0] - delivered == 5;
      margin[k] = fifth_end - rv_fco_last[0][head];
      if (!kept[k]) drops++;
      $display("step %0d: fco_ready rises %0d cycles before the fifth frame ends, head frame ends %0d cycles before it, %s",
               k, fifth_end - released, margin[k], kept[k] ? "kept" : "dropped");
      if (fco_frames[0] - delivered != 4 + kept[k]) fail($sformatf("step %0d: %0d frames at the framer", k,
                                                                     fco_frames[0] - delivered));

      // Once the head frame has left, it no longer counts as queued
      if (!kept[k] && margin[k] >= 0) fail($sformatf("step %0d: fifth frame dropped after the head frame ended", k));
      if (k > 0 && kept[k] != kept[k-1]) changes++;
    end
    $display("%0d of %0d fifth frames dropped, %0d changes of outcome", drops, DR55_STEPS, changes);
    if (drops == 0 || drops == DR55_STEPS) fail("the sweep did not cross the head frame");
    if (changes > 1) fail("outcome of the fifth frame is not monotonic in the release");
    expect_link_counter(0, LEV_FCO_OVERFLOW, drops, "FCO_OVERFLOW");
    expect_link_counter(0, LEV_FCO_FRAMES, fco_frames[0], "FCO_FRAMES");
    expect_link_counter(0, LEV_FCO_POLICE, 0, "FCO_POLICE");
    freeze_far_end();
    check_link(0, 256);
  endtask

  // ARRIVALS AND PLAYOUT BY POSITION
  longint rv_rx_at[longint];        // last rx_tlast of a RoE frame on port 0, by flow_id * 2^31 + sequence
  longint rv_fo_at[longint];        // first taken egress beat of each label of link 0 in BFN 0
  int     rv_rx_beat;
  longint rv_rx_key;
  longint rv_fo_label;

  function automatic longint rv_key(int flow_id, longint seq);
    return (longint'(flow_id) << 31) + seq;
  endfunction

  always @(posedge clk) begin
    if (rx_tvalid[0]) begin
      if (rv_rx_beat == 1) rv_rx_key = longint'(rx_tdata[61:56]) << 31;
      if (rv_rx_beat == 2) rv_rx_key += {rx_tdata[6:0], rx_tdata[15:8], rx_tdata[23:16], rx_tdata[31:24]};
      rv_rx_beat++;
      if (rx_tlast[0]) begin
        rv_rx_at[rv_rx_key] = longint'(cycle);
        rv_rx_beat = 0;
      end
    end
    if (fo_valid[0] && fo_ready[0] && fo_offset[8:0] == 0 && fo_hfn[7:0] < 150) begin
      rv_fo_label = longint'(fo_hfn[7:0]) * 256 + fo_bf[7:0];
      if (!rv_fo_at.exists(rv_fo_label)) rv_fo_at[rv_fo_label] = longint'(cycle);
    end
  end

  // PLAYOUT WRITER AGAINST THE READER
  // Flow 0 carries one basic frame per packet, so sequence n is position
  // 256 + n. Every third packet is held back by 2 cycles more than the one
  // before, across the edge where the reader fetches its position. The
  // packet one lap later is dropped, so its position must play zeros.
  localparam int DR33_PACKETS = 350;
  localparam int DR33_STEP = 2;
  localparam int DR33_SPACING = 3;
  localparam int DR33_WINDOW = 50;
  localparam int DR33_FIRST_DELAY = 1000;
  localparam int DR33_FIRST_SEQ = 600;
  localparam int DR33_DECISION = 40;   // cycles in which a decided packet can still lose a position

  task automatic test_dr33_writer_reader();
    /*verilator no_inline_task*/
    longint margin[$];
    bit zero[$];
    int order[$];
    int zeros = 0;
    int stale = 0;
    int changes = 0;
    bit [31:0] late;
    bit [31:0] early;
    bit [31:0] dup;
    bit [31:0] lost;
    bf_period_milli = 40000;
    cfg[0].default_map();
    cfg[0].nbf = 1;
    cfg[0].win = DR33_WINDOW;
    cfg[0].delay = delay_cycles(64);
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    loop_delay = 1000;
    for (int k = 0; k < DR33_PACKETS; k++) begin
      int seq = DR33_FIRST_SEQ + DR33_SPACING * k;
      longint p = 256 + seq;
      rules.push_back('{1, seq, IMP_DELAY, DR33_FIRST_DELAY + DR33_STEP * k});
      rules.push_back('{1, seq + DR33_WINDOW, IMP_DROP, 0});
      either_zero[0][p] = 1;
      either_zero[0][p+DR33_WINDOW] = 1;
    end
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 8);
    freeze_far_end();
    check_link(0, 1024);

    // Outcome of each held packet against its arrival before the playout of its position
    for (int k = 0; k < DR33_PACKETS; k++) begin
      int seq = DR33_FIRST_SEQ + DR33_SPACING * k;
      longint p = 256 + seq;
      if (!either_seen[0].exists(p) || !rv_rx_at.exists(rv_key(1, seq)) || !rv_fo_at.exists(p)) begin
        fail($sformatf("position %0d not played or its packet not received", p));
        continue;
      end
      margin.push_back(rv_fo_at[p] - rv_rx_at[rv_key(1, seq)]);
      zero.push_back(either_seen[0][p]);
      zeros += either_seen[0][p];
      if (!(either_seen[0].exists(p + DR33_WINDOW) && either_seen[0][p+DR33_WINDOW])) stale++;
    end
    // Sort by margin, largest first
    foreach (margin[i]) order.push_back(i);
    for (int i = 0; i < order.size(); i++) begin
      for (int j = i + 1; j < order.size(); j++) begin
        if (margin[order[j]] > margin[order[i]]) begin
          int swap = order[i];
          order[i] = order[j];
          order[j] = swap;
        end
      end
    end
    for (int i = 1; i < order.size(); i++) if (zero[order[i]] != zero[order[i-1]]) changes++;
    if (zeros > 0 && zeros < margin.size()) begin
      longint data_min = 1000000;
      longint zero_max = -1000000;
      foreach (margin[i]) begin
        if (!zero[i] && margin[i] < data_min) data_min = margin[i];
        if (zero[i] && margin[i] > zero_max) zero_max = margin[i];
      end
      $display("data played with arrivals at least %0d cycles ahead of playout, zeros with at most %0d", data_min,
               zero_max);
    end
    flow_counter(0, 0, FEV_LATE, late);
    flow_counter(0, 0, FEV_EARLY, early);
    flow_counter(0, 0, FEV_DUP, dup);
    flow_counter(0, 0, FEV_LOST, lost);
    $display("%0d held packets, %0d played as zeros, %0d changes of outcome by arrival; LATE %0d EARLY %0d DUP %0d LOST %0d",
             margin.size(), zeros, changes, late, early, dup, lost);
    if (zeros == 0 || zeros == margin.size()) fail("the sweep did not cross the reader");
    if (changes > 1) fail("outcome is not monotonic in the arrival ahead of playout");
    if (stale > 0) fail($sformatf("%0d positions one lap after a held packet played data instead of zeros", stale));

    // A zero position is late or accepted and lost, and is counted lost once
    if (late > zeros) fail($sformatf("LATE %0d above the %0d positions played as zeros", late, zeros));
    if (zeros - late > DR33_DECISION / DR33_STEP) fail($sformatf("%0d packets accepted and lost, more than %0d cycles of decision",
                                                                zeros - late, DR33_DECISION));
    if (lost != zeros + DR33_PACKETS) fail($sformatf("LOST %0d, expected %0d", lost, zeros + DR33_PACKETS));
    if (early != 0 || dup != 0) fail("held packets counted early or duplicate");
  endtask

  // LATE PACKET OF THE OLD BANK AFTER COMPLETION
  // Container 0 shrinks from 32 to 24 bits at h. The last packet before h is
  // held back until after the commit has completed, so it is checked against
  // the new bank.
  localparam int DR53_HOLD = 30000;

  task automatic test_dr53_late_old_bank();
    /*verilator no_inline_task*/
    link_cfg next;
    bit [31:0] value;
    int h;
    int seq;
    longint done_at;
    bf_period_milli = 40000;
    fast_link(0);
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 1);

    next = new cfg[0];
    next.axc_nc[0] = 24;
    next.alloc_rings();
    next.ring_base[0] += rings_end(cfg[0]);
    program_link(0, next);
    rd(lbase(0) + L_ING_HF, value);
    h = (value[19:0] + 2) % HF_MOD;
    seq = int'((longint'(h) * 256 - cfg[0].nbf - grid_origin[0]) / cfg[0].nbf);
    rules.push_back('{1, seq, IMP_LOSE_LATE, DR53_HOLD});
    cfg_new[0] = next;
    grid_origin_new[0] = longint'(h) * 256;
    cfg_switch_hf[0] = h;
    $display("link 0: commit at hyperframe %0d, ingress at %0d, sequence %0d held back", h, value[19:0], seq);
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | ((h % 150) << 16) | (h / 150));
    read_status(0, value);
    if (value[2] || !value[0]) fail($sformatf("commit not accepted, STATUS 0x%03x", value));
    wait_commit_done(0, 3000);
    done_at = longint'(cycle);
    run_hyperframes(0, 3);
    freeze_far_end();

    if (!rv_rx_at.exists(rv_key(1, seq))) fail("the held packet never arrived");
    else begin
      $display("commit completed at cycle %0d, the held packet arrived at %0d", done_at, rv_rx_at[rv_key(1, seq)]);
      if (rv_rx_at[rv_key(1, seq)] <= done_at) fail("the held packet arrived before the commit completed");
    end
    check_link(0, 1024);
    expect_port_counter(0, PEV_RX_BAD_HDR, 1, "RX_BAD_HDR");
    expect_flow_counter(0, 0, FEV_LATE, 0, "LATE");
    expect_flow_counter(0, 0, FEV_EARLY, 0, "EARLY");
    expect_flow_counter(0, 0, FEV_DUP, 0, "DUP");
    expect_flow_counter(0, 0, FEV_ALIGN, 0, "ALIGN");
    expect_flow_counter(0, 0, FEV_LOST, cfg[0].nbf, "LOST");
    expect_flow_counter(0, 0, FEV_SEQ_GAP, exp_gap[0][0], "SEQ_GAP");

    // The model takes the held packet as an arrival of the old length
    expect_flow_counter(0, 0, FEV_OOO, exp_ooo[0][0] - 1, "OOO");
    expect_flow_counter(0, 0, FEV_RX_PKTS, rx_all_pkts[0][0] - 1, "RX_PKTS");
  endtask

  // PAGE REQUESTS WHILE PAGES RETURN
  // Fifteen one-page flows hold tready low until the pool is empty and then
  // release it at a different basic frame of the packet period each time, so
  // page requests meet pages on their way back.
  localparam int DR56_CONTAINERS = 15;
  localparam int DR56_HOLDS = 3;
  localparam int DR56_EXTRA = 4;       // packet periods with tready low after the pool is used up

  task automatic test_dr56_page_return();
    /*verilator no_inline_task*/
    longint low = 0;
    int dropped = 0;
    bit [31:0] sent;
    bit [31:0] count;
    bit [31:0] settled;
    bf_period_milli = 40000;
    cfg[0].default_map();
    cfg[0].nbf = 16;
    cfg[0].delay = delay_cycles(32);
    for (int c = 0; c < DR56_CONTAINERS; c++) axc_flow(0, c, 32, 32 * c, 0, 0, c + 1);
    eg_skip[0] = 1;
    allow_seq_gaps = 1;
    global_setup();
    wr(R_PORT_STALL, 32'd0);
    start_link(0, 0, 0);
    run_hyperframes(0, 1);

    for (int hold = 0; hold < DR56_HOLDS; hold++) begin
      longint first;
      longint last;
      wait_mid_packet(0);
      ready_pct[0] = 0;
      first = live_frames(0) / cfg[0].nbf + 1;
      while (live_frames(0) / cfg[0].nbf < first + TX_PAGES / DR56_CONTAINERS + DR56_EXTRA) @(posedge clk);
      while (live_frames(0) % cfg[0].nbf != 2 * hold) @(posedge clk);
      ready_pct[0] = 100;
      last = live_frames(0) / cfg[0].nbf - 1;
      low += (last - first + 1) * DR56_CONTAINERS - TX_PAGES;
      $display("hold %0d: packets %0d to %0d asked with tready low, released at basic frame %0d of the period", hold, first,
               last, 2 * hold);
      repeat (6000) @(posedge clk);
    end

    // No drop once every page is back
    link_counter(0, LEV_PKT_NOPAGE, settled);
    run_hyperframes(0, 1);
    freeze_far_end();
    expect_link_counter(0, LEV_PKT_NOPAGE, settled, "PKT_NOPAGE after the pages returned");
    for (int c = 0; c < DR56_CONTAINERS; c++) begin
      flow_counter(0, c, FEV_TX_DROP, count);
      flow_counter(0, c, FEV_TX_PKTS, sent);
      dropped += count;
      if (count != mdl_seq_skipped[0][c]) fail($sformatf("flow %0d TX_DROP %0d, %0d sequence numbers missing on the wire", c,
                                                         count, mdl_seq_skipped[0][c]));
      if (sent != mdl_pkts[0][c]) fail($sformatf("flow %0d TX_PKTS %0d, %0d packets on the wire", c, sent, mdl_pkts[0][c]));
    end
    $display("link 0: %0d packets dropped, at least %0d expected while no page returned", dropped, low);
    if (dropped < low) fail($sformatf("%0d drops, fewer than the %0d requests that found the pool empty", dropped, low));
    expect_link_counter(0, LEV_PKT_NOPAGE, dropped, "PKT_NOPAGE");
    expect_link_counter(0, LEV_PKT_CAP, 0, "PKT_CAP");
    expect_link_counter(0, LEV_PKT_SHED, 0, "PKT_SHED");
  endtask

  // UNDERRUN DECIDED WHEN QUEUED
  // The builder underrun case with the pulls stopped across the end of the
  // clearing, so beats queued while starved are taken after it.
  localparam int DR58_PAUSE = 200;

  task automatic test_dr58_underrun_queued();
    /*verilator no_inline_task*/
    test_regs_bld_underrun(DR58_PAUSE);
  endtask

  // SLOW C&M LINE BEHIND A FAST FAR END UNDER FULL LOAD
  // Link 0 carries slow C&M in one control word per hyperframe (X 1, 2.4
  // Mb/s), and its own framer sends none. A burst of one-segment frames is
  // injected on port 0 as from a far end with a faster line, while all four
  // links run the full load. P_cm 448 leaves nine places in the window, so
  // the burst outruns the line side and the window.
  localparam int SH_FRAMES = 20;
  localparam int SH_PCM = 448;
  localparam int SH_FIRST_SEQ = 5000;
  localparam int SH_DRAIN_HF = 6;

  function automatic void rv_craft_scm(int l, longint seq, byte unsigned body[$], int nbits, output byte unsigned d[$]);
    rv_craft_seg(l, seq, 1'b1, 1'b1, body, nbits, d);
  endfunction

  function automatic void rv_craft_seg(int l, longint seq, bit first, bit last, byte unsigned body[$], int nbits,
                                       output byte unsigned d[$]);
    int pad = (25 + body.size() < 60) ? 60 - 25 - body.size() : 0;
    d.delete();
    push_mac(d, cfg[l].lmac);
    push_mac(d, cfg[l].lmac);
    d.push_back(8'(cfg[l].etype >> 8));
    d.push_back(8'(cfg[l].etype));
    d.push_back(8'h00);
    d.push_back({1'b0, last, 6'(cfg[l].flow_id[34])});
    d.push_back({1'b0, 7'(seq >> 24)});
    d.push_back(8'(seq >> 16));
    d.push_back(8'(seq >> 8));
    d.push_back(8'(seq));
    d.push_back(8'h00);
    d.push_back({7'h00, first});
    d.push_back({1'b0, 3'(nbits % 8), 4'h0});        // valid bits of the last byte
    d.push_back(8'(pad));
    d.push_back(8'h10);
    foreach (body[i]) d.push_back(body[i]);
    for (int i = 0; i < pad; i++) d.push_back(8'h00);
  endfunction

  task automatic test_scm_hold_load();
    /*verilator no_inline_task*/
    int matched;
    bit [31:0] value;
    setup_full("");
    if (errors > 0) return;
    for (int x = 0; x < 256; x++) if (cfg[0].map_cls[x] == CLS_SCM && x != 1) cfg[0].map_cls[x] = CLS_NONE;
    cfg[0].pcm = SH_PCM;
    cfg[0].scm_max = 4 * SH_PCM;

    // Latency is measured by load_full, here only drops and counters count
    ld_lat_on = 0;
    for (int l = 0; l < ld_links; l++) print_link(l);
    $display("link 0: %0d slow C&M bytes per hyperframe", cfg[0].class_bytes(CLS_SCM));
    ld_jitter_roe_only = 1;
    global_setup();
    if (ld_first_refusal() >= 0) begin
      fail($sformatf("the model refuses link %0d", ld_first_refusal()));
      return;
    end
    for (int l = 0; l < ld_links; l++) configure_link(l, ld_bfn[l], ld_hfn[l]);
    for (int l = 0; l < ld_links; l++) start_framer(l, ld_bfn[l], ld_hfn[l]);
    run_hyperframes(0, 1);
    for (int l = 0; l < ld_links; l++) begin
      scm_enable[l] = l > 0;
      for (int i = 0; i < ld_fcm_frames[l]; i++) fcm_send(l, 48'h02_BB_00_00_00_01, cfg[l].fsa, $urandom_range(60, ld_fcm_max));
    end
    run_hyperframes(0, 1);

    // Burst from the far end of link 0
    for (int i = 0; i < SH_FRAMES; i++) begin
      byte unsigned body[$];
      byte unsigned d[$];
      int nbits = $urandom_range(9, 16);
      for (int k = 0; k < (nbits + 7) / 8; k++) body.push_back(8'($urandom));
      if (nbits % 8 != 0) body[body.size()-1] &= 8'(8'hFF << (8 - nbits % 8));
      scm_sent[0].push_back(body);
      scm_sent_bits[0].push_back(nbits);
      rv_craft_scm(0, SH_FIRST_SEQ + i, body, nbits, d);
      rx_inject(0, d, RX_GOOD, longint'(cycle) + 20 + i);
    end
    run_hyperframes(0, SH_DRAIN_HF);
    for (int l = 0; l < ld_links; l++) scm_enable[l] = 0;
    run_hyperframes(0, 1);
    freeze_far_end();

    for (int l = 1; l < ld_links; l++) check_load_link(l, ld_min_compared, ld_fcm_frames[l]);

    // Link 0: every frame of the burst at the far line bit-exact, or counted
    matched = check_scm(0);
    check_link(0, ld_min_compared);
    check_load_flow_all(0);
    link_counter(0, LEV_HDO_REASM, value);
    $display("link 0: %0d of %0d injected frames at the far framer, HDO_REASM %0d", matched, SH_FRAMES, value);
    if (value != SH_FRAMES - matched) fail($sformatf("link 0: %0d frames not delivered, HDO_REASM %0d", SH_FRAMES - matched,
                                                     value));
    expect_link_counter(0, LEV_HDO_FRAMES, matched, "HDO_FRAMES");
    expect_link_counter(0, LEV_HDO_DUP, 0, "HDO_DUP");
    expect_link_counter(0, LEV_HDI_FRAMES, 0, "HDI_FRAMES");
    expect_link_counter(0, LEV_FCI_FRAMES, ld_fcm_frames[0], "FCI_FRAMES");
    expect_link_counter(0, LEV_FCO_FRAMES, ld_fcm_frames[0], "FCO_FRAMES");
    for (int i = 0; i < 17; i++) begin
      if (i inside {LEV_HDI_FRAMES, LEV_FCI_FRAMES, LEV_FCO_FRAMES}) continue;
      expect_link_counter(0, i, 0, $sformatf("event %0d", i));
    end
    if (fco_frames[0] != ld_fcm_frames[0]) fail($sformatf("link 0: %0d fast C&M frames of %0d reached the far framer",
                                                          fco_frames[0], ld_fcm_frames[0]));
    check_load_ports();
    expect_egress_running(4'hF);
  endtask

  // MAXIMUM WAIT FROM THE INGRESS BANK
  // Link 1 sends only fast C&M and has moved onto port 0, where 1200-byte
  // frames are always held by the close estimate of link 0. A commit of link
  // 1 lowers its fast C&M maximum wait, and the playout delay keeps the commit
  // busy for 700 basic frames after the ingress passes h.
  localparam int DR48_NEW_WAIT = 4000;
  localparam int DR48_DELAY_BF = 700;

  task automatic rv_held_fcm(int l, string name, output longint took);
    longint from = longint'(cycle);
    int seen = fcm_tx_idx[l];
    fcm_send(l, 48'h02_BB_00_00_00_01, cfg[l].fsa, HELD_FRAME_BYTES);
    while (fcm_tx_idx[l] == seen && longint'(cycle) - from < 2 * MDL_CTRL_WAIT) @(posedge clk);
    took = (fcm_tx_idx[l] == seen) ? -1 : longint'(cycle) - from;
    $display("%s: %0d-byte frame on the wire %0d cycles after the hand-over", name, HELD_FRAME_BYTES, took);
  endtask

  task automatic test_dr48_wait_bank();
    /*verilator no_inline_task*/
    link_cfg next;
    bit [31:0] value;
    int h;
    longint took[3];
    bit busy;
    bf_period_milli = 40000;
    mdl_guard = MDL_PIPE_DEPTH;
    fast_link(0);
    cfg[0].nbf = 4;
    cfg[1].default_map();
    cfg[1].port_pri = 1;
    cfg[1].port_bak = 0;
    cfg[1].win = DR48_DELAY_BF + 100;
    cfg[1].delay = delay_cycles(DR48_DELAY_BF);
    cfg[1].flow_en[35] = 1;
    cfg[1].flow_id[35] = 35;
    global_setup();
    for (int l = 0; l < 2; l++) configure_link(l, 0, 0);
    for (int l = 0; l < 2; l++) start_framer(l, 0, 0);
    run_hyperframes(0, 1);
    eth_link_up[1] <= 1'b0;
    mdl_port_down[1] = 1;
    repeat (200) @(posedge clk);
    $display("port time %0.1f cycles less slack %0.1f against an AxC period of %0.1f cycles",
             gap_port_time(HELD_FRAME_BYTES + 4, 0), gap_slack(), cfg[0].nbf * gap_bf_cycles());
    rv_held_fcm(1, "old bank", took[0]);

    // Same bank with the shorter wait
    next = new cfg[1];
    program_link(1, next);
    wr(lbase(1) + L_FLOW + 32 * 35 + 12, DR48_NEW_WAIT);
    rd(lbase(1) + L_ING_HF, value);
    h = (value[19:0] + 2) % HF_MOD;
    wr(lbase(1) + L_COMMIT, 32'h8000_0000 | ((h % 150) << 16) | (h / 150));
    read_status(1, value);
    if (value[2] || !value[0]) fail($sformatf("commit not accepted, STATUS 0x%03x", value));
    while ((fr_pos[1] / 256) % HF_MOD != h) @(posedge clk);
    repeat (300) @(posedge clk);
    rv_held_fcm(1, "between h and the flip", took[1]);
    read_status(1, value);
    busy = value[0];
    if (!busy) fail("the commit completed before the frame left, so it was not judged between h and the flip");
    wait_commit_done(1, 3000);
    rv_held_fcm(1, "after the flip", took[2]);
    run_hyperframes(0, 1);
    freeze_far_end();

    if (took[0] < MDL_CTRL_WAIT) fail($sformatf("old bank: frame left after %0d cycles, before the wait of %0d", took[0],
                                                MDL_CTRL_WAIT));
    for (int i = 1; i < 3; i++) begin
      if (took[i] < DR48_NEW_WAIT || took[i] > (DR48_NEW_WAIT + MDL_CTRL_WAIT) / 2) begin
        fail($sformatf("frame %0d left after %0d cycles, the new wait is %0d and the old one %0d", i, took[i], DR48_NEW_WAIT,
                       MDL_CTRL_WAIT));
      end
    end
    check_link(0, 256);
    check_flow_counters(0, 0, 0);
    check_link(1, 256);
    if (mdl_held_unknown[0] != 0) fail($sformatf("port 0: the model cannot tell %0d holds", mdl_held_unknown[0]));
    expect_port_counter(0, PEV_TX_HELD, mdl_tx_held[0], "TX_HELD");
    expect_link_counter(1, LEV_FCI_FRAMES, 3, "FCI_FRAMES");
    expect_link_counter(1, LEV_CMT_REFUSED, 0, "CMT_REFUSED");
  endtask

  // COMMIT AFTER PACKETS OF h HAVE ARRIVED
  // The software rule is broken: h is one hyperframe ahead with a window of
  // 1024 basic frames, and a far end that has already switched sends its
  // first packets of h with the new container length before COMMIT is
  // written. The same packets from the loop-back are lost on the network.
  localparam int DR49_WINDOW = 1024;
  localparam int DR49_EARLY = 4;

  task automatic test_dr49_late_commit();
    /*verilator no_inline_task*/
    link_cfg next;
    link_cfg active;
    bit [31:0] value;
    bit [31:0] egress;
    int h;
    longint seq_h;
    bf_period_milli = 40000;
    fast_link(0);
    cfg[0].win = DR49_WINDOW;
    mark_gone_on_drop = 1;
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 1);

    next = new cfg[0];
    next.axc_nc[0] = 24;
    next.alloc_rings();
    next.ring_base[0] += rings_end(cfg[0]);
    program_link(0, next);

    // Early in a hyperframe, so that h stays ahead of ING_HF until COMMIT
    while (fr_pos[0] % 256 != 16) @(posedge clk);
    rd(lbase(0) + L_ING_HF, value);
    rd(lbase(0) + L_EGR_HF, egress);
    h = (value[19:0] + 1) % HF_MOD;
    seq_h = (longint'(h) * 256 - grid_origin[0]) / cfg[0].nbf;
    $display("link 0: h %0d, ING_HF %0d, EGR_HF %0d, software rule needs EGR_HF more than %0d hyperframes before h", h,
             value[19:0], egress[19:0], (DR49_WINDOW + 255) / 256 + 1);

    // Early packets of h in the new length
    active = cfg[0];
    cfg[0] = next;
    for (int k = 0; k < DR49_EARLY; k++) begin
      byte unsigned d[$];
      craft_axc(0, 0, seq_h + k, h % 150, k * next.nbf, k == 0, d);
      rx_inject(0, d, RX_GOOD, longint'(cycle) + 20 + k);
      rules.push_back('{1, int'(seq_h + k), IMP_DROP, 0});
    end
    cfg[0] = active;
    repeat (1000) @(posedge clk);
    expect_port_counter(0, PEV_RX_BAD_HDR, DR49_EARLY, "RX_BAD_HDR before the commit");

    cfg_new[0] = next;
    grid_origin_new[0] = longint'(h) * 256;
    cfg_switch_hf[0] = h;
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | ((h % 150) << 16) | (h / 150));
    read_status(0, value);
    if (value[2] || !value[0]) fail($sformatf("commit not accepted, STATUS 0x%03x", value));
    wait_commit_done(0, 3000);
    run_hyperframes(0, 3);
    freeze_far_end();

    // Their positions play as zeros and count as lost
    check_link(0, 1024);
    expect_port_counter(0, PEV_RX_BAD_HDR, DR49_EARLY, "RX_BAD_HDR");
    expect_flow_counter(0, 0, FEV_LOST, DR49_EARLY * next.nbf, "LOST");
    expect_flow_counter(0, 0, FEV_LATE, 0, "LATE");
    expect_flow_counter(0, 0, FEV_EARLY, 0, "EARLY");
    expect_flow_counter(0, 0, FEV_DUP, 0, "DUP");
    expect_flow_counter(0, 0, FEV_ALIGN, 0, "ALIGN");
    expect_flow_counter(0, 0, FEV_SEQ_GAP, exp_gap[0][0], "SEQ_GAP");
    expect_flow_counter(0, 0, FEV_OOO, exp_ooo[0][0], "OOO");
    expect_flow_counter(0, 0, FEV_RX_PKTS, rx_all_pkts[0][0], "RX_PKTS");
    expect_flow_counter(0, 0, FEV_TX_PKTS, mdl_pkts[0][0], "TX_PKTS");
    expect_link_counter(0, LEV_CMT_REFUSED, 0, "CMT_REFUSED");
  endtask

  // DRAIN OF A SHED LINK
  // Link 0 has fifteen one-page flows on port 0 and is shed when port 0
  // fails. tready is held low until the pool is used up, and port 0 fails
  // with the pool empty and frames queued. Link 1 runs on port 1.
  localparam int DR56_SHED_EXTRA = 3;   // packet periods with the pool used up before the failure

  task automatic test_dr56_shed_drain();
    /*verilator no_inline_task*/
    longint closed;
    longint on_wire = 0;
    bit [31:0] early_drops;
    bit [31:0] settled;
    bit [31:0] nopage;
    bit [31:0] shed;
    bit [31:0] cap;
    bit [31:0] value;
    bf_period_milli = 40000;
    cfg[0].default_map();
    cfg[0].nbf = 16;
    cfg[0].delay = delay_cycles(32);
    for (int c = 0; c < DR56_CONTAINERS; c++) axc_flow(0, c, 32, 32 * c, 0, 0, c + 1);
    eg_skip[0] = 1;
    allow_seq_gaps = 1;
    fast_link(1);
    cfg[1].port_pri = 1;
    cfg[1].port_bak = 0;
    global_setup();
    wr(R_PORT_STALL, 32'd0);
    wr(R_SHED, 32'h1);
    for (int l = 0; l < 2; l++) configure_link(l, 0, 0);
    for (int l = 0; l < 2; l++) start_framer(l, 0, 0);
    run_hyperframes(0, 1);

    // Pool used up with tready low
    wait_mid_packet(0);
    ready_pct[0] = 0;
    begin
      longint first = live_frames(0) / cfg[0].nbf + 1;
      while (live_frames(0) / cfg[0].nbf < first + TX_PAGES / DR56_CONTAINERS + DR56_SHED_EXTRA) @(posedge clk);
    end
    wait_mid_packet(0);
    link_counter(0, LEV_PKT_NOPAGE, early_drops);

    // Port 0 fails with the frames queued, and the drain returns the pages
    eth_link_up[0] <= 1'b0;
    eg_run[0] = 0;
    repeat (20) @(posedge clk);
    ready_pct[0] = 100;
    run_hyperframes(0, 1);
    link_counter(0, LEV_PKT_NOPAGE, settled);
    run_hyperframes(0, 1);

    // Stopped in mid-packet, so that no container of the next packet has closed
    wait_mid_packet(0);
    freeze_far_end();

    closed = live_frames(0) / cfg[0].nbf;
    for (int c = 0; c < DR56_CONTAINERS; c++) begin
      bit [31:0] sent;
      bit [31:0] dropped;
      flow_counter(0, c, FEV_TX_PKTS, sent);
      flow_counter(0, c, FEV_TX_DROP, dropped);
      if (sent != 0 || dropped != closed) $display("link 0 flow %0d: TX_PKTS %0d, TX_DROP %0d", c, sent, dropped);
      on_wire += mdl_pkts[0][c];
    end
    link_counter(0, LEV_PKT_NOPAGE, nopage);
    link_counter(0, LEV_PKT_SHED, shed);
    link_counter(0, LEV_PKT_CAP, cap);
    $display("link 0: %0d packets closed per flow, %0d on the wire, %0d aborted, PKT_NOPAGE %0d before the failure and %0d after, PKT_SHED %0d",
             closed, on_wire, tx_aborts[0], early_drops, nopage, shed);
    if (early_drops == 0) fail("the pool was not used up before the failure");
    if (nopage != settled) fail($sformatf("PKT_NOPAGE rose from %0d to %0d after the drain", settled, nopage));
    if (shed == 0) fail("no packet counted PKT_SHED");
    if (cap != 0) fail($sformatf("PKT_CAP %0d", cap));
    // An aborted frame stays queued, so it ends as sent or shed like any other
    if (tx_aborts[0] == 0) fail("no frame was cut by the failure");
    if (closed * DR56_CONTAINERS != on_wire + nopage + shed) begin
      fail($sformatf("%0d packets closed, %0d sent and %0d dropped (%0d attempts aborted)", closed * DR56_CONTAINERS,
                     on_wire, nopage + shed, tx_aborts[0]));
    end
    check_link(1, 256);
    check_flow_counters(1, 0, 0);
    expect_link_counter(1, LEV_PKT_SHED, 0, "PKT_SHED");
    expect_link_counter(1, LEV_PKT_NOPAGE, 0, "PKT_NOPAGE");
    expect_port_counter(0, PEV_FAILOVER, 1, "FAILOVER");
    expect_port_counter(0, PEV_TX_ABORT, tx_aborts[0], "TX_ABORT");
    expect_port_counter(0, PEV_TX_FRAMES, tx_frames[0], "TX_FRAMES");
    rd(R_PORT_STATUS, value);
    if (value[1:0] != 2'b01 || value[5] != 1'b1) fail($sformatf("PORT_STATUS 0x%02x", value));
  endtask

  // HELD FRAME WITH ONE CONDITION FAILING
  // Every AxC packet of link 0 needs two pages against a cap of one and is
  // dropped at the packetizer, so no AxC descriptor is ever queued while the
  // gather still publishes its closes. A 1200-byte frame of link 1 after the
  // failover is then held only because a close is always due within C - S,
  // and is counted when its maximum wait forces it out. 64-byte frames find a
  // gap and are not counted.
  localparam int DR57_LONG = 4;

  task automatic test_dr57_one_condition();
    /*verilator no_inline_task*/
    bit [47:0] da = 48'h02_BB_00_00_00_01;
    longint closed;
    bf_period_milli = 40000;
    mdl_guard = MDL_PIPE_DEPTH;
    cfg[0].default_map();
    cfg[0].nbf = 4;
    cfg[0].delay = delay_cycles(32);
    axc_flow(0, 0, 480, 0, 0, 0, 1);
    cfg[0].page_cap[0] = 1;
    eg_skip[0] = 1;
    cfg[1].default_map();
    cfg[1].egr_en = 0;
    cfg[1].port_pri = 1;
    cfg[1].port_bak = 0;
    cfg[1].flow_en[35] = 1;
    cfg[1].flow_id[35] = 35;
    global_setup();
    for (int l = 0; l < 2; l++) configure_link(l, 0, 0);
    for (int l = 0; l < 2; l++) start_framer(l, 0, 0);
    eg_run[1] = 0;
    run_hyperframes(0, 1);
    eth_link_up[1] <= 1'b0;
    mdl_port_down[1] = 1;
    repeat (200) @(posedge clk);
    $display("packet payload %0d bytes, port time %0.1f cycles less slack %0.1f against an AxC period of %0.1f cycles",
             cfg[0].nbf * cfg[0].axc_nc[0] / 8, gap_port_time(HELD_FRAME_BYTES + 4, 0), gap_slack(),
             cfg[0].nbf * gap_bf_cycles());

    for (int i = 0; i < DR57_LONG; i++) begin
      fcm_send(1, da, cfg[1].fsa, HELD_FRAME_BYTES);
      fcm_send(1, da, cfg[1].fsa, SHORT_FRAME_BYTES);
      wait_fcm_wire(1, 2 * i + 2, 2 * MDL_CTRL_WAIT, "port 0");
    end
    run_hyperframes(0, 1);
    freeze_far_end();

    closed = live_frames(0) / cfg[0].nbf;
    if (mdl_pkts[0][0] != 0) fail($sformatf("%0d AxC packets on the wire", mdl_pkts[0][0]));
    expect_link_counter(0, LEV_PKT_CAP, closed, "PKT_CAP");
    expect_link_counter(0, LEV_BLD_UNDERRUN, 0, "BLD_UNDERRUN");
    $display("port 0: model expects TX_HELD %0d for %0d long frames, %0d frames it cannot place", mdl_tx_held[0], DR57_LONG,
             mdl_held_unknown[0]);
    if (mdl_held_unknown[0] != 0) fail($sformatf("port 0: the model cannot tell %0d holds", mdl_held_unknown[0]));
    if (mdl_tx_held[0] != DR57_LONG) fail($sformatf("the model counts %0d holds, not one per long frame", mdl_tx_held[0]));
    expect_port_counter(0, PEV_TX_HELD, mdl_tx_held[0], "TX_HELD");
    expect_port_counter(0, PEV_TX_FRAMES, tx_frames[0], "TX_FRAMES");
    expect_port_counter(1, PEV_TX_HELD, 0, "TX_HELD");
    expect_link_counter(1, LEV_FCI_FRAMES, 2 * DR57_LONG, "FCI_FRAMES");
  endtask

  // SLOW C&M HOLD ACROSS LINKS AND PORTS
  // Each link's head is set by one complete frame, and sixteen first
  // segments of P_cm bytes whose second segments never come are then held
  // on odd numbers after it. A segment 61 or more numbers past the head must
  // wait at the input while incomplete frames are dropped. The loop-back
  // holds every RoE frame for DR64_HOLD cycles and releases them at 25 Gb/s
  // just behind those segments, so the receive buffer fills at the line rate
  // while they are judged.
  localparam int DR64_HEADS = 16;
  localparam int DR64_FIRST_SEQ = 7000;
  localparam int DR64_ROUNDS = 4;
  localparam int DR64_REORDER = 6000;
  localparam int DR64_SETTLE = 3000;
  localparam int DR64_HOLD = 1000;      // within the 16 basic frames of slack in the playout delay

  // One-segment frame that the far framer must play
  function automatic void rv_frame_in(int l, int p, longint seq, longint due);
    byte unsigned body[$];
    byte unsigned d[$];
    int nbits = $urandom_range(9, 16);
    for (int k = 0; k < (nbits + 7) / 8; k++) body.push_back(8'($urandom));
    if (nbits % 8 != 0) body[body.size()-1] &= 8'(8'hFF << (8 - nbits % 8));
    scm_sent[l].push_back(body);
    scm_sent_bits[l].push_back(nbits);
    rv_craft_seg(l, seq, 1'b1, 1'b1, body, nbits, d);
    rx_inject(p, d, RX_GOOD, due);
  endfunction

  // First segment of a frame whose next segment never arrives
  function automatic void rv_first_in(int l, int p, longint seq, longint due);
    byte unsigned body[$];
    byte unsigned d[$];
    for (int k = 0; k < cfg[l].pcm; k++) body.push_back(8'($urandom));
    rv_craft_seg(l, seq, 1'b1, 1'b0, body, 8 * cfg[l].pcm, d);
    rx_inject(p, d, RX_GOOD, due);
  endfunction

  // Full load, with the far framers of the injected links sending no slow C&M
  task automatic dr64_start(bit [3:0] injected);
    setup_full("");
    if (errors > 0) return;
    ld_lat_on = 0;
    for (int l = 0; l < ld_links; l++) print_link(l);
    ld_jitter_roe_only = 1;
    global_setup();
    if (ld_first_refusal() >= 0) begin
      fail($sformatf("the model refuses link %0d", ld_first_refusal()));
      return;
    end
    for (int l = 0; l < ld_links; l++) configure_link(l, ld_bfn[l], ld_hfn[l]);
    for (int l = 0; l < ld_links; l++) start_framer(l, ld_bfn[l], ld_hfn[l]);
    run_hyperframes(0, 1);
    for (int l = 0; l < ld_links; l++) begin
      scm_enable[l] = !injected[l];
      for (int i = 0; i < ld_fcm_frames[l]; i++) fcm_send(l, 48'h02_BB_00_00_00_01, cfg[l].fsa, $urandom_range(60, ld_fcm_max));
    end
    run_hyperframes(0, 1);
  endtask

  // Segments due just ahead of the released loop-back burst
  function automatic longint dr64_hold();
    ld_hold_from = longint'(cycle);
    ld_hold_until = ld_hold_from + DR64_HOLD;
    ld_hold_on = 1;
    return ld_hold_until - 40;
  endfunction

  task automatic dr64_check_link(int l, int frames, int dropped);
    int matched = check_scm(l);
    check_link(l, ld_min_compared);
    check_load_flow_all(l);
    $display("link %0d: %0d of %0d complete frames at the far framer", l, matched, frames);
    if (matched != frames) fail($sformatf("link %0d: %0d of %0d complete frames reached the far framer", l, matched, frames));
    expect_link_counter(l, LEV_HDO_REASM, dropped, "HDO_REASM");
    expect_link_counter(l, LEV_HDO_FRAMES, frames, "HDO_FRAMES");
    expect_link_counter(l, LEV_HDO_DUP, 0, "HDO_DUP");
    expect_link_counter(l, LEV_HDI_FRAMES, 0, "HDI_FRAMES");
    expect_link_counter(l, LEV_FCI_FRAMES, ld_fcm_frames[l], "FCI_FRAMES");
    expect_link_counter(l, LEV_FCO_FRAMES, ld_fcm_frames[l], "FCO_FRAMES");
    if (fco_frames[l] != ld_fcm_frames[l]) fail($sformatf("link %0d: %0d fast C&M frames of %0d reached the far framer", l,
                                                          fco_frames[l], ld_fcm_frames[l]));
  endtask

  // Link 0 at P_cm 64. In every round the two segments past the window,
  // base + 61 and base + 62, arrive on both ports in the same cycle. In
  // either order the first one judged drops 15 frames and both are then
  // held, and the reorder wait drops the last incomplete frame. That is 16
  // counts and 3 frames per round whatever the order.
  task automatic test_dr64_both_ports();
    longint base = DR64_FIRST_SEQ;
    dr64_start(4'b0001);
    if (errors > 0) return;
    wr(R_REORDER, 32'(DR64_REORDER));
    for (int r = 0; r < DR64_ROUNDS; r++) begin
      rv_frame_in(0, r % 2, base, longint'(cycle) + 20);
      repeat (400) @(posedge clk);

      for (int i = 0; i < DR64_HEADS; i++) rv_first_in(0, i % 2, base + 1 + 2 * i, longint'(cycle) + 20 + 30 * i);
      repeat (1200) @(posedge clk);

      // Listed in sequence order, which is the order at the far framer
      begin
        longint due = dr64_hold();
        rv_frame_in(0, 1, base + 2 * DR64_HEADS + 29, due);
        rv_frame_in(0, 0, base + 2 * DR64_HEADS + 30, due);
      end
      repeat (DR64_REORDER + DR64_SETTLE) @(posedge clk);
      base += 2 * DR64_HEADS + 31;
    end
    run_hyperframes(0, 1);
    for (int l = 0; l < ld_links; l++) scm_enable[l] = 0;
    run_hyperframes(0, 1);
    freeze_far_end();

    for (int l = 1; l < ld_links; l++) check_load_link(l, ld_min_compared, ld_fcm_frames[l]);

    // The pair of a round meets in one cycle and either order is allowed,
    // so the model's out-of-order count can differ by one per round
    begin
      bit [31:0] value;
      flow_counter(0, 34, FEV_OOO, value);
      $display("link 0 flow 34: OOO %0d, %0d in the model's arrival order", value, exp_ooo[0][34]);
      if (value + DR64_ROUNDS >= exp_ooo[0][34] && value <= exp_ooo[0][34] + DR64_ROUNDS) exp_ooo[0][34] = value;
    end
    dr64_check_link(0, 3 * DR64_ROUNDS, DR64_HEADS * DR64_ROUNDS);
    check_load_ports();
    expect_egress_running(4'hF);
  endtask

  // Every link at P_cm 64 holds its sixteen incomplete frames, and one
  // segment of each link, 62 numbers past its head, then arrives on port 0
  // back to back. Each drops all sixteen frames and starts a new head.
  task automatic test_dr64_four_links();
    longint base[4];
    dr64_start(4'hF);
    if (errors > 0) return;
    for (int l = 0; l < ld_links; l++) begin
      base[l] = DR64_FIRST_SEQ + 1000 * l;
      rv_frame_in(l, 0, base[l], longint'(cycle) + 20 + l);
    end
    repeat (400) @(posedge clk);

    for (int i = 0; i < DR64_HEADS; i++) begin
      for (int l = 0; l < ld_links; l++) rv_first_in(l, (i + l) % 2, base[l] + 1 + 2 * i, longint'(cycle) + 20 + 2 * i);
    end
    repeat (DR64_SETTLE) @(posedge clk);

    begin
      longint due = dr64_hold();
      for (int l = 0; l < ld_links; l++) rv_frame_in(l, 0, base[l] + 2 * DR64_HEADS + 31, due);
    end
    run_hyperframes(0, 2);
    freeze_far_end();

    for (int l = 0; l < ld_links; l++) dr64_check_link(l, 2, DR64_HEADS);
    check_load_ports();
    expect_egress_running(4'hF);
  endtask

  // RESYNCHRONIZATION UNDER FULL LOAD
  // Framer 0 jumps two packet periods on in mid basic frame, and the tracker
  // takes data again at X=0 of the next hyperframe, placed 12 or 16 basic
  // frames off the grid at N_bf 28. A grid started again there puts link 0's
  // packets on top of link 1's. A jump that is not a whole number of periods
  // would move link 0's closes in time against link 1's on any grid, and
  // link 1 would then miss its latency whatever the rule.
  // Link 0 carries AxC only, because a lost control word would garble its
  // control flows, and its window is widened by the jump because the egress
  // keeps its timeline while the source runs further ahead.
  localparam int RG_JUMP = 56;
  localparam int RG_JUMP_X = 100;
  localparam int RG_JUMP_OFFSET = 24;

  // Loss span of container f: from the packet open at the jump to the first
  // boundary at or after the resume, both on the grid of the origin
  function automatic void rg_span(int f, longint origin, longint jump_from, longint resume, output longint open_from,
                                  output longint first);
    int nbf = cfg[0].nbf;
    int phase = cfg[0].axc_phase[f];
    longint last_taken = jump_from - 1;
    longint offset = ((last_taken - origin - phase) % nbf + nbf) % nbf;
    open_from = (offset == nbf - 1) ? last_taken + 1 : last_taken - offset;
    first = resume + ((origin + phase - resume) % nbf + nbf) % nbf;
  endfunction

  task automatic test_resync_grid_load();
    longint origin;
    longint jump_from;
    longint resume;
    longint k;
    longint open_from[32];
    longint first[32];
    int nbf;
    int missed_before;
    int pkts_before;
    setup_full("");
    if (errors > 0) return;
    for (int x = 0; x < 256; x++) if (cfg[0].map_cls[x] inside {CLS_SCM, CLS_FCM, CLS_VSD, CLS_CTRL}) cfg[0].map_cls[x] = CLS_NONE;
    for (int f = 32; f < 36; f++) cfg[0].flow_en[f] = 0;
    ld_fcm_frames[0] = 0;
    cfg[0].win += RG_JUMP;
    ld_lat_fail_links = 4'h0;
    nbf = cfg[0].nbf;
    for (int l = 0; l < ld_links; l++) print_link(l);
    ld_jitter_roe_only = 1;
    global_setup();
    if (ld_first_refusal() >= 0) begin
      fail($sformatf("the model refuses link %0d", ld_first_refusal()));
      return;
    end
    for (int l = 0; l < ld_links; l++) configure_link(l, ld_bfn[l], ld_hfn[l]);
    for (int l = 0; l < ld_links; l++) start_framer(l, ld_bfn[l], ld_hfn[l]);
    run_hyperframes(0, 1);
    for (int l = 0; l < ld_links; l++) begin
      scm_enable[l] = cfg[l].flow_en[34];
      for (int i = 0; i < ld_fcm_frames[l]; i++) fcm_send(l, 48'h02_BB_00_00_00_01, cfg[l].fsa, $urandom_range(60, ld_fcm_max));
    end
    run_hyperframes(0, 1);

    // Jump where the resumed hyperframe is off the grid and no BFN step is missed
    origin = grid_origin[0];
    forever begin
      while (fr_pos[0] % 256 != RG_JUMP_X || fr_off[0] != RG_JUMP_OFFSET) @(posedge clk);
      k = fr_pos[0] / 256 + 1 - origin / 256;
      if (k % 7 inside {3, 4} && fr_pos[0] / 256 % 150 < 148) break;
      @(posedge clk);
    end
    jump_from = fr_pos[0];
    resume = (jump_from / 256 + 1) * 256;

    // Each container plays zeros from its open packet to its first boundary after the resume
    for (int f = 0; f < 32; f++) begin
      rg_span(f, origin, jump_from, resume, open_from[f], first[f]);
      for (longint p = open_from[f]; p < first[f]; p++) ld_lost_pos[0][f][p] = 1;
      mdl_watch_first[0][f] = -1;
    end
    ld_any_lost = 1;
    mdl_watch_from[0] = resume;
    allow_gaps_link[0] = 1;
    missed_before = ld_lat_link_missed[1];
    pkts_before = ld_lat_link_pkts[1];
    fr_pos[0] = jump_from + RG_JUMP;
    fr_off[0] = 0;
    $display("framer 0 jumps from HFN %0d X %0d to X %0d, tracker resumes %0d hyperframes after the origin", jump_from / 256 % 150,
             jump_from % 256, jump_from % 256 + RG_JUMP, k);
    run_hyperframes(0, 2);
    for (int l = 0; l < ld_links; l++) scm_enable[l] = 0;
    run_hyperframes(0, 1);
    freeze_far_end();

    for (int l = 1; l < ld_links; l++) check_load_link(l, ld_min_compared, ld_fcm_frames[l]);
    check_load_ports();
    expect_egress_running(4'hF);

    // Link 0: first packet at the first boundary of the activation grid
    for (int f = 0; f < 32; f++) begin
      if (!cfg[0].axc_en[f]) continue;
      if (mdl_watch_first[0][f] != first[f]) begin
        fail($sformatf("link 0 flow %0d: first packet after the resynchronization at HFN %0d X %0d, expected X %0d", f,
                       mdl_watch_first[0][f] / 256 % 150, mdl_watch_first[0][f] % 256, first[f] % 256));
      end
      expect_flow_counter(0, f, FEV_LOST, cfg[0].axc_phase[f] + int'(first[f] - open_from[f]), "LOST");
      expect_flow_counter(0, f, FEV_LATE, 0, "LATE");
      expect_flow_counter(0, f, FEV_EARLY, 0, "EARLY");
      expect_flow_counter(0, f, FEV_DUP, 0, "DUP");
      expect_flow_counter(0, f, FEV_ALIGN, 0, "ALIGN");
      expect_flow_counter(0, f, FEV_SEQ_GAP, exp_gap[0][f], "SEQ_GAP");
      expect_flow_counter(0, f, FEV_OOO, exp_ooo[0][f], "OOO");
    end

    // Link 0: egress compared throughout, with zeros in the loss span
    $display("link 0: %0d egress basic frames compared, delay %0d..%0d cycles", eg_compared[0], delay_min[0], delay_max[0]);
    if (eg_compared[0] < ld_min_compared) fail($sformatf("link 0: only %0d egress basic frames compared", eg_compared[0]));
    expect_link_counter(0, LEV_TRK_RESYNC, 1, "TRK_RESYNC");
    expect_link_counter(0, LEV_BLD_UNDERRUN, 0, "BLD_UNDERRUN");

    // Link 1 shares port 0 with link 0
    for (int l = 0; l < ld_links; l++) begin
      $display("link %0d: %0d AxC packets measured, worst latency %0d cycles, %0d above %0d", l, ld_lat_link_pkts[l],
               ld_lat_link_worst[l], ld_lat_link_missed[l], LD_LAT_TARGET);
    end
    $display("link 1: %0d of %0d packets above %0d before the jump, %0d of %0d after", missed_before, pkts_before,
             LD_LAT_TARGET, ld_lat_link_missed[1] - missed_before, ld_lat_link_pkts[1] - pkts_before);
    if (ld_lat_link_pkts[1] == pkts_before) fail("link 1: no AxC packet measured after the jump");
    if (ld_lat_link_missed[1] != missed_before) begin
      fail($sformatf("link 1: %0d AxC packets above %0d cycles after the jump", ld_lat_link_missed[1] - missed_before,
                     LD_LAT_TARGET), ERR_LATENCY);
    end
  endtask

  // LOCK TWO CYCLES AFTER A BFN STEP
  // T=8 with one-byte beats puts a framer beat in every cycle. The framer
  // breaks the sequence on the beat after X 0 of hyperframe h - 1 and restarts
  // at X 0 of h after fill more beats, and a commit for h moves the container
  // and halves N_bf. The start of h - 1 steps the counted BFN, either at the
  // HFN wrap or by taking back the correct BFN after a flip in h - 3.
  localparam int DR95_WINDOW = 448;   // the source runs 255 basic frames ahead after the restart
  localparam int DR95_LOST = 256;     // hyperframe h - 1 is played without data

  // Core cycle of each ToD nanosecond value, to place the starts that TOD_NS captures
  bit     dr95_tod_watch;
  longint dr95_tod_cycle[int unsigned];
  always @(posedge clk) if (dr95_tod_watch) dr95_tod_cycle[tod[31:0]] = longint'(cycle);

  task automatic dr95_read_tod(output longint at, output longint label);
    bit [31:0] ns;
    bit [31:0] hf;
    rd(lbase(0) + L_TOD_NS, ns);
    rd(lbase(0) + L_TOD_HF, hf);
    label = longint'(hf[19:0]);
    at = dr95_tod_cycle.exists(ns) ? dr95_tod_cycle[ns] : -1;
    if (at < 0) fail($sformatf("TOD_NS %0d was never on the tod port while the test watched it", ns));
  endtask

  task automatic test_dr95_lock(bit bfn_fix, int fill);
    /*verilator no_inline_task*/
    link_cfg next;
    longint h = bfn_fix ? 158 : 151;   // BFN 1 HFN 8, or BFN 1 HFN 1 after the wrap
    longint at;
    longint label;
    longint latency;
    longint ahead;
    bit [31:0] status;
    bit [31:0] value;
    int bfn_errors = bfn_fix ? 2 : 0;
    bf_period_milli = 16000;
    cfg[0].cwb = 1;
    cfg[0].beat_bytes = 1;
    cfg[0].default_map();
    cfg[0].win = DR95_WINDOW;
    cfg[0].delay = delay_cycles(80);
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    fast_program = 1;
    global_setup();
    dr95_tod_watch = 1;
    start_link(0, int'((h - 7) / 150), int'((h - 7) % 150));

    next = new cfg[0];
    next.nbf = 4;
    next.axc_first[0] = 40;
    program_link(0, next);
    fast_program = 0;
    if (fr_pos[0] / 256 >= h - 5) begin
      fail($sformatf("pending bank written only at hyperframe %0d", fr_pos[0] / 256));
      return;
    end
    if (bfn_fix) fr_bad_bfn_hf[0] = h - 3;
    fr_restart_fill[0] = fill;
    fr_restart_hf[0] = h - 1;
    for (int k = 0; k < cfg[0].nbf; k++) axc_gone[0][((h - 1) * 256 + k) * 32] = 1;
    allow_gaps_link[0] = 1;
    mdl_watch_first[0][0] = -1;
    mdl_watch_from[0] = h * 256;

    // EGR_HF is more than ceil(D/256) + 1 hyperframes before h
    while (fr_pos[0] / 256 != h - 5 || fr_pos[0] % 256 < 16) @(posedge clk);
    bank_expect(next, h);
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | 32'((h % 150) << 16) | 32'(h / 150));
    read_status(0, status);
    if (status[2] || !status[0]) fail($sformatf("link 0 commit at hyperframe %0d not accepted, STATUS 0x%08x", h, status));
    rd(lbase(0) + L_EGR_HF, value);
    $display("link 0: commit for hyperframe %0d (BFN %0d HFN %0d) at EGR_HF %0d", h, h / 150, h % 150, value[19:0]);

    // A start without a restart gives the delay from its beat to the ToD capture
    while (fr_pos[0] / 256 != h - 2 || fr_pos[0] % 256 < 16) @(posedge clk);
    dr95_read_tod(at, label);
    latency = at - src_time[0][(h - 2) * 256];
    link_counter(0, LEV_TRK_BFN_ERR, value);
    $display("link 0: start of BFN %0d HFN %0d captured %0d cycles after its beat, TOD_HF %0d, TRK_BFN_ERR %0d",
             (h - 2) / 150, (h - 2) % 150, latency, label, value);
    if (label != (bfn_fix ? h - 2 - 150 : h - 2)) fail($sformatf("TOD_HF %0d at hyperframe %0d", label, h - 2));
    if (value != bfn_errors / 2) fail($sformatf("TRK_BFN_ERR %0d before the restart, expected %0d", value, bfn_errors / 2));

    // The restart beats and the start the tracker took with them
    while (fr_restart_hf[0] >= 0) @(posedge clk);
    while (fr_pos[0] % 256 < 16) @(posedge clk);
    if (fr_restart_at[0].size() != fill + 3 || fr_restart_at[0][$] - fr_restart_at[0][0] != fill + 2) begin
      fail($sformatf("framer restart took %0d beats over %0d cycles", fr_restart_at[0].size(),
                     fr_restart_at[0][$] - fr_restart_at[0][0]));
    end
    dr95_read_tod(at, label);
    read_status(0, status);
    $display("link 0: lock %0d cycles after the start of BFN %0d HFN %0d, captured as the beat of cycle %0d, TOD_HF %0d, h %0d",
             fr_restart_at[0][$] - fr_restart_at[0][0], (h - 1) / 150, (h - 1) % 150, at - latency, label, h);
    $display("link 0: STATUS 0x%03x in hyperframe h, BUSY %0d, ACT_BANK %0d, ING_BANK %0d", status[10:0], status[0],
             status[1], status[9]);
    if (label != h) fail($sformatf("TOD_HF %0d after the lock, expected h %0d", label, h));
    if (at - latency != fr_restart_at[0][$]) fail($sformatf("start captured for the beat of cycle %0d, the lock beat was at %0d",
                                                        at - latency, fr_restart_at[0][$]));
    if (!status[0]) fail("commit no longer busy in hyperframe h");
    if (status[9] == status[1]) fail($sformatf("tracker on the active bank %0d in hyperframe h", status[1]));

    wait_commit_done(0, 4000);
    bank_fold(next);
    run_hyperframes(0, 2);
    freeze_far_end();
    dr95_tod_watch = 0;

    // The source runs ahead of the egress by the basic frames it skipped
    ahead = longint'(256) * bf_period_milli / 1000 - (fill + 2);
    $display("link 0: %0d egress basic frames compared, delay %0d..%0d cycles, source %0d cycles ahead after the restart",
             eg_compared[0], delay_min[0], delay_max[0], ahead);
    if (eg_compared[0] < 1024) fail($sformatf("link 0: only %0d egress basic frames compared", eg_compared[0]));
    if (delay_max[0] - delay_min[0] < ahead || delay_max[0] - delay_min[0] > ahead + 3) begin
      fail($sformatf("link 0: egress delay %0d..%0d cycles", delay_min[0], delay_max[0]));
    end
    $display("link 0 flow 0: %0d packets sent, %0d received, %0d sequence numbers skipped, first packet from h at HFN %0d X %0d",
             mdl_pkts[0][0], rx_all_pkts[0][0], mdl_seq_skipped[0][0], mdl_watch_first[0][0] / 256 % 150,
             mdl_watch_first[0][0] % 256);
    if (mdl_watch_first[0][0] != h * 256) fail("no packet of the new bank at X 0 of h");
    if (mdl_seq_skipped[0][0] > 1) fail($sformatf("%0d sequence numbers skipped at the restart", mdl_seq_skipped[0][0]));

    expect_link_counter(0, LEV_TRK_RESYNC, 1, "TRK_RESYNC");
    expect_link_counter(0, LEV_TRK_BFN_ERR, bfn_errors, "TRK_BFN_ERR");
    expect_link_counter(0, LEV_TRK_HFN_ERR, 0, "TRK_HFN_ERR");
    expect_link_counter(0, LEV_BLD_UNDERRUN, 0, "BLD_UNDERRUN");
    expect_link_counter(0, LEV_CMT_REFUSED, 0, "CMT_REFUSED");
    expect_link_counter(0, LEV_PKT_NOPAGE, 0, "PKT_NOPAGE");
    check_flow_counters(0, 0, DR95_LOST);
    expect_flow_counter(0, 0, FEV_TX_PKTS, mdl_pkts[0][0], "TX_PKTS");
    expect_flow_counter(0, 0, FEV_TX_DROP, 0, "TX_DROP");
    expect_flow_counter(0, 0, FEV_RX_PKTS, rx_all_pkts[0][0], "RX_PKTS");
    for (int p = 0; p < 2; p++) begin
      expect_port_counter(p, PEV_RX_BAD_HDR, 0, "RX_BAD_HDR");
      expect_port_counter(p, PEV_RX_UNKNOWN, 0, "RX_UNKNOWN");
      expect_port_counter(p, PEV_TX_FRAMES, tx_frames[p], "TX_FRAMES");
    end
  endtask

  task automatic run_test_review(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "dr27_third_frame": test_dr27_third_frame();
      "dr41_port_time": test_dr41_port_time();
      "dr43_vsd_surplus": test_dr43_vsd_surplus();
      "dr46_fcm_over_burst": test_dr46_fcm_over_burst();
      "dr47_policer_burst_change": test_dr47_policer_burst_change();
      "dr33_writer_reader": test_dr33_writer_reader();
      "dr50_shared_pair": test_dr50_shared_pair();
      "dr51_fcm_pages": test_dr51_fcm_pages();
      "dr52_link_cnt_index": test_dr52_link_cnt_index();
      "dr53_late_old_bank": test_dr53_late_old_bank();
      "dr55_fco_head": test_dr55_fco_head();
      "dr56_page_return": test_dr56_page_return();
      "dr58_underrun_queued": test_dr58_underrun_queued();
      "dr59_bfn_flip_step": test_dr59_bfn_flip_step();
      "scm_hold_load": test_scm_hold_load();
      "dr48_wait_bank": test_dr48_wait_bank();
      "dr49_late_commit": test_dr49_late_commit();
      "dr56_shed_drain": test_dr56_shed_drain();
      "dr57_one_condition": test_dr57_one_condition();
      "dr64_both_ports": test_dr64_both_ports();
      "dr64_four_links": test_dr64_four_links();
      "resync_grid_load": test_resync_grid_load();
      "dr95_lock_hfn_wrap": test_dr95_lock(0, 0);
      "dr95_lock_bfn_fix": test_dr95_lock(1, 0);
      "dr95_lock_hfn_wrap_late": test_dr95_lock(0, 1);
      "dr95_lock_bfn_fix_late": test_dr95_lock(1, 1);
      default: found = 0;
    endcase
  endtask
