  // ETHERNET MAC: capture TX, check FCS, loop back to RX
  typedef struct {
    byte unsigned data[$];
    longint       due;
    bit           tuser;     // rx_tuser on the last beat
  } eth_frame_t;

  typedef enum int {IMP_DROP, IMP_DUP, IMP_DELAY, IMP_DUP_LATE, IMP_FLIP_S, IMP_EARLY_COPY, IMP_LATE_COPY,
                    IMP_LOSE_LATE} impair_t;

  typedef struct {
    int      flow_id;
    int      seq;
    impair_t action;
    int      extra;     // added delay in cycles
  } impair_rule_t;

  eth_frame_t   tx_cur[2];
  eth_frame_t   loop_q[2][$];
  impair_rule_t rules[$];
  int           loop_delay = 200;
  int           loop_jitter = 0;       // uniform extra delay, cycles
  int           loss_permille = 0;
  int           dup_permille = 0;
  int           loop_dropped[2];
  int           loop_duplicated[2];
  int           tx_frames[2];
  int           tx_aborts[2];
  int           tx_beats[2];
  int           pcap_fd[2];
  int           ready_pct[2] = '{100, 100};
  longint       tx_bytes[2];
  int           rx_frames_in[2];
  longint       rx_wait_max[2];        // longest wait of a due frame for its receive line
  longint       rx_bytes_in[2];
  bit           mark_gone_on_drop = 0;   // a dropped AxC packet is expected as zeros at egress

  // Line-rate pacing of both directions. Credit is kept in 1/23 bit, so that 25 Gb/s at 575 MHz
  // is exactly 1000 units per cycle. Clear line_rate (or pass +MAC_BEAT_RATE) for a port that
  // takes and delivers a beat in every cycle.
  localparam int LINE_UNITS_PER_BIT = 23;
  localparam int LINE_UNITS_PER_CYCLE = 1000;
  localparam int LINE_WIRE_BYTES = 20;          // preamble and inter-frame gap
  localparam int LINE_TX_CREDIT_MAX = 64 * LINE_UNITS_PER_BIT;
  bit           line_rate = 1;
  int           tx_credit[2];
  int           rx_credit[2];

  initial begin
    if ($test$plusargs("MAC_BEAT_RATE")) line_rate = 0;
  end

  function automatic int line_units(int bytes);
    return bytes * 8 * LINE_UNITS_PER_BIT;
  endfunction

  // Port failure injection
  int           fail_mode[2];          // 1 link down mid-frame, 2 stall mid-frame, 3 stall on the last beat
                                       // 4 link down on the first beat, 5 link down on a held last beat
                                       // 6 link down in the middle of a fast C&M frame
  int           stall_cycles[2];
  longint       stall_until[2];
  longint       fail_cycle[2];

  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      bit stalled;
      int shown;
      stalled = longint'(cycle) < stall_until[p];
      shown = tx_beats[p];
      if (tx_tvalid[p] && tx_tready[p]) begin
        for (int j = 0; j < 8; j++) begin
          if (tx_tkeep[8*p+j]) tx_cur[p].data.push_back(tx_tdata[64*p+8*j+:8]);
        end
        tx_beats[p]++;
        if (tx_tlast[p]) begin
          if (tx_tuser[p]) begin
            tx_aborts[p]++;
            if (tx_tkeep[8*p+:8] != 8'h01 || tx_tdata[64*p+:64] != 0) fail($sformatf("port %0d closing beat not empty", p));
          end else mac_frame_done(p);
          tx_cur[p].data.delete();
          tx_beats[p] = 0;
        end
      end

      // Failure triggers look at the beat shown in this cycle
      if (fail_mode[p] != 0 && tx_tvalid[p]) begin
        bit mid;
        bit first_beat;
        bit fcm_mid;
        // Trigger early in the frame, because a link-down failure lands two beats later and must find the frame open
        mid = tx_beats[p] == 2 && !tx_tlast[p];
        first_beat = shown == 0 && !tx_tlast[p];
        fcm_mid = mid && tx_cur[p].data.size() >= 6 && tx_cur[p].data[0] == 8'h02 && tx_cur[p].data[1] == 8'hBB;
        if ((fail_mode[p] == 1 && mid) || (fail_mode[p] == 2 && mid) || (fail_mode[p] == 3 && tx_tlast[p] && !tx_tready[p]) ||
            (fail_mode[p] == 4 && first_beat) || (fail_mode[p] == 5 && tx_tlast[p] && !tx_tready[p]) ||
            (fail_mode[p] == 6 && fcm_mid)) begin
          $display("port %0d: failure %0d injected at beat %0d", p, fail_mode[p], tx_beats[p]);
          fail_cycle[p] = longint'(cycle);
          if (fail_mode[p] == 5) begin
            // Keep the last beat held until the port has declared the failure
            eth_link_up[p] <= 1'b0;
            stall_until[p] = longint'(cycle) + 4;
            stalled = 1;
          end else if (fail_mode[p] == 1 || fail_mode[p] >= 4) eth_link_up[p] <= 1'b0;
          else begin
            stall_until[p] = longint'(cycle) + stall_cycles[p];
            stalled = 1;
          end
          fail_mode[p] = 0;
        end
      end

      // Transmit credit
      if (tx_tvalid[p] && tx_tready[p]) begin
        tx_credit[p] -= line_units($countones(tx_tkeep[8*p+:8]));
        if (tx_tlast[p]) tx_credit[p] -= line_units(LINE_WIRE_BYTES);
      end
      tx_credit[p] += LINE_UNITS_PER_CYCLE;
      if (tx_credit[p] > LINE_TX_CREDIT_MAX) tx_credit[p] = LINE_TX_CREDIT_MAX;

      tx_tready[p] <= !stalled && ($urandom_range(1, 100) <= ready_pct[p]) && (!line_rate || tx_credit[p] >= 0);
    end
  end

  function automatic void mac_frame_done(int p);
    byte unsigned body[$];
    int n = tx_cur[p].data.size();
    bit [31:0] fcs;
    tx_frames[p]++;
    tx_bytes[p] += n;
    if (n < 64) begin
      fail($sformatf("port %0d frame of %0d bytes", p, n));
      return;
    end
    for (int i = 0; i < n - 4; i++) body.push_back(tx_cur[p].data[i]);
    fcs = {tx_cur[p].data[n-1], tx_cur[p].data[n-2], tx_cur[p].data[n-3], tx_cur[p].data[n-4]};
    if (crc32(body) != fcs) fail($sformatf("port %0d frame FCS %08x expected %08x", p, fcs, crc32(body)));
    pcap_record(p, tx_cur[p].data);
    model_tx(p, body);
    loop_frame(p, tx_cur[p].data);
  endfunction

  // LOOP-BACK PATH
  function automatic void loop_frame(int p, byte unsigned data[$]);
    eth_frame_t f;
    int copies = 1;
    int extra = (loop_jitter > 0) ? $urandom_range(0, loop_jitter) : 0;
    int flow_id = -1;
    int seq = -1;
    int dup_extra = -1;   // delay of the second copy for IMP_DUP_LATE
    int to_port = p;
    if (data.size() >= 24 && {data[12], data[13]} == 16'(cfg[0].etype)) begin
      flow_id = data[15] & 8'h3F;
      seq = {data[16] & 8'h7F, data[17], data[18], data[19]};
    end
    rx_err_hook(p, data, flow_id, seq);
    foreach (rules[i]) begin
      if (rules[i].flow_id == flow_id && rules[i].seq == seq) begin
        $display("port %0d: %s flow_id %0d sequence %0d", p, rules[i].action.name(), flow_id, seq);
        case (rules[i].action)
          IMP_DROP: begin
            copies = 0;
            if (mark_gone_on_drop) mark_gone(data);
          end
          IMP_DUP: copies = 2;
          IMP_DELAY: extra += rules[i].extra;
          IMP_DUP_LATE: begin
            copies = 2;
            dup_extra = rules[i].extra;
          end
          IMP_FLIP_S: begin
            data[15] ^= 8'h80;
            refresh_fcs(data);
          end
          IMP_EARLY_COPY, IMP_LATE_COPY: begin
            eth_frame_t c;
            c.data = data;
            c.data[20] = 8'((c.data[20] + ((rules[i].action == IMP_EARLY_COPY) ? 1 : 149)) % 150);
            refresh_fcs(c.data);
            c.due = longint'(cycle) + loop_delay + 20;
            loop_insert(p, c);
          end
          IMP_LOSE_LATE: begin
            extra += rules[i].extra;
            mark_gone(data);
          end
        endcase
      end
    end
    if (loss_permille > 0 && $urandom_range(0, 999) < loss_permille) copies = 0;
    if (dup_permille > 0 && $urandom_range(0, 999) < dup_permille) copies++;
    load_impair(p, data, copies, extra, to_port);
    if (copies == 0) begin
      loop_dropped[p]++;
      note_dropped(data);
    end
    if (copies > 1) loop_duplicated[p]++;
    f.data = data;
    for (int c = 0; c < copies; c++) begin
      int at = loop_q[to_port].size();
      f.due = longint'(cycle) + loop_delay + extra + ((c > 0 && dup_extra >= 0) ? dup_extra : 40 * c);
      while (at > 0 && loop_q[to_port][at-1].due > f.due) at--;
      loop_q[to_port].insert(at, f);
    end
  endfunction

  function automatic void note_dropped(byte unsigned d[$]);
    int l = roe_link(d);
    int f;
    longint p;
    if (l < 0 || d.size() < 25 || d[14][5:0] != 0) return;
    f = local_flow(l, d[15] & 8'h3F);
    if (f != 32 && f != 33) return;
    p = d[16][7] ? longint'({d[16] & 8'h7F, d[17], d[18], d[19]}) : source_pos(l, d[20], 0);
    if (p >= 0) ctrl_dropped[l][((p / 256) * 8 + d[21]) * 2 + f - 32] = 1;
  endfunction

  function automatic void loop_insert(int p, eth_frame_t f);
    int at = loop_q[p].size();
    while (at > 0 && loop_q[p][at-1].due > f.due) at--;
    loop_q[p].insert(at, f);
  endfunction

  // FCS over the frame without its last four bytes
  function automatic void refresh_fcs(ref byte unsigned data[$]);
    byte unsigned body[$];
    bit [31:0] fcs;
    for (int i = 0; i < data.size() - 4; i++) body.push_back(data[i]);
    fcs = crc32(body);
    for (int i = 0; i < 4; i++) data[data.size()-4+i] = fcs[8*i+:8];
  endfunction

  // Basic frames of a T=0 AxC packet that will be played as zeros
  function automatic void mark_gone(byte unsigned data[$]);
    int l = roe_link(data);
    int f;
    longint p;
    if (l < 0 || data[14][5:0] != cfg[l].axc_pt || data[16][7]) return;
    f = local_flow(l, data[15] & 8'h3F);
    if (f < 0 || f >= 32) return;
    p = source_pos(l, data[20], data[21]);
    if (p < 0) return;
    for (int k = 0; k < cfg[l].nbf; k++) axc_gone[l][((p + k) % POS_MOD) * 32 + f] = 1;
  endfunction

  // RX side: frames from the loop queue, one beat per cycle
  eth_frame_t rx_cur[2];
  int         rx_idx[2];
  bit         rx_busy[2];
  bit         rx_hold;   // freezes the far end before counters are read

  // Malformed frames injected ahead of the loop queue
  typedef enum int {RXE_NONE, RXE_FCS, RXE_TUSER, RXE_RUNT, RXE_LONG, RXE_ETYPE, RXE_DA, RXE_FLOW_ID, RXE_VER,
                    RXE_PKT_TYPE, RXE_LENGTH, RXE_KEEP_ZERO, RXE_KEEP_HOLE} rx_err_t;
  eth_frame_t rx_err_q[2][$];
  rx_err_t    rx_err_kind_q[2][$];
  rx_err_t    rx_cur_err[2];
  int         rx_beat[2];
  bit         rx_tail[2];         // empty closing beat still to send
  rx_err_t    rx_err_plan[$];     // corruptions still to apply, one per chosen frame
  int         rx_err_flow_id = -1;
  int         rx_err_every = 4;
  int         rx_err_done[13];

  function automatic void put_fcs(ref byte unsigned d[$]);
    byte unsigned body[$];
    bit [31:0] fcs;
    for (int i = 0; i < d.size() - 4; i++) body.push_back(d[i]);
    fcs = crc32(body);
    for (int b = 0; b < 4; b++) d[d.size()-4+b] = fcs[8*b+:8];
  endfunction

  // A corrupted copy of a good frame goes just ahead of it
  function automatic void rx_err_hook(int p, byte unsigned data[$], int flow_id, int seq);
    eth_frame_t bad;
    rx_err_t kind;
    if (rx_err_plan.size() == 0 || flow_id != rx_err_flow_id || seq % rx_err_every != 0) return;
    kind = rx_err_plan.pop_front();
    bad.data = data;
    case (kind)
      RXE_FCS: bad.data[bad.data.size()-1] ^= 8'h5A;
      RXE_RUNT: begin
        while (bad.data.size() > 40) void'(bad.data.pop_back());
        put_fcs(bad.data);
      end
      RXE_LONG: begin
        while (bad.data.size() < 1540) bad.data.insert(bad.data.size() - 4, 8'($urandom));
        put_fcs(bad.data);
      end
      RXE_ETYPE: begin
        bad.data[12] = 8'h88;
        bad.data[13] = 8'hB6;
        put_fcs(bad.data);
      end
      RXE_DA: begin
        bad.data[5] ^= 8'h40;
        put_fcs(bad.data);
      end
      RXE_FLOW_ID: begin
        bad.data[15] = (bad.data[15] & 8'hC0) | 8'd61;
        put_fcs(bad.data);
      end
      RXE_VER: begin
        bad.data[14] = bad.data[14] | 8'h40;
        put_fcs(bad.data);
      end
      RXE_PKT_TYPE: begin
        bad.data[14] = (bad.data[14] & 8'hC0) | 8'h07;
        put_fcs(bad.data);
      end
      RXE_LENGTH: begin
        for (int i = 0; i < 8; i++) bad.data.delete(24);
        put_fcs(bad.data);
      end
      default: ;
    endcase
    bad.due = longint'(cycle) + loop_delay - 1;
    rx_err_q[p].push_back(bad);
    rx_err_kind_q[p].push_back(kind);
    rx_err_done[int'(kind)]++;
    $display("port %0d: %s copy of flow_id %0d sequence %0d", p, kind.name(), flow_id, seq);
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      bit rx_line_free;

      // Receive credit never builds up while the line is idle, so a frame starts at most once its
      // predecessor and the gap would have left a 25 Gb/s line
      rx_credit[p] += LINE_UNITS_PER_CYCLE;
      if (rx_credit[p] > 0) rx_credit[p] = 0;
      rx_line_free = !line_rate || rx_credit[p] >= 0;

      rx_tvalid[p] <= 1'b0;
      rx_tlast[p] <= 1'b0;
      rx_tuser[p] <= 1'b0;
      if (rx_tail[p] && rx_tready[p]) begin
        rx_tdata[64*p+:64] <= '0;
        rx_tkeep[8*p+:8] <= 8'h00;
        rx_tvalid[p] <= 1'b1;
        rx_tlast[p] <= 1'b1;
        rx_tail[p] = 0;
      end else if (!rx_busy[p] && !rx_hold && rx_line_free && rx_err_q[p].size() > 0 &&
                   rx_err_q[p][0].due <= longint'(cycle)) begin
        rx_cur[p] = rx_err_q[p].pop_front();
        rx_credit[p] -= line_units(rx_cur[p].data.size() + LINE_WIRE_BYTES);
        rx_cur_err[p] = rx_err_kind_q[p].pop_front();
        rx_idx[p] = 0;
        rx_beat[p] = 0;
        rx_busy[p] = 1;
      end else if (!rx_busy[p] && !rx_hold && rx_line_free && loop_q[p].size() > 0 &&
                   loop_q[p][0].due <= longint'(cycle)) begin
        rx_cur[p] = loop_q[p].pop_front();
        if (longint'(cycle) - rx_cur[p].due > rx_wait_max[p]) rx_wait_max[p] = longint'(cycle) - rx_cur[p].due;
        rx_credit[p] -= line_units(rx_cur[p].data.size() + LINE_WIRE_BYTES);
        rx_cur_err[p] = RXE_NONE;
        rx_idx[p] = 0;
        rx_beat[p] = 0;
        rx_busy[p] = 1;
        rx_frames_in[p]++;
        rx_bytes_in[p] += rx_cur[p].data.size();
        model_rx(p, rx_cur[p].data);
      end
      if (rx_busy[p] && rx_tready[p] && !rx_tail[p]) begin
        bit [63:0] data;
        bit [7:0] keep;
        data = '0;
        keep = '0;
        for (int j = 0; j < 8; j++) begin
          if (rx_idx[p] < rx_cur[p].data.size()) begin
            data[8*j+:8] = rx_cur[p].data[rx_idx[p]];
            keep[j] = 1'b1;
            rx_idx[p]++;
          end
        end
        rx_tdata[64*p+:64] <= data;
        rx_tkeep[8*p+:8] <= keep;
        rx_tvalid[p] <= 1'b1;
        if (rx_cur_err[p] == RXE_TUSER && rx_beat[p] == 2) rx_tuser[p] <= 1'b1;
        rx_beat[p]++;
        if (rx_idx[p] >= rx_cur[p].data.size()) begin
          if (rx_cur_err[p] == RXE_KEEP_HOLE) rx_tkeep[8*p+:8] <= keep & 8'hFD;
          if (rx_cur_err[p] == RXE_KEEP_ZERO) begin
            rx_tail[p] = 1;
          end else begin
            rx_tlast[p] <= 1'b1;
            if (rx_cur[p].tuser) rx_tuser[p] <= 1'b1;
          end
          rx_busy[p] = 0;
        end
      end
    end
  end

  function automatic void loop_flush();
    for (int p = 0; p < 2; p++) begin
      loop_q[p].delete();
      rx_err_q[p].delete();
      rx_err_kind_q[p].delete();
      rx_tail[p] = 0;
      rx_busy[p] = 0;
      tx_cur[p].data.delete();
      tx_beats[p] = 0;
      tx_credit[p] = 0;
      rx_credit[p] = 0;
    end
  endfunction

  // PCAP CAPTURE, nanosecond timestamps
  task automatic pcap_open(int p);
    string path;
    string dir;
    string stem;
    int    seed;
    if (!$value$plusargs("PCAP_DIR=%s", dir)) dir = ".";

    // Seeded runs of one test can share a folder, and runs of one test with
    // other settings name their captures with PCAP_STEM
    stem = test_name;
    if ($value$plusargs("SEED=%d", seed)) stem = $sformatf("%s_s%0d", test_name, seed);
    void'($value$plusargs("PCAP_STEM=%s", stem));
    path = $sformatf("%s/%s_port%0d.pcap", dir, stem, p);
    pcap_fd[p] = $fopen(path, "wb");
    pcap_word(p, 32'hA1B23C4D);
    pcap_half(p, 16'd2);
    pcap_half(p, 16'd4);
    pcap_word(p, 0);
    pcap_word(p, 0);
    pcap_word(p, 65535);
    pcap_word(p, 1);
  endtask

  function automatic void pcap_byte(int p, bit [7:0] value);
    $fwrite(pcap_fd[p], "%c", value);
  endfunction

  function automatic void pcap_half(int p, bit [15:0] value);
    pcap_byte(p, value[7:0]);
    pcap_byte(p, value[15:8]);
  endfunction

  function automatic void pcap_word(int p, bit [31:0] value);
    pcap_half(p, value[15:0]);
    pcap_half(p, value[31:16]);
  endfunction

  function automatic void pcap_record(int p, byte unsigned data[$]);
    longint unsigned ps = longint'(cycle) * CLK_PS;
    if (pcap_fd[p] == 0) return;
    pcap_word(p, 32'(ps / 64'd1_000_000_000_000));
    pcap_word(p, 32'((ps / 64'd1000) % 64'd1_000_000_000));
    pcap_word(p, data.size());
    pcap_word(p, data.size());
    foreach (data[i]) pcap_byte(p, data[i]);
  endfunction
