  // REFERENCE MODEL OF THE SENT FRAMES
  longint mdl_seq_next[4][36];
  longint mdl_pos_next[4][36];
  int     mdl_pkts[4][36];
  int     mdl_seq_gaps[4][36];
  bit     allow_seq_gaps = 0;
  bit     allow_gaps_link[4];
  longint mdl_seq_skipped[4][36];   // sequence numbers missing on the wire
  bit     mdl_new_side[4][36];      // last packet of the flow was under cfg_new
  int     scm_idx[4];
  int     scm_off[4];
  bit     scm_sync_lost[4];
  bit     scm_in_faulty[4];    // segments belong to a faulty directed frame
  frame_t scm_faulty_body[4];
  longint scm_rx_seq[4][$];    // slow C&M sequence numbers in arrival order
  int     fcm_tx_idx[4];
  int     fcm_tx_skipped[4];   // expected fast C&M frames that never reached the wire
  int     fcm_tx_seen[4];
  int     mdl_frames;
  int     mdl_e_set[4];        // AxC and control packets seen with E set

  // Expected sequence accounting at the far end, in arrival order
  longint rx_high[4][36];
  int     rx_pkts[4][36];
  int     exp_gap[4][36];
  int     exp_ooo[4][36];
  int     rx_all_pkts[4][36];   // classified arrivals, T=1 included
  longint mdl_first_pos[4][36];
  longint mdl_watch_from[4] = '{-1, -1, -1, -1};   // position from which the first AxC packet of each flow is kept
  longint mdl_watch_first[4][32];
  longint mdl_watch_prior[4][32];   // position the flow expected next when that packet came, -1 for none

  function automatic void model_reset(int l);
    for (int f = 0; f < 36; f++) begin
      mdl_seq_next[l][f] = -1;
      mdl_pos_next[l][f] = -1;
      mdl_pkts[l][f] = 0;
      mdl_seq_gaps[l][f] = 0;
      rx_high[l][f] = -1;
      rx_pkts[l][f] = 0;
      exp_gap[l][f] = 0;
      exp_ooo[l][f] = 0;
      rx_all_pkts[l][f] = 0;
      mdl_first_pos[l][f] = -1;
    end
    for (int k = 0; k < 2; k++) begin
      mdl_ctrl_open[l][k] = 0;
      mdl_ctrl_cut[l][k] = 0;
    end
    for (int f = 0; f < 32; f++) begin
      mdl_open_pos[l][f] = -1;
      mdl_old_end[l][f] = -1;
      mdl_new_first[l][f] = -1;
      mdl_kept[l][f] = 0;
      mdl_discards[l][f] = 0;
      mdl_kept_open[l][f] = 0;
      mdl_bank_lost[l][f] = 0;
    end
    grid_origin[l] = -1;
  endfunction

  // AXC PACKETS OPEN AT A BANK CHANGE
  // A commit that keeps N_bf keeps the origin of the grid and of the method 1
  // blocks, and a container whose words are equal in both banks goes on as if
  // there were no commit. The packet of any other container that holds basic
  // frames on both sides of the activation hyperframe h is discarded at the
  // mapper but uses its sequence number. Its basic frames before h play as
  // zeros, and so do those of h ahead of its first boundary in the new bank.
  longint mdl_open_pos[4][32];    // first basic frame of the discarded packet, -1 for none
  longint mdl_old_end[4][32];     // position after the last packet of the old bank
  longint mdl_new_first[4][32];   // first packet of a changed container in the new bank
  bit     mdl_kept[4][32];        // container kept by the pending commit
  int     mdl_discards[4][32];
  int     mdl_kept_open[4][32];   // packets of kept containers that run across h
  int     mdl_bank_lost[4][32];   // positions played as zeros at bank changes
  longint mdl_bank_hf[4] = '{-1, -1, -1, -1};

  function automatic bit commit_keeps_origin(link_cfg old_bank, link_cfg new_bank, longint origin);
    return origin >= 0 && old_bank.ing_en && new_bank.ing_en && old_bank.nbf == new_bank.nbf;
  endfunction

  function automatic bit commit_keeps_container(link_cfg old_bank, link_cfg new_bank, int f);
    if (!old_bank.axc_en[f] || !new_bank.axc_en[f]) return 0;
    if (old_bank.axc_first[f] != new_bank.axc_first[f] || old_bank.axc_nc[f] != new_bank.axc_nc[f]) return 0;
    if (old_bank.axc_phase[f] != new_bank.axc_phase[f] || old_bank.axc_m3[f] != new_bank.axc_m3[f]) return 0;
    if (old_bank.axc_blk_log2[f] != new_bank.axc_blk_log2[f] || old_bank.axc_nst[f] != new_bank.axc_nst[f]) return 0;
    return old_bank.axc_m3_bits[f] == new_bank.axc_m3_bits[f];
  endfunction

  // The far end writes a kept packet across h whole only with the same ring
  function automatic bit commit_keeps_ring(link_cfg old_bank, link_cfg new_bank, int f);
    return old_bank.flow_en[f] == new_bank.flow_en[f] && old_bank.axc_nc[f] == new_bank.axc_nc[f] &&
           old_bank.ring_base[f] == new_bank.ring_base[f] && old_bank.win == new_bank.win;
  endfunction

  // Basic frames from X=0 of h up to the first boundary of a container in the new bank
  function automatic int bank_lead(link_cfg new_bank, longint origin, longint start, int f);
    longint rel = (start - origin + POS_MOD) % POS_MOD;
    return int'((new_bank.axc_phase[f] - rel % new_bank.nbf + new_bank.nbf) % new_bank.nbf);
  endfunction

  function automatic void model_bank_change(int l);
    longint start = longint'(cfg_switch_hf[l]) * 256;
    bit keep_origin = commit_keeps_origin(cfg[l], cfg_new[l], grid_origin[l]);

    // The tests give X=0 of h as the new origin, which holds only when N_bf changes or ingress starts
    if (keep_origin) grid_origin_new[l] = grid_origin[l];
    for (int f = 0; f < 32; f++) begin
      longint rel;
      int open;
      int lead;
      mdl_open_pos[l][f] = -1;
      mdl_old_end[l][f] = -1;
      mdl_new_first[l][f] = -1;
      mdl_kept[l][f] = keep_origin && commit_keeps_container(cfg[l], cfg_new[l], f);
      open = 0;
      if (cfg[l].axc_en[f] && grid_origin[l] >= 0) begin
        rel = (start - grid_origin[l] - cfg[l].axc_phase[f] + 2 * POS_MOD) % POS_MOD;
        if (rel < POS_MOD / 2) open = int'(rel % cfg[l].nbf);
      end

      // Kept container, its packet across h sent whole
      if (mdl_kept[l][f]) begin
        if (open == 0) continue;
        mdl_kept_open[l][f]++;
        if (!commit_keeps_ring(cfg[l], cfg_new[l], f)) begin
          for (int k = 0; k < cfg[l].nbf - open; k++) axc_gone[l][((start + k) % POS_MOD) * 32 + f] = 1;
          mdl_bank_lost[l][f] += cfg[l].nbf - open;
        end
        $display("link %0d flow %0d: kept packet at HFN %0d X %0d runs across hyperframe %0d", l, f,
                 (start - open) / 256 % 150, (start - open) % 256, cfg_switch_hf[l]);
        continue;
      end

      // Changed container, first packet at its first new boundary
      if (cfg_new[l].axc_en[f]) begin
        lead = bank_lead(cfg_new[l], grid_origin_new[l], start, f);
        mdl_new_first[l][f] = (start + lead) % POS_MOD;
        mdl_bank_lost[l][f] += lead;
        for (int k = 0; k < lead; k++) axc_gone[l][((start + k) % POS_MOD) * 32 + f] = 1;
      end
      if (!cfg[l].axc_en[f] || grid_origin[l] < 0 || rel >= POS_MOD / 2) continue;
      mdl_old_end[l][f] = (start - open + POS_MOD) % POS_MOD;
      if (open == 0) continue;
      mdl_open_pos[l][f] = mdl_old_end[l][f];
      mdl_discards[l][f]++;
      mdl_bank_lost[l][f] += open;
      for (int k = 0; k < open; k++) axc_gone[l][((mdl_open_pos[l][f] + k) % POS_MOD) * 32 + f] = 1;
      $display("link %0d flow %0d: packet at HFN %0d X %0d open at hyperframe %0d, %0d basic frames before it", l, f,
               mdl_open_pos[l][f] / 256 % 150, mdl_open_pos[l][f] % 256, cfg_switch_hf[l], open);
    end
  endfunction

  // CONTROL PACKETS OPEN AT A BANK CHANGE
  // A VSD or Ctrl_AxC packet that starts before h and reaches it is written
  // whole when its flow keeps enable, K_hf, V, ring base and ring slots and
  // the link keeps L. Otherwise its hyperframes from h on play as zeros, and
  // each counts lost when the new bank reads the flow. The packet grid is
  // taken from the next packet the model expects on the wire.
  int mdl_ctrl_open[4][2];   // hyperframes before h of the packet open at h, 0 for none
  int mdl_ctrl_cut[4][2];    // hyperframes from h on left invalid at bank changes

  function automatic bit commit_keeps_ctrl(link_cfg old_bank, link_cfg new_bank, int f);
    return old_bank.flow_en[f] == new_bank.flow_en[f] && old_bank.khf[f] == new_bank.khf[f] &&
           old_bank.vbytes[f] == new_bank.vbytes[f] && old_bank.ring_base[f] == new_bank.ring_base[f] &&
           old_bank.ring_hf[f] == new_bank.ring_hf[f] && old_bank.lag == new_bank.lag;
  endfunction

  function automatic void model_ctrl_bank_change(int l);
    longint h = cfg_switch_hf[l];
    for (int f = 32; f < 34; f++) begin
      link_cfg c = cfg[l];
      link_cfg n = cfg_new[l];
      int k = f - 32;
      int open;
      int rest;
      bit counted;
      mdl_ctrl_open[l][k] = 0;
      if (!c.flow_en[f] || c.khf[f] < 2 || c.vbytes[f] == 0 || c.vbytes[f] > 1500 || mdl_pos_next[l][f] < 0) continue;
      open = int'(((h - mdl_pos_next[l][f] / 256) % HF_MOD + HF_MOD) % HF_MOD % c.khf[f]);
      if (open == 0) continue;
      mdl_ctrl_open[l][k] = open;
      rest = c.khf[f] - open;
      if (commit_keeps_ctrl(c, n, f)) begin
        $display("link %0d flow %0d: control packet from hyperframe %0d runs across hyperframe %0d and is kept", l, f,
                 h - open, h);
        continue;
      end
      counted = n.flow_en[f] && n.vbytes[f] > 0 && n.ring_hf[f] > 0 && n.class_bytes((f == 32) ? CLS_VSD : CLS_CTRL) > 0;
      for (int i = 0; i < rest; i++) ctrl_dropped[l][(((h + i) % HF_MOD) * 8) * 2 + k] = 1;
      if (counted) mdl_ctrl_cut[l][k] += rest;
      $display("link %0d flow %0d: control packet from hyperframe %0d runs across hyperframe %0d, %0d hyperframes from h on cut",
               l, f, h - open, h, rest);
    end
  endfunction

  always @(posedge clk) begin
    for (int l = 0; l < 4; l++) begin
      if (cfg_switch_hf[l] >= 0 && cfg_switch_hf[l] != mdl_bank_hf[l] && cfg_new[l] != null) begin
        model_bank_change(l);
        model_ctrl_bank_change(l);
      end
      mdl_bank_hf[l] = cfg_switch_hf[l];
    end
  end

  // Sequence numbers the first packet at or after h skips for a discarded packet
  function automatic int axc_open_skip(int l, int f, bit t_bit, longint ts, bit [31:0] ext);
    longint p;
    if (mdl_open_pos[l][f] < 0 || cfg_switch_hf[l] < 0) return 0;
    p = t_bit ? ts : source_pos(l, ext[31:24], ext[23:16]);
    if (p < 0 || !switched_at(l, p / 256)) return 0;
    mdl_open_pos[l][f] = -1;
    return 1;
  endfunction

  function automatic int local_flow(int l, int flow_id);
    for (int f = 0; f < 36; f++) if (cfg[l].flow_en[f] && cfg[l].flow_id[f] == flow_id) return f;
    if (cfg_new[l] != null) begin
      for (int f = 0; f < 36; f++) if (cfg_new[l].flow_en[f] && cfg_new[l].flow_id[f] == flow_id) return f;
    end
    return -1;
  endfunction

  function automatic bit [47:0] frame_mac(byte unsigned d[$], int at);
    bit [47:0] mac;
    for (int i = 0; i < 6; i++) mac[47-8*i-:8] = d[at+i];
    return mac;
  endfunction

  function automatic int roe_link(byte unsigned d[$]);
    if (d.size() < 24) return -1;
    for (int l = 0; l < 4; l++) begin
      if (frame_mac(d, 6) == cfg[l].lmac && {d[12], d[13]} == 16'(cfg[l].etype)) return l;
    end
    return -1;
  endfunction

  // Source BFN of a label, found as the one whose source basic frame exists
  function automatic longint source_pos(int l, int hfn, int x);
    int bfn = last_bfn_of_hfn[l][hfn];
    for (int k = 0; k < 3; k++) begin
      int b = (bfn + 4096 + ((k == 0) ? 0 : (k == 1) ? -1 : 1)) % 4096;
      if (src_bf[l].exists(pos_of(b, hfn, x))) return pos_of(b, hfn, x);
    end
    return -1;
  endfunction

  // Control word bytes of one class over a hyperframe, ascending X and Y
  // A segment only needs the bytes up to its end, given as need
  function automatic bit ctrl_bytes(int l, int cls, longint hf, ref byte unsigned bytes[$], input int need = -1);
    link_cfg c = cfg_at(l, hf % HF_MOD);
    for (int x = 0; x < 256; x++) begin
      longint p = (hf * 256 + x) % POS_MOD;
      if (need >= 0 && bytes.size() >= need) return 1;
      if (c.map_cls[x] != cls) continue;
      if (!src_bf[l].exists(p)) return 0;
      for (int y = c.map_y0[x]; y <= c.map_y1[x]; y++) bytes.push_back(src_bf[l][p][8*y+:8]);
    end
    return 1;
  endfunction

  function automatic void model_tx(int p, byte unsigned d[$]);
    int l = roe_link(d);
    int f;
    int flow_id;
    bit s_bit;
    bit e_bit;
    bit t_bit;
    longint seq_ts;
    bit [31:0] ext;
    int pad;
    int first;
    int skip = 0;
    byte unsigned payload[$];
    mdl_frames++;
    if (l < 0) begin
      model_fcm(p, d);
      return;
    end

    // Common header
    if (frame_mac(d, 0) != cfg[l].pmac) fail($sformatf("link %0d frame DA %012x", l, frame_mac(d, 0)));
    if (d[14][7:6] != 0) fail($sformatf("link %0d frame ver %0d", l, d[14][7:6]));
    s_bit = d[15][7];
    e_bit = d[15][6];
    flow_id = d[15] & 8'h3F;
    t_bit = d[16][7];
    seq_ts = {d[16] & 8'h7F, d[17], d[18], d[19]};
    ext = {d[20], d[21], d[22], d[23]};
    pad = ext[5:0];
    f = local_flow(l, flow_id);
    if (f < 0 || f == 35) begin
      fail($sformatf("link %0d frame with unknown flow_id %0d", l, flow_id));
      return;
    end
    if (d[14][5:0] != ((f < 32) ? cfg[l].axc_pt : 0)) fail($sformatf("link %0d flow %0d pkt_type 0x%02x", l, f, d[14][5:0]));
    if (t_bit != ((cfg[l].flow_en[f] || cfg_new[l] == null) ? cfg[l].flow_ts[f] : cfg_new[l].flow_ts[f])) begin
      fail($sformatf("link %0d flow %0d T=%0d", l, f, t_bit));
    end
    if (pad != 0 && d.size() != 60) fail($sformatf("link %0d flow %0d pad %0d in %0d bytes", l, f, pad, d.size()));
    first = (f < 32) ? 24 : 25;
    if (first + pad > d.size()) begin
      fail($sformatf("link %0d flow %0d pad %0d beyond the frame", l, f, pad));
      return;
    end
    for (int i = first; i < d.size() - pad; i++) payload.push_back(d[i]);
    for (int i = d.size() - pad; i < d.size(); i++) if (d[i] != 0) fail($sformatf("link %0d flow %0d pad byte not zero", l, f));
    if (f >= 32 && d[24] != ((f == 32) ? 8'h11 : (f == 33) ? 8'h12 : 8'h10)) begin
      fail($sformatf("link %0d flow %0d subtype 0x%02x", l, f, d[24]));
    end

    // Sequence numbers step by one per flow and wrap at 2^31
    if (f < 32) skip = axc_open_skip(l, f, t_bit, seq_ts, ext);
    if (!t_bit) begin
      longint expected = (mdl_seq_next[l][f] < 0) ? longint'(cfg[l].flow_seq[f]) : mdl_seq_next[l][f];
      expected = (expected + skip) % (64'd1 << 31);
      if (seq_ts != expected) begin
        mdl_seq_skipped[l][f] += (seq_ts - expected + (64'd1 << 31)) % (64'd1 << 31);
        if (allow_seq_gaps || allow_gaps_link[l]) begin
          mdl_seq_gaps[l][f]++;

          // Slow C&M picks up again at the next frame that starts after the gap
          if (f == 34) begin
            scm_sync_lost[l] = 1;
            scm_in_faulty[l] = 0;
            scm_off[l] = 0;
          end
        end else fail($sformatf("link %0d flow %0d sequence %0d, expected %0d", l, f, seq_ts, expected));
      end
      mdl_seq_next[l][f] = (seq_ts + 1) % (64'd1 << 31);
    end
    mdl_pkts[l][f]++;

    if (f >= 32) model_guard(p, d.size() + 4);
    if (f < 32) model_axc(l, f, s_bit, e_bit, t_bit, seq_ts, ext, payload);
    else if (f == 34) model_scm(l, s_bit, e_bit, ext, payload);
    else model_ctrl(l, f, s_bit, e_bit, t_bit, seq_ts, ext, payload);
  endfunction

  function automatic void model_axc(int l, int f, bit s_bit, bit e_bit, bit t_bit, longint ts, bit [31:0] ext,
                                    byte unsigned payload[$]);
    link_cfg c = cfg[l];
    link_cfg cq;
    int nbf;
    int nc;
    int nbytes;
    int hfn = ext[31:24];
    int x = ext[23:16];
    longint p;
    longint origin;
    bit contains_start = 0;
    bit stuffed;
    byte unsigned expected[$];
    bf_bytes_t source;
    if (e_bit) mdl_e_set[l]++;
    if (ext[15:6] != 0) fail($sformatf("link %0d flow %0d extended header 0x%08x", l, f, ext));
    if (hfn >= 150) begin
      fail($sformatf("link %0d flow %0d HFN %0d", l, f, hfn));
      return;
    end
    p = t_bit ? ts : source_pos(l, hfn, x);
    if (t_bit && (ts % 38400 != hfn * 256 + x)) fail($sformatf("link %0d flow %0d timestamp %0d against HFN %0d X %0d", l, f, ts, hfn, x));
    if (p < 0 || !src_bf[l].exists(p)) begin
      fail($sformatf("link %0d flow %0d packet at HFN %0d X %0d has no source basic frame", l, f, hfn, x));
      return;
    end
    c = cfg_at(l, p / 256);
    origin = origin_at(l, p / 256);
    nbf = c.nbf;
    nc = c.axc_nc[f];
    nbytes = (nbf * nc + 7) / 8;
    if (!c.axc_en[f]) begin
      fail($sformatf("link %0d flow %0d packet at HFN %0d X %0d for a disabled container", l, f, hfn, x));
      return;
    end
    if (p == mdl_open_pos[l][f]) begin
      fail($sformatf("link %0d flow %0d packet at HFN %0d X %0d open at the bank change was sent with %0d bytes", l, f,
                     hfn, x, payload.size()));
      mdl_open_pos[l][f] = -1;
      return;
    end
    if (payload.size() != nbytes) begin
      fail($sformatf("link %0d flow %0d payload %0d bytes, expected %0d", l, f, payload.size(), nbytes));
      return;
    end

    // A changed container starts again in the new bank, a kept one goes on
    if (cfg_switch_hf[l] >= 0 && mdl_new_side[l][f] != switched_at(l, p / 256)) begin
      mdl_new_side[l][f] = switched_at(l, p / 256);
      if (mdl_new_side[l][f] && mdl_old_end[l][f] >= 0 && mdl_pos_next[l][f] >= 0 && mdl_pos_next[l][f] != mdl_old_end[l][f] &&
          !allow_seq_gaps && !allow_gaps_link[l]) begin
        fail($sformatf("link %0d flow %0d packets of the old bank end at HFN %0d X %0d, expected HFN %0d X %0d", l, f,
                       mdl_pos_next[l][f] / 256 % 150, mdl_pos_next[l][f] % 256, mdl_old_end[l][f] / 256 % 150,
                       mdl_old_end[l][f] % 256));
      end
      if (!mdl_new_side[l][f] || !mdl_kept[l][f]) mdl_pos_next[l][f] = -1;
    end

    // Packet grid and continuity
    if (mdl_pos_next[l][f] >= 0 && p != mdl_pos_next[l][f] && !allow_seq_gaps && !allow_gaps_link[l]) begin
      fail($sformatf("link %0d flow %0d packet at %0d, expected %0d", l, f, p, mdl_pos_next[l][f]));
    end
    if (origin >= 0) begin
      longint offset = (p - origin - c.axc_phase[f] + 2 * POS_MOD) % POS_MOD;
      longint first_at = (origin + c.axc_phase[f]) % POS_MOD;
      if (mdl_new_side[l][f] && mdl_new_first[l][f] >= 0) first_at = mdl_new_first[l][f];
      if (offset % nbf != 0) fail($sformatf("link %0d flow %0d packet at X %0d off the grid", l, f, x));
      if (mdl_pos_next[l][f] < 0 && p != first_at) begin
        fail($sformatf("link %0d flow %0d first packet at HFN %0d X %0d, expected HFN %0d X %0d", l, f, hfn, x,
                       first_at / 256 % 150, first_at % 256));
      end
    end
    if (mdl_watch_from[l] >= 0 && p >= mdl_watch_from[l] && mdl_watch_first[l][f] < 0) begin
      mdl_watch_first[l][f] = p;
      mdl_watch_prior[l][f] = mdl_pos_next[l][f];
    end
    mdl_pos_next[l][f] = (p + nbf) % POS_MOD;
    if (mdl_first_pos[l][f] < 0) mdl_first_pos[l][f] = p;

    // Payload bits
    for (int i = 0; i < nbytes; i++) expected.push_back(8'h00);
    for (int k = 0; k < nbf; k++) begin
      longint q = (p + k) % POS_MOD;
      if (q % 256 == 0) contains_start = 1;
      if (!src_bf[l].exists(q)) begin
        fail($sformatf("link %0d flow %0d basic frame %0d of the packet not sent yet", l, f, k));
        return;
      end
      // Each basic frame takes its stuffing from its own bank
      source = src_bf[l][q];
      cq = cfg_at(l, q / 256);
      stuffed = cq.has_stuffing();
      for (int i = 0; i < nc; i++) begin
        int src_bit = c.axc_first[f] + i;
        int dst_bit = k * nc + i;
        expected[dst_bit/8][7-dst_bit%8] = source[8*(cq.cwb+src_bit/8)+7-src_bit%8];
        if (stuffed && cq.stuffing_bit(f, (q - origin + 2 * POS_MOD) % POS_MOD, i)) expected[dst_bit/8][7-dst_bit%8] = 1'b0;
      end
    end
    if (s_bit != contains_start) fail($sformatf("link %0d flow %0d S=%0d at HFN %0d X %0d", l, f, s_bit, hfn, x));
    if (payload != expected) begin
      for (int i = 0; i < nbytes; i++) begin
        if (payload[i] != expected[i]) begin
          fail($sformatf("link %0d flow %0d HFN %0d X %0d payload byte %0d: %02x, expected %02x", l, f, hfn, x, i,
                         payload[i], expected[i]));
          break;
        end
      end
    end
  endfunction

  function automatic void model_ctrl(int l, int f, bit s_bit, bit e_bit, bit t_bit, longint ts, bit [31:0] ext,
                                     byte unsigned payload[$]);
    int cls = (f == 32) ? CLS_VSD : CLS_CTRL;
    link_cfg c = cfg[l];
    int v;
    int hfn = ext[31:24];
    int seg = ext[23:16];
    longint p = source_pos(l, hfn, 0);
    longint hf;
    byte unsigned source[$];
    byte unsigned expected[$];
    if (e_bit) mdl_e_set[l]++;
    if (ext[15:6] != 0) fail($sformatf("link %0d flow %0d extended header 0x%08x", l, f, ext));
    if (t_bit) p = ts;
    if (p < 0 || p % 256 != 0) begin
      fail($sformatf("link %0d flow %0d packet at HFN %0d has no source hyperframe", l, f, hfn));
      return;
    end
    if (t_bit && (p / 256) % 150 != hfn) fail($sformatf("link %0d flow %0d timestamp %0d against HFN %0d", l, f, ts, hfn));
    hf = p / 256;
    c = cfg_at(l, hf);
    v = c.vbytes[f];
    if (v > 1500) begin
      int size = c.seg_bytes[f];
      if (!ctrl_bytes(l, cls, hf, source, ((seg + 1) * size < v) ? (seg + 1) * size : v)) begin
        fail($sformatf("link %0d flow %0d hyperframe %0d not sent yet", l, f, hf));
        return;
      end
      for (int i = seg * size; i < v && i < (seg + 1) * size; i++) expected.push_back(source[i]);
      if (s_bit != (seg == 0)) fail($sformatf("link %0d flow %0d S=%0d on segment %0d", l, f, s_bit, seg));
    end else begin
      if (seg != 0) fail($sformatf("link %0d flow %0d segment %0d with one packet per hyperframe", l, f, seg));
      if (cfg_switch_hf[l] >= 0 && mdl_new_side[l][f] != switched_at(l, hf)) begin
        mdl_new_side[l][f] = switched_at(l, hf);
        mdl_pos_next[l][f] = -1;
      end
      // V bytes of each hyperframe, up to 1500 in all; the rest of the map is not sent
      for (int k = 0; k < c.khf[f]; k++) begin
        byte unsigned part[$];
        if (!ctrl_bytes(l, cls, hf + k, part, v)) begin
          fail($sformatf("link %0d flow %0d hyperframe %0d not sent yet", l, f, hf + k));
          return;
        end
        for (int i = 0; i < part.size() && i < v && source.size() < 1500; i++) source.push_back(part[i]);
      end
      expected = source;
      if (!s_bit) fail($sformatf("link %0d flow %0d S clear on a packet that starts a hyperframe", l, f));
      if (mdl_pos_next[l][f] >= 0 && p != mdl_pos_next[l][f] && !allow_seq_gaps && !allow_gaps_link[l]) begin
        fail($sformatf("link %0d flow %0d packet at hyperframe %0d, expected %0d", l, f, hf, mdl_pos_next[l][f] / 256));
      end
      mdl_pos_next[l][f] = (p + 256 * c.khf[f]) % POS_MOD;
    end
    if (payload.size() != expected.size()) begin
      fail($sformatf("link %0d flow %0d payload %0d bytes, expected %0d", l, f, payload.size(), expected.size()));
    end else if (payload != expected) begin
      fail($sformatf("link %0d flow %0d payload of hyperframe %0d differs", l, f, hf));
    end
  endfunction

  function automatic bit bytes_equal(byte unsigned part[$], byte unsigned whole[$], int offset);
    if (offset + part.size() > whole.size()) return 0;
    foreach (part[i]) if (part[i] != whole[offset+i]) return 0;
    return 1;
  endfunction

  // Slow C&M segments follow the HDLC frames of the source in order
  function automatic void model_scm(int l, bit s_bit, bit e_bit, bit [31:0] ext, byte unsigned payload[$]);
    int pcm = cfg[l].pcm;
    if (ext[31:17] != 0 || ext[11:6] != 0) fail($sformatf("link %0d slow C&M extended header 0x%08x", l, ext));
    if (!e_bit && ext[15:12] != 0) fail($sformatf("link %0d slow C&M abort or last bits without E", l));

    // FAULTY FRAMES SENT IN PART
    // A frame that fails on the line after its first segment went out must
    // end with E and abort, and the good frame after it keeps its index.
    if (!scm_sync_lost[l] && !scm_in_faulty[l] && scm_off[l] == 0 && ext[16] && !ext[15]) begin
      while (scm_faulty_at[l].size() > 0 && scm_faulty_at[l][0] < scm_idx[l]) begin
        void'(scm_faulty[l].pop_front());
        void'(scm_faulty_at[l].pop_front());
      end
      for (int i = 0; i < scm_faulty[l].size() && scm_faulty_at[l][i] == scm_idx[l]; i++) begin
        if (scm_faulty[l][i].size() > pcm && payload.size() == pcm && bytes_equal(payload, scm_faulty[l][i], 0)) begin
          scm_faulty_body[l] = scm_faulty[l][i];
          for (int k = 0; k <= i; k++) begin
            void'(scm_faulty[l].pop_front());
            void'(scm_faulty_at[l].pop_front());
          end
          scm_in_faulty[l] = 1;
          break;
        end
      end
    end
    if (scm_in_faulty[l]) begin
      if (ext[15]) begin
        $display("link %0d: faulty slow C&M frame aborted after %0d bytes", l, scm_off[l]);
        scm_in_faulty[l] = 0;
        scm_off[l] = 0;
        return;
      end
      if (payload.size() != pcm || !bytes_equal(payload, scm_faulty_body[l], scm_off[l]))
        fail($sformatf("link %0d faulty slow C&M frame segment at byte %0d differs", l, scm_off[l]));
      scm_off[l] += payload.size();
      if (e_bit) begin
        fail($sformatf("link %0d faulty slow C&M frame ends without abort", l));
        scm_in_faulty[l] = 0;
        scm_off[l] = 0;
      end
      return;
    end

    if (ext[15]) begin
      $display("link %0d: slow C&M frame %0d aborted", l, scm_idx[l]);
      scm_idx[l]++;
      scm_off[l] = 0;
      return;
    end
    if (scm_sync_lost[l]) begin
      if (scm_off[l] != 0) return;
      for (int s = scm_idx[l]; s < scm_sent[l].size(); s++) begin
        if (bytes_equal(payload, scm_sent[l][s], 0)) begin
          scm_idx[l] = s;
          scm_sync_lost[l] = 0;
          break;
        end
      end
      if (scm_sync_lost[l]) return;
    end
    if (scm_idx[l] >= scm_sent[l].size()) begin
      fail($sformatf("link %0d slow C&M segment with no frame sent", l));
      return;
    end
    begin
      byte unsigned frame[$] = scm_sent[l][scm_idx[l]];
      int nbits = scm_sent_bits[l][scm_idx[l]];
      int rest = frame.size() - scm_off[l];
      int size = (rest > pcm) ? pcm : rest;
      bit last = size == rest;
      if (payload.size() != size || !bytes_equal(payload, frame, scm_off[l])) begin
        fail($sformatf("link %0d slow C&M frame %0d segment at byte %0d: %0d bytes differ from the %0d expected", l,
                       scm_idx[l], scm_off[l], payload.size(), size));
        scm_sync_lost[l] = 1;
      end
      if (e_bit != last) fail($sformatf("link %0d slow C&M frame %0d E=%0d at byte %0d", l, scm_idx[l], e_bit, scm_off[l]));
      if (ext[16] != (scm_off[l] == 0))
        fail($sformatf("link %0d slow C&M frame %0d F=%0d at byte %0d", l, scm_idx[l], ext[16], scm_off[l]));
      if (last && ext[14:12] != nbits % 8) fail($sformatf("link %0d slow C&M frame %0d last bits %0d, expected %0d", l,
                                                          scm_idx[l], ext[14:12], nbits % 8));
      scm_off[l] += size;
      if (e_bit || last) begin
        scm_idx[l]++;
        scm_off[l] = 0;
      end
    end
  endfunction

  // Fast C&M frames leave as they came, padded to 60 bytes
  function automatic void model_fcm(int p, byte unsigned d[$]);
    for (int l = 0; l < 4; l++) begin
      if (fcm_tx_idx[l] < fcm_expect[l].size() && fcm_expect[l][fcm_tx_idx[l]] == d) begin
        fcm_tx_idx[l]++;
        model_guard(p, d.size() + 4);
        return;
      end
    end
    for (int l = 0; l < 4; l++) begin
      if (!fcm_far_gaps[l]) continue;
      for (int i = fcm_tx_idx[l]; i < fcm_expect[l].size(); i++) begin
        if (fcm_expect[l][i] == d) begin
          fcm_tx_skipped[l] += i - fcm_tx_idx[l];
          fcm_tx_idx[l] = i + 1;
          fcm_tx_seen[l]++;
          model_guard(p, d.size() + 4);
          return;
        end
      end
    end
    fail($sformatf("port %0d frame of %0d bytes is neither RoE nor an expected fast C&M frame", p, d.size()));
  endfunction

  // AxC payload is the frame less header, pad and FCS, and a wrong size is a bad header
  function automatic bit axc_length_ok(int l, int f, byte unsigned d[$]);
    int payload = d.size() - 24 - 4 - int'(d[23][5:0]);
    if (payload == (cfg[l].nbf * cfg[l].axc_nc[f] + 7) / 8) return 1;
    return cfg_new[l] != null && payload == (cfg_new[l].nbf * cfg_new[l].axc_nc[f] + 7) / 8;
  endfunction

  // Sequence accounting the far end must count, by arrival order
  // VSD and Ctrl_AxC payload of segment s: K_hf*V bytes with s = 0 up to 1500
  // bytes of V, the segment's share of V above that, and nothing when no
  // packet can have that length
  function automatic int ctl_length(link_cfg c, int f, int s);
    int v = c.vbytes[f];
    if (v == 0 || c.khf[f] == 0) return -1;
    if (v <= 1500) return (s == 0) ? c.khf[f] * v : -1;
    if (c.seg_bytes[f] == 0 || s * c.seg_bytes[f] >= v) return -1;
    return (v - s * c.seg_bytes[f] < c.seg_bytes[f]) ? v - s * c.seg_bytes[f] : c.seg_bytes[f];
  endfunction

  function automatic bit ctl_length_ok(int l, int f, byte unsigned d[$]);
    int payload = d.size() - 25 - 4 - int'(d[23][5:0]);
    int s = int'(d[21]);
    if (payload == ctl_length(cfg[l], f, s)) return 1;
    return cfg_new[l] != null && payload == ctl_length(cfg_new[l], f, s);
  endfunction

  function automatic void model_rx(int p, byte unsigned d[$]);
    int l = roe_link(d);
    int f;
    longint seq;
    longint ahead;
    if (l < 0 || d[14][7:6] != 0) return;
    f = local_flow(l, d[15] & 8'h3F);
    if (f >= 0 && d[14][5:0] != ((f < 32) ? cfg[l].axc_pt : 0)) return;
    if (f >= 0 && f < 32 && !axc_length_ok(l, f, d)) return;
    if ((f == 32 || f == 33) && !ctl_length_ok(l, f, d)) return;
    if (f >= 0) rx_all_pkts[l][f]++;
    if (d[16][7]) return;
    if (f < 0) return;
    seq = {d[16] & 8'h7F, d[17], d[18], d[19]};
    rx_pkts[l][f]++;
    if (f == 34) scm_rx_seq[l].push_back(seq);
    if (rx_high[l][f] >= 0) begin
      ahead = (seq - rx_high[l][f] + (64'd1 << 31)) % (64'd1 << 31);
      if (ahead == 0 || ahead >= (64'd1 << 30)) begin
        exp_ooo[l][f]++;
        return;
      end
      if (ahead > 1) exp_gap[l][f]++;
    end
    rx_high[l][f] = seq;
  endfunction

  // COMMIT VALIDATION
  localparam int MDL_AXC_WAIT  = 4000;    // FLOW word 3 as the testbench programs it
  localparam int MDL_CTRL_WAIT = 40000;
  localparam int MDL_PIPE_DEPTH = 48;     // close-to-port depth D of the guard band
  int mdl_guard = 200;
  int mdl_port_rate[2] = '{377, 377};

  // PORT GAP CHECK
  function automatic int gap_max_wait(link_cfg c, int f);
    return (f >= 32) ? MDL_CTRL_WAIT : MDL_AXC_WAIT;
  endfunction

  // Longest frame of one enabled non-AxC flow in bytes with the FCS, 0 when it sends none
  function automatic int gap_flow_bytes(link_cfg c, int f);
    int khf = c.khf[f] & 'hFF;
    int seg = c.seg_bytes[f] & 'h7FF;
    int v = c.vbytes[f] & 'h1FFF;
    int burst = c.fcm_burst & 'hFFFF;
    longint payload;
    if (!c.flow_en[f]) return 0;
    case (f)
      34: return 29 + c.pcm;
      35: return (burst < 64) ? 0 : ((burst < 1518) ? burst : 1518);
      32, 33: begin
        if (v <= 1500) payload = (longint'(khf) * v < 1500) ? longint'(khf) * v : 1500;
        else payload = (seg < v) ? seg : v;
        if (payload == 0) return 0;
        return (29 + payload > 64) ? int'(29 + payload) : 64;
      end
      default: return 0;
    endcase
  endfunction

  function automatic int gap_frame_bytes(link_cfg c);
    int bytes = 0;
    for (int f = 32; f < 36; f++) if (gap_flow_bytes(c, f) > bytes) bytes = gap_flow_bytes(c, f);
    return bytes;
  endfunction

  function automatic real gap_port_time(int bytes, int p);
    return real'((bytes + 27) / 8) * mdl_port_rate[p] / 256.0;
  endfunction

  function automatic real gap_bf_cycles();
    return real'(longint'(bf_period_milli) * 256 / 1000) / 256.0;
  endfunction

  function automatic real gap_slack();
    return (mdl_guard > MDL_PIPE_DEPTH) ? real'(mdl_guard - MDL_PIPE_DEPTH) : 0.0;
  endfunction

  // Run length of one link's AxC packets, the time its last packet of a period
  // leaves when the port is free at the start of the run
  function automatic real gap_run(link_cfg c, int p);
    real bf = gap_bf_cycles();
    real rate = mdl_port_rate[p] / 256.0;
    real run = 0;
    int first = 256;
    for (int a = 0; a < 32; a++) if (c.axc_en[a] && c.axc_phase[a] < first) first = c.axc_phase[a];
    for (int i = 0; i < 32; i++) begin
      int count = 0;
      int short_count = 0;
      longint bits = 0;
      real length;
      if (!c.axc_en[i]) continue;
      for (int j = 0; j < 32; j++) begin
        if (c.axc_en[j] && c.axc_phase[j] >= c.axc_phase[i]) begin
          count++;
          bits += c.axc_nc[j];
          if (longint'(c.nbf) * c.axc_nc[j] <= 280) short_count++;
        end
      end
      length = (c.axc_phase[i] - first) * bf + real'(longint'(c.nbf) * bits / 64 + 7 * count + 4 * short_count) * rate;
      if (length > run) run = length;
    end
    return run;
  endfunction

  function automatic bit gap_has_axc(link_cfg c);
    for (int a = 0; a < 32; a++) if (c.axc_en[a]) return 1;
    return 0;
  endfunction

  // Port gap check of a commit: pending is the link's pending bank and others
  // the ingress banks of the other links. Returns the smallest margin in
  // cycles, negative when the check fails. The figures of the last call are
  // kept in the gap_* variables below for the test logs.
  real gap_need;
  real gap_free;
  real gap_period;
  real gap_cmax;
  int  gap_k;
  int  gap_m;

  function automatic real port_gap_margin(link_cfg pending, link_cfg others[$]);
    link_cfg counted[$];
    int p = pending.port_pri;
    real bf = gap_bf_cycles();
    real slack = gap_slack();
    real period = 0;
    real runs = 0;
    real margin = 1.0e9;
    int links = 0;
    bit same_n = 1;
    int first_n = 0;

    counted.push_back(pending);
    foreach (others[i]) if (others[i] != null && others[i].ing_en && others[i].port_pri == p) counted.push_back(others[i]);
    gap_need = 0;
    gap_free = 0;
    gap_period = 0;
    gap_cmax = 0;
    gap_k = 0;
    gap_m = 0;

    // Runs and periods
    foreach (counted[i]) begin
      link_cfg c = counted[i];
      real run;
      if (!gap_has_axc(c)) continue;
      for (int a = 0; a < 32; a++) if (c.axc_en[a] && c.axc_phase[a] >= c.nbf) return -1.0e9;
      run = gap_run(c, p);
      if (c.nbf * bf - run < margin) margin = c.nbf * bf - run;
      if (links == 0 || c.nbf * bf < period) period = c.nbf * bf;
      if (links == 0) first_n = c.nbf;
      else if (c.nbf != first_n) same_n = 0;
      runs += run;
      links++;
    end
    if (links == 0) return 1.0e9;
    gap_period = period;
    gap_k = same_n ? links : 2 * links + 1;

    // Longest frame and flows above the slack
    foreach (counted[i]) begin
      for (int f = 32; f < 36; f++) begin
        int bytes = gap_flow_bytes(counted[i], f);
        if (bytes == 0) continue;
        if (gap_port_time(bytes, p) > gap_cmax) gap_cmax = gap_port_time(bytes, p);
        if (gap_port_time(bytes, p) > slack) gap_m++;
      end
    end

    // Maximum wait of every enabled flow
    foreach (counted[i]) begin
      for (int f = 32; f < 36; f++) begin
        if (counted[i].flow_en[f] && gap_max_wait(counted[i], f) < ((gap_m > 1) ? gap_m : 1) * period) return -1.0e9;
      end
    end

    // Free time against the gaps
    gap_free = period - runs;
    if (gap_cmax > slack) gap_need = gap_k * (gap_cmax - slack);
    if (gap_free - gap_need < margin) margin = gap_free - gap_need;
    return margin;
  endfunction

  // GUARD BAND HOLDS
  int mdl_tx_held[2];
  int mdl_held_unknown[2];   // non-AxC frames whose hold the rule below cannot tell
  bit mdl_port_down[2];

  function automatic int carrier_port(int l);
    return mdl_port_down[cfg[l].port_pri] ? cfg[l].port_bak : cfg[l].port_pri;
  endfunction

  // A close is always due within N*BF cycles, so a frame whose port time less
  // the slack is longer than that period is held for its whole maximum wait.
  // With one AxC link on the port, a shorter frame passes in the stretch left
  // after the 64-cycle close window and the run. Shed links are not modelled.
  function automatic void model_guard(int p, int bytes);
    real hold = gap_port_time(bytes, p) - gap_slack();
    real bf = gap_bf_cycles();
    int links = 0;
    bit has_gap = 0;
    for (int l = 0; l < 4; l++) begin
      if (cfg[l] == null || !cfg[l].ing_en || !gap_has_axc(cfg[l]) || carrier_port(l) != p) continue;
      if (hold > cfg[l].nbf * bf) begin
        mdl_tx_held[p]++;
        return;
      end
      if (cfg[l].nbf * bf - 64 - gap_run(cfg[l], p) > hold) has_gap = 1;
      links++;
    end
    if (links > 1 || (links == 1 && !has_gap)) mdl_held_unknown[p]++;
  endfunction

  // FAST C&M FIFO TOWARD THE FRAMER
  localparam int MDL_FCO_WORDS    = 256;
  localparam int MDL_FCO_FRAMES   = 4;
  localparam int MDL_FCO_PREFETCH = 4;

  // Frames kept and dropped with fco_ready low and enough tokens; bytes include pad and FCS
  function automatic void model_fco_fill(int bytes[$], output int kept, output int dropped);
    int words[$];
    kept = 0;
    dropped = 0;
    foreach (bytes[i]) begin
      int need = (bytes[i] + 7) / 8;
      int free_words = MDL_FCO_WORDS;
      foreach (words[j]) free_words -= words[j];
      if (words.size() > 0) free_words += (words[0] < MDL_FCO_PREFETCH) ? words[0] : MDL_FCO_PREFETCH;
      if (words.size() >= MDL_FCO_FRAMES || need > free_words) dropped++;
      else begin
        words.push_back(need);
        kept++;
      end
    end
  endfunction

  // Reason code of a commit, the first failing rule in the order of the commit table
  // Slow C&M bytes of one hyperframe, bytes Y of T/8 and above left out
  function automatic longint scm_map_bytes(link_cfg c);
    longint bytes = 0;
    for (int x = 0; x < 256; x++) begin
      if (c.map_cls[x] != CLS_SCM) continue;
      for (int y = c.map_y0[x]; y <= c.map_y1[x] && y < c.cwb; y++) bytes++;
    end
    return bytes;
  endfunction

  function automatic int commit_reason(link_cfg c, int h_hfn, int h, bit ingress_active, int ing_hf, bit egress_running,
                                       int egr_hf, link_cfg others[$]);
    bit on = c.ing_en || c.egr_en;
    longint low[$];
    longint high[$];
    if (on && (c.cwb == 0 || c.cwb > 20)) return 9;
    if (on && 16 * c.cwb > 149 * c.beat_bytes) return 3;
    if (c.egr_en && c.nbf > c.win - 2) return 8;
    if (on) begin
      if (c.flow_en[34] && (c.pcm < 64 || c.pcm > 1500)) return 6;
      for (int a = 0; a < 32; a++) if (c.axc_en[a] && c.nbf * c.axc_nc[a] > 12000) return 6;
      if (c.flow_en[34] && (c.scm_max + c.pcm - 1) / c.pcm * c.pcm > 2048) return 10;
      if (c.flow_ts[34]) return 7;
      if (c.egr_en && 4 * scm_map_bytes(c) > longint'(bf_period_milli) * 256 / 1000) return 13;
      for (int a = 0; a < 32; a++) begin
        if (!c.axc_en[a]) continue;
        if (c.axc_nc[a] == 0 || c.axc_first[a] + c.axc_nc[a] > 120 * c.cwb) return 4;
        for (int b = 0; b < a; b++) begin
          if (c.axc_en[b] && c.axc_first[a] < c.axc_first[b] + c.axc_nc[b] &&
              c.axc_first[b] < c.axc_first[a] + c.axc_nc[a]) return 4;
        end
      end
    end
    if (c.egr_en) begin
      for (int f = 0; f < 34; f++) begin
        longint bits = 0;
        if (f < 32 && c.axc_en[f]) bits = longint'(c.win) * c.axc_nc[f];
        if (f >= 32 && c.flow_en[f] && c.vbytes[f] > 0 && c.ring_hf[f] > 0) bits = 8 * longint'(c.ring_hf[f]) * c.vbytes[f];
        if (bits == 0) continue;
        low.push_back(8 * longint'(c.ring_base[f]));
        high.push_back(8 * longint'(c.ring_base[f]) + bits);
        if (high[$] > 65536 * 8) return 5;
      end
      foreach (low[i]) for (int j = 0; j < i; j++) if (low[i] < high[j] && low[j] < high[i]) return 5;
    end
    if (c.ing_en && port_gap_margin(c, others) < 0) return 11;
    if (h_hfn > 149) return 2;
    if (ingress_active && !((h - ing_hf + HF_MOD) % HF_MOD inside {[1:307199]})) return 2;
    if (egress_running && !((h - egr_hf + HF_MOD) % HF_MOD inside {[1:307199]})) return 2;
    return 0;
  endfunction
