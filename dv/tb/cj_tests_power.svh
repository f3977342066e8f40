  // TESTS FROM THE POWER-UP STATE
  // These run with +verilator+rand+reset+2, so every RAM and register of the
  // block starts random, and they rely on the reset values of the registers
  // chapter. A word left unwritten must act as if zero had been written.

  // Tables whose zero words are not written
  localparam int PW_MAP   = 1;
  localparam int PW_AXC   = 2;
  localparam int PW_MASK  = 4;
  localparam int PW_FLOW  = 8;
  localparam int PW_RXMAP = 16;

  bit pw_leave[int];   // addresses never written

  function automatic void pw_queue(ref int addr[$], ref bit [31:0] data[$], input int a, input bit [31:0] d,
                                   input bit sparse);
    if (pw_leave.exists(a) || (sparse && d == 0)) return;
    addr.push_back(a);
    data.push_back(d);
  endfunction

  // First configuration after reset, the words of program_link less those
  // of pw_leave and the zero words of the sparse tables
  task automatic pw_program(int l, int sparse);
    link_cfg c = cfg[l];
    bit [1023:0] v = '0;
    int addr[$];
    bit [31:0] data[$];
    v[0] = c.ing_en;
    v[1] = c.egr_en;
    v[2] = c.timed;
    v[3] = c.msb_first;
    v[4] = 1'(c.port_pri);
    v[5] = 1'(c.port_bak);
    v[32+:3] = 3'(c.beat_bytes - 1);
    v[40+:5] = 5'(c.cwb);
    v[64+:8] = 8'(c.nbf - 1);
    v[80+:10] = 10'(c.win - 1);
    v[96+:8] = 8'(c.lag);
    v[128+:11] = 11'(c.pcm);
    v[144+:16] = 16'(c.scm_max);
    v[160+:16] = 16'(c.etype);
    v[176+:6] = 6'(c.axc_pt);
    v[192+:48] = c.lmac;
    v[256+:48] = c.pmac;
    v[320+:48] = c.fsa;
    v[384+:48] = c.fmask;
    v[448+:32] = 32'(c.delay);
    v[480+:32] = 32'(c.start_ns);
    v[512+:32] = 32'(c.start_s);
    v[544+:12] = 12'(c.start_bfn);
    v[560+:8] = 8'(c.start_hfn);
    v[576+:16] = 16'(c.fcm_rate);
    v[592+:16] = 16'(c.fcm_burst);
    v[608+:16] = 16'((c.fcm_rate_egr >= 0) ? c.fcm_rate_egr : c.fcm_rate);
    v[624+:16] = 16'((c.fcm_burst_egr >= 0) ? c.fcm_burst_egr : c.fcm_burst);
    for (int y = 0; y < 20; y++) v[640+8*y+:8] = c.sync[y];
    for (int w = 0; w < 32; w++) pw_queue(addr, data, lbase(l) + 4 * w, v[32*w+:32], 0);

    // Tables
    for (int x = 0; x < 256; x++) begin
      pw_queue(addr, data, lbase(l) + L_MAP + 4 * x, 32'(c.map_cls[x] | (c.map_y0[x] << 4) | (c.map_y1[x] << 9)),
               (sparse & PW_MAP) != 0);
    end
    for (int a = 0; a < 32; a++) begin
      bit axc_sparse = (sparse & PW_AXC) != 0;
      pw_queue(addr, data, lbase(l) + L_AXC + 16 * a, 32'(c.axc_en[a] | (c.axc_m3[a] << 1) | (c.axc_first[a] << 16)),
               axc_sparse);
      pw_queue(addr, data, lbase(l) + L_AXC + 16 * a + 4, 32'(c.axc_nc[a] | (c.axc_phase[a] << 16)), axc_sparse);
      pw_queue(addr, data, lbase(l) + L_AXC + 16 * a + 8, 32'(c.axc_blk_log2[a] | (c.axc_nst[a] << 16)), axc_sparse);
      pw_queue(addr, data, lbase(l) + L_AXC + 16 * a + 12, 32'(c.axc_m3_bits[a]), axc_sparse);
      if (c.axc_m3[a]) begin
        for (int w = 0; w < 8; w++) begin
          pw_queue(addr, data, lbase(l) + L_MASK + 32 * a + 4 * w, c.axc_mask[a][32*w+:32], (sparse & PW_MASK) != 0);
        end
      end
    end
    for (int f = 0; f < 36; f++) begin
      int base = lbase(l) + L_FLOW + 32 * f;
      bit flow_sparse = (sparse & PW_FLOW) != 0;
      pw_queue(addr, data, base, 32'(c.flow_en[f] | (c.flow_ts[f] << 1) | (c.flow_id[f] << 2) | (c.page_cap[f] << 8)),
               flow_sparse);
      pw_queue(addr, data, base + 4, 32'(c.flow_seq[f]), flow_sparse);
      pw_queue(addr, data, base + 8, 32'h0100_0100, flow_sparse);
      pw_queue(addr, data, base + 12, 32'((f >= 32) ? MDL_CTRL_WAIT : MDL_AXC_WAIT), flow_sparse);
      pw_queue(addr, data, base + 16, 32'(c.ring_base[f]), flow_sparse);
      pw_queue(addr, data, base + 20, 32'(c.khf[f] | (c.seg_bytes[f] << 16)), flow_sparse);
      pw_queue(addr, data, base + 24, 32'(c.vbytes[f] | (c.ring_hf[f] << 16)), flow_sparse);
    end
    for (int id = 0; id < 64; id++) begin
      int local_index = -1;
      for (int f = 0; f < 36; f++) if (c.flow_en[f] && c.flow_id[f] == id) local_index = f;
      pw_queue(addr, data, lbase(l) + L_RXMAP + 4 * id, (local_index >= 0) ? 32'(local_index | 'h100) : 32'h0,
               (sparse & PW_RXMAP) != 0);
    end
    $display("link %0d: %0d configuration words written", l, addr.size());
    foreach (addr[i]) wr(addr[i], data[i]);

    // Model maps, as program_link keeps them
    c.build_iq_map();
    foreach (iq_keep[l][i]) iq_keep[l][i] = 1'b0;
    for (int a = 0; a < 32; a++) begin
      if (!c.axc_en[a]) continue;
      for (int i = 0; i < c.axc_nc[a]; i++) begin
        iq_keep[l][c.axc_first[a]+i] = 1'b1;
        iq_owner[l][c.axc_first[a]+i] = a;
      end
    end
  endtask

  longint pw_released;   // cycle of the last core reset release

  // The link is programmed as soon as the counters are cleared, and its
  // framer starts once the playout buffer has cleared its validity RAM
  task automatic pw_start(int l, int sparse, int bfn = 0, int hfn = 0);
    cfg[l].alloc_rings();
    pw_program(l, sparse);
    commit_link(l, bfn, hfn);
    while (cycle < pw_released + 33000) @(posedge clk);
    start_framer(l, bfn, hfn);
  endtask

  // TABLES WRITTEN AHEAD OF A CORE RESET
  // Random power-up contents can happen to be harmless, so every test first
  // fills the pending bank with words that would show and then pulses the core
  // reset, which must clear every copy of them. MAP entries carry HFN over the
  // whole word, RXMAP entries map every flow_id to a local AxC flow, the ring
  // base of flow 0 lies on the ring of container 28 of power_ring, and every
  // MASK word is all ones.
  task automatic pw_dirty_reset(int l);
    /*verilator no_inline_task*/
    for (int x = 0; x < 256; x++) wr(lbase(l) + L_MAP + 4 * x, 32'(CLS_HFN | (19 << 9)));
    for (int id = 0; id < 64; id++) wr(lbase(l) + L_RXMAP + 4 * id, 32'('h100 | (id % 32)));
    wr(lbase(l) + L_FLOW + 16, 32'(28 * 736));
    for (int w = 0; w < 256; w++) wr(lbase(l) + L_MASK + 4 * w, 32'hFFFF_FFFF);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    pw_released = longint'(cycle);
    repeat (20) @(posedge clk);
    wait_core_ready();
  endtask

  // Synthesized words only, each on its own control word
  function automatic void pw_sync_map(int l, int hfn_x, int bfn_x);
    link_cfg c = cfg[l];
    c.map_cls[0] = CLS_SYNC;
    c.map_y0[0] = 0;
    c.map_y1[0] = c.cwb - 1;
    c.map_cls[hfn_x] = CLS_HFN;
    c.map_cls[bfn_x] = CLS_BFN_LO;
    c.map_cls[bfn_x+1] = CLS_BFN_HI;
  endfunction

  // SUBCHANNEL MAP LEFT AT RESET
  // Only sync, HFN and the two BFN bytes are written, so every other control
  // byte must play as zero. With scm set, slow C&M is mapped on X 1 to 63 and
  // on every other X from 130 to 198, and every frame must come out whole.
  task automatic test_power_map(int cwb, bit scm);
    /*verilator no_inline_task*/
    link_cfg c = cfg[0];
    int matched;
    bf_period_milli = 7500 * cwb;
    c.cwb = cwb;
    c.beat_bytes = 8;
    pw_sync_map(0, 64, 250);
    if (scm) begin
      for (int x = 1; x < 64; x++) begin
        c.map_cls[x] = CLS_SCM;
        c.map_y1[x] = 3;
      end
      for (int x = 130; x <= 198; x += 2) begin
        c.map_cls[x] = CLS_SCM;
        c.map_y0[x] = 1;
        c.map_y1[x] = 2;
      end
      c.pcm = 128;
      scm_flow(0, 0);
    end
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    pw_dirty_reset(0);
    global_setup();

    // HFN and both BFN bytes nonzero, so that a byte of theirs shows wherever it is played
    pw_start(0, PW_MAP, 1447, 120);

    run_hyperframes(0, 1);
    if (scm) begin
      scm_enable[0] = 1;
      scm_send(0, 1772);
      scm_send(0, 1772);
    end
    run_hyperframes(0, 2);
    scm_enable[0] = 0;
    if (scm) run_hyperframes(0, 1);
    if (scm) begin
      matched = check_scm(0);
      $display("link 0: %0d HDLC frames matched of %0d sent", matched, scm_sent[0].size());
      if (matched != scm_sent[0].size()) fail($sformatf("%0d of %0d HDLC frames reached the far framer whole", matched,
                                                        scm_sent[0].size()));
    end
    freeze_far_end();
    check_link(0, 256);
    check_flow_counters(0, 0, 0);
    if (scm) begin
      expect_link_counter(0, LEV_HDI_FRAMES, scm_sent[0].size(), "HDI_FRAMES");
      expect_link_counter(0, LEV_HDO_FRAMES, scm_sent[0].size(), "HDO_FRAMES");
      expect_link_counter(0, LEV_HDO_REASM, 0, "HDO_REASM");
    end
  endtask

  // RING BASE LEFT AT RESET
  // The load of the README figures on one link, with the containers placed by
  // the rule of the registers chapter (P 13). The rings follow one another from
  // byte 0, and the ring base word of flow 0 is never written.
  task automatic test_power_ring();
    /*verilator no_inline_task*/
    link_cfg c = cfg[0];
    c.cwb = 20;
    c.beat_bytes = 8;
    c.nbf = 28;
    c.win = 78;
    c.delay = delay_cycles(44);
    pw_sync_map(0, 64, 128);
    for (int i = 0; i < 32; i++) begin
      int a = 13 * i % 32;
      axc_flow(0, a, 75, 75 * a, 13 * i / 32, a % 2, a);
    end
    cfg[0].alloc_rings();
    if (c.ring_base[0] != 0 || c.ring_base[1] != 736) fail("rings not 736 bytes apart from byte 0");
    pw_leave[lbase(0) + L_FLOW + 16] = 1;
    pw_dirty_reset(0);
    global_setup();
    pw_start(0, 0);
    run_hyperframes(0, 3);
    freeze_far_end();
    check_link(0, 256);
    for (int a = 0; a < 32; a++) check_flow_counters(0, a, c.axc_phase[a]);
  endtask

  // TABLES AND REGISTERS AFTER RESET
  // Every table word of both banks of link 0, and the scalar words and RXMAP
  // of the other links. The pending bank of link 0 was written before the
  // reset, the other bank holds its power-up contents.
  int pw_nonzero;

  task automatic pw_expect_zero(int addr, int words, int stride, string name);
    int count = 0;
    int first = -1;
    bit [31:0] first_value;
    for (int i = 0; i < words; i++) begin
      bit [31:0] value;
      rd(addr + stride * i, value);
      if (value != 0) begin
        if (count == 0) begin
          first = i;
          first_value = value;
        end
        count++;
      end
    end
    if (count > 0) begin
      fail($sformatf("%s: %0d of %0d words not zero after reset, the first word %0d (0x%05x) 0x%08x", name, count, words,
                     first, addr + stride * first, first_value));
    end
    pw_nonzero += count;
  endtask

  task automatic pw_expect_tables(int l, bit all, string bank);
    string at = $sformatf("link %0d %s bank", l, bank);
    pw_expect_zero(lbase(l), 32, 4, {at, " scalar words"});
    pw_expect_zero(lbase(l) + L_RXMAP, 64, 4, {at, " RXMAP"});
    if (!all) return;
    pw_expect_zero(lbase(l) + L_MASK, 256, 4, {at, " MASK"});
    pw_expect_zero(lbase(l) + L_MAP, 256, 4, {at, " MAP"});
    pw_expect_zero(lbase(l) + L_AXC, 128, 4, {at, " AXC"});
    for (int w = 0; w < 7; w++) pw_expect_zero(lbase(l) + L_FLOW + 4 * w, 36, 32, $sformatf("%s FLOW word %0d", at, w));
  endtask

  task automatic test_power_tables();
    /*verilator no_inline_task*/
    bit [31:0] status;
    int globals[10] = '{R_GSTATUS, R_IRQ_STATUS, R_IRQ_ENABLE, R_PORT_CTRL, R_PORT_STALL, R_PORT0_RATE, R_PORT1_RATE,
                        R_SHED, R_BF_CYCLES, R_REORDER};
    pw_dirty_reset(0);
    while (cycle < pw_released + 40000) @(posedge clk);
    for (int i = 0; i < 10; i++) pw_expect_zero(globals[i], 1, 4, $sformatf("global register 0x%03x", globals[i]));
    pw_expect_zero(R_GUARD, 2, 4, "GUARD and PORT_STATUS");
    pw_expect_zero(A_PORT_CNT, 12, 4, "port 0 counters");
    pw_expect_zero(A_PORT_CNT + 'h40, 12, 4, "port 1 counters");
    for (int l = 0; l < 4; l++) begin
      pw_expect_zero(lbase(l) + L_STATUS, 6, 4, $sformatf("link %0d STATUS to EGR_HF", l));
      pw_expect_zero(lbase(l) + L_LINK_CNT, 24, 4, $sformatf("link %0d counters", l));
      pw_expect_tables(l, l == 0, "pending");
    end

    // An empty commit swaps the banks, and the other bank is then pending
    for (int w = 0; w < 32; w++) wr(lbase(0) + 4 * w, 32'h0);
    wr(lbase(0) + L_COMMIT, 32'h8000_0000);
    rd(lbase(0) + L_STATUS, status);
    for (int i = 0; i < 100 && status[0]; i++) rd(lbase(0) + L_STATUS, status);
    if (status[0] || status[2] || !status[1]) begin
      fail($sformatf("link 0 commit of the reset bank: STATUS 0x%08x, expected the active bank to flip", status));
    end
    pw_expect_tables(0, 1, "second");
    $display("%0d words not zero after reset", pw_nonzero);
  endtask

  // RECEIVED FLOW MAP LEFT AT RESET
  // No RXMAP entry is written, so every received RoE frame is a bad header
  // whatever its flow_id, and nothing is played. The 32 containers have one
  // length, so a frame whose flow_id an entry left over from before the reset
  // still maps would pass the length check and be taken. A copy of a sent
  // frame goes ahead of it for each of the 64 flow_ids.
  task automatic test_power_rxmap();
    /*verilator no_inline_task*/
    bit [31:0] value;
    int copies = 0;
    cfg[0].default_map();
    cfg[0].nbf = 32;
    cfg[0].delay = delay_cycles(48);
    for (int a = 0; a < 32; a++) axc_flow(0, a, 8, 8 * a, 0, a % 2, a);
    for (int id = 0; id < 64; id++) pw_leave[lbase(0) + L_RXMAP + 4 * id] = 1;
    pw_dirty_reset(0);
    global_setup();
    pw_start(0, 0);

    // The egress plays zeros in every IQ bit
    foreach (iq_keep[0][i]) iq_keep[0][i] = 1'b0;
    run_hyperframes(0, 1);
    while (copies < 64) begin
      @(posedge clk);
      if (loop_q[0].size() > 0 && loop_q[0][$].data.size() >= 64 && cycle % 100 == 0) begin
        eth_frame_t copy = loop_q[0][$];
        copy.data[15] = (copy.data[15] & 8'hC0) | 8'(copies);
        refresh_fcs(copy.data);
        copy.due = longint'(cycle);
        loop_insert(0, copy);
        copies++;
      end
    end
    run_hyperframes(0, 2);
    freeze_far_end();
    check_link(0, 256);
    port_counter(0, PEV_RX_FRAMES, value);
    if (value != rx_frames_in[0] || value < 64) fail($sformatf("port 0 RX_FRAMES %0d, %0d frames sent to it", value,
                                                                rx_frames_in[0]));
    port_counter(0, PEV_RX_BAD_HDR, value);
    if (value != rx_frames_in[0]) fail($sformatf("port 0 RX_BAD_HDR %0d of %0d frames", value, rx_frames_in[0]));
    for (int i = 2; i <= PEV_RX_OVERFLOW; i++) expect_port_zero(0, i);
    for (int f = 0; f < 36; f++) begin
      for (int code = FEV_RX_PKTS; code <= FEV_ALIGN; code++) begin
        if (code != FEV_LOST) expect_flow_counter(0, f, code, 0, $sformatf("code %0d", code));
      end
    end
  endtask

  task automatic expect_port_zero(int p, int index);
    bit [31:0] value;
    port_counter(p, index, value);
    if (value != 0) fail($sformatf("port %0d counter %0d is %0d, expected 0", p, index, value));
  endtask

  // STUFFING MASKS LEFT AT RESET
  // Method 3 with a zero mask stuffs no basic frame. Containers 0 and 1 leave
  // every MASK word at reset, container 2 writes only its upper half.
  task automatic test_power_mask();
    /*verilator no_inline_task*/
    bf_period_milli = 40000;
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(32);
    axc_flow(0, 0, 32, 0, 0, 0, 1);
    axc_flow(0, 1, 24, 40, 3, 1, 2);
    axc_flow(0, 2, 20, 80, 5, 0, 3);
    for (int a = 0; a < 3; a++) begin
      cfg[0].axc_m3[a] = 1;
      cfg[0].axc_m3_bits[a] = 4 + 2 * a;
      cfg[0].axc_mask[a] = '0;
    end
    cfg[0].axc_mask[2][255:128] = {4{32'h8421_1248}};
    pw_dirty_reset(0);
    global_setup();
    pw_start(0, PW_MASK);
    run_hyperframes(0, 4);
    freeze_far_end();
    check_link(0, 512);
    for (int a = 0; a < 3; a++) check_flow_counters(0, a, cfg[0].axc_phase[a]);
  endtask

  task automatic run_test_power(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "power_map_t12": test_power_map(12, 0);
      "power_map_t20": test_power_map(20, 0);
      "power_map_scm": test_power_map(16, 1);
      "power_ring": test_power_ring();
      "power_tables": test_power_tables();
      "power_rxmap": test_power_rxmap();
      "power_mask": test_power_mask();
      default: found = 0;
    endcase
  endtask
