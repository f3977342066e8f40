  // FULL-LOAD, RANDOM-CONFIGURATION AND TARGET TESTS

  localparam int HF_BF = 256;

  function automatic int imin(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int imax(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // INGRESS BEAT TIMES
  // Offset and cycle of every beat that starts in a basic frame, by HFN*256+X
  int     ld_in_off[4][int][$];
  longint ld_in_cyc[4][int][$];

  always @(posedge clk) begin
    for (int l = 0; l < 4 && rst_n; l++) begin
      if (fi_valid[l]) ld_in_note(l, int'(fi_hfn[8*l+:8]) * 256 + int'(fi_bf[8*l+:8]), int'(fi_offset[9*l+:9]));
    end
  end

  function automatic void ld_in_note(int l, int key, int offset);
    if (offset < cfg[l].beat_bytes || !ld_in_off[l].exists(key)) begin
      ld_in_off[l][key] = {};
      ld_in_cyc[l][key] = {};
    end
    ld_in_off[l][key].push_back(offset);
    ld_in_cyc[l][key].push_back(longint'(cycle));
  endfunction

  // Cycle in which the DUT took byte b of a basic frame; -1 when unknown
  function automatic longint ld_in_byte(int l, int key, int b);
    if (!ld_in_off[l].exists(key)) return -1;
    for (int i = ld_in_off[l][key].size() - 1; i >= 0; i--) begin
      if (ld_in_off[l][key][i] <= b) return ld_in_cyc[l][key][i];
    end
    // The byte came in the last beat of the basic frame before
    key = (key + 38400 - 1) % 38400;
    if (!ld_in_cyc[l].exists(key) || ld_in_cyc[l][key].size() == 0) return -1;
    return ld_in_cyc[l][key][$];
  endfunction

  // TRANSMIT MONITOR: latency and payload rate
  localparam int LD_LAT_TARGET = 200;
  bit     ld_lat_on;                  // compare every AxC packet against its latency target
  longint ld_tx_start[2];
  int     ld_tx_count[2];
  bit [7:0] ld_tx_head[2][24];
  longint ld_lat_worst[2];
  string  ld_lat_worst_at[2];
  longint ld_lat_fill_margin[2];      // worst margin against the fill time plus 200
  int     ld_lat_pkts[2];
  int     ld_lat_missed[2];
  bit [3:0] ld_lat_fail_links = 4'hF;  // links whose misses fail the run at once
  longint ld_lat_link_worst[4];
  int     ld_lat_link_pkts[4];
  int     ld_lat_link_missed[4];
  longint ld_tx_payload[4];           // AxC payload bytes of the measured span
  longint ld_tx_axc[4];
  int     ld_lat_bound[2] = '{LD_LAT_TARGET, LD_LAT_TARGET};  // close to first beat the model allows
  real    ld_lat_wait[2];             // longest AxC wait W behind other AxC packets
  bit     ld_unaligned;               // framers not aligned, so runs of different links can meet
  bit     ld_guard_rule;              // GUARD set by the software rule
  bit     ld_expect_refusal;          // the port gap check refuses the load, which passes
  longint ld_rate_from = -1;
  longint ld_rate_to = -1;
  bit     ld_trace;                   // log every frame on the ports

  initial ld_trace = $test$plusargs("TX_TRACE");

  always @(posedge clk) begin
    for (int p = 0; p < 2 && rst_n; p++) begin
      if (tx_tvalid[p] && tx_tready[p]) begin
        if (ld_tx_count[p] == 0) ld_tx_start[p] = longint'(cycle);
        for (int j = 0; j < 8; j++) begin
          if (tx_tkeep[8*p+j]) begin
            if (ld_tx_count[p] < 24) ld_tx_head[p][ld_tx_count[p]] = tx_tdata[64*p+8*j+:8];
            ld_tx_count[p]++;
          end
        end
        if (tx_tlast[p]) begin
          if (ld_trace) begin
            $display("TX port %0d: %0d bytes from cycle %0d to %0d, port time %0.1f cycles", p, ld_tx_count[p],
                     ld_tx_start[p], cycle, gap_port_time(ld_tx_count[p], p));
          end
          if (!tx_tuser[p]) ld_tx_frame(p, ld_tx_count[p]);
          ld_tx_count[p] = 0;
        end
      end
    end
  end

  function automatic void ld_tx_frame(int p, int length);
    byte unsigned head[$];
    int l;
    int f;
    int hfn;
    int x;
    int key;
    int nbf;
    longint latency;
    longint target;
    longint taken;
    if (length < 24) return;
    for (int i = 0; i < 24; i++) head.push_back(ld_tx_head[p][i]);
    l = roe_link(head);
    if (l < 0 || head[14][5:0] != cfg[l].axc_pt) return;
    f = local_flow(l, head[15] & 8'h3F);
    if (f < 0 || f >= 32) return;
    nbf = cfg[l].nbf;
    if (ld_rate_from >= 0 && longint'(cycle) >= ld_rate_from && (ld_rate_to < 0 || longint'(cycle) < ld_rate_to)) begin
      ld_tx_payload[l] += (nbf * cfg[l].axc_nc[f] + 7) / 8;
      ld_tx_axc[l]++;
    end
    if (!ld_lat_on && !ld_trace) return;
    hfn = head[20];
    x = head[21];
    // From the beat that carried the container's last bit in the packet's last basic frame
    key = (hfn * 256 + x + nbf - 1) % 38400;
    taken = ld_in_byte(l, key, cfg[l].cwb + (cfg[l].axc_first[f] + cfg[l].axc_nc[f] - 1) / 8);
    if (ld_trace) begin
      $display("TX port %0d: link %0d flow %0d HFN %0d X %0d closed by the ingress beat of cycle %0d, first beat %0d cycles later",
               p, l, f, hfn, x, taken, ld_tx_start[p] - taken);
    end
    if (!ld_lat_on) return;
    if (taken < 0 || taken > ld_tx_start[p]) begin
      fail($sformatf("link %0d flow %0d packet at HFN %0d X %0d has no ingress time", l, f, hfn, x));
      return;
    end
    // The ingress beat that completes the packet ends its fill time, so the
    // 200 cycles count from there
    latency = ld_tx_start[p] - taken;
    target = ld_lat_bound[p];
    ld_lat_pkts[p]++;
    if (latency > ld_lat_worst[p]) begin
      ld_lat_worst[p] = latency;
      ld_lat_worst_at[p] = $sformatf("link %0d flow %0d HFN %0d X %0d", l, f, hfn, x);
    end
    if (ld_lat_pkts[p] == 1 || longint'(nbf) * bf_period_milli / 1000 + LD_LAT_TARGET - latency < ld_lat_fill_margin[p]) begin
      ld_lat_fill_margin[p] = longint'(nbf) * bf_period_milli / 1000 + LD_LAT_TARGET - latency;
    end
    ld_lat_link_pkts[l]++;
    if (latency > ld_lat_link_worst[l]) ld_lat_link_worst[l] = latency;
    if (latency > target) begin
      ld_lat_missed[p]++;
      ld_lat_link_missed[l]++;
      if (ld_lat_fail_links[l] && ld_lat_missed[p] <= 5) begin
        fail($sformatf("port %0d link %0d flow %0d packet at HFN %0d X %0d: latency %0d cycles, target %0d", p, l, f,
                       hfn, x, latency, target), ERR_LATENCY);
      end
    end
  endfunction

  // RECEIVE MONITOR: packets per flow and cycles where both ports carry one link
  int     ld_rx_count[2];
  bit [7:0] ld_rx_head[2][24];
  int     ld_rx_link[2] = '{-1, -1};
  int     ld_rx_pkts[4][36];
  int     ld_rx_frames[2];
  longint ld_both_cycles[4];

  always @(posedge clk) begin
    for (int p = 0; p < 2 && rst_n; p++) begin
      if (rx_tvalid[p] && rx_tready[p]) begin
        for (int j = 0; j < 8; j++) begin
          if (rx_tkeep[8*p+j]) begin
            if (ld_rx_count[p] < 24) ld_rx_head[p][ld_rx_count[p]] = rx_tdata[64*p+8*j+:8];
            ld_rx_count[p]++;
          end
        end
        if (ld_rx_link[p] < 0 && ld_rx_count[p] >= 16) ld_rx_link[p] = ld_rx_link_of(p);
      end
    end
    if (rst_n && rx_tvalid == 2'b11 && ld_rx_link[0] >= 0 && ld_rx_link[0] == ld_rx_link[1]) ld_both_cycles[ld_rx_link[0]]++;
    for (int p = 0; p < 2 && rst_n; p++) begin
      if (rx_tvalid[p] && rx_tready[p] && rx_tlast[p]) begin
        ld_rx_frames[p]++;
        if (ld_rx_link[p] >= 0 && ld_rx_count[p] >= 24) ld_rx_count_flow(p);
        ld_rx_count[p] = 0;
        ld_rx_link[p] = -1;
      end
    end
  end

  function automatic void ld_rx_count_flow(int p);
    int f = local_flow(ld_rx_link[p], ld_rx_head[p][15] & 8'h3F);
    if (f >= 0) ld_rx_pkts[ld_rx_link[p]][f]++;
  endfunction

  function automatic int ld_rx_link_of(int p);
    byte unsigned head[$];
    for (int i = 0; i < 24; i++) head.push_back(ld_rx_head[p][i]);
    return roe_link(head);
  endfunction

  // NETWORK IMPAIRMENTS
  // Loss and duplication of AxC, VSD and Ctrl_AxC packets, kept per position so
  // that the egress check expects zeros and the LOST and DUP counters are known
  bit     ld_impair_on;
  bit     ld_any_lost;
  int     ld_loss_permille;
  int     ld_dup_permille;
  bit     ld_cross;                   // odd flow_ids of a link arrive on the other port
  bit     ld_hold_on;                 // burst: hold every RoE frame until the release cycle
  longint ld_hold_from;
  longint ld_hold_until;
  longint ld_release_at[2];           // milli-cycles, when each receive line is next free
  int     ld_paced[2];
  localparam int LD_WIRE_EXTRA = 20;   // preamble and gap bytes
  localparam int LD_BYTE_MILLI = 184;  // one byte at 25 Gb/s in milli-cycles of 575 MHz
  bit     ld_jitter_roe_only;         // fast and slow C&M keep the fixed loop delay
  bit     ld_lost_pos[4][36][longint];
  int     ld_lost_units[4][36];
  int     ld_dup_count[4][36];
  int     ld_held[2];

  function automatic bit load_lost(int l, int f, longint e);
    if (!ld_any_lost) return 0;
    if (f >= 32) return ld_lost_pos[l][f].exists(e / 256);
    return ld_lost_pos[l][f].exists(e);
  endfunction

  function automatic void load_impair(int p, byte unsigned data[$], inout int copies, inout int extra, inout int to_port);
    int l = roe_link(data);
    int f = -1;
    if (l >= 0) f = local_flow(l, data[15] & 8'h3F);
    if (ld_jitter_roe_only && (l < 0 || f >= 34)) extra = 0;
    if (l < 0 || f < 0) return;
    // A frame sent to the other port arrives 20 cycles early, so that it overlaps
    // the frame before it, which left the same port just before
    if (ld_cross && data[15][0]) begin
      to_port = 1 - p;
      extra -= 20;
    end
    // From the start of the hold every frame of a port queues for its receive
    // line, so the frames that follow the burst stay paced behind it
    if (ld_hold_on && longint'(cycle) >= ld_hold_from) begin
      int q = to_port;
      longint start = (longint'(cycle) + loop_delay + extra) * 1000;
      if (longint'(cycle) < ld_hold_until) begin
        start = ld_hold_until * 1000;
        ld_held[q]++;
      end else ld_paced[q]++;
      if (start < ld_release_at[q]) start = ld_release_at[q];
      extra = int'((start + 999) / 1000 - longint'(cycle) - loop_delay);
      ld_release_at[q] = start + longint'(data.size() + LD_WIRE_EXTRA) * LD_BYTE_MILLI;
    end
    if (!ld_impair_on || f >= 34) return;
    if (ld_loss_permille > 0 && $urandom_range(0, 999) < ld_loss_permille) begin
      ld_note_lost(l, f, data);
      copies = 0;
    end else if (ld_dup_permille > 0 && $urandom_range(0, 999) < ld_dup_permille) begin
      ld_dup_count[l][f]++;
      copies = 2;
    end
  endfunction

  function automatic void ld_note_lost(int l, int f, byte unsigned d[$]);
    bit t_bit = d[16][7];
    longint ts = {d[16] & 8'h7F, d[17], d[18], d[19]};
    int hfn = d[20];
    int x = d[21];
    ld_any_lost = 1;
    if (f < 32) begin
      longint p = t_bit ? ts : source_pos(l, hfn, x);
      for (int k = 0; k < cfg[l].nbf; k++) ld_lost_pos[l][f][(p + k) % POS_MOD] = 1;
      ld_lost_units[l][f] += cfg[l].nbf;
    end else begin
      longint hf = (t_bit ? ts : source_pos(l, hfn, 0)) / 256;
      for (int k = 0; k < cfg[l].khf[f]; k++) ld_lost_pos[l][f][(hf + k) % HF_MOD] = 1;
      ld_lost_units[l][f] += cfg[l].khf[f];
    end
  endfunction

  // RANDOM LINK CONFIGURATION
  int ld_jitter = 0;                  // largest extra network delay, cycles
  // The receive line queues the frames that the drawn delays bunch, so the
  // draw leaves this much of ld_jitter to that wait and the test checks it
  localparam int LD_RX_WAIT = 2000;
  int ld_scm_frames[4];
  bit ld_short_port[2];               // the port carries slow C&M as its only non-AxC flow
  int ld_draws_refused;
  bit ld_place_rule;                  // every port follows the placement rule and GUARD the rule
  localparam real LD_GAP_MARGIN = 8.0;  // cycles kept from the port gap boundary in a draw

  // Latency allowance of a packet before the playout reader needs it: the
  // latency target, the loop delay, a long control frame and the writer
  function automatic int ld_transit_bf(int jitter);
    return (1200 + jitter) * 1000 / bf_period_milli + 1;
  endfunction

  function automatic void rand_map(int l);
    link_cfg c = cfg[l];
    c.default_map();
    for (int x = 1; x < 256; x++) begin
      int r;
      if (x % 64 == 0) continue;
      r = $urandom_range(0, 99);
      c.map_cls[x] = (r < 12) ? CLS_SCM : (r < 22) ? CLS_VSD : (r < 32) ? CLS_CTRL : (r < 38) ? CLS_FCM : CLS_NONE;
      c.map_y0[x] = $urandom_range(0, c.cwb - 1);
      c.map_y1[x] = $urandom_range(c.map_y0[x], c.cwb - 1);
    end
  endfunction

  // One control flow: hyperframes per packet or segment size so that every packet holds 64 to 1500 bytes
  function automatic void rand_ctrl_flow(int l, int f);
    link_cfg c = cfg[l];
    int v = c.class_bytes((f == 32) ? CLS_VSD : CLS_CTRL);
    c.flow_en[f] = v > 0;
    c.vbytes[f] = v;
    c.khf[f] = 1;
    c.seg_bytes[f] = 1500;
    c.flow_ts[f] = $urandom_range(0, 1);
    if (v == 0) return;
    if (v < 64) c.khf[f] = (63 + v) / v;
    else if (v <= 1500) c.khf[f] = $urandom_range(1, imin(3, 1500 / v));
    else begin
      int seg;
      do begin
        int nseg = $urandom_range((v + 1499) / 1500, 8);
        seg = (v + nseg - 1) / nseg;
      end while (v - (v - 1) / seg * seg < 64 || seg > 1500 || v > 8 * seg);
      c.seg_bytes[f] = seg;
    end
  endfunction

  // AxC bytes on the wire per basic frame
  function automatic real ld_wire_bytes(int l);
    real total = 0;
    for (int a = 0; a < 32; a++) begin
      if (cfg[l].axc_en[a]) total += real'(imax(64, 28 + (cfg[l].nbf * cfg[l].axc_nc[a] + 7) / 8) + 20) / cfg[l].nbf;
    end
    return total;
  endfunction

  // Port of each link in the draw, -1 for the pairing of links 0 and 1 with
  // links 2 and 3 on the other port
  int ld_port_plan[4] = '{-1, -1, -1, -1};

  function automatic int ld_links_on(int p);
    int count = 0;
    foreach (ld_port_plan[l]) count += (ld_port_plan[l] < 0) ? 0 : (ld_port_plan[l] == p);
    return (ld_port_plan[0] < 0) ? 2 : imax(1, count);
  endfunction

  // Wire bytes per basic frame that one link may take: its share of a 25 Gb/s
  // port, frames of at least 64 bytes plus 20 bytes of gap
  function automatic real ld_wire_budget(int p);
    return 5.43 * bf_period_milli / 1000 / ld_links_on(p) * 0.85;
  endfunction

  // Half the seeds let every link choose its port, so a port carries one to
  // four links
  function automatic void ld_draw_ports(bit free);
    foreach (ld_port_plan[l]) ld_port_plan[l] = free ? $urandom_range(0, 1) : -1;
  endfunction

  // The eleven containers of the B 40, T 8 link that underran at the builder
  bit ld_b40_draw;

  function automatic void ld_b40_containers(int l);
    link_cfg c = cfg[l];
    for (int a = 0; a < 32; a++) begin
      c.axc_en[a] = 0;
      c.flow_en[a] = 0;
      c.axc_nst[a] = 0;
      c.axc_blk_log2[a] = 0;
      c.axc_m3[a] = 0;
    end
    axc_flow(l, 0, 10, 0, 36, 0, 0);
    axc_flow(l, 1, 36, 10, 36, 0, 0);
    for (int a = 2; a < 11; a++) axc_flow(l, a, 8, 46 + 8 * (a - 2), 36, 0, 0);
  endfunction

  // Random distinct container slots
  function automatic void ld_slots(ref int slots[32]);
    foreach (slots[i]) slots[i] = i;
    for (int i = 31; i > 0; i--) begin
      int j = $urandom_range(0, i);
      int t = slots[i];
      slots[i] = slots[j];
      slots[j] = t;
    end
  endfunction

  // Draws one link; returns the AxC bits per basic frame carried
  function automatic int rand_link(int l, int jitter);
    link_cfg c = cfg[l];
    int area;
    int used = 0;
    int count;
    int max_nc = 0;
    int sum_nc = 0;
    int cap;
    int ctrl_bytes;
    int ring_max;
    int transit;
    int hf_cycles = bf_period_milli * HF_BF / 1000;
    int lag;
    int delay_bf;
    int spread;
    int base;
    int slots[32];
    bit fill;
    bit short_frames;
    bit shared;
    c.beat_bytes = $urandom_range(1, 8);
    c.cwb = $urandom_range(1, imin(20, 149 * c.beat_bytes / 16));
    if (ld_b40_draw && l == 0) begin
      c.beat_bytes = 5;
      c.cwb = 1;
    end
    c.msb_first = $urandom_range(0, 1);
    if (ld_port_plan[l] >= 0) c.port_pri = ld_port_plan[l];
    else c.port_pri = (l < 2) ? $urandom_range(0, 1) : 1 - cfg[l-2].port_pri;
    c.port_bak = 1 - c.port_pri;
    short_frames = ld_short_port[c.port_pri];

    // Containers in random slots, packed from bit 0 with small gaps. A quarter
    // of the draws share out the IQ area, up to the link's share of its port.
    area = imin(c.iq_bits(), $rtoi(ld_wire_budget(c.port_pri) * 8 * 0.95));
    count = $urandom_range(1, imin(32, area / 8));
    fill = $urandom_range(0, 3) == 0;
    ld_slots(slots);
    for (int k = 0; k < count; k++) begin
      int a = slots[k];
      int room = area - used - 8 * (count - k - 1);
      int target = fill ? imax(8, imin(room, (area - used) / (count - k))) : room;
      int width;
      int samples;
      int most;
      int nc;
      int gap;
      width = $urandom_range(4, imin(24, target / 2));
      most = ($urandom_range(0, 7) == 0) ? 16 : 3;
      samples = fill ? imax(1, target / (2 * width)) : $urandom_range(1, imax(1, imin(most, target / (2 * width))));
      nc = 2 * width * samples;
      gap = (!fill && room > nc && $urandom_range(0, 3) == 0) ? $urandom_range(0, imin(16, room - nc)) : 0;
      case ($urandom_range(0, 3))
        1: begin
          c.axc_blk_log2[a] = ($urandom_range(0, 3) == 0) ? $urandom_range(9, 15) : $urandom_range(0, 8);
          c.axc_nst[a] = $urandom_range(1, imin(2 * width, (1 << c.axc_blk_log2[a]) * nc - 1));
        end
        // A container a fraction of a sample wider than its samples, with the
        // remainder of each block as stuffing
        2: if (room - gap > nc) begin
          int block;
          nc += $urandom_range(1, imin(2 * width - 1, room - gap - nc));
          c.axc_blk_log2[a] = $urandom_range(0, 8);
          block = 1 << c.axc_blk_log2[a];
          c.axc_nst[a] = block * nc % (2 * width);
        end
        3: if (samples > 1) begin
          c.axc_m3[a] = 1;
          c.axc_m3_bits[a] = 2 * width;
          for (int w = 0; w < 8; w++) c.axc_mask[a][32*w+:32] = $urandom;
        end
        default: ;
      endcase
      axc_flow(l, a, nc, used + gap, 0, $urandom_range(0, 1), 0);
      used += gap + nc;
      max_nc = imax(max_nc, nc);
      sum_nc += nc;
    end
    if (ld_b40_draw && l == 0) begin
      ld_b40_containers(l);
      count = 11;
      max_nc = 36;
      sum_nc = 118;
    end

    // Subchannel map and control flows
    rand_map(l);
    if (short_frames) begin
      for (int x = 0; x < 256; x++) if (c.map_cls[x] inside {CLS_FCM, CLS_VSD, CLS_CTRL}) c.map_cls[x] = CLS_NONE;
    end
    rand_ctrl_flow(l, 32);
    rand_ctrl_flow(l, 33);
    if (c.class_bytes(CLS_SCM) > 0) scm_flow(l, $urandom_range(0, 'h7FFF_FFFF));
    c.pcm = $urandom_range(64, 1500);
    // A port of short frames keeps every slow C&M packet within the guard slack
    while (short_frames && c.pcm > 64 && gap_port_time(29 + c.pcm, c.port_pri) > mdl_guard - MDL_PIPE_DEPTH) c.pcm = 64 + (c.pcm - 64) / 2;
    c.scm_max = $urandom_range(160, 2048 / c.pcm * c.pcm);
    c.flow_en[35] = !short_frames;
    c.flow_id[35] = 35;
    // Half the links lower the policer burst, which shortens the longest fast
    // C&M frame the port gap check charges
    if (c.flow_en[35] && $urandom_range(0, 1)) c.fcm_burst = $urandom_range(64, 1518);

    // The egress policer keeps the full burst. Frames that left the framer far
    // apart can wait at the port and reach the far end back to back, and a
    // bucket of the lowered size would then drop one of them by the rule.
    c.fcm_burst_egr = 'hFFFF;
    lag = imax(c.khf[32], c.khf[33]) + 1;
    c.lag = lag;

    // N_bf from one basic frame up to 1500-byte payloads, then window and delay
    cap = imin(256, 12000 / max_nc);
    case ($urandom_range(0, 3))
      0: c.nbf = 1;
      1: c.nbf = cap;
      default: c.nbf = $urandom_range(1, cap);
    endcase
    // Half the time the second link of a port takes the N_bf of the first, which halves the gaps the check asks for
    if (!ld_place_rule) begin
      for (int j = 0; j < l; j++) begin
        if (cfg[j].port_pri == c.port_pri && $urandom_range(0, 1)) c.nbf = imin(cap, cfg[j].nbf);
      end
    end

    // The placement rule keeps the runs of a port apart only on one packet
    // grid, so every link of a port takes the N_bf of the first
    for (int j = 0; j < l && ld_place_rule && !shared; j++) begin
      if (cfg[j].port_pri == c.port_pri) begin
        if (cfg[j].nbf > cap) return -1;
        c.nbf = cfg[j].nbf;
        shared = 1;
      end
    end
    if (shared && ld_wire_bytes(l) > ld_wire_budget(c.port_pri)) return -1;
    while (c.nbf < cap && ld_wire_bytes(l) > ld_wire_budget(c.port_pri)) c.nbf++;
    if (ld_b40_draw && l == 0) c.nbf = 50;
    transit = ld_transit_bf(jitter);
    forever begin
      ctrl_bytes = 0;
      for (int f = 32; f < 34; f++) begin
        // Ring slots: the lag, the packet, the delay in hyperframes and one spare
        c.ring_hf[f] = lag + c.khf[f] + 2 + (1024 * bf_period_milli / 1000 + hf_cycles - 1) / hf_cycles;
        if (c.flow_en[f]) ctrl_bytes += (c.ring_hf[f] * c.vbytes[f] + 7) / 8 * 8;
      end
      ring_max = imin(1024, (65536 - ctrl_bytes - 8 * count) * 8 / sum_nc);
      if (ring_max >= c.nbf + transit + 8 || c.nbf == 1 || shared) break;
      c.nbf = imax(1, c.nbf / 2);
    end
    if (ring_max < c.nbf + transit + 8) return -1;
    c.win = $urandom_range(c.nbf + transit + 8, ring_max);
    delay_bf = $urandom_range(c.nbf + transit + 4, c.win - 3);
    c.delay = delay_cycles(delay_bf) + $urandom_range(0, bf_period_milli / 1000 - 1);
    if (ld_b40_draw && l == 0) begin
      if (ring_max < 252) return -1;
      c.win = 252;
      c.delay = 17939;
    end
    // Phases within a random stretch of the period, from one phase for all to any phase
    if (ld_place_rule) begin
      if (!ld_place_link(l)) return -1;
    end else begin
      case ($urandom_range(0, 2))
        0: spread = 0;
        1: spread = $urandom_range(0, (c.nbf - 1) / 4);
        default: spread = $urandom_range(0, c.nbf - 1);
      endcase
      base = $urandom_range(0, c.nbf - 1 - spread);
      for (int a = 0; a < 32; a++) if (c.axc_en[a]) c.axc_phase[a] = base + $urandom_range(0, spread);
    end
    if (ld_b40_draw && l == 0) for (int a = 0; a < 11; a++) c.axc_phase[a] = 36;

    // Distinct flow_ids on the wire
    begin
      int ids[64];
      foreach (ids[i]) ids[i] = i;
      for (int i = 63; i > 0; i--) begin
        int j = $urandom_range(0, i);
        int t = ids[i];
        ids[i] = ids[j];
        ids[j] = t;
      end
      for (int f = 0; f < 36; f++) c.flow_id[f] = ids[f];
    end
    return sum_nc;
  endfunction

  // PLACEMENT RULE
  // A close at t with port time length keeps clear of every close placed on
  // the port, around the packet period, by the port time of the earlier
  // packet and two beats. A beat that straddles two basic frames moves a
  // close by up to one beat against its offset in the basic frame, in
  // either direction, so two beats keep W at zero.
  function automatic bit ld_close_clear(real t, real length, real beat, real period, real close_at[$], real busy[$]);
    foreach (close_at[i]) begin
      real d = t - close_at[i];
      while (d < 0) d += period;
      while (d >= period) d -= period;
      if (d < busy[i] + 2 * beat || period - d < length + 2 * beat) return 0;
    end
    return 1;
  endfunction

  // Phases of link l, earliest close first, from its share of the packet
  // period onwards. The links of a port drawn before it are already placed.
  function automatic bit ld_place_link(int l);
    link_cfg c = cfg[l];
    int p = c.port_pri;
    real bf = gap_bf_cycles();
    real period = c.nbf * bf;
    real beat = bf * c.beat_bytes / (16 * c.cwb);
    real close_at[$];
    real busy[$];
    bit placed[32];
    int index = 0;
    int from;
    int left = 0;

    // Closes of the links already on the port
    for (int j = 0; j < l; j++) begin
      if (cfg[j].port_pri != p) continue;
      index++;
      beat = (bf * cfg[j].beat_bytes / (16 * cfg[j].cwb) > beat) ? bf * cfg[j].beat_bytes / (16 * cfg[j].cwb) : beat;
      for (int a = 0; a < 32; a++) begin
        if (!cfg[j].axc_en[a]) continue;
        close_at.push_back(cfg[j].axc_phase[a] * bf + ld_close_offset(j, a));
        busy.push_back(ld_axc_time(j, a, p));
      end
    end
    from = index * c.nbf / ld_links_on(p);

    // Earliest clear close among the containers left
    for (int a = 0; a < 32; a++) left += c.axc_en[a];
    while (left > 0) begin
      int pick = -1;
      int pick_phase = 0;
      real pick_at = 0;
      for (int a = 0; a < 32; a++) begin
        if (!c.axc_en[a] || placed[a]) continue;
        for (int phase = from; phase < c.nbf; phase++) begin
          real t = phase * bf + ld_close_offset(l, a);
          if (pick >= 0 && t >= pick_at) break;
          if (ld_close_clear(t, ld_axc_time(l, a, p), beat, period, close_at, busy)) begin
            pick = a;
            pick_phase = phase;
            pick_at = t;
            break;
          end
        end
      end
      if (pick < 0) return 0;
      c.axc_phase[pick] = pick_phase;
      placed[pick] = 1;
      close_at.push_back(pick_at);
      busy.push_back(ld_axc_time(l, pick, p));
      from = pick_phase;
      left--;
    end
    return 1;
  endfunction

  // GUARD by the rule for the first links links
  function automatic int ld_rule_guard(int links);
    int saved = ld_links;
    real worst = 0;
    ld_links = links;
    for (int p = 0; p < 2; p++) begin
      real wait_beat = ld_close_wait(p, -1) + ld_beat_cycles(p);
      if (wait_beat > worst) worst = wait_beat;
    end
    ld_links = saved;
    return imax(0, LD_LAT_TARGET - $rtoi($ceil(worst)));
  endfunction

  // Commits of links 0 to last in order, each against the ones before it
  function automatic bit ld_commits_pass(int last);
    link_cfg others[$];
    for (int j = 0; j <= last; j++) begin
      if (commit_reason(cfg[j], 0, 0, 0, 0, 0, 0, others) != 0) return 0;
      if (cfg[j].ing_en && port_gap_margin(cfg[j], others) < LD_GAP_MARGIN) return 0;
      others.push_back(cfg[j]);
    end
    return 1;
  endfunction

  // Redraws link l until the model accepts its commit after the links in
  // others. Under the placement rule GUARD follows the links drawn so far,
  // and a lower GUARD can refuse an earlier link, so every link is checked.
  function automatic bit rand_link_legal(int l, link_cfg others[$]);
    int guard = mdl_guard;
    for (int attempt = 0; attempt < 400; attempt++) begin
      cfg[l] = new(l);
      mdl_guard = guard;
      if (rand_link(l, 0) >= 0) begin
        cfg[l].alloc_rings();
        if (ld_place_rule) begin
          mdl_guard = ld_rule_guard(l + 1);
          if (ld_commits_pass(l)) return 1;
        end else if (commit_reason(cfg[l], 0, 0, 0, 0, 0, 0, others) == 0 && (!cfg[l].ing_en || port_gap_margin(cfg[l], others) >= LD_GAP_MARGIN)) return 1;
      end
      ld_draws_refused++;
    end
    mdl_guard = guard;
    return 0;
  endfunction

  function automatic void print_link(int l);
    link_cfg c = cfg[l];
    int count = 0;
    for (int a = 0; a < 32; a++) count += c.axc_en[a];
    $display("link %0d: B %0d T %0d, %0d containers, N_bf %0d, D %0d, delay %0d cycles, lag %0d, ports %0d/%0d",
             l, 8 * c.beat_bytes, 8 * c.cwb, count, c.nbf, c.win, c.delay, c.lag, c.port_pri, c.port_bak);
    for (int a = 0; a < 32; a++) begin
      if (!c.axc_en[a]) continue;
      $display("  container %0d: first %0d N_c %0d phase %0d T %0d method %s", a, c.axc_first[a], c.axc_nc[a],
               c.axc_phase[a], c.flow_ts[a],
               c.axc_m3[a] ? $sformatf("3 (%0d bits)", c.axc_m3_bits[a]) :
               (c.axc_nst[a] > 0) ? $sformatf("1 (%0d of 2^%0d)", c.axc_nst[a], c.axc_blk_log2[a]) : "none");
    end
    for (int f = 32; f < 34; f++) begin
      if (c.flow_en[f]) $display("  flow %0d: V %0d K_hf %0d SEG %0d ring %0d T %0d", f, c.vbytes[f], c.khf[f],
                                 c.seg_bytes[f], c.ring_hf[f], c.flow_ts[f]);
    end
    $display("  slow C&M %0d bytes per hyperframe, P_cm %0d, longest %0d, MSB first %0d, fast C&M %0d with burst %0d",
             c.class_bytes(CLS_SCM), c.pcm, c.scm_max, c.msb_first, c.flow_en[35], c.fcm_burst);
  endfunction

  // Directed slow C&M frames that fit the line in the given number of hyperframes
  task automatic ld_queue_scm(int l, int hyperframes);
    int budget = cfg[l].class_bytes(CLS_SCM) * hyperframes / 2;
    if (!cfg[l].flow_en[34]) return;
    scm_random[l] = 0;
    while (budget > 24) begin
      int nbits = $urandom_range(3 * 8, imin(150, budget - 8) * 8);
      scm_send(l, nbits);
      ld_scm_frames[l]++;
      budget -= nbits / 8 + 8;
    end
  endtask

  // CHECKS AFTER A LOAD RUN
  bit     ld_check_underrun;
  localparam int LD_POB_CLEAR = 40000;  // cycles after the reset, above the 32768 of the validity clear
  task automatic check_load_flow(int l, int f, int lost, int dup);
    int    codes[9] = '{FEV_TX_PKTS, FEV_TX_DROP, FEV_RX_PKTS, FEV_LATE, FEV_EARLY, FEV_DUP, FEV_ALIGN, FEV_LOST, FEV_SEQ_GAP};
    string names[9] = '{"TX_PKTS", "TX_DROP", "RX_PKTS", "LATE", "EARLY", "DUP", "ALIGN", "LOST", "SEQ_GAP"};
    int    expected[9] = '{mdl_pkts[l][f], 0, ld_rx_pkts[l][f], 0, 0, dup, 0, lost, exp_gap[l][f]};
    for (int i = 0; i < 9; i++) begin
      bit [31:0] value;
      if (expected[i] < 0) continue;
      flow_counter(l, f, codes[i], value);
      if (value != expected[i]) fail($sformatf("link %0d flow %0d %s counter %0d, expected %0d", l, f, names[i], value, expected[i]));
    end
    expect_flow_counter(l, f, FEV_OOO, exp_ooo[l][f], "OOO");
  endtask

  // Every per-flow counter of a link, sent and received, against the model.
  // Flows that are off, slow C&M and fast C&M expect zero where no event of
  // theirs is defined, and codes 10 to 15 carry no event.
  bit ld_all_flow_counters;

  task automatic check_load_flow_all(int l);
    string names[16] = '{"TX_PKTS", "TX_DROP", "RX_PKTS", "SEQ_GAP", "OOO", "DUP", "LATE", "EARLY", "LOST", "ALIGN",
                         "code 10", "code 11", "code 12", "code 13", "code 14", "code 15"};
    int differ = 0;
    for (int f = 0; f < 36; f++) begin
      int expected[16];
      bit [31:0] value;
      foreach (expected[c]) expected[c] = 0;
      expected[FEV_TX_PKTS] = (f == 35) ? fcm_tx_idx[l] : mdl_pkts[l][f];
      expected[FEV_TX_DROP] = (f == 35) ? fcm_tx_skipped[l] : int'(mdl_seq_skipped[l][f]);
      expected[FEV_RX_PKTS] = rx_all_pkts[l][f];
      expected[FEV_SEQ_GAP] = exp_gap[l][f];
      expected[FEV_OOO] = exp_ooo[l][f];
      if (cfg[l].flow_en[f] && f < 34) begin
        expected[FEV_DUP] = ld_dup_count[l][f];
        expected[FEV_LOST] = ((f < 32) ? cfg[l].axc_phase[f] : cfg[l].lag) + ld_lost_units[l][f];
      end
      for (int c = 0; c < 16; c++) begin
        flow_counter(l, f, c, value);
        if (value != expected[c]) begin
          differ++;
          fail($sformatf("link %0d flow %0d %s counter %0d, expected %0d", l, f, names[c], value, expected[c]));
        end
      end

      // The receive monitor counts the same arrivals as the model
      if (rx_all_pkts[l][f] != ld_rx_pkts[l][f]) begin
        fail($sformatf("link %0d flow %0d: model %0d arrivals, receive monitor %0d", l, f, rx_all_pkts[l][f],
                       ld_rx_pkts[l][f]));
      end
    end
    $display("link %0d: %0d per-flow counters compared, %0d differ", l, 36 * 16, differ);
  endtask

  task automatic check_load_link(int l, int min_compared, int fcm_frames);
    int zero[14] = '{LEV_TRK_RESYNC, 1, 2, LEV_HDI_CRC, 5, 6, LEV_FCI_ERROR, LEV_FCI_POLICE, LEV_PKT_NOPAGE, 11,
                     LEV_PKT_SHED, LEV_FCO_CRC, LEV_FCO_POLICE, 16};
    int matched = check_scm(l);
    if (cfg[l].flow_en[34] && scm_line_check(l) != scm_sent[l].size()) begin
      fail($sformatf("link %0d: the framer line carried fewer slow C&M frames than the %0d sent", l, scm_sent[l].size()));
    end
    check_link(l, min_compared);
    $display("link %0d: egress delay %0d cycles against %0d programmed, variation %0d cycles", l, delay_min[l],
             cfg[l].delay, delay_max[l] - delay_min[l]);
    if (ld_all_flow_counters) check_load_flow_all(l);
    else begin
      for (int f = 0; f < 32; f++) begin
        if (cfg[l].flow_en[f]) check_load_flow(l, f, cfg[l].axc_phase[f] + ld_lost_units[l][f], ld_dup_count[l][f]);
      end
      for (int f = 32; f < 34; f++) begin
        if (cfg[l].flow_en[f]) check_load_flow(l, f, cfg[l].lag + ld_lost_units[l][f], ld_dup_count[l][f]);
      end
      if (cfg[l].flow_en[34]) check_load_flow(l, 34, -1, -1);
    end
    foreach (zero[i]) expect_link_counter(l, zero[i], 0, $sformatf("event %0d", zero[i]));

    // A local egress timeline starts at the first ingress hyperframe after
    // egress is enabled, which is the live one because the commit comes first
    if (!cfg[l].timed && eg_first_pos[l] != grid_origin[l]) begin
      fail($sformatf("link %0d egress started at HFN %0d X %0d, expected the live hyperframe at HFN %0d", l,
                     eg_first_pos[l] / 256 % 150, eg_first_pos[l] % 256, grid_origin[l] / 256 % 150));
    end
    if (!cfg[l].flow_en[34]) scm_sent[l].delete();
    expect_link_counter(l, LEV_HDI_FRAMES, scm_sent[l].size(), "HDI_FRAMES");
    expect_link_counter(l, LEV_HDO_FRAMES, scm_sent[l].size(), "HDO_FRAMES");
    expect_link_counter(l, LEV_HDO_REASM, 0, "HDO_REASM");
    expect_link_counter(l, LEV_HDO_DUP, 0, "HDO_DUP");
    expect_link_counter(l, LEV_FCI_FRAMES, fcm_frames, "FCI_FRAMES");
    expect_link_counter(l, LEV_FCO_FRAMES, fcm_frames, "FCO_FRAMES");
    expect_link_counter(l, 23, 0, "CMT_REFUSED");
    // The framer pulls at the basic-frame rate, so the builder never underruns
    // once the playout buffer has cleared after the reset
    begin
      bit [31:0] underruns;
      link_counter(l, LEV_BLD_UNDERRUN, underruns);
      $display("link %0d: BLD_UNDERRUN %0d, egress from cycle %0d at HFN %0d, live from HFN %0d", l, underruns,
               eg_start_cycle[l], eg_first_pos[l] / 256 % 150, grid_origin[l] / 256 % 150);
      if (ld_check_underrun && eg_start_cycle[l] > LD_POB_CLEAR && underruns != 0) begin
        fail($sformatf("link %0d BLD_UNDERRUN counter %0d, expected 0", l, underruns));
      end
    end
    $display("link %0d: %0d of %0d HDLC frames at the far framer, %0d fast C&M frames", l, matched, scm_sent[l].size(),
             fco_frames[l]);
    if (matched != scm_sent[l].size()) fail($sformatf("link %0d: %0d HDLC frames of %0d reached the far framer", l,
                                                      matched, scm_sent[l].size()));
    if (fco_frames[l] != fcm_frames) fail($sformatf("link %0d: %0d fast C&M frames of %0d reached the far framer", l,
                                                    fco_frames[l], fcm_frames));
  endtask

  task automatic check_load_ports();
    for (int p = 0; p < 2; p++) begin
      int    codes[8] = '{PEV_RX_FRAMES, PEV_RX_CRC, 3, PEV_RX_UNKNOWN, 5, PEV_RX_BAD_HDR, PEV_TX_FRAMES, PEV_TX_ABORT};
      string names[8] = '{"RX_FRAMES", "RX_CRC", "RX_MAC_ERR", "RX_UNKNOWN", "RX_OVERFLOW", "RX_BAD_HDR", "TX_FRAMES",
                          "TX_ABORT"};
      int    expected[8] = '{ld_rx_frames[p], 0, 0, 0, 0, 0, tx_frames[p], 0};
      for (int i = 0; i < 8; i++) begin
        bit [31:0] value;
        port_counter(p, codes[i], value);
        if (value != expected[i]) fail($sformatf("port %0d %s counter %0d, expected %0d", p, names[i], value, expected[i]));
      end
    end
  endtask

  task automatic expect_egress_running(bit [3:0] links);
    bit [31:0] value;
    rd(R_GSTATUS, value);
    if (value[3:0] != links) fail($sformatf("GSTATUS egress running 0x%01x, expected 0x%01x", value[3:0], links));
  endtask

  // COMMIT REFUSALS
  // Breaks one rule of a valid configuration
  function automatic void break_rule(int l, int rule);
    link_cfg c = cfg[l];
    int a = 0;
    int b = 0;
    for (int i = 0; i < 32; i++) if (c.axc_en[i]) a = i;
    for (int i = 0; i < 32; i++) if (c.axc_en[i] && i != a) b = i;
    case (rule)
      0: c.cwb = $urandom_range(0, 1) ? 0 : $urandom_range(21, 31);
      1: begin
        c.beat_bytes = $urandom_range(1, 2);
        c.cwb = $urandom_range(149 * c.beat_bytes / 16 + 1, 20);
      end
      2: c.win = $urandom_range(1, c.nbf + 1);
      3: begin
        c.flow_en[34] = 1;
        c.pcm = $urandom_range(0, 1) ? $urandom_range(0, 63) : $urandom_range(1501, 2047);
      end
      4: begin
        c.nbf = 256;
        c.axc_nc[a] = imax(c.axc_nc[a], 47);
      end
      5: begin
        c.flow_en[34] = 1;
        c.flow_ts[34] = 1;
      end
      6: c.axc_nc[a] = 0;
      7: c.axc_first[a] = 120 * c.cwb - c.axc_nc[a] + $urandom_range(1, 8);
      8: if (b != a) c.axc_first[b] = c.axc_first[a] + $urandom_range(0, c.axc_nc[a] - 1);
      9: c.ring_base[a] = 65536 - 8;
      10: if (b != a) c.ring_base[b] = c.ring_base[a];
      11: begin
        c.flow_en[34] = 1;
        c.scm_max = $urandom_range(2049, 65535);
      end
      12: begin
        if (c.nbf < 256) c.axc_phase[a] = $urandom_range(c.nbf, 255);
        else for (int i = 0; i < 32; i++) c.axc_phase[i] = $urandom_range(0, c.nbf - 1);
      end
      13: for (int i = 0; i < 32; i++) c.axc_phase[i] = $urandom_range(0, c.nbf - 1);
      default: ;
    endcase
  endfunction

  // Scalar words, containers and flows; validation does not read the map
  task automatic ld_program_light(int l);
    link_cfg c = cfg[l];
    bit [1023:0] v = '0;
    int addr[$];
    bit [31:0] data[$];
    v[0] = c.ing_en;
    v[1] = c.egr_en;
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
    for (int w = 0; w < 26; w++) queue_write(addr, data, lbase(l) + 4 * w, v[32*w+:32]);
    for (int a = 0; a < 32; a++) begin
      queue_write(addr, data, lbase(l) + L_AXC + 16 * a, 32'(c.axc_en[a] | (c.axc_m3[a] << 1) | (c.axc_first[a] << 16)));
      queue_write(addr, data, lbase(l) + L_AXC + 16 * a + 4, 32'(c.axc_nc[a] | (c.axc_phase[a] << 16)));
    end
    for (int f = 0; f < 36; f++) begin
      queue_write(addr, data, lbase(l) + L_FLOW + 32 * f, 32'(c.flow_en[f] | (c.flow_ts[f] << 1) | (c.flow_id[f] << 2)));
      queue_write(addr, data, lbase(l) + L_FLOW + 32 * f + 12, 32'((f >= 32) ? MDL_CTRL_WAIT : MDL_AXC_WAIT));
      queue_write(addr, data, lbase(l) + L_FLOW + 32 * f + 16, 32'(c.ring_base[f]));
      queue_write(addr, data, lbase(l) + L_FLOW + 32 * f + 20, 32'(c.khf[f] | (c.seg_bytes[f] << 16)));
      queue_write(addr, data, lbase(l) + L_FLOW + 32 * f + 24, 32'(c.vbytes[f] | (c.ring_hf[f] << 16)));
    end
    foreach (addr[i]) wr(addr[i], data[i]);
  endtask

  task automatic ld_commit(int l, int bfn, int hfn, output bit [31:0] status);
    wr(lbase(l) + L_COMMIT, 32'h8000_0000 | (hfn << 16) | bfn);
    rd(lbase(l) + L_STATUS, status);
  endtask

  // Ingress banks of the other links, as the port gap check counts them
  function automatic void ld_other_banks(int l, link_cfg banks[4], ref link_cfg others[$]);
    others = {};
    for (int j = 0; j < 4; j++) if (j != l && banks[j] != null) others.push_back(banks[j]);
  endfunction

  task automatic test_load_refuse();
    /*verilator no_inline_task*/
    int seed = 1;
    int refused[4];
    int reasons[12];
    bit [31:0] status;
    bit [31:0] value;
    bit [31:0] ing_hf;
    bit ingress_active[4];
    link_cfg ing_bank[4];
    link_cfg others[$];
    link_cfg alone[$];
    int trials = 24;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TRIALS=%d", trials));
    // $urandom(seed) alone does not reseed the process in Verilator
    process::self().srandom(seed);
    global_setup();
    for (int trial = 0; trial < trials + 4; trial++) begin
      int l = trial % 4;
      int rules = $urandom_range(0, 2);
      int hfn = $urandom_range(0, 149);
      int bfn = $urandom_range(0, 4095);
      int expect_code;
      bit [31:0] egr_hf;
      foreach (ld_short_port[p]) ld_short_port[p] = $urandom_range(0, 3) == 0;
      ld_other_banks(l, ing_bank, others);
      // With no room left beside the other links, the draw is legal alone and the model predicts its refusal
      if (!rand_link_legal(l, others) && !rand_link_legal(l, alone)) begin
        fail($sformatf("trial %0d link %0d: no legal draw in 800 attempts", trial, l));
        return;
      end
      rd(lbase(l) + 'h94, ing_hf);
      rd(lbase(l) + 'h98, egr_hf);
      rd(lbase(l) + L_STATUS, status);
      if (status[8]) fail($sformatf("trial %0d link %0d: STATUS.EGR_RUN set with no framer running", trial, l));

      // A valid commit with ingress on stays busy, so it comes once per link at
      // the end. Before that ingress stays on only where the commit is refused.
      if (trial < trials) begin
        // The first broken rule steps through the list, so a short run reaches every reason
        for (int r = 0; r < rules; r++) break_rule(l, (r == 0) ? trial % 14 : $urandom_range(0, 13));
        if ($urandom_range(0, 7) == 0) cfg[l].egr_en = 0;
        if ($urandom_range(0, 7) == 0) hfn = $urandom_range(150, 255);
        if (ingress_active[l] || commit_reason(cfg[l], hfn, bfn * 150 + hfn, ingress_active[l], ing_hf[19:0], 0,
                                               egr_hf[19:0], others) == 0 || $urandom_range(0, 3) == 0) begin
          cfg[l].ing_en = 0;
        end
      end
      ld_program_light(l);
      expect_code = commit_reason(cfg[l], hfn, bfn * 150 + hfn, ingress_active[l], ing_hf[19:0], 0, egr_hf[19:0], others);
      if (expect_code == 11) $display("trial %0d link %0d: PORT_GAP predicted, margin %0.1f cycles, free %0.1f, gaps %0.1f",
                                      trial, l, port_gap_margin(cfg[l], others), gap_free, gap_need);
      ld_commit(l, bfn, hfn, status);
      reasons[expect_code]++;
      if (expect_code == 0) begin
        if (status[2]) fail($sformatf("trial %0d link %0d: commit refused with reason %0d, expected accepted", trial, l,
                                      status[7:4]));
        for (int i = 0; i < 200 && status[0]; i++) rd(lbase(l) + L_STATUS, status);
        if (status[0]) fail($sformatf("trial %0d link %0d: accepted commit still busy", trial, l));
        ingress_active[l] = cfg[l].ing_en;
        ing_bank[l] = cfg[l].ing_en ? cfg[l] : null;
      end else begin
        refused[l]++;
        if (!status[2] || status[7:4] != expect_code) begin
          fail($sformatf("trial %0d link %0d: STATUS 0x%03x, expected refusal with reason %0d", trial, l, status,
                         expect_code));
        end
      end
    end
    $display("%0d draws refused by the model and drawn again", ld_draws_refused);

    // Busy: a commit waiting for a label the stopped ingress never reaches, then another one.
    // The pending tables are those of two commits ago, so they are written again first.
    for (int l = 0; l < 4; l++) begin
      if (!ingress_active[l]) continue;
      ld_program_light(l);
      rd(lbase(l) + 'h94, ing_hf);
      begin
        int h = (ing_hf[19:0] + 5) % HF_MOD;
        ld_commit(l, h / 150, h % 150, status);
        if (status[2] || !status[0]) fail($sformatf("link %0d: commit ahead of ING_HF %0d gave STATUS 0x%03x", l,
                                                    ing_hf[19:0], status));
        ld_commit(l, h / 150, h % 150, status);
      end
      refused[l]++;
      reasons[1]++;
      if (!status[2] || status[7:4] != 1) fail($sformatf("link %0d: second commit gave STATUS 0x%03x, expected BUSY", l, status));
      begin
        bit err;
        apb_write(lbase(l) + L_MAP + 4, 32'h5, err);
        if (!err) fail($sformatf("link %0d: table write accepted while a commit is busy", l));
      end
    end
    rd(R_GSTATUS, value);
    if (value[3:0] != 0) fail($sformatf("GSTATUS 0x%02x shows an egress timeline with no framer running", value));
    for (int r = 0; r < 12; r++) if (reasons[r] > 0) $display("reason %0d: %0d commits", r, reasons[r]);
    for (int l = 0; l < 4; l++) expect_link_counter(l, 23, refused[l], "CMT_REFUSED");
    rd('h010, value);
    for (int l = 0; l < 4; l++) if (refused[l] > 0 && !value[4+l]) fail($sformatf("IRQ_STATUS 0x%05x without COMMIT_REF of link %0d", value, l));
  endtask

  // FULL LOAD: FOUR LINKS AT 10 GB/S, TWO PER PORT
  // Every byte of the IQ area in 32 containers of 75 bits, slow C&M, VSD,
  // Ctrl_AxC and fast C&M positions in the map
  function automatic void full_link(int l, int nbf, int vsd_words, int win, int delay_bf, int spread = 0);
    link_cfg c = cfg[l];
    c.cwb = 20;
    c.beat_bytes = 8;
    c.port_pri = l / 2;
    c.port_bak = 1 - l / 2;
    c.nbf = nbf;
    c.win = win;
    c.delay = delay_cycles(delay_bf);
    c.default_map();
    for (int xs = 0; xs < 4; xs++) begin
      for (int ns = 1; ns < 64; ns++) begin
        int x = 64 * xs + ns;
        if (ns < 8) c.map_cls[x] = CLS_SCM;
        else if (ns < 12) c.map_cls[x] = CLS_FCM;
        else if (ns < 12 + vsd_words) c.map_cls[x] = CLS_VSD;
        else if (ns < 20 + vsd_words) c.map_cls[x] = CLS_CTRL;
        c.map_y0[x] = 0;
        c.map_y1[x] = c.cwb - 1;
      end
    end
    // The packets of a link close over spread basic frames. With spread 0
    // they close over the whole basic frames of the run they take when they
    // all close together, and with spread -1 over the run rounded up, so that
    // they do not fall due faster than the port sends them. The second link
    // of a port starts half a period later.
    for (int a = 0; a < 32; a++) axc_flow(l, a, 75, 75 * a, 0, a % 2, a);
    begin
      real run_bf = gap_run(c, c.port_pri) / gap_bf_cycles();
      int phases = (spread > 0) ? spread : imax(1, (spread < 0) ? $rtoi($ceil(run_bf)) : $rtoi(run_bf));

      // A container late in the basic frame closes up to 0.9 basic frames
      // after its phase, which the port gap check does not charge. Placed in
      // reverse, the last phase of a run holds containers 0 and 1, so the gap
      // before the other link's run stays open.
      for (int a = 0; a < 32; a++) begin
        int order = (spread != 0) ? 31 - a : a;
        c.axc_phase[a] = l % 2 * (nbf / 2) + order * phases / 32;
      end

      // Staggered: container P*i mod 32 on phase floor(P*i/32), P odd. With
      // P 13 the containers of one phase are 122 bytes apart in the basic
      // frame, so successive closes are about one packet's port time apart.
      if (spread == -2) begin
        int step = $rtoi($ceil(run_bf));
        if (step % 2 == 0) step++;
        for (int i = 0; i < 32; i++) c.axc_phase[(step * i) % 32] = l % 2 * (nbf / 2) + step * i / 32;
      end
    end
    for (int f = 32; f < 34; f++) begin
      int v = c.class_bytes((f == 32) ? CLS_VSD : CLS_CTRL);
      c.flow_en[f] = 1;
      c.flow_id[f] = f;
      c.flow_ts[f] = f - 32;
      c.vbytes[f] = v;
      c.khf[f] = 1;
      c.seg_bytes[f] = (v > 1500) ? 1500 : v;
      c.ring_hf[f] = 4;
    end
    c.lag = 2;
    c.pcm = 64;
    scm_flow(l, 1000 * l);
    c.flow_en[35] = 1;
    c.flow_id[35] = 35;
  endfunction

  // Test settings filled by the setup functions below
  int     ld_links;
  int     ld_bfn[4];
  int     ld_hfn[4];
  int     ld_fcm_frames[4];
  int     ld_fcm_bytes;               // zero draws sizes from 60 to ld_fcm_max
  int     ld_fcm_max = 1514;
  int     ld_min_compared;
  int     ld_phase_hf[4];             // hyperframes: before C&M, with C&M, after, tail
  bit     ld_impair;
  bit     ld_hold;
  bit     ld_figures;

  function automatic void setup_full(string variant);
    bit long_frames = variant == "long";
    bit jitter = variant == "jitter";
    int nbf = 28;
    int delay_bf;
    int win;
    int spread = jitter ? 0 : -1;
    string place;
    if ($value$plusargs("NBF=%d", nbf)) $display("N_bf %0d from the command line", nbf);
    if (variant == "long") spread = -2;
    if ($value$plusargs("PHASES=%d", spread)) $display("containers spread over %0d basic frames from the command line", spread);
    if ($value$plusargs("PLACE=%s", place) && place == "stagger") spread = -2;
    if (jitter) begin
      // 40 us of variation needs the window and delay near the ring limit
      ld_jitter = 23000;
      delay_bf = nbf + ld_transit_bf(ld_jitter) + 4;
      win = delay_bf + 6;
    end else begin
      delay_bf = nbf + 16;
      win = delay_bf + 20;
    end
    for (int l = 0; l < 4; l++) begin
      full_link(l, nbf, long_frames ? 30 : 8, win, delay_bf, spread);
      ld_fcm_frames[l] = 4;
      // Fast C&M frames stay within 504 bytes here. The port gap check charges
      // the policer burst, so it is lowered from 65535 to 512
      if (!long_frames) cfg[l].fcm_burst = 512;

      // The egress policer keeps the full burst, because frames held at the
      // port can reach the far end back to back and a 512-byte bucket would
      // then drop one of them by the rule
      cfg[l].fcm_burst_egr = 'hFFFF;

      // Under 40 us of variation slow C&M is the only non-AxC flow, so that the port gap check accepts N_bf 28
      if (jitter) begin
        for (int f = 32; f < 36; f++) if (f != 34) cfg[l].flow_en[f] = 0;
        for (int x = 0; x < 256; x++) if (cfg[l].map_cls[x] inside {CLS_FCM, CLS_VSD, CLS_CTRL}) cfg[l].map_cls[x] = CLS_NONE;
        ld_fcm_frames[l] = 0;
      end
    end
    ld_fcm_bytes = long_frames ? 1514 : 0;
    ld_fcm_max = 500;
    ld_links = 4;
    ld_min_compared = 512;
    ld_phase_hf = '{1, 3, 1, jitter ? 1 : 0};
    ld_lat_on = 1;
    ld_cross = variant == "cross";
    ld_impair = jitter;
    ld_figures = 1;
    ld_all_flow_counters = 1;

    // GUARD is 200 less the longest wait of an AxC packet behind the others
    // that fall due with it on its port. The staggered placement closes the
    // packets of one phase apart, so its wait is taken from the close times.
    ld_guard_by_rule(spread == -2);
  endfunction

  // GUARD by the software rule, unless the command line gives it
  function automatic void ld_guard_by_rule(bit by_close = 0);
    real wait_worst = 0;
    int guard;
    for (int p = 0; p < 2; p++) begin
      real axc_wait = by_close ? ld_close_wait(p, -1) + ld_beat_cycles(p) : ld_group_wait(p);
      if (axc_wait > wait_worst) wait_worst = axc_wait;
    end
    guard = imax(0, LD_LAT_TARGET - $rtoi($ceil(wait_worst)));
    ld_guard_rule = 1;
    $display("longest AxC group wait %0.1f cycles, GUARD %0d by the software rule", wait_worst, guard);
    if ($value$plusargs("GUARD=%d", guard)) begin
      $display("GUARD %0d from the command line", guard);
      ld_guard_rule = 0;
    end
    mdl_guard = guard;
  endfunction

  // LATENCY BOUND
  // Cycles from the start of a basic frame to the beat that closes container a
  function automatic real ld_close_offset(int l, int a);
    link_cfg c = cfg[l];
    int last = c.cwb + (c.axc_first[a] + c.axc_nc[a] - 1) / 8;
    real part = real'((last / c.beat_bytes + 1) * c.beat_bytes) / (16 * c.cwb);
    return ((part < 1.0) ? part : 1.0) * gap_bf_cycles();
  endfunction

  function automatic real ld_axc_time(int l, int a, int p);
    longint bits = longint'(cfg[l].nbf) * cfg[l].axc_nc[a];
    return real'((bits <= 280) ? 11 : (bits + 63) / 64 + 6) * mdl_port_rate[p] / 256.0;
  endfunction

  // Longest beat interval of a framer on port p
  function automatic real ld_beat_cycles(int p);
    real worst = 0;
    for (int l = 0; l < ld_links; l++) begin
      real beat = gap_bf_cycles() * cfg[l].beat_bytes / (16 * cfg[l].cwb);
      if (cfg[l].port_pri == p && beat > worst) worst = beat;
    end
    return worst;
  endfunction

  // Longest wait of an AxC packet behind other AxC packets on port p, from
  // the close time of every container over two periods with aligned framers
  // and every packet ready the same depth after its close. With only at 0 or
  // above, link only alone.
  function automatic real ld_close_wait(int p, int only);
    real bf = gap_bf_cycles();
    real close_at[$];
    real length[$];
    real free_at = 0;
    real worst = 0;
    int span = 0;
    for (int l = 0; l < ld_links; l++) begin
      if (cfg[l].port_pri == p && (only < 0 || l == only)) span = imax(span, 2 * cfg[l].nbf);
    end
    for (int slot = 0; slot < span; slot++) begin
      for (int l = 0; l < ld_links; l++) begin
        if (cfg[l].port_pri != p || (only >= 0 && l != only)) continue;
        for (int a = 0; a < 32; a++) begin
          if (!cfg[l].axc_en[a] || cfg[l].axc_phase[a] != slot % cfg[l].nbf) continue;
          close_at.push_back(slot * bf + ld_close_offset(l, a));
          length.push_back(ld_axc_time(l, a, p));
        end
      end
    end
    for (int i = 1; i < close_at.size(); i++) begin
      for (int j = i; j > 0 && close_at[j] < close_at[j-1]; j--) begin
        real t = close_at[j];
        real u = length[j];
        close_at[j] = close_at[j-1];
        length[j] = length[j-1];
        close_at[j-1] = t;
        length[j-1] = u;
      end
    end
    foreach (close_at[i]) begin
      real start = (free_at > close_at[i]) ? free_at : close_at[i];
      if (start - close_at[i] > worst) worst = start - close_at[i];
      free_at = start + length[i];
    end
    return worst;
  endfunction

  // Latency bound of each port. The pipeline depth D, the guard slack S, one
  // beat interval for the close estimate and the AxC wait W add up to 200 when
  // GUARD follows the software rule with A of at least D. When the rule gives
  // A below D the interface chapter has no 200-cycle figure and the sum is the
  // bound. A GUARD from the command line keeps 200.
  // With unaligned framers a packet can also wait behind a period of every
  // link on its port, and a frame forced out by its maximum wait can take
  // the port for its whole port time.
  function automatic void ld_lat_plan();
    real bf = gap_bf_cycles();
    for (int p = 0; p < 2; p++) begin
      real axc_wait = ld_close_wait(p, -1);
      real hold = gap_slack() + ld_beat_cycles(p);
      real bound;
      string basis;
      int links = 0;
      if (ld_unaligned) begin
        real work = 0;
        real longest = 0;
        axc_wait = 0;
        for (int l = 0; l < ld_links; l++) begin
          if (cfg[l].port_pri == p && gap_has_axc(cfg[l]) && cfg[l].nbf * bf > longest) longest = cfg[l].nbf * bf;
        end
        for (int l = 0; l < ld_links; l++) begin
          real own;
          if (cfg[l].port_pri != p || !gap_has_axc(cfg[l])) continue;
          own = ld_close_wait(p, l);
          if (own > axc_wait) axc_wait = own;
          for (int a = 0; a < 32; a++) begin
            if (cfg[l].axc_en[a]) work += $ceil(longest / (cfg[l].nbf * bf)) * ld_axc_time(l, a, p);
          end
        end
        axc_wait += work;
        for (int l = 0; l < ld_links; l++) begin
          if (cfg[l].port_pri == p && gap_port_time(gap_frame_bytes(cfg[l]), p) > hold) hold = gap_port_time(gap_frame_bytes(cfg[l]), p);
        end
      end
      for (int l = 0; l < ld_links; l++) links += cfg[l].port_pri == p;
      ld_lat_wait[p] = axc_wait;
      bound = MDL_PIPE_DEPTH + hold + axc_wait;
      ld_lat_bound[p] = (ld_unaligned || (ld_guard_rule && mdl_guard < MDL_PIPE_DEPTH)) ? imax(LD_LAT_TARGET, $rtoi($ceil(bound)))
                      : LD_LAT_TARGET;
      if (bound <= LD_LAT_TARGET) basis = "the target";
      else if (ld_lat_bound[p] == LD_LAT_TARGET) basis = "the target by the GUARD rule";
      else basis = "outside the 200-cycle rule";
      if (links > 0) begin
        $display("port %0d: AxC wait %0.1f cycles, D %0d, slack and beat %0.1f, latency bound %0d cycles (%s)", p, axc_wait,
                 MDL_PIPE_DEPTH, hold, ld_lat_bound[p], basis);
      end
    end
  endfunction

  // Longest wait of an AxC packet behind the others that fall due with it on
  // port p, over two periods, with aligned framers and an idle port before
  // the first close
  function automatic real ld_group_wait(int p);
    real bf = gap_bf_cycles();
    real rate = mdl_port_rate[p] / 256.0;
    real free_at = 0;
    real worst = 0;
    int nbf = 0;
    for (int l = 0; l < ld_links; l++) if (cfg[l].port_pri == p) nbf = imax(nbf, cfg[l].nbf);
    for (int slot = 0; slot < 2 * nbf; slot++) begin
      for (int l = 0; l < ld_links; l++) begin
        if (cfg[l].port_pri != p) continue;
        for (int a = 0; a < 32; a++) begin
          longint bits = longint'(cfg[l].nbf) * cfg[l].axc_nc[a];
          real close_at = slot * bf;
          real start;
          if (!cfg[l].axc_en[a] || cfg[l].axc_phase[a] != slot % cfg[l].nbf) continue;
          start = (free_at > close_at) ? free_at : close_at;
          if (start - close_at > worst) worst = start - close_at;
          free_at = start + real'((bits <= 280) ? 11 : (bits + 63) / 64 + 6) * rate;
        end
      end
    end
    return worst;
  endfunction

  // First link whose commit the model refuses, committing in link order
  function automatic int ld_first_refusal();
    link_cfg others[$];
    for (int l = 0; l < ld_links; l++) begin
      cfg[l].alloc_rings();
      if (commit_reason(cfg[l], ld_hfn[l], pos_of(ld_bfn[l], ld_hfn[l], 0) / 256, 0, 0, 0, 0, others) != 0) return l;
      others.push_back(cfg[l]);
    end
    return -1;
  endfunction

  // Longest queue an AxC packet can meet on port p: one period of AxC packets
  // of every link on the port and the longest other frame, all due at once
  function automatic real ld_port_wait(int p);
    real rate = mdl_port_rate[p] / 256.0;
    real total = 0;
    real longest = 0;
    for (int l = 0; l < 4; l++) begin
      if (cfg[l].port_pri != p) continue;
      for (int a = 0; a < 32; a++) begin
        longint bits = longint'(cfg[l].nbf) * cfg[l].axc_nc[a];
        if (cfg[l].axc_en[a]) total += real'((bits <= 280) ? 11 : (bits + 63) / 64 + 6) * rate;
      end
      if (gap_port_time(gap_frame_bytes(cfg[l]), p) > longest) longest = gap_port_time(gap_frame_bytes(cfg[l]), p);
    end
    return total + longest;
  endfunction

  // Raises the delay, and the window with it, of every link whose delay does
  // not cover the port wait; returns 0 when the rings then no longer fit
  function automatic bit ld_cover_waits();
    for (int l = 0; l < 4; l++) begin
      link_cfg c = cfg[l];
      link_cfg others[$];
      int need_bf = c.nbf + ld_transit_bf($rtoi($ceil(ld_port_wait(c.port_pri)))) + 4;
      if (c.delay >= delay_cycles(need_bf)) continue;
      if (need_bf + 3 > 1024) return 0;
      c.delay = delay_cycles(need_bf) + $urandom_range(0, bf_period_milli / 1000 - 1);
      c.win = imax(c.win, need_bf + 3);
      c.alloc_rings();
      for (int j = 0; j < l; j++) others.push_back(cfg[j]);
      if (commit_reason(c, 0, 0, 0, 0, 0, 0, others) != 0) return 0;
    end
    return 1;
  endfunction

  // Random configurations on all four links
  function automatic void setup_rand();
    int seed = 1;
    int longest = 0;
    int lag = 0;
    int restart = 0;
    void'($value$plusargs("SEED=%d", seed));
    // $urandom(seed) alone does not reseed the process in Verilator
    process::self().srandom(seed);
    $display("seed %0d", seed);
    ld_check_underrun = 1;
    ld_place_rule = !ld_b40_draw;
    foreach (ld_short_port[p]) ld_short_port[p] = $urandom_range(0, 3) == 0;
    ld_draw_ports($urandom_range(0, 1));
    // Links are committed in order, so each draw must pass the check with the
    // links before it. A first link of a port can leave no room for a second,
    // and then all four are drawn again, after five restarts with two links
    // on each port.
    forever begin
      for (int l = 0; l < 4; l++) begin
        link_cfg others[$];
        for (int j = 0; j < l; j++) others.push_back(cfg[j]);
        if (!rand_link_legal(l, others)) begin
          restart++;
          if (restart == 20) begin
            fail($sformatf("link %0d: no legal draw after 20 restarts", l));
            return;
          end
          ld_draw_ports(restart < 5 && $urandom_range(0, 1));
          mdl_guard = LD_LAT_TARGET;
          l = -1;
        end
      end
      if (ld_cover_waits()) break;
      restart++;
      if (restart == 20) begin
        fail("no draw whose delays cover the port waits after 20 restarts");
        return;
      end
      ld_draw_ports(restart < 5 && $urandom_range(0, 1));
      mdl_guard = LD_LAT_TARGET;
    end
    for (int l = 0; l < 4; l++) begin
      longest = imax(longest, cfg[l].delay);
      lag = imax(lag, cfg[l].lag);
      ld_bfn[l] = $urandom_range(0, 4095);
      ld_hfn[l] = $urandom_range(0, 149);
      ld_fcm_frames[l] = cfg[l].flow_en[35] ? $urandom_range(1, 3) : 0;
    end
    $display("%0d draws refused by the model and drawn again, %0d restarts; short-frame ports %0d %0d; links per port %0d %0d",
             ld_draws_refused, restart, ld_short_port[0], ld_short_port[1], ld_links_on(0), ld_links_on(1));
    ld_links = 4;
    ld_min_compared = 256;

    // The framers start in one cycle, so their packet grids are aligned. The
    // earlier single draw around the B 40 link keeps its own phases.
    ld_unaligned = !ld_place_rule;
    ld_guard_rule = ld_place_rule;
    if (ld_place_rule) $display("GUARD %0d by the software rule", mdl_guard);
    // The egress plays at least L hyperframes after the delay, so that the
    // first L, which have no control source, are all counted lost
    ld_phase_hf = '{1, 2 + longest / (bf_period_milli * HF_BF / 1000), 1 + lag, 0};
  endfunction

  // One 10 Gb/s link per port; the network holds its packets for 40 us and
  // then releases them at port rate
  function automatic void setup_burst();
    int nbf = 28;
    int delay_bf;
    ld_jitter = 23000;
    delay_bf = nbf + ld_transit_bf(ld_jitter) + 4;
    for (int l = 0; l < 2; l++) begin
      full_link(l, nbf, 8, delay_bf + 6, delay_bf);
      cfg[l].port_pri = l;
      cfg[l].port_bak = 1 - l;
      for (int f = 32; f < 35; f++) cfg[l].flow_en[f] = 0;
      for (int x = 0; x < 256; x++) if (cfg[l].map_cls[x] >= CLS_SCM) cfg[l].map_cls[x] = CLS_NONE;
    end
    ld_links = 2;
    ld_min_compared = 512;
    ld_phase_hf = '{2, 2, 0, 0};
    ld_hold = 1;
    ld_guard_by_rule();
  endfunction

  // VSD of 2000 bytes and Ctrl_AxC of 1600 bytes per hyperframe in seven
  // segments each. A segment leaves before its hyperframe ends, so the ring
  // holds the lag, the hyperframe in progress and two more.
  // The basic frame keeps its CPRI period, because 320 bytes every 40 cycles
  // would run the link at 36.8 Gb/s, far above the 10 Gb/s a link carries.
  function automatic void setup_segments();
    cfg[0].cwb = 20;
    cfg[0].beat_bytes = 8;
    cfg[0].default_map();
    for (int xs = 0; xs < 4; xs++) begin
      for (int ns = 16; ns < 61; ns++) begin
        cfg[0].map_cls[64*xs+ns] = (ns < 41) ? CLS_VSD : CLS_CTRL;
        cfg[0].map_y0[64*xs+ns] = 0;
        cfg[0].map_y1[64*xs+ns] = 19;
      end
    end
    cfg[0].delay = delay_cycles(48);
    cfg[0].lag = 2;
    axc_flow(0, 0, 64, 0, 0, 0, 1);
    for (int f = 32; f < 34; f++) begin
      cfg[0].flow_en[f] = 1;
      cfg[0].flow_id[f] = f;
      cfg[0].vbytes[f] = cfg[0].class_bytes((f == 32) ? CLS_VSD : CLS_CTRL);
      cfg[0].seg_bytes[f] = (f == 32) ? 300 : 256;
      cfg[0].khf[f] = 1;
      cfg[0].ring_hf[f] = 5;
    end
    ld_links = 1;
    ld_min_compared = 2048;
    ld_phase_hf = '{10, 0, 0, 0};
    ld_guard_by_rule();
  endfunction

  // One link with five-byte beats that straddle its 16-byte basic frames
  // (B 40, T 8) and eleven containers at one phase, the geometry of a random
  // draw that underran at the builder. Slow C&M is off, because four bytes
  // per hyperframe do not finish a frame within the run.
  function automatic void setup_b40();
    ld_check_underrun = 1;
    cfg[0].cwb = 1;
    cfg[0].beat_bytes = 5;
    cfg[0].default_map();
    cfg[0].nbf = 50;
    cfg[0].win = 252;
    cfg[0].delay = 17939;
    cfg[0].lag = 4;
    axc_flow(0, 0, 10, 0, 36, 0, 0);
    axc_flow(0, 1, 36, 10, 36, 0, 1);
    for (int a = 2; a < 11; a++) axc_flow(0, a, 8, 46 + 8 * (a - 2), 36, 0, a);
    ld_links = 1;
    ld_min_compared = 256;
    ld_phase_hf = '{1, 3, 1, 0};
    ld_guard_by_rule();
  endfunction

  // Short two-port case at a compressed basic-frame period: odd flow_ids of
  // every link come back on the other port
  function automatic void setup_cross();
    bf_period_milli = 40000;
    for (int l = 0; l < 4; l++) begin
      cfg[l].cwb = 4;
      cfg[l].beat_bytes = 8;
      cfg[l].default_map();
      cfg[l].nbf = 16;
      cfg[l].delay = delay_cycles(40);
      cfg[l].port_pri = l % 2;
      cfg[l].port_bak = 1 - l % 2;
      // Pairs of containers share a phase, so their packets leave back to back.
      // The two links of a port are half a period apart, and the links of the
      // other port a quarter period later, so a frame sent across finds its
      // port free.
      for (int a = 0; a < 8; a++) axc_flow(l, a, 60, 60 * a, a / 2 + 8 * (l / 2) + 4 * (l % 2), a % 2, 8 * l + a);
    end
    ld_links = 4;
    ld_min_compared = 512;
    ld_phase_hf = '{1, 3, 1, 0};
    ld_cross = 1;
    ld_figures = 1;
    ld_guard_by_rule();
  endfunction

  // The placement example of the interface chapter: two links on port 0,
  // each with two 1200-bit containers at N_bf 10, on phases 0 and 2 and on
  // phases 4 and 6, with 1529-byte VSD segments and 1514-byte fast C&M
  // frames. The chapter example sets GUARD 200.
  // With the GUARD rule (variant "rule") W is 53.6 cycles and one beat 3.74,
  // so GUARD is 142 and S 94. Gaps of 285.7 - 94 = 191.7 cycles are then
  // needed twice, against a free time of 327.0, and no placement leaves more
  // than 1497.4 - 2 * 572.9 = 351.7, so link 1 is refused with PORT_GAP.
  // Variant "short" keeps GUARD 142 and cuts VSD segments to 1200 bytes and
  // fast C&M frames to 1218 bytes with a burst of 1218, so C_max is 231.2
  // and two gaps need 274.4 of the 327.0 cycles.
  function automatic void setup_example(string variant);
    for (int l = 0; l < 2; l++) begin
      link_cfg c = cfg[l];
      full_link(l, 10, 30, 46, 26);
      c.port_pri = 0;
      c.port_bak = 1;
      for (int a = 0; a < 32; a++) begin
        c.axc_en[a] = 0;
        c.flow_en[a] = 0;
      end
      axc_flow(l, 0, 1200, 0, 4 * l, 0, 0);
      axc_flow(l, 1, 1200, 1200, 4 * l + 2, 1, 1);
      ld_fcm_frames[l] = 2;
      if (variant == "short") begin
        c.seg_bytes[32] = 1200;
        c.fcm_burst = 1218;
      end
    end
    ld_fcm_bytes = (variant == "short") ? 1214 : 1514;
    ld_links = 2;
    ld_min_compared = 512;
    ld_phase_hf = '{1, 3, 1, 0};
    ld_figures = 1;
    ld_all_flow_counters = 1;
    ld_expect_refusal = variant == "rule";
    if (variant == "") begin
      mdl_guard = 200;
      ld_guard_rule = 1;
    end else ld_guard_by_rule(1);
  endfunction

  function automatic void print_figures(longint span);
    for (int l = 0; l < ld_links; l++) begin
      real gbps = real'(ld_tx_payload[l]) * 8.0 / (real'(span) * CLK_PS / 1000.0);
      int containers = 0;
      longint due;
      for (int a = 0; a < 32; a++) containers += cfg[l].axc_en[a];
      due = longint'(span) * 1000 / bf_period_milli / cfg[l].nbf * containers - 2 * containers;
      $display("link %0d: %0d AxC packets, %0d payload bytes in %0d cycles, %0.3f Gb/s of AxC payload", l,
               ld_tx_axc[l], ld_tx_payload[l], span, gbps);
      if (ld_tx_axc[l] < due) fail($sformatf("link %0d: %0d AxC packets in the span, below the line rate", l, ld_tx_axc[l]));
    end
    if (ld_cross) begin
      for (int l = 0; l < ld_links; l++) begin
        $display("link %0d: %0d cycles with both ports delivering its packets", l, ld_both_cycles[l]);
        if (ld_both_cycles[l] == 0) fail($sformatf("link %0d never arrived on both ports at once", l), ERR_BOTH_PORTS);
      end
    end
    for (int l = 0; l < ld_links; l++) begin
      int lost = 0;
      int dup = 0;
      for (int f = 0; f < 34; f++) begin
        lost += ld_lost_units[l][f];
        dup += ld_dup_count[l][f];
      end
      if (ld_impair) $display("link %0d: %0d basic frames or hyperframes lost, %0d packets duplicated", l, lost, dup);
    end
    for (int p = 0; p < 2; p++) begin
      if (ld_hold) $display("port %0d: %0d frames held for 40 us and released at 25 Gb/s, %0d more paced behind them", p,
                            ld_held[p], ld_paced[p]);
    end
  endfunction

  function automatic void print_latency();
    if (!ld_lat_on) return;
    for (int p = 0; p < 2; p++) begin
      int links = 0;
      for (int l = 0; l < ld_links; l++) links += cfg[l].port_pri == p && gap_has_axc(cfg[l]);
      if (links == 0 && ld_lat_pkts[p] == 0) continue;
      $display("port %0d: %0d AxC packets, worst latency %0d cycles after the last ingress beat (%s), bound %0d, %0d missed",
               p, ld_lat_pkts[p], ld_lat_worst[p], ld_lat_worst_at[p], ld_lat_bound[p], ld_lat_missed[p]);
      $display("port %0d: worst margin %0d cycles against the packet fill time plus %0d", p, ld_lat_fill_margin[p],
               LD_LAT_TARGET);
      if (ld_lat_pkts[p] == 0) fail($sformatf("port %0d: no AxC packet measured", p));
    end
  endfunction

  // Frames the guard let go at their maximum wait, for the latency analysis
  task automatic print_tx_held();
    for (int p = 0; p < 2; p++) begin
      bit [31:0] value;
      if (ld_lat_pkts[p] == 0) continue;
      port_counter(p, PEV_TX_HELD, value);
      $display("port %0d: TX_HELD %0d", p, value);
    end
  endtask

  task automatic ld_check_refusal(int refused_link);
    link_cfg others[$];
    bit [31:0] status;
    for (int l = 0; l <= refused_link; l++) begin
      int expect_code = commit_reason(cfg[l], ld_hfn[l], pos_of(ld_bfn[l], ld_hfn[l], 0) / 256, 0, 0, 0, 0, others);
      real margin = port_gap_margin(cfg[l], others);
      program_link(l);
      ld_commit(l, ld_bfn[l], ld_hfn[l], status);
      if (expect_code != 0 ? (!status[2] || status[7:4] != expect_code) : status[2]) begin
        fail($sformatf("link %0d: STATUS 0x%03x, the model predicts reason %0d", l, status, expect_code));
      end
      if (expect_code != 0 && ld_expect_refusal) begin
        $display("link %0d: refused with reason %0d at GUARD %0d as expected (port gap margin %0.1f cycles, free %0.1f, gaps need %0.1f)",
                 l, expect_code, mdl_guard, margin, gap_free, gap_need);
        if (expect_code != 11) fail($sformatf("link %0d: reason %0d, expected PORT_GAP", l, expect_code));
      end else if (expect_code != 0) begin
        fail($sformatf("link %0d: refused with reason %0d at GUARD %0d as the model predicts (port gap margin %0.1f cycles, free %0.1f, gaps need %0.1f), so no figure is measured",
                       l, expect_code, mdl_guard, margin, gap_free, gap_need), (expect_code == REF_PORT_GAP) ? ERR_PORT_GAP : ERR_CHECK);
      end
      others.push_back(cfg[l]);
    end
  endtask

  // Full-load commits with long control frames at three GUARD values, each
  // against the refusal the model predicts; no traffic runs
  task automatic test_load_gap();
    /*verilator no_inline_task*/
    int guards[3] = '{200, 230, 255};
    link_cfg others[$];
    bit accepted[4];
    int refused[4];
    bit [31:0] status;
    setup_full("long");
    global_setup();
    foreach (guards[g]) begin
      mdl_guard = guards[g];
      wr(R_GUARD, 32'(mdl_guard));
      for (int l = 0; l < 4; l++) begin
        int expect_code;
        real margin;
        if (accepted[l]) continue;
        others = {};
        for (int j = 0; j < 4; j++) if (accepted[j]) others.push_back(cfg[j]);
        cfg[l].alloc_rings();
        expect_code = commit_reason(cfg[l], ld_hfn[l], pos_of(ld_bfn[l], ld_hfn[l], 0) / 256, 0, 0, 0, 0, others);
        margin = port_gap_margin(cfg[l], others);
        if (g == 0) program_link(l);
        ld_commit(l, ld_bfn[l], ld_hfn[l], status);
        $display("GUARD %0d link %0d: STATUS 0x%03x, model reason %0d, port gap margin %0.1f cycles, free %0.1f, gaps need %0.1f",
                 mdl_guard, l, status, expect_code, margin, gap_free, gap_need);
        if (expect_code == 0) begin
          if (status[2]) fail($sformatf("GUARD %0d link %0d: refused with reason %0d, the model accepts", mdl_guard, l, status[7:4]));
          accepted[l] = !status[2];
        end else begin
          refused[l]++;
          if (!status[2] || status[7:4] != expect_code) begin
            fail($sformatf("GUARD %0d link %0d: STATUS 0x%03x, the model predicts reason %0d", mdl_guard, l, status, expect_code));
          end
        end
      end
    end
    for (int l = 0; l < 4; l++) expect_link_counter(l, 23, refused[l], "CMT_REFUSED");
    mdl_guard = 200;
  endtask

  // Every traffic test runs through this one sequence
  task automatic load_test(string kind);
    /*verilator no_inline_task*/
    longint span;
    longint live_bf[4];
    bit [3:0] running = 0;
    int fcm_words;
    case (kind)
      "rand": setup_rand();
      "burst": setup_burst();
      "segments": setup_segments();
      "cross_short": setup_cross();
      "example": setup_example("");
      "example_rule": setup_example("rule");
      "example_short": setup_example("short");
      "b40": setup_b40();
      "b40_draw": begin
        ld_b40_draw = 1;
        setup_rand();
      end
      default: setup_full(kind);
    endcase
    if (errors > 0) return;
    for (int l = 0; l < ld_links; l++) print_link(l);
    ld_lat_on = 1;
    ld_lat_plan();
    ld_jitter_roe_only = 1;
    loop_jitter = ld_hold ? 0 : imax(0, ld_jitter - LD_RX_WAIT);
    global_setup();

    // A configuration the model refuses is committed up to its first refusal,
    // which must come with the predicted reason, and nothing is measured
    begin
      int refused_link = ld_first_refusal();
      if (refused_link >= 0) begin
        ld_check_refusal(refused_link);
        return;
      end
      if (ld_expect_refusal) begin
        fail("every commit accepted, the port gap check predicts a refusal");
        return;
      end
    end
    for (int l = 0; l < ld_links; l++) configure_link(l, ld_bfn[l], ld_hfn[l]);
    expect_egress_running(4'h0);
    for (int l = 0; l < ld_links; l++) begin
      live_bf[l] = ingress_bf_count[l] + longint'(ld_phase_hf[0]) * 256;
      start_framer(l, ld_bfn[l], ld_hfn[l]);
    end

    // Live after one hyperframe, then slow and fast C&M and the network impairments
    run_hyperframes(0, ld_phase_hf[0]);
    ld_rate_from = longint'(cycle) + 4000;
    for (int l = 0; l < ld_links; l++) begin
      // A framer can make its last basic frame before the live hyperframe a
      // cycle after link 0 does, so each link waits for its own and no slow
      // C&M frame starts before its link is live
      while (ingress_bf_count[l] < live_bf[l]) @(posedge clk);
      scm_enable[l] = cfg[l].flow_en[34];
      if (kind == "rand" || kind == "b40_draw") ld_queue_scm(l, 2);

      // The guard can hold a fast C&M frame while the next ones queue behind
      // it, and the port then sends them back to back. Random frames of a
      // link are therefore sized to fit the 256 words of the FIFO toward the
      // framer together, so that none counts FCO_OVERFLOW.
      fcm_words = 256;
      for (int i = 0; i < ld_fcm_frames[l]; i++) begin
        int most = imin(ld_fcm_max, cfg[l].fcm_burst - 4);
        int size;
        if (kind == "rand") most = imin(most, (fcm_words - 8 * (ld_fcm_frames[l] - 1 - i)) * 8 - 4);
        size = (ld_fcm_bytes > 0) ? ld_fcm_bytes : $urandom_range(60, most);
        fcm_words -= (imax(size, 60) + 4 + 7) / 8;
        fcm_send(l, 48'h02_BB_00_00_00_01, cfg[l].fsa, size);
      end
    end
    if (ld_impair) begin
      ld_loss_permille = 8;
      ld_dup_permille = 8;
      ld_impair_on = 1;
    end
    if (ld_hold) begin
      ld_hold_from = longint'(cycle);
      ld_hold_until = ld_hold_from + ld_jitter;
      ld_hold_on = 1;
    end
    run_hyperframes(0, ld_phase_hf[1]);
    ld_impair_on = 0;
    for (int l = 0; l < ld_links; l++) scm_enable[l] = 0;
    run_hyperframes(0, ld_phase_hf[2]);
    ld_rate_to = longint'(cycle);
    span = ld_rate_to - ld_rate_from;
    run_hyperframes(0, ld_phase_hf[3]);
    freeze_far_end();

    if (ld_figures) print_figures(span);
    if (loop_jitter > 0) begin
      for (int p = 0; p < 2; p++) begin
        $display("port %0d: longest wait of a frame for the receive line %0d cycles", p, rx_wait_max[p]);
        if (rx_wait_max[p] > LD_RX_WAIT) begin
          fail($sformatf("port %0d: a frame waited %0d cycles for the receive line, above the %0d left to it",
                         p, rx_wait_max[p], LD_RX_WAIT));
        end
      end
    end
    print_latency();
    if (ld_lat_on) print_tx_held();
    for (int l = 0; l < ld_links; l++) begin
      check_load_link(l, ld_min_compared, ld_fcm_frames[l]);
      running[l] = 1;
    end
    check_load_ports();
    expect_egress_running(running);
  endtask

  function automatic void ld_m1_latency();
    ld_links = 1;
    ld_guard_by_rule();
    ld_lat_on = 1;
    ld_lat_plan();
  endfunction

  // METHOD 1 BLOCKS OVER SEVERAL HYPERFRAMES
  // Blocks of 2^9 to 2^15 basic frames on one link, with N_st inside one
  // basic frame and over several. The run passes nine block ends at k 9 and
  // one at k 12, and no hyperframe end that is not a block end may be stuffed.
  task automatic test_load_m1_blocks();
    /*verilator no_inline_task*/
    int nc[8] = '{15, 16, 24, 12, 20, 8, 30, 16};
    int klog2[8] = '{9, 9, 12, 12, 15, 15, 9, 8};
    int nst[8] = '{7, 40, 13, 100, 5, 31, 30, 3};
    int phase[8] = '{0, 5, 0, 3, 0, 0, 1, 0};
    int first = 0;
    bf_period_milli = 40000;
    cfg[0].cwb = 2;
    cfg[0].beat_bytes = 4;
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(32);
    for (int c = 0; c < 8; c++) begin
      axc_flow(0, c, nc[c], first, phase[c], c % 2, c + 1);
      cfg[0].axc_blk_log2[c] = klog2[c];
      cfg[0].axc_nst[c] = nst[c];
      first += nc[c];
    end
    ld_m1_latency();
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 20);
    freeze_far_end();
    print_latency();
    check_link(0, 16 * 256);
    for (int c = 0; c < 8; c++) check_flow_counters(0, c, phase[c]);
  endtask

  // METHOD 1 BLOCK ENDS AT K 13 AND 15
  // One link starts at HFN 140 and runs a few hyperframes past the first end
  // of its 2^k blocks, so that block spans the BFN step. The stuffing of the
  // shorter and longer blocks beside it must fall only on their own ends.
  task automatic test_load_m1_end(int k);
    /*verilator no_inline_task*/
    int nc[8] = '{15, 16, 24, 12, 20, 8, 30, 16};
    int klog2_13[8] = '{13, 13, 13, 13, 12, 14, 13, 15};
    int klog2_15[8] = '{15, 15, 15, 15, 14, 13, 15, 12};
    int nst[8] = '{7, 40, 4000, 4095, 100, 31, 30, 3};
    int phase[8] = '{0, 5, 0, 3, 0, 0, 1, 0};
    int first = 0;
    int hyperframes = (1 << (k - 8)) + 4;
    longint block_end;
    if (k != 13 && k != 15) begin
      fail($sformatf("no method 1 block end test at k %0d", k));
      return;
    end
    bf_period_milli = 40000;
    watchdog_cycles = longint'(hyperframes + 2) * HF_BF * bf_period_milli / 1000 + 400_000;
    cfg[0].cwb = 2;
    cfg[0].beat_bytes = 4;
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(32);
    for (int c = 0; c < 8; c++) begin
      axc_flow(0, c, nc[c], first, phase[c], c % 2, c + 1);
      cfg[0].axc_blk_log2[c] = (k == 13) ? klog2_13[c] : klog2_15[c];
      cfg[0].axc_nst[c] = nst[c];
      first += nc[c];
    end
    ld_m1_latency();
    global_setup();
    start_link(0, 0, 140);
    block_end = (grid_origin[0] + (longint'(1) << k)) % POS_MOD;
    $display("link 0: first block end at k %0d before BFN %0d HFN %0d", k, block_end / 38400,
             (block_end / 256) % 150);
    run_hyperframes(0, hyperframes);
    freeze_far_end();
    print_latency();

    // Every egress basic frame from the origin to past the block end compared
    $display("link 0: egress from position %0d to %0d, %0d basic frames compared", eg_first_pos[0], eg_pos[0],
             eg_compared[0]);
    if (eg_first_pos[0] > block_end - 512 || eg_pos[0] < block_end + 256) begin
      fail($sformatf("link 0: egress from %0d to %0d does not span the block end at %0d", eg_first_pos[0], eg_pos[0],
                     block_end));
    end
    if (eg_compared[0] != eg_pos[0] - eg_first_pos[0]) begin
      fail($sformatf("link 0: %0d egress basic frames compared of %0d played", eg_compared[0],
                     eg_pos[0] - eg_first_pos[0]));
    end
    check_link(0, (hyperframes - 2) * HF_BF);
    for (int c = 0; c < 8; c++) check_flow_counters(0, c, phase[c]);
  endtask

  task automatic run_test_load(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "load_rand": load_test("rand");
      "load_refuse": test_load_refuse();
      "load_gap": test_load_gap();
      "load_full": load_test("");
      "load_full_cross": load_test("cross");
      "load_full_long": load_test("long");
      "load_jitter": load_test("jitter");
      "load_burst": load_test("burst");
      "load_segments": load_test("segments");
      "load_cross": load_test("cross_short");
      "load_b40": load_test("b40");
      "load_b40_draw": load_test("b40_draw");
      "load_m1_blocks": test_load_m1_blocks();
      "load_m1_k13": test_load_m1_end(13);
      "load_m1_k15": test_load_m1_end(15);
      "load_example_n10": load_test("example");
      "load_example_n10_rule": load_test("example_rule");
      "load_example_n10_short": load_test("example_short");
      default: found = 0;
    endcase
  endtask
