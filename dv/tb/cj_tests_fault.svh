  // MODE CHANGES, FAILURES AND ERRORS UNDER LOAD

  // COMMON STEPS
  // The playout buffer sweeps its validity RAM for 32768 cycles after reset and its reader
  // waits meanwhile, so egress started earlier underruns. Fast programming can get there first.
  task automatic wait_sweep(longint released);
    while (longint'(cycle) < released + 33000) @(posedge clk);
  endtask

  // Six or eight containers of 32 bits and slow C&M, each link on its own port pair
  function automatic void busy_link(int l, int containers, int nbf);
    cfg[l].default_map();
    cfg[l].nbf = nbf;
    cfg[l].delay = delay_cycles(48);
    cfg[l].port_pri = l / 2;
    cfg[l].port_bak = 1 - l / 2;
    for (int c = 0; c < containers; c++) axc_flow(l, c, 32, 32 * c, 0, c % 2, c + 1);
    scm_flow(l, 0);
    scm_map(l);
  endfunction

  // Slow C&M on every byte of X 1..15 in each column, 240 bytes per hyperframe
  function automatic void scm_map(int l);
    for (int xs = 0; xs < 4; xs++) begin
      for (int k = 1; k < 16; k++) begin
        cfg[l].map_cls[64*xs+k] = CLS_SCM;
        cfg[l].map_y0[64*xs+k] = 0;
        cfg[l].map_y1[64*xs+k] = cfg[l].cwb - 1;
      end
    end
  endfunction

  // VSD and Ctrl_AxC on four bytes of X first..first+3 in every column
  function automatic void ctrl_map(link_cfg c, int vsd_first, int vsd_count, int ctrl_first, int ctrl_count, int ctrl_bytes);
    for (int xs = 0; xs < 4; xs++) begin
      for (int k = 0; k < vsd_count; k++) begin
        c.map_cls[64*xs+vsd_first+k] = CLS_VSD;
        c.map_y0[64*xs+vsd_first+k] = 0;
        c.map_y1[64*xs+vsd_first+k] = 3;
      end
      for (int k = 0; k < ctrl_count; k++) begin
        c.map_cls[64*xs+ctrl_first+k] = CLS_CTRL;
        c.map_y0[64*xs+ctrl_first+k] = 0;
        c.map_y1[64*xs+ctrl_first+k] = ctrl_bytes - 1;
      end
    end
    for (int f = 32; f < 34; f++) begin
      c.flow_en[f] = 1;
      c.flow_id[f] = f;
      c.vbytes[f] = c.class_bytes((f == 32) ? CLS_VSD : CLS_CTRL);
    end
  endfunction

  function automatic void clear_ctrl_map(link_cfg c);
    for (int x = 0; x < 256; x++) begin
      if (c.map_cls[x] == CLS_VSD || c.map_cls[x] == CLS_CTRL) begin
        c.map_cls[x] = CLS_NONE;
        c.map_y0[x] = 0;
        c.map_y1[x] = 0;
      end
    end
  endfunction

  // End of the rings of a configuration, rounded to eight bytes
  function automatic int rings_end(link_cfg c);
    int last = 0;
    for (int f = 0; f < 34; f++) begin
      int bytes;
      if (!c.flow_en[f]) continue;
      bytes = (f < 32) ? (c.win * c.axc_nc[f] + 7) / 8 : c.ring_hf[f] * c.vbytes[f];
      if (c.ring_base[f] + bytes > last) last = c.ring_base[f] + bytes;
    end
    return (last + 7) / 8 * 8;
  endfunction

  task automatic start_links(int count);
    fast_program = 1;
    global_setup();
    for (int l = 0; l < count; l++) configure_link(l, 0, 0);
    fast_program = 0;
    for (int l = 0; l < count; l++) start_framer(l, 0, 0);
  endtask

  task automatic read_status(int l, output bit [31:0] status);
    rd(lbase(l) + L_STATUS, status);
  endtask

  task automatic wait_commit_done(int l, int max_reads);
    bit [31:0] status;
    for (int i = 0; i < max_reads; i++) begin
      read_status(l, status);
      if (!status[0]) return;
    end
    fail($sformatf("link %0d commit still busy", l));
  endtask

  task automatic check_scm_link(int l, int slack);
    int matched = check_scm(l);
    $display("link %0d: %0d HDLC frames matched of %0d sent", l, matched, scm_sent[l].size());
    if (matched == 0 || matched < scm_sent[l].size() - slack) fail($sformatf("link %0d HDLC frames lost", l));
  endtask

  task automatic expect_port_counter(int p, int index, longint expected, string name);
    bit [31:0] value;
    port_counter(p, index, value);
    if (value != 32'(expected)) fail($sformatf("port %0d %s counter %0d, expected %0d", p, name, value, expected));
  endtask

  // CONTAINER TABLE CHANGE ON ONE LINK
  task automatic test_cfg_change(string kind);
    /*verilator no_inline_task*/
    link_cfg next;
    bit [31:0] status;
    bit [31:0] value;
    bit err;
    int hf;
    int h;
    int shift;
    int lost[34];
    bf_period_milli = 40000;

    // Packets of 16 basic frames on the busy links leave port 0 a gap for a 1529-byte control frame
    for (int l = 1; l < 4; l++) busy_link(l, 6, 16);
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(48);
    if (kind == "map") cfg[0].nbf = 16;
    for (int c = 0; c < 4; c++) axc_flow(0, c, 32, 32 * c, 0, c % 2, c + 1);
    scm_flow(0, 0);
    scm_map(0);
    if (kind == "map") ctrl_map(cfg[0], 16, 4, 20, 4, 4);
    if (kind == "stuff") begin
      cfg[0].axc_blk_log2[0] = 2;
      cfg[0].axc_nst[0] = 8;
      cfg[0].axc_m3[1] = 1;
      cfg[0].axc_m3_bits[1] = 4;
      cfg[0].axc_mask[1] = {64{4'b0101}};
    end
    start_links(4);
    run_hyperframes(0, 1);
    for (int l = 0; l < 4; l++) scm_enable[l] = 1;
    run_hyperframes(0, 1);

    // New table for link 0, rings placed after the old ones
    next = new cfg[0];
    foreach (lost[f]) lost[f] = 0;
    case (kind)
      "axc": begin
        next.nbf = 16;
        axc_flow_cfg(next, 0, 24, 0, 0, 0, 1);
        axc_flow_cfg(next, 1, 40, 24, 0, 1, 2);
        axc_flow_cfg(next, 2, 32, 64, 3, 0, 3);
        next.axc_en[3] = 0;
        next.flow_en[3] = 0;
        axc_flow_cfg(next, 5, 48, 200, 5, 1, 6);
        lost[2] = 3;
        lost[5] = 5;
      end
      "stuff": begin
        next.axc_blk_log2[0] = 0;
        next.axc_nst[0] = 0;
        next.axc_m3[1] = 0;
        next.axc_m3_bits[1] = 0;
        next.axc_blk_log2[1] = 3;
        next.axc_nst[1] = 12;
        next.axc_m3[2] = 1;
        next.axc_m3_bits[2] = 6;
        next.axc_mask[2] = {32{8'h0F}};
        next.axc_m3[3] = 1;
        next.axc_m3_bits[3] = 3;
        next.axc_mask[3] = {8{32'h8000_0001}};
      end
      "map": begin
        clear_ctrl_map(next);
        ctrl_map(next, 16, 12, 28, 4, 2);
        next.khf[33] = 2;
      end
      default: ;
    endcase
    next.alloc_rings();
    shift = rings_end(cfg[0]);
    for (int f = 0; f < 34; f++) if (next.flow_en[f]) next.ring_base[f] += shift;
    if (rings_end(next) > 65536) fail("rings of the new table do not fit");
    program_link(0, next);

    // Commit two hyperframes ahead of the ingress
    rd(lbase(0) + L_ING_HF, value);
    hf = value[19:0];
    h = (hf + 2) % HF_MOD;
    cfg_new[0] = next;
    grid_origin_new[0] = longint'(h) * 256;
    cfg_switch_hf[0] = h;
    $display("link 0: commit at hyperframe %0d, ingress at %0d", h, hf);
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | ((h % 150) << 16) | (h / 150));
    read_status(0, status);
    if (status[2] || !status[0]) fail($sformatf("link 0 commit not accepted, STATUS 0x%08x", status));

    // A second commit and a table write while the first is pending
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | (((h + 1) % 150) << 16) | ((h + 1) / 150));
    read_status(0, status);
    if (!status[2] || status[7:4] != 1 || !status[0]) fail($sformatf("second commit: STATUS 0x%08x, expected BUSY refusal", status));
    apb_write(lbase(0) + L_MAP + 4 * 200, 32'h0, err);
    if (!err) fail("table write during a commit was accepted");
    wait_commit_done(0, 3000);
    read_status(0, status);
    if (status[1] != 1'b0) fail($sformatf("active bank after the commit, STATUS 0x%08x", status));
    rd(R_IRQ_STATUS, value);
    if (!value[8]) fail($sformatf("IRQ_STATUS 0x%08x without COMMIT_DONE of link 0", value));
    run_hyperframes(0, 2);

    // A commit that validation refuses leaves the running table alone
    wr(lbase(0) + 8, 32'((next.nbf - 1) | ((next.win - 1) << 16)) | 32'h0000_00FF);
    rd(lbase(0) + L_ING_HF, value);
    h = (value[19:0] + 2) % HF_MOD;
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | ((h % 150) << 16) | (h / 150));
    read_status(0, status);
    if (!status[2] || status[7:4] != 8 || status[0]) fail($sformatf("commit with N_bf above D - 2: STATUS 0x%08x", status));
    run_hyperframes(0, 2);
    for (int l = 0; l < 4; l++) scm_enable[l] = 0;
    run_hyperframes(0, 1);
    for (int l = 0; l < 4; l++) check_scm_link(l, 3);
    freeze_far_end();
    for (int l = 1; l < 4; l++) begin
      check_link(l, 1024);
      for (int c = 0; c < 6; c++) check_flow_counters(l, c, 0);
    end
    check_link(0, 1024);
    for (int f = 0; f < 34; f++) begin
      if (cfg[0].flow_en[f] || next.flow_en[f]) begin
        $display("link 0 flow %0d: %0d packets sent, %0d received", f, mdl_pkts[0][f], rx_pkts[0][f]);
        check_flow_counters(0, f, (f < 32) ? lost[f] : -1);
      end
      if (next.flow_en[f] && mdl_pkts[0][f] == 0) fail($sformatf("link 0 flow %0d of the new table sent nothing", f));
    end
    expect_link_counter(0, LEV_CMT_REFUSED, 2, "CMT_REFUSED");
  endtask

  function automatic void axc_flow_cfg(link_cfg c, int a, int nc, int first, int phase, bit ts, int flow_id);
    c.axc_en[a] = 1;
    c.axc_nc[a] = nc;
    c.axc_first[a] = first;
    c.axc_phase[a] = phase;
    c.flow_en[a] = 1;
    c.flow_ts[a] = ts;
    c.flow_id[a] = flow_id;
  endfunction

  // PORT FAILURE UNDER LOAD
  // variant: 0 plain, 1 port 1 under backpressure, 2 link 1 shed, 3 failure inside a fast C&M frame
  task automatic test_port_fail_load(int mode, int variant);
    /*verilator no_inline_task*/
    bit [31:0] value;
    int frames_after;
    int fcm_sizes[] = '{64, 1000, 300, 1514, 80, 700};
    longint shed_expected = 0;
    int aborts = (mode == 5) ? 0 : 1;
    bf_period_milli = 60000;
    for (int l = 0; l < 4; l++) begin
      busy_link(l, 8, 16);
      cfg[l].delay = delay_cycles(56);
      if (variant == 2 && l == 1) for (int c = 0; c < 8; c++) cfg[l].flow_ts[c] = 0;
    end
    ctrl_map(cfg[0], 16, 4, 20, 4, 4);
    cfg[0].flow_en[35] = 1;
    cfg[0].flow_id[35] = 35;
    start_links(4);
    wr(R_PORT_STALL, 32'd300);
    if (variant == 2) wr(R_SHED, 32'h2);
    run_hyperframes(0, 1);
    for (int l = 0; l < 4; l++) scm_enable[l] = 1;
    for (int i = 0; i < 8; i++) foreach (fcm_sizes[k]) fcm_send(0, 48'h02_BB_00_00_00_01, cfg[0].fsa, fcm_sizes[k]);
    run_hyperframes(0, 1);

    // Fail port 0 while both its links and port 1 are busy
    if (variant == 1) ready_pct[1] = 60;
    if (mode == 5) begin
      ready_pct[0] = 70;
      allow_gaps_link[0] = 1;
      allow_gaps_link[1] = 1;
    end
    if (variant == 2) allow_gaps_link[1] = 1;
    fail_mode[0] = mode;
    for (int i = 0; i < 200000 && fail_mode[0] != 0; i++) @(posedge clk);
    if (fail_mode[0] != 0) begin
      fail("no frame on port 0 to fail in");
      return;
    end
    if (variant == 2) eg_skip[1] = 1;
    repeat (2000) @(posedge clk);
    frames_after = tx_frames[0];
    run_hyperframes(0, 2);
    if (tx_frames[0] != frames_after) fail("the failed port kept sending");
    if (tx_aborts[0] != aborts) fail($sformatf("%0d aborted frames on port 0, expected %0d", tx_aborts[0], aborts));
    rd(R_PORT_STATUS, value);
    $display("PORT_STATUS after the failure 0x%08x", value);
    // A shed link may stay on its failed port
    if (value[1:0] != 2'b01 || (value[7:4] | ((variant == 2) ? 4'b0010 : 4'b0000)) != 4'b1111) begin
      fail($sformatf("PORT_STATUS 0x%08x after the failure", value));
    end
    expect_port_counter(0, PEV_FAILOVER, 1, "FAILOVER");
    expect_port_counter(0, PEV_TX_ABORT, aborts, "TX_ABORT");

    // Restore port 0 and take its links back
    ready_pct[1] = 100;
    eth_link_up[0] <= 1'b1;
    repeat (100) @(posedge clk);
    wr(R_PORT_CTRL, 32'h3 | 32'h4);
    repeat (200) @(posedge clk);
    rd(R_PORT_STATUS, value);
    $display("PORT_STATUS after the restore 0x%08x", value);
    if (value[1:0] != 2'b00 || value[7:4] != 4'b1100) fail($sformatf("PORT_STATUS 0x%08x after the restore", value));
    frames_after = tx_frames[0];
    run_hyperframes(0, 2);
    if (tx_frames[0] == frames_after) fail("the restored port sends nothing");
    for (int l = 0; l < 4; l++) scm_enable[l] = 0;
    for (int i = 0; i < 100000 && fcm_tx_idx[0] < fcm_expect[0].size(); i++) @(posedge clk);
    run_hyperframes(0, 1);
    for (int l = 0; l < 4; l++) if (!(variant == 2 && l == 1)) check_scm_link(l, 3);
    $display("link 0: %0d fast C&M frames on the wire, %0d at the far framer of %0d", fcm_tx_idx[0], fco_frames[0],
             fcm_expect[0].size());
    if (fcm_tx_idx[0] != fcm_expect[0].size() || fco_frames[0] != fcm_expect[0].size()) fail("fast C&M frames lost");
    freeze_far_end();
    for (int l = 0; l < 4; l++) begin
      if (variant == 2 && l == 1) continue;
      check_link(l, 1024);
      for (int c = 0; c < 8; c++) check_flow_counters(l, c, 0);
    end
    check_flow_counters(0, 32, -1);
    check_flow_counters(0, 33, -1);
    for (int f = 0; f < 36; f++) shed_expected += mdl_seq_skipped[1][f];
    $display("link 1: %0d sequence numbers missing on the wire", shed_expected);
    expect_link_counter(1, LEV_PKT_SHED, (variant == 2) ? int'(shed_expected) : 0, "PKT_SHED");
    if (variant == 2 && shed_expected == 0) fail("nothing was shed");
    for (int l = 0; l < 4; l++) expect_link_counter(l, LEV_PKT_NOPAGE, 0, "PKT_NOPAGE");
    port_counter(0, PEV_TX_FRAMES, value);
    if (value != tx_frames[0]) fail($sformatf("port 0 TX_FRAMES counter %0d, MAC took %0d", value, tx_frames[0]));
    port_counter(1, PEV_TX_FRAMES, value);
    if (value != tx_frames[1]) fail($sformatf("port 1 TX_FRAMES counter %0d, MAC took %0d", value, tx_frames[1]));
  endtask

  // PORT FAILURE INSIDE A FAST C&M FRAME, ONE LINK
  task automatic test_port_fail_fcm();
    /*verilator no_inline_task*/
    bit [31:0] value;
    int sizes[] = '{1000, 64, 1514, 300, 61, 800};
    bf_period_milli = 40000;
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(48);
    // At phase 4 the run left 132.0 cycles of gap, short of the 132.2 that a 1518-byte frame needs
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    axc_flow(0, 1, 64, 32, 2, 0, 2);
    scm_flow(0, 0);
    scm_map(0);
    cfg[0].flow_en[35] = 1;
    cfg[0].flow_id[35] = 35;
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 1);
    scm_enable[0] = 1;
    for (int i = 0; i < 6; i++) foreach (sizes[k]) fcm_send(0, 48'h02_BB_00_00_00_01, cfg[0].fsa, sizes[k]);
    fail_mode[0] = 6;
    for (int i = 0; i < 200000 && fail_mode[0] != 0; i++) @(posedge clk);
    if (fail_mode[0] != 0) begin
      fail("no fast C&M frame on port 0 to fail in");
      return;
    end
    run_hyperframes(0, 1);
    if (tx_aborts[0] != 1) fail($sformatf("%0d aborted frames on port 0", tx_aborts[0]));

    // Restore port 0 and finish the queue there
    eth_link_up[0] <= 1'b1;
    repeat (100) @(posedge clk);
    wr(R_PORT_CTRL, 32'h3 | 32'h4);
    for (int i = 0; i < 300000 && fco_frames[0] < fcm_expect[0].size(); i++) @(posedge clk);
    scm_enable[0] = 0;
    run_hyperframes(0, 1);
    check_scm_link(0, 3);
    $display("link 0: %0d fast C&M frames on the wire, %0d at the far framer of %0d", fcm_tx_idx[0], fco_frames[0],
             fcm_expect[0].size());
    if (fcm_tx_idx[0] != fcm_expect[0].size() || fco_frames[0] != fcm_expect[0].size()) fail("fast C&M frames lost");
    freeze_far_end();
    check_link(0, 512);
    check_flow_counters(0, 0, 0);
    check_flow_counters(0, 1, 2);
    expect_port_counter(0, PEV_FAILOVER, 1, "FAILOVER");
    expect_port_counter(0, PEV_TX_ABORT, 1, "TX_ABORT");
    expect_link_counter(0, LEV_FCO_CRC, 0, "FCO_CRC");
    rd(R_PORT_STATUS, value);
    if (value[1:0] != 2'b00 || value[4] != 1'b0) fail($sformatf("PORT_STATUS 0x%08x after the restore", value));
  endtask

  // ETHERNET ERRORS AT THE PARSER
  task automatic test_eth_err(bit malformed);
    /*verilator no_inline_task*/
    rx_err_t kinds[$];
    bit [31:0] value;
    int total = 0;
    int rx_errors = 0;
    int codes[5] = '{PEV_RX_CRC, PEV_RX_MAC_ERR, PEV_RX_UNKNOWN, PEV_RX_OVERFLOW, PEV_RX_BAD_HDR};
    bf_period_milli = 40000;
    if (malformed) kinds = '{RXE_RUNT, RXE_LENGTH, RXE_KEEP_ZERO, RXE_KEEP_HOLE};
    else kinds = '{RXE_FCS, RXE_TUSER, RXE_LONG, RXE_ETYPE, RXE_DA, RXE_FLOW_ID, RXE_VER, RXE_PKT_TYPE};
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(40);
    axc_flow(0, 0, 64, 0, 0, 0, 1);
    axc_flow(0, 1, 32, 64, 0, 0, 2);
    for (int l = 1; l < 4; l++) begin
      cfg[l].ing_en = 0;
      cfg[l].egr_en = 0;
    end
    global_setup();
    fast_program = 1;
    for (int l = 1; l < 4; l++) configure_link(l, 0, 0);
    start_link(0, 0, 0);
    fast_program = 0;
    run_hyperframes(0, 1);
    rx_err_flow_id = 1;
    rx_err_every = 5;
    rx_err_plan = kinds;
    for (int i = 0; i < 100000 && rx_err_plan.size() > 0; i++) @(posedge clk);
    if (rx_err_plan.size() > 0) fail("not every corrupted frame was injected");
    run_hyperframes(0, 1);
    freeze_far_end();
    check_link(0, 256);
    check_flow_counters(0, 0, 0);
    check_flow_counters(0, 1, 0);
    expect_flow_counter(0, 0, FEV_RX_PKTS, rx_pkts[0][0], "RX_PKTS");
    foreach (codes[i]) begin
      port_counter(0, codes[i], value);
      $display("port 0 receive error counter %0d: %0d", codes[i], value);
      rx_errors += value;
    end
    foreach (kinds[i]) total++;
    if (rx_errors != total) fail($sformatf("%0d receive errors counted for %0d corrupted frames", rx_errors, total));
    if (!malformed) begin
      expect_port_counter(0, PEV_RX_CRC, 1, "RX_CRC");
      expect_port_counter(0, PEV_RX_MAC_ERR, 1, "RX_MAC_ERR");
    end
  endtask

  // SHORT VSD AND CTRL_AXC PACKETS
  // A control frame with the header of a looped one, moved back by hf_back hyperframes, queued at the receive port
  function automatic void ctrl_frame_put(byte unsigned looped[$], int hf_back, int seq, byte unsigned payload[$],
                                         output byte unsigned frame[$]);
    eth_frame_t queued;
    int pad;
    frame.delete();
    for (int i = 0; i < 25; i++) frame.push_back(looped[i]);
    frame[16] = {1'b0, 7'(seq >> 24)};
    frame[17] = 8'(seq >> 16);
    frame[18] = 8'(seq >> 8);
    frame[19] = 8'(seq);
    frame[20] = 8'((frame[20] + 150 - hf_back) % 150);
    foreach (payload[i]) frame.push_back(payload[i]);
    pad = (frame.size() < 60) ? 60 - frame.size() : 0;
    frame[23] = 8'(pad);
    repeat (pad + 4) frame.push_back(8'h00);
    put_fcs(frame);
    queued.data = frame;
    queued.due = longint'(cycle);
    queued.tuser = 1'b0;
    rx_err_q[0].push_back(queued);
    rx_err_kind_q[0].push_back(RXE_NONE);
  endfunction

  // Control bytes of one class that link 0 played for a source hyperframe
  function automatic bit tapped_ctrl_bytes(int cls, longint hf, ref byte unsigned bytes[$]);
    longint first = ((hf + cfg[0].lag) % HF_MOD) * 256;
    for (int x = 0; x < 256; x++) begin
      if (cfg[0].map_cls[x] != cls) continue;
      if (!eg_tapped[0].exists(first + x)) return 0;
      for (int y = cfg[0].map_y0[x]; y <= cfg[0].map_y1[x]; y++) bytes.push_back(eg_tapped[0][first+x][8*y+:8]);
    end
    return 1;
  endfunction

  // One letter per played byte: s short packet, p stale pattern, z zero, d source data, x other
  function automatic string byte_origins(byte unsigned played[$], byte unsigned short_part[$], byte unsigned stale[$],
                                         byte unsigned source[$]);
    string origins = "";
    foreach (played[i]) begin
      if (i < short_part.size() && played[i] == short_part[i]) origins = {origins, "s"};
      else if (i < stale.size() && played[i] == stale[i]) origins = {origins, "p"};
      else if (played[i] == 0) origins = {origins, "z"};
      else if (i < source.size() && played[i] == source[i]) origins = {origins, "d"};
      else origins = {origins, "x"};
    end
    return origins;
  endfunction

  function automatic string hex_bytes(byte unsigned bytes[$]);
    string text = "";
    foreach (bytes[i]) text = {text, $sformatf("%02x", bytes[i])};
    return text;
  endfunction

  // VSD and Ctrl_AxC with V 64. Packet short_seq of each flow is taken off the
  // loop and replaced by a 16-byte packet, which must count as a bad header
  // and leave its hyperframe lost. Two late full-length copies of another
  // pattern go just ahead of it, so both staging buffers hold known bytes.
  // Packet short_seq + 1 is sent again by hand at full length as the control.
  task automatic test_rx_vsd_short();
    /*verilator no_inline_task*/
    int short_seq = 3;
    int short_bytes = 16;
    int caught = 0;
    int codes[6] = '{FEV_RX_PKTS, FEV_SEQ_GAP, FEV_OOO, FEV_LATE, FEV_EARLY, FEV_DUP};
    string names[6] = '{"RX_PKTS", "SEQ_GAP", "OOO", "LATE", "EARLY", "DUP"};
    longint short_hf[2] = '{-1, -1};
    longint control_hf[2] = '{-1, -1};
    longint last_hf = 0;
    byte unsigned short_payload[2][$];
    byte unsigned stale_payload[2][$];
    byte unsigned short_source[2][$];
    byte unsigned control_source[2][$];
    bit [31:0] lost_before[2];
    bit [31:0] value;
    bf_period_milli = 40000;
    cfg[0].default_map();
    ctrl_map(cfg[0], 16, 4, 20, 4, 4);
    cfg[0].delay = delay_cycles(32);
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < short_bytes; i++) short_payload[k].push_back(8'(8'h10 + 8'h40 * k + i));
      for (int i = 0; i < cfg[0].vbytes[32+k]; i++) stale_payload[k].push_back(8'(8'h80 + 8'h40 * k + i));
    end
    $display("link 0: V %0d bytes of VSD and %0d of Ctrl_AxC per hyperframe", cfg[0].vbytes[32], cfg[0].vbytes[33]);
    if (cfg[0].vbytes[32] != 64 || cfg[0].vbytes[33] != 64) fail("map does not give V 64 to both control flows");
    global_setup();
    start_link(0, 0, 0);

    // Hyperframes before the link went live are lost before any packet is replaced
    run_hyperframes(0, 3);
    for (int k = 0; k < 2; k++) flow_counter(0, 32 + k, FEV_LOST, lost_before[k]);
    $display("LOST before the replaced packets: VSD %0d, Ctrl_AxC %0d", lost_before[0], lost_before[1]);
    expect_port_counter(0, PEV_RX_BAD_HDR, 0, "RX_BAD_HDR");

    // Replace packets short_seq and short_seq + 1 of both flows on the loop
    for (int wait_cycles = 0; wait_cycles < 100000 && caught < 4; wait_cycles++) begin
      @(posedge clk);
      for (int q = loop_q[0].size() - 1; q >= 0; q--) begin
        byte unsigned looped[$] = loop_q[0][q].data;
        byte unsigned frame[$];
        byte unsigned payload[$];
        int f;
        int k;
        int seq;
        longint p;
        if (roe_link(looped) != 0 || looped.size() < 25 || looped[14][5:0] != 0) continue;
        f = local_flow(0, looped[15] & 8'h3F);
        if (f != 32 && f != 33) continue;
        k = f - 32;
        seq = {looped[16] & 8'h7F, looped[17], looped[18], looped[19]};
        if (seq != short_seq && seq != short_seq + 1) continue;
        loop_q[0].delete(q);
        p = source_pos(0, looped[20], 0);
        if (p < 0) begin
          fail($sformatf("flow %0d sequence %0d has no source hyperframe", f, seq));
          continue;
        end
        if (seq == short_seq) begin
          short_hf[k] = p / 256;
          void'(ctrl_bytes(0, (f == 32) ? CLS_VSD : CLS_CTRL, short_hf[k], short_source[k]));
          note_dropped(looped);
          for (int c = 0; c < 2; c++) begin
            ctrl_frame_put(looped, 3, seq - 3, stale_payload[k], frame);
            model_rx(0, frame);
          end
          ctrl_frame_put(looped, 0, seq, short_payload[k], frame);
          $display("flow %0d: hyperframe %0d sent as a %0d-byte frame with %0d payload bytes %02x.., behind two late copies with %0d bytes %02x..",
                   f, short_hf[k], frame.size(), short_bytes, short_payload[k][0], stale_payload[k].size(), stale_payload[k][0]);
        end else begin
          control_hf[k] = p / 256;
          for (int i = 25; i < 25 + cfg[0].vbytes[f]; i++) payload.push_back(looped[i]);
          control_source[k] = payload;
          ctrl_frame_put(looped, 0, seq, payload, frame);
          model_rx(0, frame);
          $display("flow %0d: hyperframe %0d sent by hand as a %0d-byte frame", f, control_hf[k], frame.size());
        end
        eg_tap_hf[0][(p / 256 + cfg[0].lag) % HF_MOD] = 1;
        if (p / 256 > last_hf) last_hf = p / 256;
        caught++;
      end
    end
    if (caught < 4) fail($sformatf("%0d of the 4 control packets to replace were seen on the loop", caught));

    // Run until egress has played the last replaced hyperframe
    for (int wait_cycles = 0; wait_cycles < 100000 && eg_pos[0] / 256 <= last_hf + cfg[0].lag; wait_cycles++) @(posedge clk);
    run_hyperframes(0, 1);
    freeze_far_end();
    check_link(0, 1024);
    check_flow_counters(0, 0, 0);

    port_counter(0, PEV_RX_BAD_HDR, value);
    $display("port 0 RX_BAD_HDR %0d, expected 2", value);
    if (value != 2) fail($sformatf("RX_BAD_HDR %0d after two short control packets, expected 2", value));
    for (int k = 0; k < 2; k++) begin
      int f = 32 + k;
      int cls = (f == 32) ? CLS_VSD : CLS_CTRL;
      int expected[6] = '{rx_all_pkts[0][f], exp_gap[0][f], exp_ooo[0][f], 2, 0, 0};
      byte unsigned played[$];
      string origins;
      for (int i = 0; i < 6; i++) expect_flow_counter(0, f, codes[i], expected[i], names[i]);
      expect_flow_counter(0, f, FEV_LOST, lost_before[k] + 1, "LOST");

      // The short packet's hyperframe plays as lost
      if (short_hf[k] < 0 || !tapped_ctrl_bytes(cls, short_hf[k], played)) begin
        fail($sformatf("flow %0d: egress of the short packet's hyperframe not seen", f));
        continue;
      end
      origins = byte_origins(played, short_payload[k], stale_payload[k], short_source[k]);
      $display("flow %0d hyperframe %0d played %s", f, short_hf[k], hex_bytes(played));
      $display("flow %0d hyperframe %0d origins %s", f, short_hf[k], origins);
      foreach (played[i]) begin
        if (played[i] != 0) begin
          fail($sformatf("flow %0d: hyperframe %0d of the short packet played byte %0d as %02x, expected zeros (origins %s)",
                         f, short_hf[k], i, played[i], origins));
          break;
        end
      end

      // The packet sent by hand at full length plays as sent
      played.delete();
      if (control_hf[k] < 0 || !tapped_ctrl_bytes(cls, control_hf[k], played)) begin
        fail($sformatf("flow %0d: egress of the hand-made full packet's hyperframe not seen", f));
        continue;
      end
      $display("flow %0d hyperframe %0d played %s", f, control_hf[k], hex_bytes(played));
      if (played != control_source[k]) fail($sformatf("flow %0d: hyperframe %0d of the hand-made full packet not played as sent", f, control_hf[k]));
    end
  endtask

  // CONTROL PACKET OF THE WRONG LENGTH
  // One control flow with V bytes over X 2 on, beside the default map
  function automatic void ctrl_class_map(link_cfg c, int cls, int v);
    int left = v;
    for (int x = 2; x < 256 && left > 0; x++) begin
      if (x % 64 < 2) continue;
      c.map_cls[x] = cls;
      c.map_y0[x] = 0;
      c.map_y1[x] = ((left < c.cwb) ? left : c.cwb) - 1;
      left -= c.map_y1[x] + 1;
    end
  endfunction

  // VSD (flow 32) or Ctrl_AxC (flow 33) with V of 64 to 600 bytes and a lag
  // of one hyperframe. The second or third packet of the flow is taken off
  // the loop and replaced by its header with the first 16 payload bytes,
  // padded to 60 bytes, or with 16 bytes beyond V when longer is set. Either
  // is a bad header, so its hyperframe must play as zeros and count lost.
  task automatic test_ctrl_length(int f, bit longer);
    /*verilator no_inline_task*/
    int seed = 1;
    int cls = (f == 32) ? CLS_VSD : CLS_CTRL;
    int v;
    int target;
    int replaced_seq;
    longint replaced_hf = -1;
    int codes[6] = '{FEV_RX_PKTS, FEV_OOO, FEV_LATE, FEV_EARLY, FEV_DUP, FEV_ALIGN};
    string names[6] = '{"RX_PKTS", "OOO", "LATE", "EARLY", "DUP", "ALIGN"};
    byte unsigned sent[$];
    byte unsigned source[$];
    byte unsigned played[$];
    byte unsigned none[$];
    string origins;
    bit [31:0] lost_before;
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(seed);
    v = $urandom_range(64, 600);
    target = $urandom_range(1, 2);

    bf_period_milli = 40000;
    cfg[0].default_map();
    ctrl_class_map(cfg[0], cls, v);
    cfg[0].lag = 1;
    cfg[0].delay = delay_cycles(32);
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    cfg[0].flow_en[f] = 1;
    cfg[0].flow_id[f] = f;
    cfg[0].vbytes[f] = v;
    cfg[0].khf[f] = 1;
    cfg[0].flow_seq[f] = int'($urandom_range(0, 32'h7FFF_FFFF));
    replaced_seq = int'((longint'(cfg[0].flow_seq[f]) + target) % (64'd1 << 31));
    $display("link 0 flow %0d: V %0d bytes, first sequence %0d, packet %0d (sequence %0d) replaced by a copy of %0d payload bytes",
             f, cfg[0].class_bytes(cls), cfg[0].flow_seq[f], target + 1, replaced_seq, longer ? v + 16 : 16);
    if (cfg[0].class_bytes(cls) != v) fail($sformatf("map gives V %0d, expected %0d", cfg[0].class_bytes(cls), v));
    global_setup();
    start_link(0, 0, 0);

    // REPLACE ON THE LOOP
    for (int wait_cycles = 0; wait_cycles < 200000 && replaced_hf < 0; wait_cycles++) begin
      @(posedge clk);
      for (int q = loop_q[0].size() - 1; q >= 0; q--) begin
        byte unsigned looped[$] = loop_q[0][q].data;
        byte unsigned frame[$];
        int seq;
        longint p;
        if (roe_link(looped) != 0 || looped.size() < 25 + v || looped[14][5:0] != 0) continue;
        if (local_flow(0, looped[15] & 8'h3F) != f) continue;
        seq = {looped[16] & 8'h7F, looped[17], looped[18], looped[19]};
        if (seq != replaced_seq) continue;
        loop_q[0].delete(q);
        p = source_pos(0, looped[20], 0);
        if (p < 0) begin
          fail($sformatf("flow %0d sequence %0d has no source hyperframe", f, seq));
          break;
        end
        replaced_hf = p / 256;
        void'(ctrl_bytes(0, cls, replaced_hf, source));
        for (int i = 0; i < (longer ? v + 16 : 16); i++) sent.push_back((i < v) ? looped[25+i] : 8'($urandom));
        note_dropped(looped);
        ctrl_frame_put(looped, 0, seq, sent, frame);
        eg_tap_hf[0][(replaced_hf + cfg[0].lag) % HF_MOD] = 1;
        $display("flow %0d: hyperframe %0d sent as a %0d-byte frame with %0d payload bytes and pad %0d", f, replaced_hf,
                 frame.size(), sent.size(), frame[23]);
        break;
      end
    end
    if (replaced_hf < 0) begin
      fail($sformatf("flow %0d sequence %0d never seen on the loop", f, replaced_seq));
      return;
    end
    flow_counter(0, f, FEV_LOST, lost_before);
    $display("flow %0d: LOST %0d before the replaced hyperframe plays", f, lost_before);

    // Run until egress has played the replaced hyperframe
    for (int wait_cycles = 0; wait_cycles < 100000 && eg_pos[0] / 256 <= replaced_hf + cfg[0].lag + 1; wait_cycles++) begin
      @(posedge clk);
    end
    run_hyperframes(0, 1);
    freeze_far_end();

    // RESULTS
    check_link(0, 1024);
    check_flow_counters(0, 0, 0);
    for (int p = 0; p < 2; p++) begin
      expect_port_counter(p, PEV_RX_BAD_HDR, (p == 0) ? 1 : 0, "RX_BAD_HDR");
      expect_port_counter(p, PEV_RX_UNKNOWN, 0, "RX_UNKNOWN");
    end
    if (exp_gap[0][f] != 1) fail($sformatf("flow %0d: %0d sequence gaps at the far end, expected 1", f, exp_gap[0][f]));
    expect_flow_counter(0, f, FEV_SEQ_GAP, 1, "SEQ_GAP");
    expect_flow_counter(0, f, FEV_LOST, lost_before + 1, "LOST");
    expect_flow_counter(0, f, FEV_TX_PKTS, mdl_pkts[0][f], "TX_PKTS");
    for (int i = 0; i < 6; i++) expect_flow_counter(0, f, codes[i], (i == 0) ? rx_all_pkts[0][f] : 0, names[i]);

    // The replaced hyperframe plays as zeros
    if (!tapped_ctrl_bytes(cls, replaced_hf, played)) begin
      fail($sformatf("flow %0d: egress of hyperframe %0d not seen", f, replaced_hf));
      return;
    end
    origins = byte_origins(played, sent, none, source);
    $display("flow %0d hyperframe %0d played %s", f, replaced_hf, hex_bytes(played));
    $display("flow %0d hyperframe %0d origins %s", f, replaced_hf, origins);
    foreach (played[i]) begin
      if (played[i] != 0) begin
        fail($sformatf("flow %0d: hyperframe %0d of the replaced packet played byte %0d as %02x, expected zeros (origins %s)",
                       f, replaced_hf, i, played[i], origins));
        break;
      end
    end
  endtask

  // PLAYOUT WINDOW EDGES
  // Flow 0 carries one basic frame per packet, so sequence n is position 256 + n.
  // Packets are pulled away from their natural arrival in steps of 10 cycles.
  task automatic test_window(string kind);
    /*verilator no_inline_task*/
    int first = 600;
    int count = 120;
    int step = 10;
    int spacing = 3;
    int win = 50;
    int zeros = 0;
    int stale_bad = 0;
    int transitions = 0;
    int dups = 0;
    bit previous;
    bit [31:0] late;
    bit [31:0] early;
    bit [31:0] dup;
    bit [31:0] lost;
    bf_period_milli = 40000;
    cfg[0].default_map();
    cfg[0].nbf = 1;
    cfg[0].win = win;
    cfg[0].delay = delay_cycles(64);
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    loop_delay = 1000;
    for (int k = 0; k < count; k++) begin
      int seq = first + spacing * k;
      longint p = 256 + seq;
      case (kind)
        "late": begin
          rules.push_back('{1, seq, IMP_DELAY, 900 + step * k});
          rules.push_back('{1, seq + win, IMP_DROP, 0});
          either_zero[0][p] = 1;
          either_zero[0][p+win] = 1;
        end
        "early": begin
          rules.push_back('{1, seq, IMP_DELAY, -1000 + step * k});
          either_zero[0][p] = 1;
        end
        "dup": begin
          rules.push_back('{1, seq, IMP_DUP_LATE, 700 + step * k});
          dups++;
        end
        default: ;
      endcase
    end
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 6);
    freeze_far_end();
    check_link(0, 1024);

    // Outcome of each moved packet, in order of its delay
    for (int k = 0; k < count && kind != "dup"; k++) begin
      longint p = 256 + first + spacing * k;
      bit zero;
      if (!either_seen[0].exists(p)) begin
        fail($sformatf("position %0d never played", p));
        continue;
      end
      zero = either_seen[0][p];
      zeros += zero;
      if (k > 0 && zero != previous) transitions++;
      previous = zero;
      if (kind == "late" && !(either_seen[0].exists(p + win) && either_seen[0][p+win])) stale_bad++;
    end
    $display("%s sweep: %0d of %0d moved packets played as zeros, %0d changes of outcome", kind, zeros, count, transitions);
    if (kind != "dup" && (zeros == 0 || zeros == count)) fail("the sweep did not cross the window edge");
    if (transitions > 1) fail("outcome of the moved packets is not monotonic in their delay");
    if (stale_bad > 0) fail($sformatf("%0d positions one lap after a late packet played data instead of zeros", stale_bad));
    flow_counter(0, 0, FEV_LATE, late);
    flow_counter(0, 0, FEV_EARLY, early);
    flow_counter(0, 0, FEV_DUP, dup);
    flow_counter(0, 0, FEV_LOST, lost);
    $display("flow 0: LATE %0d EARLY %0d DUP %0d LOST %0d", late, early, dup, lost);
    case (kind)
      "late": begin
        // A packet accepted just before the reader takes its slot is counted lost, not late, and
        // plays as zeros. The writer's decision spans fewer than 40 cycles, so at most four such.
        if (late > zeros || zeros - late > 4 || early != 0 || dup != 0) fail("late packets not counted by their cause");
        if (lost != zeros + count) fail($sformatf("LOST %0d, expected %0d", lost, zeros + count));
      end
      "early": begin
        if (early != zeros || late != 0 || dup != 0) fail("early packets not counted by their cause");
        if (lost != zeros) fail($sformatf("LOST %0d, expected %0d", lost, zeros));
      end
      "dup": begin
        if (late + dup != dups || early != 0) fail($sformatf("%0d duplicates, counted as %0d late and %0d duplicate", dups, late, dup));
        if (dup == 0 || late == 0) fail("the duplicate sweep did not cross the window edge");
        if (lost != 0) fail($sformatf("LOST %0d", lost));
      end
      default: ;
    endcase
  endtask

  // VSD AND CTRL_AXC ABOVE 1500 BYTES PER HYPERFRAME
  task automatic test_vsd_big();
    /*verilator no_inline_task*/
    bit [31:0] lost_vsd;
    bit [31:0] lost_ctrl;
    bf_period_milli = 40000;
    cfg[0].cwb = 8;
    cfg[0].default_map();
    for (int x = 1; x < 256; x++) begin
      if (x == 64 || x == 128 || x == 192) continue;
      cfg[0].map_cls[x] = (x < 194) ? CLS_VSD : CLS_CTRL;
      cfg[0].map_y0[x] = 0;
      cfg[0].map_y1[x] = 7;
    end
    cfg[0].delay = delay_cycles(40);
    cfg[0].lag = 2;
    axc_flow(0, 0, 64, 0, 0, 0, 1);
    for (int f = 32; f < 34; f++) begin
      cfg[0].flow_en[f] = 1;
      cfg[0].flow_id[f] = f;
      cfg[0].vbytes[f] = cfg[0].class_bytes((f == 32) ? CLS_VSD : CLS_CTRL);
      cfg[0].ring_hf[f] = 4;
    end
    cfg[0].seg_bytes[32] = 760;
    $display("link 0: V %0d bytes of VSD and %0d of Ctrl_AxC per hyperframe", cfg[0].vbytes[32], cfg[0].vbytes[33]);
    if (cfg[0].vbytes[32] != 1520) fail("map does not give 1520 bytes of VSD");
    rules.push_back('{32, 5, IMP_DROP, 0});
    rules.push_back('{32, 8, IMP_DUP, 0});
    rules.push_back('{32, 11, IMP_DELAY, 3000});
    rules.push_back('{33, 4, IMP_DROP, 0});
    global_setup();
    start_link(0, 0, 0);

    // Hyperframes before the link went live are counted lost at the start
    run_hyperframes(0, 4);
    flow_counter(0, 32, FEV_LOST, lost_vsd);
    flow_counter(0, 33, FEV_LOST, lost_ctrl);
    $display("LOST before the impairments: VSD %0d, Ctrl_AxC %0d", lost_vsd, lost_ctrl);
    run_hyperframes(0, 5);
    freeze_far_end();
    check_link(0, 1024);
    check_flow_counters(0, 0, 0);
    $display("flow 32: %0d packets sent, %0d received", mdl_pkts[0][32], rx_pkts[0][32]);
    expect_flow_counter(0, 32, FEV_LOST, lost_vsd + 1, "LOST");
    expect_flow_counter(0, 32, FEV_DUP, 1, "DUP");
    expect_flow_counter(0, 32, FEV_LATE, 0, "LATE");
    expect_flow_counter(0, 32, FEV_EARLY, 0, "EARLY");
    expect_flow_counter(0, 32, FEV_SEQ_GAP, exp_gap[0][32], "SEQ_GAP");
    expect_flow_counter(0, 32, FEV_OOO, exp_ooo[0][32], "OOO");
    expect_flow_counter(0, 33, FEV_LOST, lost_ctrl + 1, "LOST");
    expect_flow_counter(0, 33, FEV_DUP, 0, "DUP");
  endtask

  // Arrivals of a frame's segments after its first one whose number does not
  // follow the number that arrived just before
  function automatic int scm_breaks(int l, longint first, int segments);
    int count = 0;
    bit seen = 0;
    foreach (scm_rx_seq[l][k]) begin
      longint number = scm_rx_seq[l][k];
      if (number < first || number >= first + segments) continue;
      if (seen && (k == 0 || scm_rx_seq[l][k-1] != number - 1)) count++;
      seen = 1;
    end
    return count;
  endfunction

  // SLOW C&M AT THE FULL MAP WITH 40 US OF REORDERING
  // The map puts the HDLC line near 450 Mb/s, so one late frame leaves the
  // line side thousands of bytes behind and the window short of places. A
  // segment with no place then forces the drop of the frame at the head, and
  // a window with neither an E nor a later F loses the held part of the next
  // frame as well. Each drop counts once and loses at least the frame at the
  // head, and late segments count as repeats. Segments of a lost frame that
  // arrive out of order while reassembly waits for a first segment count once
  // more for each break in their run, so the bound on HDO_REASM adds the
  // breaks seen at the input.
  task automatic test_scm_fast();
    /*verilator no_inline_task*/
    int sizes[] = '{64, 1500, 200, 999, 65, 1200, 128, 1499, 777, 64};
    int matched;
    int missing = 0;
    int missing_segments = 0;
    int breaks = 0;
    longint first;
    bit [31:0] drops;
    bit [31:0] repeats;
    bf_period_milli = 40000;
    cfg[0].default_map();
    for (int x = 1; x < 256; x++) begin
      if (x % 64 == 0) continue;
      cfg[0].map_cls[x] = CLS_SCM;
      cfg[0].map_y0[x] = 0;
      cfg[0].map_y1[x] = 3;
    end
    cfg[0].win = 800;
    cfg[0].delay = delay_cycles(700);
    cfg[0].pcm = 256;
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    scm_flow(0, 0);
    scm_random[0] = 0;
    loop_jitter = 23000;
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 1);
    scm_enable[0] = 1;
    foreach (sizes[i]) scm_send(0, sizes[i] * 8 - (i % 3));
    run_hyperframes(0, 16);
    matched = check_scm(0);
    $display("link 0: %0d HDLC frames matched of %0d sent", matched, scm_sent[0].size());
    freeze_far_end();
    check_link(0, 1024);
    check_flow_counters(0, 0, 0);
    expect_link_counter(0, LEV_HDO_FRAMES, matched, "HDO_FRAMES");
    expect_link_counter(0, LEV_HDI_FRAMES, sizes.size(), "HDI_FRAMES");

    // Frames missing at the line against the drops and repeats
    first = cfg[0].flow_seq[34];
    foreach (sizes[i]) begin
      int segments = ((scm_sent_bits[0][i] + 7) / 8 + cfg[0].pcm - 1) / cfg[0].pcm;
      if (!scm_got[0].exists(i)) begin
        missing++;
        missing_segments += segments;
        breaks += scm_breaks(0, first, segments);
        $display("link 0: frame %0d of %0d bits missing", i, scm_sent_bits[0][i]);
      end
      first += segments;
    end
    link_counter(0, LEV_HDO_REASM, drops);
    link_counter(0, LEV_HDO_DUP, repeats);
    $display("link 0: %0d frames missing, %0d breaks in the arrival of their segments, HDO_REASM %0d, HDO_DUP %0d",
             missing, breaks, drops, repeats);
    if (int'(drops) > missing + breaks || (missing > 0 && drops == 0)) begin
      fail($sformatf("%0d frames missing and %0d breaks with HDO_REASM %0d", missing, breaks, drops));
    end
    if (int'(repeats) > missing_segments) begin
      fail($sformatf("HDO_DUP %0d above the %0d segments of the missing frames", repeats, missing_segments));
    end
  endtask

  // SLOW C&M FRAMES OF 32 AND 33 SEGMENTS
  task automatic test_scm_segments(int segments);
    /*verilator no_inline_task*/
    bit [31:0] status;
    bf_period_milli = 40000;
    cfg[0].default_map();
    wide_scm_map(0);
    cfg[0].pcm = 64;
    cfg[0].scm_max = segments * 64;
    cfg[0].delay = delay_cycles(40);
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    scm_flow(0, 0);
    scm_random[0] = 0;
    global_setup();
    if (segments > 32) begin
      // The longest body must fit 32 segments of P_cm
      cfg[0].alloc_rings();
      program_link(0);
      wr(lbase(0) + L_COMMIT, 32'h8000_0000);
      read_status(0, status);
      $display("commit with a longest body of %0d bytes: STATUS 0x%08x", cfg[0].scm_max, status);
      if (!status[2]) fail("commit with a slow C&M body above 32 segments was accepted");
      expect_link_counter(0, LEV_CMT_REFUSED, 1, "CMT_REFUSED");
      return;
    end
    start_link(0, 0, 0);
    run_hyperframes(0, 1);
    scm_enable[0] = 1;
    scm_send(0, segments * 64 * 8);
    scm_send(0, 31 * 64 * 8 + 5);
    scm_send(0, 100 * 8);
    run_hyperframes(0, 16);
    begin
      int matched = check_scm(0);
      $display("link 0: %0d HDLC frames matched of %0d sent", matched, scm_sent[0].size());
      if (matched != 3) fail("slow C&M frames lost");
    end
    freeze_far_end();
    check_link(0, 1024);
    expect_link_counter(0, LEV_HDO_REASM, 0, "HDO_REASM");
    expect_link_counter(0, LEV_HDI_LONG, 0, "HDI_LONG");
  endtask

  // CORE RESET WITH THE TAIL OF A SLOW C&M FRAME IN FLIGHT
  task automatic test_scm_reset_tail();
    /*verilator no_inline_task*/
    eth_frame_t tail[$];
    int tail_port[$];
    bf_period_milli = 40000;
    cfg[0].default_map();
    wide_scm_map(0);
    cfg[0].pcm = 64;
    cfg[0].delay = delay_cycles(40);
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    scm_flow(0, 100);
    scm_random[0] = 0;
    global_setup();
    wr(R_REORDER, 32'd8000);
    start_link(0, 0, 0);
    run_hyperframes(0, 1);
    scm_enable[0] = 1;
    scm_send(0, 150 * 8 + 3);

    // Hold back segments 101 and 102, then reset the core
    for (int i = 0; i < 100000 && tail.size() < 2; i++) begin
      @(posedge clk);
      for (int p = 0; p < 2; p++) begin
        for (int k = loop_q[p].size() - 1; k >= 0; k--) begin
          if (loop_q[p][k].data.size() > 24 && (loop_q[p][k].data[15] & 8'h3F) == 34 && loop_q[p][k].data[19] != 100) begin
            tail.push_front(loop_q[p][k]);
            tail_port.push_front(p);
            loop_q[p].delete(k);
          end
        end
      end
    end
    if (tail.size() != 2) fail($sformatf("%0d tail segments held back", tail.size()));
    scm_enable[0] = 0;
    rst_n <= 1'b0;
    repeat (20) @(posedge clk);
    loop_flush();
    model_reset(0);
    deframer_restart(0);
    scm_sync_lost[0] = 1;
    scm_idx[0] = scm_sent[0].size();
    scm_off[0] = 0;
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    wait_core_ready();
    wait_sweep(longint'(cycle));
    global_setup();
    wr(R_REORDER, 32'd8000);
    cfg[0].flow_seq[34] = 200;
    configure_link(0, 0, 0);
    grid_origin[0] = -1;
    run_hyperframes(0, 1);

    // The tail arrives at a fresh reassembly
    foreach (tail[i]) begin
      tail[i].due = longint'(cycle);
      loop_q[tail_port[i]].push_back(tail[i]);
      repeat (100) @(posedge clk);
    end
    run_hyperframes(0, 2);
    scm_enable[0] = 1;
    scm_send(0, 70 * 8);
    run_hyperframes(0, 2);
    begin
      int matched = check_scm(0);
      $display("link 0: %0d HDLC frames matched after the reset", matched);
      if (matched != 1) fail("the frame after the reset did not reach the far framer");
    end
    freeze_far_end();
    expect_link_counter(0, LEV_HDO_FRAMES, 1, "HDO_FRAMES");
    // Reassembly waits for a first segment after the reset, so both tail
    // segments are discarded and each one counts
    expect_link_counter(0, LEV_HDO_REASM, tail.size(), "HDO_REASM");
  endtask

  // FAST C&M POLICING BOTH WAYS
  task automatic test_fcm_police();
    /*verilator no_inline_task*/
    bit [31:0] value;
    bit [31:0] police_in;
    bit [31:0] police_out;
    bit [31:0] frames_in;
    bit [31:0] frames_out;
    bit [31:0] errors_in;
    int count = 40;
    int size = 1000;
    int on_wire;
    longint start;
    longint span;
    bf_period_milli = 40000;
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(32);
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    cfg[0].flow_en[35] = 1;
    cfg[0].flow_id[35] = 35;
    cfg[0].fcm_rate = 'h2000;     // one byte per 8 cycles
    cfg[0].fcm_burst = 3000;
    fcm_far_gaps[0] = 1;
    global_setup();
    cfg[0].alloc_rings();
    program_link(0);
    wr(lbase(0) + 4 * 19, 32'h0BB8_1000);   // toward the framer: one byte per 16 cycles, 3000 bytes
    commit_link(0, 0, 0);
    start_framer(0, 0, 0);
    run_hyperframes(0, 1);

    // Back-to-back frames, one in five flagged in error, and the size limits
    start = longint'(cycle);
    fcm_send(0, 48'h02_BB_00_00_00_01, cfg[0].fsa, 14);
    fcm_send(0, 48'h02_BB_00_00_00_01, cfg[0].fsa, 1514);
    for (int i = 0; i < count; i++) begin
      if (i % 5 == 4) fcm_send_err(0, 48'h02_BB_00_00_00_01, cfg[0].fsa, size);
      else fcm_send(0, 48'h02_BB_00_00_00_01, cfg[0].fsa, size);
    end
    for (int i = 0; i < 400000 && fcm_queue[0].size() + fcm_cur[0].size() > 0; i++) @(posedge clk);
    span = longint'(cycle) - start;
    run_hyperframes(0, 2);
    freeze_far_end();
    check_link(0, 256);
    link_counter(0, LEV_FCI_FRAMES, frames_in);
    link_counter(0, LEV_FCI_POLICE, police_in);
    link_counter(0, LEV_FCI_ERROR, errors_in);
    link_counter(0, LEV_FCO_FRAMES, frames_out);
    link_counter(0, LEV_FCO_POLICE, police_out);
    on_wire = fcm_tx_idx[0] - fcm_tx_skipped[0];
    $display("fast C&M: %0d sent in %0d cycles, FCI_FRAMES %0d FCI_POLICE %0d FCI_ERROR %0d, %0d on the wire",
             count + 2, span, frames_in, police_in, errors_in, on_wire);
    $display("fast C&M: FCO_FRAMES %0d FCO_POLICE %0d, %0d at the far framer", frames_out, police_out, fco_frames[0]);
    if (errors_in != count / 5) fail($sformatf("FCI_ERROR %0d, expected %0d", errors_in, count / 5));
    if (frames_in + police_in + errors_in != count + 2) fail("framer frames not all accounted for");
    if (on_wire != frames_in) fail($sformatf("%0d frames on the wire, FCI_FRAMES %0d", on_wire, frames_in));
    if (police_in == 0) fail("nothing policed toward Ethernet");
    if (longint'(frames_in - 1) * 60 > 3000 + span / 8 + 1514) fail("more passed the ingress policer than its rate allows");
    if (frames_out + police_out != frames_in) fail("received frames not all accounted for");
    if (fco_frames[0] != frames_out) fail($sformatf("%0d frames at the far framer, FCO_FRAMES %0d", fco_frames[0], frames_out));
    if (police_out == 0) fail("nothing policed toward the framer");
    expect_link_counter(0, LEV_FCO_CRC, 0, "FCO_CRC");
  endtask

  // FRAMER POSITION JUMP
  task automatic test_resync();
    /*verilator no_inline_task*/
    longint jump_from;
    longint jump_to;
    bit [31:0] lost;
    int zeros = 0;
    int gap_bad = 0;
    bf_period_milli = 40000;
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(40);

    // Egress keeps its timeline, so after a jump of 37 the source runs 77 basic frames ahead
    // of it. D must cover that or every later packet is dropped as early.
    cfg[0].win = 128;
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    axc_flow(0, 1, 48, 32, 0, 1, 2);
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 2);
    while (fr_pos[0] % 256 != 100 || fr_off[0] != 24) @(posedge clk);

    // Move the framer 37 basic frames on, mid basic frame
    jump_from = fr_pos[0];
    jump_to = jump_from + 37;
    for (longint p = jump_from - 8 - jump_from % 8; p < (jump_from / 256 + 3) * 256; p++) either_zero[0][p] = 1;
    fr_pos[0] = jump_to;
    fr_off[0] = 0;
    allow_gaps_link[0] = 1;
    $display("framer jumps from %0d to %0d", jump_from, jump_to);
    run_hyperframes(0, 4);
    freeze_far_end();
    foreach (either_zero[0][p]) begin
      if (!either_seen[0].exists(p)) continue;
      zeros += either_seen[0][p];
      if (p > jump_from && p < jump_to && !either_seen[0][p]) gap_bad++;
    end
    $display("link 0: %0d positions around the jump played as zeros", zeros);
    if (gap_bad > 0) fail($sformatf("%0d positions the framer never sent played data", gap_bad));
    for (longint p = (jump_from / 256 + 2) * 256; p < (jump_from / 256 + 3) * 256; p++) begin
      if (either_seen[0].exists(p) && either_seen[0][p]) begin
        fail($sformatf("position %0d still zero a full hyperframe after the jump", p));
        break;
      end
    end
    expect_link_counter(0, LEV_TRK_RESYNC, 1, "TRK_RESYNC");
    expect_link_counter(0, LEV_BLD_UNDERRUN, 0, "BLD_UNDERRUN");
    flow_counter(0, 0, FEV_LOST, lost);
    if (lost == 0) fail("no loss counted across the jump");
    expect_flow_counter(0, 0, FEV_LATE, 0, "LATE");
    expect_flow_counter(0, 0, FEV_EARLY, 0, "EARLY");
    expect_flow_counter(0, 0, FEV_DUP, 0, "DUP");
  endtask

  // RESETS WITH FOUR LINKS RUNNING
  task automatic test_reset_core_load();
    /*verilator no_inline_task*/
    bit [31:0] data;
    bit err;
    int rise = -1;
    longint released;
    bf_period_milli = 40000;
    for (int l = 0; l < 4; l++) busy_link(l, 4, 8);
    start_links(4);
    run_hyperframes(0, 1);
    for (int l = 0; l < 4; l++) scm_enable[l] = 1;
    run_hyperframes(0, 1);

    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    for (int i = 0; i < 50; i++) begin
      @(posedge clk);
      if (rx_tready != 0 || tx_tvalid != 0 || fo_valid != 0 || fco_valid != 0) fail("a port is active in core reset");
    end
    loop_flush();
    for (int l = 0; l < 4; l++) begin
      model_reset(l);
      deframer_restart(l);
      scm_sync_lost[l] = 1;
      scm_idx[l] = scm_sent[l].size();
      scm_off[l] = 0;
    end

    // rx_tready rises three edges after rst_n: two synchronizer flops and its own register
    @(posedge clk);
    rst_n <= 1'b1;
    released = longint'(cycle);
    for (int i = 1; i <= 6 && rise < 0; i++) begin
      @(posedge clk);
      #1;
      if (rx_tready == 2'b11) rise = i;
    end
    $display("rx_tready high %0d edges after rst_n rose", rise);
    if (rise != 3) fail($sformatf("rx_tready rose %0d edges after rst_n, expected 3", rise));
    bounded_read(R_ID);
    if (!bounded_done) fail("APB access after core reset did not complete");
    else if (!bounded_err || bounded_data != 0) begin
      fail($sformatf("first access after core reset: pslverr %0d, data 0x%08x, expected pslverr and zero", bounded_err, bounded_data));
    end
    wait_core_ready();
    global_setup();
    fast_program = 1;
    wait_sweep(released);
    for (int l = 0; l < 4; l++) begin
      configure_link(l, 0, 0);
      grid_origin[l] = -1;
    end
    fast_program = 0;
    for (int l = 0; l < 4; l++) scm_got[l].delete();
    run_hyperframes(0, 3);
    for (int l = 0; l < 4; l++) scm_enable[l] = 0;
    run_hyperframes(0, 1);
    for (int l = 0; l < 4; l++) begin
      int matched = check_scm(l);
      $display("link %0d: %0d HDLC frames matched after the reset", l, matched);
      if (matched == 0) fail($sformatf("link %0d: no HDLC frame after the core reset", l));
    end
    freeze_far_end();
    for (int l = 0; l < 4; l++) begin
      check_link(l, 256);
      for (int c = 0; c < 4; c++) check_flow_counters(l, c, 0);
    end
  endtask

  // APB reset while a commit of link 0 is being validated
  task automatic test_reset_apb_load();
    /*verilator no_inline_task*/
    bit [31:0] status;
    bit [31:0] value;
    int h;
    bf_period_milli = 40000;
    for (int l = 0; l < 4; l++) busy_link(l, 4, 8);
    start_links(4);
    run_hyperframes(0, 1);
    for (int l = 0; l < 4; l++) scm_enable[l] = 1;
    run_hyperframes(0, 1);

    // Same table again in the pending bank, then a commit cut by the APB reset
    cfg[0].alloc_rings();
    program_link(0);
    rd(lbase(0) + L_ING_HF, value);
    h = (value[19:0] + 2) % HF_MOD;
    cfg_new[0] = new cfg[0];
    grid_origin_new[0] = longint'(h) * 256;
    cfg_switch_hf[0] = h;
    @(posedge pclk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= 18'(lbase(0) + L_COMMIT);
    pwdata <= 32'h8000_0000 | ((h % 150) << 16) | (h / 150);
    pstrb <= 4'hF;
    @(posedge pclk);
    penable <= 1'b1;
    repeat (3) @(posedge pclk);
    presetn <= 1'b0;
    psel <= 1'b0;
    penable <= 1'b0;
    repeat (5) @(posedge pclk);
    presetn <= 1'b1;

    // The first access after the reset carries its own answer
    bounded_read(lbase(0) + L_STATUS);
    if (!bounded_done) fail("APB access after APB reset did not complete");
    else if (bounded_err) fail("APB access refused after APB reset");
    $display("first STATUS after the APB reset 0x%08x", bounded_data);
    if (bounded_done && !bounded_err && (!bounded_data[0] || bounded_data[2])) fail("the commit cut by the APB reset did not go on");
    wait_commit_done(0, 3000);
    read_status(0, status);
    if (status[1] != 1'b0) fail($sformatf("bank did not switch, STATUS 0x%08x", status));
    run_hyperframes(0, 2);
    for (int l = 0; l < 4; l++) scm_enable[l] = 0;
    run_hyperframes(0, 1);
    for (int l = 0; l < 4; l++) check_scm_link(l, 3);
    freeze_far_end();
    for (int l = 0; l < 4; l++) begin
      check_link(l, 1024);
      for (int c = 0; c < 4; c++) check_flow_counters(l, c, 0);
    end
  endtask

  task automatic run_test_fault(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;

    // Every test here starts from reset with both banks zero
    fast_program = 1;
    wait_sweep(0);
    case (name)
      "cfg_change_axc": test_cfg_change("axc");
      "cfg_change_stuff": test_cfg_change("stuff");
      "cfg_change_map": test_cfg_change("map");
      "port_fail_load_first": test_port_fail_load(4, 0);
      "port_fail_load_mid": test_port_fail_load(1, 0);
      "port_fail_load_last": test_port_fail_load(5, 0);
      "port_fail_load_bp": test_port_fail_load(1, 1);
      "port_fail_load_shed": test_port_fail_load(1, 2);
      "port_fail_load_fcm": test_port_fail_load(6, 3);
      "port_fail_fcm": test_port_fail_fcm();
      "eth_err": test_eth_err(0);
      "eth_err_malformed": test_eth_err(1);
      "rx_vsd_short": test_rx_vsd_short();
      "rx_vsd_length": test_ctrl_length(32, 0);
      "rx_ctrl_length": test_ctrl_length(33, 0);
      "rx_vsd_long": test_ctrl_length(32, 1);
      "window_late": test_window("late");
      "window_early": test_window("early");
      "window_dup": test_window("dup");
      "vsd_big": test_vsd_big();
      "scm_fast": test_scm_fast();
      "scm_seg32": test_scm_segments(32);
      "scm_seg33": test_scm_segments(33);
      "scm_reset_tail": test_scm_reset_tail();
      "fcm_police": test_fcm_police();
      "resync": test_resync();
      "reset_core_load": test_reset_core_load();
      "reset_apb_load": test_reset_apb_load();
      default: begin
        found = 0;
        fast_program = 0;
      end
    endcase
  endtask
