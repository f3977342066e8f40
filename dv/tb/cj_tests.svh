  // COMMON TEST STEPS
  task automatic run_hyperframes(int l, int count);
    longint target = ingress_bf_count[l] + longint'(count) * 256;
    while (ingress_bf_count[l] < target) @(posedge clk);
  endtask

  function automatic int delay_cycles(int basic_frames);
    return int'(longint'(basic_frames) * bf_period_milli / 1000);
  endfunction

  function automatic void axc_flow(int l, int c, int nc, int first, int phase, bit ts, int flow_id);
    cfg[l].axc_en[c] = 1;
    cfg[l].axc_nc[c] = nc;
    cfg[l].axc_first[c] = first;
    cfg[l].axc_phase[c] = phase;
    cfg[l].flow_en[c] = 1;
    cfg[l].flow_ts[c] = ts;
    cfg[l].flow_id[c] = flow_id;
  endfunction

  function automatic void scm_flow(int l, int first_seq);
    cfg[l].flow_en[34] = 1;
    cfg[l].flow_id[34] = 34;
    cfg[l].flow_seq[34] = first_seq;
  endfunction

  // Slow C&M on every byte of X 1..31 in each column, about 500 bytes per hyperframe
  function automatic void wide_scm_map(int l);
    for (int xs = 0; xs < 4; xs++) begin
      for (int ns = 1; ns < 32; ns++) begin
        cfg[l].map_cls[64*xs+ns] = CLS_SCM;
        cfg[l].map_y0[64*xs+ns] = 0;
        cfg[l].map_y1[64*xs+ns] = cfg[l].cwb - 1;
      end
    end
  endfunction

  task automatic configure_link(int l, int bfn, int hfn);
    cfg[l].alloc_rings();
    program_link(l);
    commit_link(l, bfn, hfn);
  endtask

  task automatic start_framer(int l, int bfn, int hfn);
    fr_pos[l] = pos_of(bfn, hfn, 0);
    fr_off[l] = 0;
    fr_run[l] = 1;
    eg_run[l] = 1;
  endtask

  task automatic start_link(int l, int bfn, int hfn);
    configure_link(l, bfn, hfn);
    start_framer(l, bfn, hfn);
  endtask

  // Freeze the far end so that arrival counts and DUT counters agree
  task automatic freeze_far_end();
    eg_compare = 0;
    for (int l = 0; l < 4; l++) begin
      eg_run[l] = 0;
      fr_run[l] = 0;
    end
    rx_hold = 1;
    repeat (1500) @(posedge clk);
  endtask

  // Counters that must be exact after a clean run
  task automatic check_flow_counters(int l, int f, int lost, int late = 0);
    int    codes[7] = '{FEV_LATE, FEV_EARLY, FEV_DUP, FEV_ALIGN, FEV_SEQ_GAP, FEV_OOO, FEV_LOST};
    string names[7] = '{"LATE", "EARLY", "DUP", "ALIGN", "SEQ_GAP", "OOO", "LOST"};
    int    expected[7] = '{late, 0, 0, 0, exp_gap[l][f], exp_ooo[l][f], lost};
    for (int i = 0; i < 7; i++) begin
      bit [31:0] value;
      if (expected[i] < 0) continue;
      flow_counter(l, f, codes[i], value);
      if (value != expected[i]) fail($sformatf("link %0d flow %0d %s counter %0d, expected %0d", l, f, names[i], value, expected[i]));
    end
  endtask

  task automatic check_link(int l, int min_compared);
    $display("link %0d: %0d egress basic frames compared, delay %0d..%0d cycles, %0d packets with E set", l,
             eg_compared[l], delay_min[l], delay_max[l], mdl_e_set[l]);
    if (eg_compared[l] < min_compared) fail($sformatf("link %0d: only %0d egress basic frames compared", l, eg_compared[l]));
    if (eg_compared[l] > 0 && delay_max[l] - delay_min[l] > bf_period_milli / 1000 / (16 * cfg[l].cwb / cfg[l].beat_bytes) + 2) begin
      fail($sformatf("link %0d: egress delay varies over %0d..%0d cycles", l, delay_min[l], delay_max[l]));
    end
    expect_link_counter(l, LEV_BLD_UNDERRUN, 0, "BLD_UNDERRUN");
    expect_link_counter(l, LEV_TRK_RESYNC, 0, "TRK_RESYNC");
    for (int f = 0; f < 34; f++) begin
      if (cfg[l].flow_en[f]) $display("link %0d flow %0d: %0d packets sent, %0d received", l, f, mdl_pkts[l][f], rx_all_pkts[l][f]);
      if (cfg[l].flow_en[f] && mdl_pkts[l][f] == 0) fail($sformatf("link %0d flow %0d sent nothing", l, f));
    end
  endtask

  // LOOPBACK
  task automatic test_loopback(bit timestamps);
    /*verilator no_inline_task*/
    int matched;
    cfg[0].default_map();
    wide_scm_map(0);
    axc_flow(0, 0, 32, 0, 0, timestamps, 5);
    scm_flow(0, 0);
    global_setup();
    start_link(0, 0, 0);

    // Slow C&M starts once the link is live, a hyperframe after the framer
    run_hyperframes(0, 1);
    scm_enable[0] = 1;
    run_hyperframes(0, 3);
    scm_enable[0] = 0;
    run_hyperframes(0, 1);
    matched = check_scm(0);
    $display("link 0: %0d HDLC frames matched of %0d sent", matched, scm_sent[0].size());
    if (matched < scm_sent[0].size() - 3 || matched == 0) fail("HDLC frames lost");
    freeze_far_end();
    check_link(0, 256);
    check_flow_counters(0, 0, 0);
  endtask

  // SLOW C&M FRAME OVER THREE SEGMENTS
  task automatic test_scm_split3(string variant);
    /*verilator no_inline_task*/
    int first_seq = 100;
    int matched;
    bit lose = variant == "loss";
    bf_period_milli = 40000;
    cfg[0].default_map();
    wide_scm_map(0);
    cfg[0].pcm = 64;
    cfg[0].delay = delay_cycles(40);
    axc_flow(0, 0, 32, 0, 0, 0, 5);
    scm_flow(0, first_seq);
    scm_random[0] = 0;
    global_setup();
    wr(R_REORDER, 32'd8000);
    start_link(0, 0, 0);
    case (variant)
      "dup": rules.push_back('{34, first_seq + 1, IMP_DUP, 0});
      "loss": rules.push_back('{34, first_seq + 1, IMP_DROP, 0});
      "reorder": rules.push_back('{34, first_seq + 1, IMP_DELAY, 2500});
      default: ;
    endcase
    run_hyperframes(0, 1);

    // 150 bytes and 3 bits give segments of 64, 64 and 23 bytes
    scm_enable[0] = 1;
    scm_send(0, 150 * 8 + 3);
    scm_send(0, 40 * 8);
    run_hyperframes(0, 4);
    matched = check_scm(0);
    $display("link 0: %0d HDLC frames matched of %0d sent", matched, scm_sent[0].size());
    if (mdl_pkts[0][34] != 4) fail($sformatf("%0d slow C&M packets sent, expected 4", mdl_pkts[0][34]));
    if (scm_got[0].exists(0) == lose) fail($sformatf("the split frame %s the far framer", lose ? "reached" : "did not reach"));
    if (!scm_got[0].exists(1)) fail("the frame after the split frame did not reach the far framer");
    freeze_far_end();
    check_link(0, 256);
    check_flow_counters(0, 0, 0);
    expect_flow_counter(0, 34, FEV_SEQ_GAP, exp_gap[0][34], "SEQ_GAP");
    expect_flow_counter(0, 34, FEV_OOO, exp_ooo[0][34], "OOO");
    expect_link_counter(0, LEV_HDI_FRAMES, 2, "HDI_FRAMES");
    expect_link_counter(0, LEV_HDO_FRAMES, lose ? 1 : 2, "HDO_FRAMES");
    expect_link_counter(0, LEV_HDO_REASM, lose ? 1 : 0, "HDO_REASM");
    expect_link_counter(0, LEV_HDO_DUP, (variant == "dup") ? 1 : 0, "HDO_DUP");
  endtask

  // HYPERFRAME START INSIDE A PACKET
  task automatic test_hf_inside();
    /*verilator no_inline_task*/
    bf_period_milli = 40000;
    cfg[0].default_map();
    cfg[0].nbf = 24;
    cfg[0].delay = delay_cycles(48);
    axc_flow(0, 0, 32, 0, 5, 0, 1);
    axc_flow(0, 1, 20, 40, 13, 1, 2);
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 4);
    freeze_far_end();
    check_link(0, 512);
    check_flow_counters(0, 0, 5);
    check_flow_counters(0, 1, 13);
  endtask

  // BFN WRAP
  task automatic test_bfn_wrap();
    /*verilator no_inline_task*/
    bf_period_milli = 40000;
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(32);
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    axc_flow(0, 1, 32, 32, 3, 1, 2);
    global_setup();
    start_link(0, 4095, 140);
    run_hyperframes(0, 14);
    freeze_far_end();
    check_link(0, 2048);
    if (eg_pos[0] / 38400 != 0) fail($sformatf("egress ended at BFN %0d, before the wrap", eg_pos[0] / 38400));
    check_flow_counters(0, 0, 0);
    check_flow_counters(0, 1, 3);
  endtask

  // SEQUENCE WRAP
  task automatic test_seq_wrap();
    /*verilator no_inline_task*/
    bf_period_milli = 40000;
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(32);
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    cfg[0].flow_seq[0] = 'h7FFF_FFF0;
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 3);
    freeze_far_end();
    check_link(0, 256);
    if (mdl_seq_next[0][0] < 0 || mdl_seq_next[0][0] > 'h100) fail($sformatf("sequence did not wrap, next %0d", mdl_seq_next[0][0]));
    check_flow_counters(0, 0, 0);
  endtask

  // RESETS IN MID-TRAFFIC
  function automatic void reset_common_config();
    bf_period_milli = 40000;
    cfg[0].default_map();
    wide_scm_map(0);
    cfg[0].delay = delay_cycles(32);
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    axc_flow(0, 1, 16, 64, 0, 1, 2);
    scm_flow(0, 0);
  endfunction

  // One access whose completion is bounded
  bit        bounded_done;
  bit [31:0] bounded_data;
  bit        bounded_err;

  task automatic bounded_read(int addr);
    bounded_done = 0;
    fork
      begin
        bit [31:0] data;
        bit err;
        apb_read(addr, data, err);
        bounded_data = data;
        bounded_err = err;
        bounded_done = 1;
      end
      begin
        repeat (2000) @(posedge pclk);
      end
    join_any
  endtask

  task automatic test_reset_core();
    /*verilator no_inline_task*/
    bit [31:0] data;
    bit err;
    bit done;
    reset_common_config();
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 1);
    scm_enable[0] = 1;
    run_hyperframes(0, 2);

    // Core reset alone, framer still running
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    for (int i = 0; i < 50; i++) begin
      @(posedge clk);
      if (rx_tready != 0 || tx_tvalid != 0 || fo_valid != 0 || fco_valid != 0) fail("a port is active in core reset");
    end
    loop_flush();
    model_reset(0);
    deframer_restart(0);
    scm_sync_lost[0] = 1;
    scm_idx[0] = scm_sent[0].size();
    scm_off[0] = 0;
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    if (rx_tready != 2'b11) fail("rx_tready low after the core left reset");
    bounded_read(R_ID);
    {data, err, done} = {bounded_data, bounded_err, bounded_done};
    if (!done) fail("APB access after core reset did not complete");
    else if (err && data != 0) fail("APB access refused after core reset with nonzero data");
    else if (!err && data != ID_VALUE) fail($sformatf("ID read 0x%08x after core reset", data));
    $display("first access after core reset: %s", err ? "refused while counters clear" : "answered");
    wait_core_ready();

    // Reprogram and resume
    global_setup();
    configure_link(0, 0, 0);
    grid_origin[0] = -1;
    for (int s = 0; s < scm_sent[0].size(); s++) scm_got[0][s] = 0;
    scm_got[0].delete();
    run_hyperframes(0, 3);
    begin
      int matched = check_scm(0);
      $display("link 0: %0d HDLC frames matched after the reset", matched);
      if (matched == 0) fail("no HDLC frame after the core reset");
    end
    freeze_far_end();
    check_link(0, 256);
    check_flow_counters(0, 0, 0);
    check_flow_counters(0, 1, 0);
  endtask

  task automatic test_reset_apb();
    /*verilator no_inline_task*/
    bit [31:0] data;
    bit err;
    bit done;
    reset_common_config();
    global_setup();
    wr(R_SCRATCH, 32'h1111_2222);
    start_link(0, 0, 0);
    run_hyperframes(0, 1);
    scm_enable[0] = 1;
    run_hyperframes(0, 2);

    // APB reset in the middle of a write
    @(posedge pclk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= 18'(R_SCRATCH);
    pwdata <= 32'h5A5A_1234;
    pstrb <= 4'hF;
    @(posedge pclk);
    penable <= 1'b1;
    @(posedge pclk);
    presetn <= 1'b0;
    psel <= 1'b0;
    penable <= 1'b0;
    repeat (5) @(posedge pclk);
    presetn <= 1'b1;
    repeat (2) @(posedge pclk);
    bounded_read(R_SCRATCH);
    {data, err, done} = {bounded_data, bounded_err, bounded_done};
    if (!done) fail("APB access after APB reset did not complete");
    else if (err) fail("APB access refused after APB reset");
    else if (data != 32'h5A5A_1234 && data != 32'h1111_2222) fail($sformatf("SCRATCH read 0x%08x after APB reset", data));
    $display("first access after APB reset read 0x%08x", data);
    wr(R_SCRATCH, 32'hCAFE_0001);
    rd(R_SCRATCH, data);
    if (data != 32'hCAFE_0001) fail($sformatf("SCRATCH read 0x%08x", data));

    // Frames still in flight when slow C&M stops are played in the
    // hyperframes after, so every frame sent must arrive
    run_hyperframes(0, 2);
    scm_enable[0] = 0;
    run_hyperframes(0, 3);
    begin
      int matched = check_scm(0);
      $display("link 0: %0d HDLC frames matched of %0d sent", matched, scm_sent[0].size());
      if (matched != scm_sent[0].size()) fail("HDLC frames lost across the APB reset");
    end
    freeze_far_end();
    check_link(0, 512);
    check_flow_counters(0, 0, 0);
    check_flow_counters(0, 1, 0);
  endtask

  // FAST C&M ROUND TRIP
  task automatic test_fcm_roundtrip();
    /*verilator no_inline_task*/
    int sizes[] = '{14, 15, 46, 59, 60, 61, 64, 100, 333, 1000, 1513, 1514};
    bf_period_milli = 40000;
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(32);
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    cfg[0].flow_en[35] = 1;
    cfg[0].flow_id[35] = 35;
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 1);
    foreach (sizes[i]) fcm_send(0, 48'h02_BB_00_00_00_01, cfg[0].fsa, sizes[i]);
    for (int i = 0; i < 200000 && fco_frames[0] < sizes.size(); i++) @(posedge clk);
    run_hyperframes(0, 1);
    $display("link 0: %0d fast C&M frames sent on the wire, %0d at the far framer of %0d", fcm_tx_idx[0], fco_frames[0],
             sizes.size());
    if (fcm_tx_idx[0] != sizes.size()) fail("fast C&M frames missing on the wire");
    if (fco_frames[0] != sizes.size()) fail("fast C&M frames missing at the far framer");
    freeze_far_end();
    check_link(0, 256);
    check_flow_counters(0, 0, 0);
    expect_link_counter(0, LEV_FCI_FRAMES, sizes.size(), "FCI_FRAMES");
    expect_link_counter(0, LEV_FCO_FRAMES, sizes.size(), "FCO_FRAMES");
    expect_link_counter(0, LEV_FCI_POLICE, 0, "FCI_POLICE");
    expect_link_counter(0, LEV_FCO_POLICE, 0, "FCO_POLICE");
    expect_link_counter(0, LEV_FCO_CRC, 0, "FCO_CRC");
  endtask

  // VSD AND CTRL_AXC
  task automatic test_vsd_ctrl();
    /*verilator no_inline_task*/
    bf_period_milli = 40000;
    cfg[0].default_map();
    for (int ns = 16; ns < 32; ns++) begin
      cfg[0].map_cls[ns] = CLS_VSD;
      cfg[0].map_cls[128+ns] = CLS_VSD;
      cfg[0].map_cls[64+ns] = CLS_CTRL;
      cfg[0].map_cls[192+ns] = CLS_CTRL;
      for (int xs = 0; xs < 4; xs++) begin
        cfg[0].map_y0[64*xs+ns] = 0;
        cfg[0].map_y1[64*xs+ns] = 3;
      end
    end
    cfg[0].delay = delay_cycles(32);
    cfg[0].lag = 2;
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    for (int f = 32; f < 34; f++) begin
      cfg[0].flow_en[f] = 1;
      cfg[0].flow_id[f] = f;
      cfg[0].vbytes[f] = cfg[0].class_bytes((f == 32) ? CLS_VSD : CLS_CTRL);
      cfg[0].khf[f] = 1;
      cfg[0].ring_hf[f] = 4;
    end
    cfg[0].flow_ts[33] = 1;
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 6);
    freeze_far_end();
    check_link(0, 1024);
    check_flow_counters(0, 0, 0);
    check_flow_counters(0, 32, -1);
    check_flow_counters(0, 33, -1);
  endtask

  // WIDE WORDS AND BEAT SWEEP
  task automatic test_wide();
    /*verilator no_inline_task*/
    cfg[0].cwb = 20;
    cfg[0].beat_bytes = 8;
    cfg[0].default_map();
    cfg[0].nbf = 27;
    cfg[0].delay = delay_cycles(40);
    for (int c = 0; c < 32; c++) axc_flow(0, c, 75, 75 * c, c % 27, c % 2, c);
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 3);
    freeze_far_end();
    check_link(0, 256);
    for (int c = 0; c < 32; c++) check_flow_counters(0, c, c % 27);
  endtask

  task automatic test_wide_sweep(int half);
    /*verilator no_inline_task*/
    bf_period_milli = 40000;
    for (int l = 0; l < 4; l++) begin
      cfg[l].cwb = 2;
      cfg[l].beat_bytes = 1 + 2 * l + half;
      cfg[l].default_map();
      cfg[l].delay = delay_cycles(32);
      cfg[l].port_pri = l / 2;
      cfg[l].port_bak = 1 - l / 2;
      axc_flow(l, 0, 30, 3, 0, 0, 1);
      axc_flow(l, 1, 45, 100, 0, 1, 2);
    end
    global_setup();
    for (int l = 0; l < 4; l++) configure_link(l, 0, 0);
    for (int l = 0; l < 4; l++) start_framer(l, 0, 0);
    run_hyperframes(0, 3);
    freeze_far_end();
    for (int l = 0; l < 4; l++) begin
      $display("link %0d: B = %0d bits", l, 8 * cfg[l].beat_bytes);
      check_link(l, 256);
      check_flow_counters(l, 0, 0);
      check_flow_counters(l, 1, 0);
    end
  endtask

  // REORDERING WITHIN 40 US
  task automatic test_reorder(int nbf);
    /*verilator no_inline_task*/
    cfg[0].default_map();
    cfg[0].nbf = nbf;
    cfg[0].win = 400;
    cfg[0].delay = delay_cycles(190);
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    axc_flow(0, 1, 24, 32, 0, 1, 2);
    loop_jitter = 23000;
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 3);
    freeze_far_end();
    check_link(0, 256);
    check_flow_counters(0, 0, 0);
    check_flow_counters(0, 1, 0);
    $display("flow 0: %0d gaps and %0d out-of-order arrivals expected", exp_gap[0][0], exp_ooo[0][0]);
    if (exp_ooo[0][0] == 0) fail("the loop-back path did not reorder");
  endtask

  // PORT FAILURE
  task automatic test_port_fail(int mode);
    /*verilator no_inline_task*/
    bit [31:0] value;
    int frames_after;
    bf_period_milli = 40000;
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(48);
    cfg[0].port_pri = 0;
    cfg[0].port_bak = 1;
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    axc_flow(0, 1, 64, 32, 4, 0, 2);
    global_setup();
    wr(R_PORT_STALL, 32'd300);
    start_link(0, 0, 0);
    run_hyperframes(0, 1);
    stall_cycles[0] = 1000;

    // A last beat is only held when the MAC is not ready for it, and the MAC
    // hands that frame over after later frames of its flow left on port 1
    if (mode == 3) begin
      ready_pct[0] = 70;
      allow_seq_gaps = 1;

      // A held first packet would reach the model after the second one, so fail only once both flows have started
      for (int i = 0; i < 100000 && (mdl_pkts[0][0] == 0 || mdl_pkts[0][1] == 0); i++) @(posedge clk);
    end
    fail_mode[0] = mode;
    for (int i = 0; i < 100000 && fail_mode[0] != 0; i++) @(posedge clk);
    if (fail_mode[0] != 0) begin
      fail("no frame on port 0 to fail in");
      return;
    end
    repeat (3000) @(posedge clk);
    frames_after = tx_frames[0];
    run_hyperframes(0, 2);
    if (tx_frames[0] != frames_after) fail("the failed port kept sending");
    if (tx_aborts[0] != ((mode == 3) ? 0 : 1)) fail($sformatf("%0d aborted frames on port 0", tx_aborts[0]));
    if (tx_frames[1] == 0) fail("nothing moved to the backup port");
    freeze_far_end();
    check_link(0, 512);
    check_flow_counters(0, 0, 0);
    check_flow_counters(0, 1, 4);
    rd(R_PORT_STATUS, value);
    if (value[1:0] != 2'b01 || value[4] != 1'b1) fail($sformatf("PORT_STATUS 0x%08x", value));
    port_counter(0, PEV_FAILOVER, value);
    if (value != 1) fail($sformatf("port 0 FAILOVER counter %0d", value));
    port_counter(0, PEV_TX_ABORT, value);
    if (value != ((mode == 3) ? 0 : 1)) fail($sformatf("port 0 TX_ABORT counter %0d", value));
    port_counter(0, PEV_TX_FRAMES, value);
    if (value != tx_frames[0]) fail($sformatf("port 0 TX_FRAMES counter %0d, MAC took %0d", value, tx_frames[0]));
    port_counter(1, PEV_TX_FRAMES, value);
    if (value != tx_frames[1]) fail($sformatf("port 1 TX_FRAMES counter %0d, MAC took %0d", value, tx_frames[1]));
  endtask

  // TIMED START
  task automatic test_timed_start();
    /*verilator no_inline_task*/
    longint start_cycle;
    longint unsigned start_ps;
    int label_hf = 5;
    longint ahead;
    bf_period_milli = 40000;
    cfg[0].default_map();
    cfg[0].delay = 0;
    cfg[0].timed = 1;
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    global_setup();
    fr_pos[0] = pos_of(0, 0, 0);
    fr_run[0] = 1;
    @(posedge clk);

    // The source reaches the label 32 basic frames before egress shows it
    start_cycle = longint'(cycle) + longint'(label_hf * 256 + 32) * bf_period_milli / 1000;
    start_ps = 64'd1_000_000_000_000 + longint'(start_cycle) * CLK_PS;
    cfg[0].start_s = int'(start_ps / 64'd1_000_000_000_000);
    cfg[0].start_ns = int'((start_ps % 64'd1_000_000_000_000) / 1000);
    cfg[0].start_bfn = 0;
    cfg[0].start_hfn = label_hf;
    eg_start_bfn[0] = 0;
    eg_start_hfn[0] = label_hf;
    configure_link(0, 0, 1);
    grid_origin[0] = -1;
    eg_run[0] = 1;
    if (longint'(cycle) >= start_cycle) fail("programming took longer than the planned start");
    while (!eg_locked[0] && longint'(cycle) < start_cycle + 20000) @(posedge clk);
    $display("link 0: egress started at cycle %0d, start time at cycle %0d", eg_start_cycle[0], start_cycle);
    if (!eg_locked[0]) fail("egress did not start");
    else if (eg_start_cycle[0] < start_cycle || eg_start_cycle[0] > start_cycle + 20) begin
      fail($sformatf("egress started %0d cycles after the start time", eg_start_cycle[0] - start_cycle));
    end
    run_hyperframes(0, 2);
    freeze_far_end();
    check_link(0, 256);

    // The link goes live before the label, and the window opens when egress is enabled,
    // so the packets of the source ahead of the label are late
    ahead = (longint'(label_hf) * 256 - mdl_first_pos[0][0] + POS_MOD) % POS_MOD;
    if (mdl_first_pos[0][0] < 0 || ahead >= POS_MOD / 2) ahead = 0;
    check_flow_counters(0, 0, 0, int'(ahead) / cfg[0].nbf);
  endtask

  // COMMIT REFUSAL AND READBACK
  // Write COMMIT with GO and check the outcome in STATUS, IRQ_STATUS and the counter
  task automatic expect_commit(int l, int reason, int refusals);
    bit [31:0] status;
    bit [31:0] irq_status;
    bit [31:0] count;
    wr(lbase(l) + L_COMMIT, 32'h8000_0000);
    rd(lbase(l) + L_STATUS, status);
    if (reason == 0 && status[2]) begin
      fail($sformatf("link %0d commit refused, reason %0d", l, status[7:4]));
    end
    if (reason != 0 && (!status[2] || status[7:4] != 4'(reason))) begin
      fail($sformatf("link %0d STATUS 0x%08x, expected refusal reason %0d", l, status, reason));
    end
    rd(R_IRQ_STATUS, irq_status);
    if (irq_status[4+l] != (reason != 0)) begin
      fail($sformatf("IRQ_STATUS 0x%08x after a commit of link %0d", irq_status, l));
    end
    wr(R_IRQ_STATUS, irq_status);
    link_counter(l, LEV_CMT_REFUSED, count);
    if (count != refusals) fail($sformatf("link %0d CMT_REFUSED %0d, expected %0d", l, count, refusals));
  endtask

  // Slow C&M body over 32 segments, then the same bank with the limit met
  task automatic test_cmt_refuse();
    /*verilator no_inline_task*/
    cfg[0].default_map();
    axc_flow(0, 0, 32, 0, 0, 0, 5);
    scm_flow(0, 0);
    cfg[0].pcm = 64;
    cfg[0].scm_max = 32 * 64 + 1;
    global_setup();
    cfg[0].alloc_rings();
    program_link(0);
    expect_commit(0, REF_SCM_SEGS, 1);

    cfg[0].scm_max = 32 * 64;
    wr(lbase(0) + 16, 32'(cfg[0].pcm | (cfg[0].scm_max << 16)));
    expect_commit(0, 0, 1);
  endtask

  // Slow C&M map above the line rate, then at it
  task automatic test_cmt_refuse_scm_rate();
    /*verilator no_inline_task*/
    cfg[0].default_map();
    axc_flow(0, 0, 32, 0, 0, 0, 5);
    scm_flow(0, 0);
    cfg[0].pcm = 64;
    cfg[0].scm_max = 32 * 64;
    global_setup();
    cfg[0].alloc_rings();

    // Slow C&M map one byte per hyperframe above the line limit of a quarter
    // byte per cycle, then at the limit. Half the entries name bytes past T/8,
    // which do not count. Ingress is disabled, so the short basic frame does
    // not meet the port gap check.
    begin
      int bytes = 0;
      cfg[0].ing_en = 0;
      for (int x = 1; x < 256; x++) begin
        if (x % 64 == 0) continue;
        cfg[0].map_cls[x] = CLS_SCM;
        cfg[0].map_y0[x] = 0;
        cfg[0].map_y1[x] = (x % 2) ? 31 : cfg[0].cwb - 1;
        bytes += cfg[0].cwb;
      end
      program_link(0);
      $display("slow C&M map of %0d bytes per hyperframe", bytes);
      wr(R_BF_CYCLES, 32'(4 * bytes - 4));
      expect_commit(0, REF_SCM_RATE, 1);
      wr(R_BF_CYCLES, 32'(4 * bytes));
      expect_commit(0, 0, 1);
    end
  endtask

  // Write all ones and a pattern to configuration and table words of link 1, read back
  task automatic check_readback(int addr, bit [31:0] mask);
    bit [31:0] value;
    wr(addr, 32'hFFFF_FFFF);
    rd(addr, value);
    if (value != mask) fail($sformatf("0x%05x reads 0x%08x after all ones, expected 0x%08x", addr, value, mask));
    wr(addr, 32'h5A5A_A5A5);
    rd(addr, value);
    if (value != (32'h5A5A_A5A5 & mask)) begin
      fail($sformatf("0x%05x reads 0x%08x, expected 0x%08x", addr, value, 32'h5A5A_A5A5 & mask));
    end
  endtask

  task automatic test_tbl_readback();
    /*verilator no_inline_task*/
    bit [31:0] scalar_mask[32] = '{
        'h3F, 'h1F07, 'h03FF_00FF, 'hFF, 'hFFFF_07FF, 'h003F_FFFF, '1, 'hFFFF, '1, 'hFFFF, '1, 'hFFFF,
        '1, 'hFFFF, '1, '1, '1, 'h00FF_0FFF, '1, '1, '1, '1, '1, '1, '1, 'hFFF, '1, '1, '1, '1, '1, '1};
    bit [31:0] axc_mask[4] = '{'h0FFF_0003, 'h00FF_0FFF, 'h0FFF_000F, 'h3F};
    bit [31:0] flow_mask[8] = '{'h0001_FFFF, 'h7FFF_FFFF, '1, 'hFFFF, 'hFFFF, 'h07FF_00FF, 'h00FF_1FFF, 0};
    bit [31:0] gcfg_mask[7] = '{'hF, 'h00FF_FFFF, 'hFFFF, 'hFFFF, 'hFF, 'hFFFF, 'h00FF_FFFF};
    for (int w = 0; w < 32; w++) check_readback(lbase(1) + 4 * w, scalar_mask[w]);
    for (int x = 0; x < 256; x += 51) check_readback(lbase(1) + L_MAP + 4 * x, 'h3FFF);
    for (int a = 0; a < 32; a += 7) begin
      for (int w = 0; w < 4; w++) check_readback(lbase(1) + L_AXC + 16 * a + 4 * w, axc_mask[w]);
    end
    for (int w = 0; w < 8; w++) check_readback(lbase(1) + L_MASK + 4 * w, '1);
    for (int f = 0; f < 36; f += 5) begin
      for (int w = 0; w < 8; w++) check_readback(lbase(1) + L_FLOW + 32 * f + 4 * w, flow_mask[w]);
    end
    // PORT_CTRL is left out because its restore bits clear themselves
    for (int w = 1; w < 7; w++) check_readback(R_PORT_CTRL + 4 * w, gcfg_mask[w]);
  endtask

  // APB transfers back to back, psel held high and each setup right after pready
  task automatic apb_b2b_access(input int addr, input bit write, input bit [31:0] data,
                                output bit [31:0] rdata, output bit err);
    int wait_cycles = 0;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= 18'(addr);
    pwdata <= data;
    pstrb <= write ? 4'hF : 4'h0;
    @(posedge pclk);
    penable <= 1'b1;
    do begin
      @(posedge pclk);
      wait_cycles++;
    end while (!pready && wait_cycles < 4000);
    if (!pready) fail($sformatf("no pready for the access to 0x%05x", addr));
    rdata = prdata;
    err = pslverr;
  endtask

  task automatic test_apb_b2b();
    /*verilator no_inline_task*/
    bit [31:0] value;
    bit err;
    @(posedge pclk);
    for (int n = 0; n < 300 && errors == 0; n++) begin
      apb_b2b_access(R_IRQ_STATUS + 4, 1, 32'(n), value, err);
      apb_b2b_access(R_IRQ_STATUS + 4, 0, 0, value, err);
      if (err || value != (32'(n) & 32'hF_FFFF)) fail($sformatf("IRQ_ENABLE reads 0x%08x in round %0d", value, n));
      apb_b2b_access('h018, 0, 0, value, err);
      if (!err) fail("read of an unlisted address completed without PSLVERR");
      apb_b2b_access(R_ID, 0, 0, value, err);
      if (err || value != 32'h434A_5245) fail($sformatf("ID reads 0x%08x in round %0d", value, n));
      apb_b2b_access(R_SCRATCH, 1, ~32'(n), value, err);
      apb_b2b_access(R_SCRATCH, 0, 0, value, err);
      if (err || value != ~32'(n)) fail($sformatf("SCRATCH reads 0x%08x in round %0d", value, n));
      apb_b2b_access(lbase(0) + L_FLOW_CNT + 'h1C, 0, 0, value, err);
      if (err) fail("flow counter read refused");
    end
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic run_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "loopback": test_loopback(0);
      "loopback_ts": test_loopback(1);
      "scm_split3": test_scm_split3("none");
      "scm_split3_dup": test_scm_split3("dup");
      "scm_split3_loss": test_scm_split3("loss");
      "scm_split3_reorder": test_scm_split3("reorder");
      "hf_inside": test_hf_inside();
      "bfn_wrap": test_bfn_wrap();
      "seq_wrap": test_seq_wrap();
      "reset_core": test_reset_core();
      "reset_apb": test_reset_apb();
      "fcm_roundtrip": test_fcm_roundtrip();
      "vsd_ctrl": test_vsd_ctrl();
      "wide": test_wide();
      "wide_sweep1": test_wide_sweep(0);
      "wide_sweep2": test_wide_sweep(1);
      "reorder_nbf1": test_reorder(1);
      "reorder_nbf2": test_reorder(2);
      "port_fail_link": test_port_fail(1);
      "port_fail_stall": test_port_fail(2);
      "port_fail_last": test_port_fail(3);
      "timed_start": test_timed_start();
      "cmt_refuse": test_cmt_refuse();
      "cmt_refuse_scm_rate": test_cmt_refuse_scm_rate();
      "tbl_readback": test_tbl_readback();
      "apb_b2b": test_apb_b2b();
      default: found = 0;
    endcase
  endtask
