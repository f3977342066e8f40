  // SLOW C&M SOURCE: HDLC line bits per link
  typedef byte unsigned frame_t[$];
  frame_t scm_sent[4][$];     // frames as bytes, last byte left-justified
  int     scm_sent_bits[4][$];
  bit     scm_line[4][$];
  bit     scm_enable[4];
  bit     scm_random[4] = '{1, 1, 1, 1};
  int     scm_gap[4];
  frame_t scm_directed[4][$];
  int     scm_directed_bits[4][$];
  int     scm_directed_kind[4][$];
  bit     scm_got[4][int];    // source frames seen again at the far framer
  frame_t scm_faulty[4][$];   // faulty directed frames, which may be partly sent
  int     scm_faulty_at[4][$];  // good frames queued before each of them

  // Faulty frames are not expected at the far end; an aborted frame ends after half its bits
  localparam int SCM_GOOD = 0;
  localparam int SCM_BAD_FCS = 1;
  localparam int SCM_ABORT = 2;
  localparam int SCM_LONG = 3;   // well formed, but beyond the programmed maximum

  task automatic scm_send(int l, int nbits);
    byte unsigned body[$];
    int nbytes = (nbits + 7) / 8;
    for (int i = 0; i < nbytes; i++) body.push_back(8'($urandom));
    if (nbits % 8 != 0) body[nbytes-1] &= 8'(8'hFF << (8 - nbits % 8));
    scm_directed[l].push_back(body);
    scm_directed_bits[l].push_back(nbits);
    scm_directed_kind[l].push_back(SCM_GOOD);
  endtask

  task automatic scm_send_faulty(int l, int nbits, int kind);
    scm_send(l, nbits);
    scm_directed_kind[l][$] = kind;
  endtask

  function automatic void hdlc_queue_frame(int l, byte unsigned body[$], int nbits, int kind = 0);
    bit bits[$];
    bit [15:0] crc;
    int ones = 0;
    for (int i = 0; i < nbits; i++) begin
      int byte_index = i / 8;
      int bit_index = i % 8;
      // LSB-first packing puts a short last byte in the high bits
      int shift = (byte_index == (nbits - 1) / 8 && nbits % 8 != 0) ? (8 - nbits % 8) : 0;
      if (cfg[l].msb_first) bits.push_back(body[byte_index][7-bit_index]);
      else bits.push_back(body[byte_index][bit_index+shift]);
    end
    crc = ~crc16_bits(bits);
    if (kind == SCM_BAD_FCS) crc ^= 16'h0001;
    if (kind == SCM_ABORT) bits = bits[0:nbits/2];
    else for (int b = 0; b < 16; b++) bits.push_back(crc[b]);
    foreach (bits[i]) begin
      scm_line[l].push_back(bits[i]);
      ones = bits[i] ? ones + 1 : 0;
      if (ones == 5) begin
        scm_line[l].push_back(1'b0);
        ones = 0;
      end
    end
    if (kind == SCM_ABORT) for (int b = 0; b < 8; b++) scm_line[l].push_back(1'b1);
    for (int b = 0; b < 8; b++) scm_line[l].push_back(8'h7E >> b);
  endfunction

  function automatic bit [7:0] scm_next_byte(int l);
    bit [7:0] value;
    if (scm_line[l].size() < 8) begin
      if (scm_enable[l] && scm_directed[l].size() > 0) begin
        byte unsigned body[$] = scm_directed[l].pop_front();
        int nbits = scm_directed_bits[l].pop_front();
        int kind = (scm_directed_kind[l].size() > 0) ? scm_directed_kind[l].pop_front() : SCM_GOOD;
        for (int b = 0; b < 8; b++) scm_line[l].push_back(8'h7E >> b);
        hdlc_queue_frame(l, body, nbits, kind);
        if (kind == SCM_GOOD) begin
          scm_sent[l].push_back(body);
          scm_sent_bits[l].push_back(nbits);
        end else begin
          scm_faulty[l].push_back(body);
          scm_faulty_at[l].push_back(scm_sent[l].size());
        end
      end else if (scm_enable[l] && scm_random[l] && scm_gap[l] == 0) begin
        byte unsigned body[$];
        int nbytes = 2 + $urandom_range(0, 150);
        int nbits = nbytes * 8 - (($urandom_range(0, 3) == 0) ? $urandom_range(1, 7) : 0);
        for (int i = 0; i < nbytes; i++) body.push_back(8'($urandom));
        if (nbits % 8 != 0) begin
          if (cfg[l].msb_first) body[nbytes-1] &= 8'(8'hFF << (8 - nbits % 8));
          else body[nbytes-1] &= 8'(8'hFF << (8 - nbits % 8));
        end
        for (int b = 0; b < 8; b++) scm_line[l].push_back(8'h7E >> b);
        hdlc_queue_frame(l, body, nbits);
        scm_sent[l].push_back(body);
        scm_sent_bits[l].push_back(nbits);
        scm_gap[l] = $urandom_range(0, 40);
      end else begin
        if (scm_gap[l] > 0) scm_gap[l]--;
        for (int b = 0; b < 8; b++) scm_line[l].push_back(8'h7E >> b);
      end
    end
    for (int b = 0; b < 8; b++) begin
      if (cfg[l].msb_first) value[7-b] = scm_line[l].pop_front();
      else value[b] = scm_line[l].pop_front();
    end
    return value;
  endfunction

  // SOURCE BASIC FRAMES
  typedef bit [2559:0] bf_bytes_t;
  bf_bytes_t src_bf[4][longint];
  longint    src_time[4][longint];
  int        last_bfn_of_hfn[4][150];
  longint    fr_bad_hfn_hf[4] = '{-1, -1, -1, -1};   // linear hyperframe whose HFN byte is flipped
  longint    fr_bad_bfn_hf[4] = '{-1, -1, -1, -1};   // same for the BFN low byte

  function automatic bf_bytes_t make_bf(int l, longint p);
    bf_bytes_t bytes = '0;
    int x = int'(p % 256);
    longint hf = p / 256;
    int hfn = int'(hf % 150);
    int bfn = int'((hf / 150) % 4096);
    link_cfg c = cfg[l];
    for (int y = 0; y < c.cwb; y++) begin
      int cls = (y >= c.map_y0[x] && y <= c.map_y1[x]) ? c.map_cls[x] : CLS_NONE;
      bit [7:0] value;
      case (cls)
        CLS_SYNC:   value = c.sync[y];
        CLS_HFN:    value = 8'(hfn);
        CLS_BFN_LO: value = 8'(bfn);
        CLS_BFN_HI: value = 8'(bfn >> 8);
        CLS_SCM:    value = scm_next_byte(l);
        default:    value = 8'($urandom);
      endcase
      if ((cls == CLS_HFN && hf == fr_bad_hfn_hf[l]) || (cls == CLS_BFN_LO && hf == fr_bad_bfn_hf[l])) value ^= 8'h01;
      bytes[8*y+:8] = value;
    end
    for (int j = c.cwb; j < 16 * c.cwb; j++) bytes[8*j+:8] = 8'($urandom);
    if (x == 0) last_bfn_of_hfn[l][hfn] = bfn;
    return bytes;
  endfunction

  function automatic bit before_live(int l, longint e);
    if (grid_origin[l] < 0) return 0;
    return ((e - grid_origin[l] + POS_MOD) % POS_MOD) >= POS_MOD / 2;
  endfunction

  // Basic frames of the activation hyperframe ahead of a container's phase are not carried
  function automatic bit before_grid(int l, longint e, int c);
    if (grid_origin[l] < 0 || cfg[l].axc_phase[c] == 0) return 0;
    return ((e - grid_origin[l] + POS_MOD) % POS_MOD) < cfg[l].axc_phase[c];
  endfunction

  bit eg_skip[4];                 // link left out of the egress comparison
  bit either_zero[4][longint];    // IQ area of this label may be data or all zeros
  bit either_seen[4][longint];    // set when it came out as zeros
  bit ctrl_dropped[4][longint];   // control segments lost on the way, by (hyperframe * 8 + segment) * 2 + flow - 32
  bit ctrl_either_zero[4][longint];   // VSD and Ctrl_AxC bytes of this egress hyperframe may be data or all zeros

  // A control byte whose segment never arrived plays as zero
  function automatic bit ctrl_segment_lost(int l, link_cfg c, int cls, longint p, int x, int y);
    int f = (cls == CLS_VSD) ? 32 : 33;
    int offset = y - c.map_y0[x];
    int seg = 0;
    for (int k = 0; k < x; k++) if (c.map_cls[k] == cls) offset += c.map_y1[k] - c.map_y0[k] + 1;
    if (c.vbytes[f] > 1500) seg = offset / c.seg_bytes[f];
    return ctrl_dropped[l].exists(((p / 256) * 8 + seg) * 2 + f - 32);
  endfunction

  // Containers of the bank in use at label e; iq_switch is the first label of the new bank
  bit     iq_keep_old[4][2400];
  int     iq_owner_old[4][2400];
  longint iq_switch[4] = '{-1, -1, -1, -1};
  bit     axc_gone[4][longint];    // key position * 32 + container

  // Expected egress bytes of label e; care marks the bytes that are compared
  function automatic void expect_bf(int l, longint e, output bf_bytes_t bytes, output bf_bytes_t care,
                                    output bit known);
    link_cfg c = cfg[l];
    int x = int'(e % 256);
    longint lagged = (e + POS_MOD - longint'(c.lag) * 256) % POS_MOD;
    bit switching = cfg_switch_hf[l] >= 0;
    link_cfg cc = c;
    longint origin = grid_origin[l];
    bit stuffed;
    bf_bytes_t source;
    bytes = '0;
    care = '0;
    known = src_bf[l].exists(e);
    if (!known) return;

    // AxC switches at label h, VSD and Ctrl_AxC at h + L
    if (switching) begin
      c = cfg_at(l, e / 256);
      cc = cfg_at(l, lagged / 256);
      origin = origin_at(l, e / 256);
    end
    stuffed = c.has_stuffing();
    for (int y = 0; y < c.cwb; y++) begin
      int cls = (y >= c.map_y0[x] && y <= c.map_y1[x]) ? c.map_cls[x] : CLS_NONE;
      if (switching && (cls == CLS_NONE || cls == CLS_VSD || cls == CLS_CTRL)) begin
        cls = (y >= cc.map_y0[x] && y <= cc.map_y1[x]) ? cc.map_cls[x] : CLS_NONE;
        if (cls != CLS_VSD && cls != CLS_CTRL) cls = CLS_NONE;
      end
      care[8*y+:8] = 8'hFF;
      case (cls)
        CLS_SYNC, CLS_HFN, CLS_BFN_LO, CLS_BFN_HI: begin
          bytes[8*y+:8] = src_bf[l][e][8*y+:8];
          // Egress synthesizes the header bytes from its label, so a flipped one comes out correct
          if ((cls == CLS_HFN && e / 256 == fr_bad_hfn_hf[l]) || (cls == CLS_BFN_LO && e / 256 == fr_bad_bfn_hf[l]))
            bytes[8*y+:8] ^= 8'h01;
        end
        CLS_SCM: care[8*y+:8] = 8'h00;
        CLS_VSD, CLS_CTRL: begin
          // Hyperframes before the link went live carry no control bytes
          if (src_bf[l].exists(lagged) && !before_live(l, lagged) && !load_lost(l, (cls == CLS_VSD) ? 32 : 33, lagged))
            bytes[8*y+:8] = src_bf[l][lagged][8*y+:8];
          else if (src_bf[l].exists(lagged)) bytes[8*y+:8] = 8'h00;
          else care[8*y+:8] = 8'h00;
          if (ctrl_dropped[l].size() > 0 && ctrl_segment_lost(l, cc, cls, lagged, x, y)) bytes[8*y+:8] = 8'h00;
        end
        default: bytes[8*y+:8] = 8'h00;
      endcase
    end
    source = src_bf[l][e];
    for (int i = 0; i < c.iq_bits(); i++) begin
      int byte_index = c.cwb + i / 8;
      int bit_index = 7 - i % 8;
      bit keep = switching ? c.iq_keep[i] : iq_keep[l][i];
      int owner = switching ? c.iq_owner[i] : iq_owner[l][i];
      bit value = 1'b0;
      care[8*byte_index+bit_index] = 1'b1;
      if (!switching && iq_switch[l] >= 0 && ((e - iq_switch[l] + POS_MOD) % POS_MOD) < POS_MOD / 2) begin
        keep = iq_keep[l][i];
        owner = iq_owner[l][i];
      end else if (!switching && iq_switch[l] >= 0) begin
        keep = iq_keep_old[l][i];
        owner = iq_owner_old[l][i];
      end
      if (keep && !axc_gone[l].exists(e * 32 + owner) && !load_lost(l, owner, e)) begin
        longint rel = (e - origin + 2 * POS_MOD) % POS_MOD;
        bit carried = switching ? rel >= c.axc_phase[owner] || origin < 0 : !before_grid(l, e, owner);
        if (carried) value = source[8*byte_index+bit_index];
        if (stuffed && c.stuffing_bit(owner, rel, i - c.axc_first[owner])) value = 1'b0;
      end
      bytes[8*byte_index+bit_index] = value;
    end
  endfunction

  // FRAMER INGRESS
  bit      fr_run[4];
  longint  fr_pos[4];
  int      fr_off[4];
  longint  fr_acc[4];
  int      bf_period_milli = 149740;   // core cycles per basic frame times 1000
  longint  ingress_bf_count[4];
  bit      fr_glitch[4];   // next beat carries a wrong offset
  bf_bytes_t fr_cur[4];                // basic frame being sent

  // FRAMER RESTART AFTER A HYPERFRAME START
  // The beat after X 0 of hyperframe fr_restart_hf breaks the sequence,
  // fr_restart_fill more beats follow in order, and the next beat is X 0 of
  // the hyperframe after it.
  longint fr_restart_hf[4] = '{-1, -1, -1, -1};
  int     fr_restart_fill[4];
  int     fr_restart_step[4] = '{-1, -1, -1, -1};
  longint fr_restart_at[4][$];   // cycle of each beat from the hyperframe start on

  function automatic void restart_step(int l);
    string what;
    if (fr_restart_step[l] < 0) begin
      if (fr_pos[l] != fr_restart_hf[l] * 256 || fr_off[l] != 0) return;
      what = "hyperframe start";
    end else if (fr_restart_step[l] == 0) begin
      fr_glitch[l] = 1;
      what = "break";
    end else if (fr_restart_step[l] <= fr_restart_fill[l]) begin
      what = "filler";
    end else begin
      fr_pos[l] = (fr_restart_hf[l] + 1) * 256 % POS_MOD;
      fr_off[l] = 0;
      fr_restart_hf[l] = -1;
      what = "restart";
    end
    fr_restart_step[l]++;
    fr_restart_at[l].push_back(longint'(cycle));
    $display("framer %0d @%0d: %s, beat of BFN %0d HFN %0d X %0d with offset %0d", l, cycle, what, fr_pos[l] / 38400,
             fr_pos[l] / 256 % 150, fr_pos[l] % 256, fr_off[l] ^ (fr_glitch[l] ? 8 : 0));
  endfunction

  // FRAMER LOCK BURST
  // X 0 of hyperframe fr_burst_hf goes out at the usual rate. The next beat
  // follows in the next cycle with the sideband of X fr_burst_x and offset 0,
  // which breaks the sequence, and X 0 of the hyperframe after it comes in the
  // cycle after that. Only the sideband of the break beat is changed.
  longint fr_burst_hf[4] = '{-1, -1, -1, -1};
  int     fr_burst_x[4];
  int     fr_burst_step[4];
  bit     fr_burst_break[4];
  longint fr_burst_at[4][$];   // cycle of each of the three beats

  function automatic void burst_step(int l);
    string what;
    int x = int'(fr_pos[l] % 256);
    if (fr_burst_step[l] == 0) begin
      if (fr_pos[l] != fr_burst_hf[l] * 256 % POS_MOD || fr_off[l] != 0) return;
      what = "hyperframe start";
    end else if (fr_burst_step[l] == 1) begin
      fr_burst_break[l] = 1;
      x = fr_burst_x[l];
      what = "break";
    end else begin
      fr_pos[l] = (fr_burst_hf[l] + 1) * 256 % POS_MOD;
      fr_off[l] = 0;
      fr_burst_hf[l] = -1;
      x = 0;
      what = "lock";
    end
    fr_burst_step[l] = (fr_burst_step[l] + 1) % 3;
    fr_burst_at[l].push_back(longint'(cycle));
    $display("framer %0d @%0d: %s, beat of BFN %0d HFN %0d X %0d with offset 0", l, cycle, what, fr_pos[l] / 38400,
             fr_pos[l] / 256 % 150, x);
  endfunction

  // FRAMER PACING
  // Even pacing spreads the beats over the basic frame period. Bunched
  // pacing sends the beats that start in a basic frame on consecutive cycles
  // from the cycle the basic frame is due. Meeting pacing does the same, but
  // every other run starts late enough to end as the next basic frame falls
  // due, so two runs go out back to back.
  localparam int PACE_EVEN = 0;
  localparam int PACE_BUNCH = 1;
  localparam int PACE_MEET = 2;
  int      fr_pace[4];
  longint  fr_due_acc[4];
  longint  fr_due_count[4];
  longint  fr_grant_at[4][$];   // cycle from which each due run may start
  int      fr_skip[4];          // due basic frames left out
  bit      fr_open[4];          // beats of the basic frame at fr_pos may go out

  function automatic bit pace_run(int l, int bb, int bf_len);
    fr_due_acc[l] += 1000;
    if (fr_due_acc[l] >= bf_period_milli) begin
      longint at = longint'(cycle);
      fr_due_acc[l] -= bf_period_milli;
      if (fr_skip[l] > 0) fr_skip[l]--;
      else begin
        int lead = bf_period_milli / 1000 - (bf_len + bb - 1) / bb;
        if (fr_pace[l] == PACE_MEET && fr_due_count[l] % 2 == 0 && lead > 0) at += lead;
        fr_due_count[l]++;
        fr_grant_at[l].push_back(at);
      end
    end
    if (!fr_open[l] && fr_grant_at[l].size() > 0 && fr_grant_at[l][0] <= longint'(cycle)) begin
      void'(fr_grant_at[l].pop_front());
      fr_open[l] = 1;
    end
    return fr_open[l] || (fr_burst_hf[l] >= 0 && fr_burst_step[l] > 0);
  endfunction

  // Leave out count basic frames at a basic frame boundary. The framer is
  // silent for as long as they would have taken, so later basic frames keep
  // their due cycles.
  function automatic void framer_skip(int l, int count);
    fr_pos[l] = (fr_pos[l] + count) % POS_MOD;
    if (fr_pace[l] == PACE_EVEN) begin
      fr_acc[l] -= longint'(count) * 16 * cfg[l].cwb * bf_period_milli;
      return;
    end
    while (count > 0 && fr_grant_at[l].size() > 0) begin
      void'(fr_grant_at[l].pop_front());
      count--;
    end
    fr_skip[l] += count;
  endfunction

  always @(posedge clk) begin
    for (int l = 0; l < 4; l++) begin
      fi_valid[l] <= 1'b0;
      if (fr_run[l]) begin
        int bb;
        int bf_len;
        bit send;
        bb = cfg[l].beat_bytes;
        bf_len = 16 * cfg[l].cwb;
        if (fr_pace[l] == PACE_EVEN) begin
          fr_acc[l] = fr_acc[l] + longint'(bf_len) * 1000;
          if (fr_burst_hf[l] >= 0 && fr_burst_step[l] > 0) fr_acc[l] = longint'(bf_period_milli) * bb;
          send = fr_acc[l] >= longint'(bf_period_milli) * bb;
          if (send) fr_acc[l] -= longint'(bf_period_milli) * bb;
        end else begin
          send = pace_run(l, bb, bf_len);
        end
        if (send) begin
          bit [63:0] beat;
          longint p;
          beat = '0;
          if (fr_restart_hf[l] >= 0) restart_step(l);
          if (fr_burst_hf[l] >= 0) burst_step(l);
          p = fr_pos[l];
          fi_hfn[8*l+:8] <= 8'((p / 256) % 150);
          fi_bf[8*l+:8] <= 8'(p % 256);
          fi_offset[9*l+:9] <= 9'(fr_off[l]) ^ (fr_glitch[l] ? 9'h008 : 9'h000);
          if (fr_burst_break[l]) begin
            fi_bf[8*l+:8] <= 8'(fr_burst_x[l]);
            fi_offset[9*l+:9] <= 9'd0;
            fr_burst_break[l] = 0;
          end
          fr_glitch[l] = 0;
          for (int j = 0; j < bb; j++) begin
            if (fr_off[l] == 0) begin
              if (!src_bf[l].exists(fr_pos[l])) begin
                src_bf[l][fr_pos[l]] = make_bf(l, fr_pos[l]);
                src_time[l][fr_pos[l]] = longint'(cycle);
                ingress_bf_count[l]++;
              end
              fr_cur[l] = src_bf[l][fr_pos[l]];
            end else if (j == 0) begin
              fr_cur[l] = src_bf[l][fr_pos[l]];
            end
            beat[8*j+:8] = fr_cur[l][8*fr_off[l]+:8];
            fr_off[l]++;
            if (fr_off[l] == bf_len) begin
              fr_off[l] = 0;
              fr_pos[l] = (fr_pos[l] + 1) % POS_MOD;
              fr_open[l] = 0;
            end
          end
          fi_data[64*l+:64] <= beat;
          fi_valid[l] <= 1'b1;
        end
      end
    end
  end

  // FRAMER EGRESS
  bit        eg_run[4];
  bit        eg_locked[4];
  longint    eg_pos[4];
  int        eg_off[4];
  longint    eg_acc[4];
  bf_bytes_t eg_buf[4];
  longint    eg_bf_count[4];
  longint    eg_compared[4];
  longint    delay_min[4];
  longint    delay_max[4];
  bit        eg_scm_bits[4][$];

  int        eg_start_bfn[4] = '{-1, -1, -1, -1};   // expected first label in timed mode
  int        eg_start_hfn[4];
  longint    eg_start_cycle[4];
  longint    eg_first_pos[4];

  function automatic void deframer_restart(int l);
    eg_locked[l] = 0;
    eg_off[l] = 0;
    eg_acc[l] = 0;
    eg_scm_bits[l].delete();
  endfunction

  always @(posedge clk) begin
    for (int l = 0; l < 4; l++) begin
      if (eg_run[l]) begin
        int bb;
        int bf_len;
        bb = cfg[l].beat_bytes;
        bf_len = 16 * cfg[l].cwb;
        if (fo_ready[l] && fo_valid[l]) take_beat(l);
        eg_acc[l] = eg_acc[l] + longint'(bf_len) * 1000;
        if (eg_acc[l] >= longint'(bf_period_milli) * bb) begin
          eg_acc[l] -= longint'(bf_period_milli) * bb;
          fo_ready[l] <= 1'b1;
        end else begin
          fo_ready[l] <= 1'b0;
        end
      end else begin
        fo_ready[l] <= 1'b0;
      end
    end
  end

  task automatic take_beat(int l);
    int bb = cfg[l].beat_bytes;
    int bf_len = 16 * cfg[l].cwb;
    int hfn = fo_hfn[8*l+:8];
    int x = fo_bf[8*l+:8];
    int off = fo_offset[9*l+:9];
    if (!eg_locked[l]) begin
      if (x != 0 || off != 0) begin
        fail($sformatf("link %0d first egress beat at X %0d offset %0d", l, x, off));
      end
      eg_locked[l] = 1'b1;
      eg_pos[l] = pos_of(last_bfn_of_hfn[l][hfn], hfn, 0);
      if (eg_start_bfn[l] >= 0) begin
        if (hfn != eg_start_hfn[l]) fail($sformatf("link %0d timed start at HFN %0d, expected %0d", l, hfn, eg_start_hfn[l]));
        eg_pos[l] = pos_of(eg_start_bfn[l], eg_start_hfn[l], 0);
      end
      eg_start_cycle[l] = longint'(cycle);
      eg_first_pos[l] = eg_pos[l];
      eg_off[l] = 0;
      $display("link %0d egress starts at BFN %0d HFN %0d", l, last_bfn_of_hfn[l][hfn], hfn);
    end
    if (hfn != (eg_pos[l] / 256) % 150 || x != eg_pos[l] % 256 || off != eg_off[l]) begin
      fail($sformatf("link %0d egress sideband HFN %0d X %0d offset %0d, expected %0d %0d %0d", l,
                     hfn, x, off, (eg_pos[l] / 256) % 150, eg_pos[l] % 256, eg_off[l]));
    end
    for (int j = 0; j < bb; j++) begin
      if (eg_off[l] == 0 && src_time[l].exists(eg_pos[l])) begin
        longint d = longint'(cycle) - src_time[l][eg_pos[l]];
        if (eg_bf_count[l] == 0 || d < delay_min[l]) delay_min[l] = d;
        if (eg_bf_count[l] == 0 || d > delay_max[l]) delay_max[l] = d;
      end
      eg_buf[l][8*eg_off[l]+:8] = fo_data[64*l+8*j+:8];
      eg_off[l]++;
      if (eg_off[l] == bf_len) begin
        check_bf(l, eg_pos[l], eg_buf[l]);
        eg_bf_count[l]++;
        eg_off[l] = 0;
        eg_pos[l] = (eg_pos[l] + 1) % POS_MOD;
      end
    end
    for (int j = bb; j < 8; j++) begin
      if (fo_data[64*l+8*j+:8] != 8'h00) fail($sformatf("link %0d egress lane %0d not zero", l, j));
    end
  endtask

  // Egress comparison stops when the far end is frozen at the end of a test
  bit eg_compare = 1;

  // Egress basic frames kept by label for the hyperframes a test marks
  bit        eg_tap_hf[4][longint];
  bf_bytes_t eg_tapped[4][longint];

  task automatic check_bf(int l, longint e, bf_bytes_t got);
    bf_bytes_t bytes;
    bf_bytes_t care;
    bit known;
    int x = int'(e % 256);
    if (eg_tap_hf[l].exists(e / 256)) eg_tapped[l][e] = got;
    expect_bf(l, e, bytes, care, known);
    for (int y = 0; y < cfg[l].cwb; y++) begin
      if (cfg[l].map_cls[x] == CLS_SCM && y >= cfg[l].map_y0[x] && y <= cfg[l].map_y1[x]) begin
        for (int b = 0; b < 8; b++) begin
          if (cfg[l].msb_first) eg_scm_bits[l].push_back(got[8*y+7-b]);
          else eg_scm_bits[l].push_back(got[8*y+b]);
        end
      end
    end
    if (either_zero[l].exists(e)) begin
      bf_bytes_t iq_mask = '1;
      iq_mask = iq_mask << (8 * cfg[l].cwb);
      either_seen[l][e] = (got & iq_mask) == '0;
      if (either_seen[l][e]) care &= ~iq_mask;
    end
    if (ctrl_either_zero[l].exists(e / 256)) begin
      bf_bytes_t ctrl_mask = '0;
      for (int y = 0; y < cfg[l].cwb; y++) begin
        if ((cfg[l].map_cls[x] == CLS_VSD || cfg[l].map_cls[x] == CLS_CTRL) && y >= cfg[l].map_y0[x] && y <= cfg[l].map_y1[x]) begin
          ctrl_mask[8*y+:8] = 8'hFF;
        end
      end
      if ((got & ctrl_mask) == '0) care &= ~ctrl_mask;
    end
    if (!known || !eg_compare || eg_skip[l]) return;
    eg_compared[l]++;
    if (((got ^ bytes) & care) != '0) begin
      for (int j = 0; j < 16 * cfg[l].cwb; j++) begin
        if (((got[8*j+:8] ^ bytes[8*j+:8]) & care[8*j+:8]) != 0) begin
          fail($sformatf("link %0d label BFN %0d HFN %0d X %0d byte %0d: got %02x expected %02x",
                         l, e / 38400, (e / 256) % 150, x, j, got[8*j+:8], bytes[8*j+:8]));
          break;
        end
      end
    end
    if (src_bf[l].exists((e + POS_MOD - 4 * 38400) % POS_MOD)) begin
      src_bf[l].delete((e + POS_MOD - 4 * 38400) % POS_MOD);
    end
  endtask

  // Decode HDLC frames from the egress slow C&M bits and match them to the source frames
  function automatic int check_scm(int l);
    bit bits[$] = eg_scm_bits[l];
    bit body[$];
    int ones = 0;
    bit in_frame = 0;
    int matched = 0;
    int next_sent = -1;
    bit [7:0] shreg = 0;
    for (int i = 0; i < bits.size(); i++) begin
      shreg = {bits[i], shreg[7:1]};
      if (shreg == 8'h7E) begin
        // the flag's first seven bits went into the body
        if (in_frame && body.size() >= 7 + 16) begin
          bit payload[$];
          repeat (7) void'(body.pop_back());
          if (crc16_bits(body) != 16'hF0B8) begin
            fail($sformatf("link %0d egress HDLC frame with bad FCS", l));
          end else begin
            int nbits = body.size() - 16;
            int found = -1;
            for (int k = 0; k < nbits; k++) payload.push_back(body[k]);
            for (int s = (next_sent < 0 ? 0 : next_sent); s < scm_sent[l].size(); s++) begin
              if (scm_sent_bits[l][s] == nbits && frame_bits_equal(l, scm_sent[l][s], nbits, payload)) begin
                found = s;
                break;
              end
            end
            if (found < 0) fail($sformatf("link %0d egress HDLC frame of %0d bits not sent", l, nbits));
            else begin
              if (scm_got[l].exists(found)) fail($sformatf("link %0d HDLC frame %0d played twice", l, found));
              scm_got[l][found] = 1;
              next_sent = found + 1;
              matched++;
            end
          end
        end
        body.delete();
        in_frame = 1;
        ones = 0;
        continue;
      end
      if (!in_frame) continue;
      if (bits[i]) begin
        ones++;
        if (ones >= 7) begin
          in_frame = 0;
          body.delete();
          continue;
        end
        body.push_back(1'b1);
      end else begin
        if (ones == 5) begin
          ones = 0;
          continue;
        end
        ones = 0;
        body.push_back(1'b0);
      end
    end
    return matched;
  endfunction

  // Slow C&M frames that the framer put on the line of a live link, decoded
  // from the control bytes of the basic frames sent whole from the live
  // hyperframe on. A sent frame missing here never reached the ingress.
  function automatic int scm_line_check(int l);
    bit bits[$];
    longint at[$];   // basic frame of each line byte
    bit body[$];
    int ones = 0;
    bit in_frame = 0;
    int matched = 0;
    int next_sent = 0;
    int bad = 0;
    bit [7:0] shreg = 0;
    longint last_end = -1;
    longint p = grid_origin[l];
    if (p < 0) return 0;
    while (src_bf[l].exists(p) && p != fr_pos[l]) begin
      int x = int'(p % 256);
      for (int y = 0; y < cfg[l].cwb; y++) begin
        if (cfg[l].map_cls[x] == CLS_SCM && y >= cfg[l].map_y0[x] && y <= cfg[l].map_y1[x]) begin
          for (int b = 0; b < 8; b++) bits.push_back(cfg[l].msb_first ? src_bf[l][p][8*y+7-b] : src_bf[l][p][8*y+b]);
          at.push_back(p);
        end
      end
      p = (p + 1) % POS_MOD;
    end

    // Flags, aborts and stuffing as the receiver sees them
    for (int i = 0; i < bits.size(); i++) begin
      shreg = {bits[i], shreg[7:1]};
      if (shreg == 8'h7E) begin
        if (in_frame && body.size() >= 7 + 16) begin
          repeat (7) void'(body.pop_back());
          if (crc16_bits(body) != 16'hF0B8) bad++;
          else begin
            bit payload[$];
            int nbits = body.size() - 16;
            for (int k = 0; k < nbits; k++) payload.push_back(body[k]);
            for (int s = next_sent; s < scm_sent[l].size(); s++) begin
              if (scm_sent_bits[l][s] == nbits && frame_bits_equal(l, scm_sent[l][s], nbits, payload)) begin
                matched++;
                next_sent = s + 1;
                last_end = at[i/8];
                break;
              end
            end
          end
        end
        body.delete();
        in_frame = 1;
        ones = 0;
        continue;
      end
      if (!in_frame) continue;
      if (bits[i]) begin
        ones++;
        if (ones >= 7) begin
          in_frame = 0;
          body.delete();
          continue;
        end
        body.push_back(1'b1);
      end else begin
        if (ones != 5) body.push_back(1'b0);
        ones = 0;
      end
    end
    $display("link %0d: %0d of %0d HDLC frames on the framer line from the live hyperframe, %0d with a bad FCS, last one ends at hyperframe %0d X %0d, %0d line bytes up to hyperframe %0d X %0d",
             l, matched, scm_sent[l].size(), bad, last_end / 256 % 150, last_end % 256, at.size(),
             (at.size() > 0) ? at[$] / 256 % 150 : -1, (at.size() > 0) ? at[$] % 256 : -1);
    return matched;
  endfunction

  function automatic bit frame_bits_equal(int l, byte unsigned frame[$], int nbits, bit payload[$]);
    for (int i = 0; i < nbits; i++) begin
      int byte_index = i / 8;
      int bit_index = i % 8;
      int shift = (byte_index == (nbits - 1) / 8 && nbits % 8 != 0) ? (8 - nbits % 8) : 0;
      bit value = cfg[l].msb_first ? frame[byte_index][7-bit_index] : frame[byte_index][bit_index+shift];
      if (value != payload[i]) return 0;
    end
    return 1;
  endfunction


  // FAST C&M SOURCE AND SINK
  frame_t fcm_queue[4][$];    // frames waiting for the fci port
  frame_t fcm_expect[4][$];   // padded frames expected on the wire and at the far framer
  frame_t fcm_cur[4];
  bit     fcm_bad_q[4][$];    // fci_error on the last byte, one flag per queued frame
  bit     fcm_cur_bad[4];
  frame_t fco_cur[4];
  int     fcm_idx[4];
  int     fco_frames[4];
  int     fco_ready_pct = 70;
  int     fcm_pushed[4];
  int     fcm_popped[4];
  bit     fcm_err_at[4][int];   // frames sent with fci_error, by queue order
  bit     fcm_cur_err[4];
  bit     fcm_far_gaps[4];      // frames may be missing at the far framer
  int     fcm_far_next[4];

  task automatic fcm_send(int l, bit [47:0] da, bit [47:0] sa, int nbytes);
    byte unsigned frame[$];
    byte unsigned padded[$];
    for (int i = 0; i < 6; i++) frame.push_back(da[47-8*i-:8]);
    for (int i = 0; i < 6; i++) frame.push_back(sa[47-8*i-:8]);
    frame.push_back(8'h88);
    frame.push_back(8'hB5);
    while (frame.size() < nbytes) frame.push_back(8'($urandom));
    padded = frame;
    while (padded.size() < 60) padded.push_back(8'h00);
    fcm_queue[l].push_back(frame);
    fcm_bad_q[l].push_back(1'b0);
    fcm_expect[l].push_back(padded);
    fcm_pushed[l]++;
  endtask

  // A frame marked with fci_error on its eleventh byte, never expected on the wire
  task automatic fcm_send_err(int l, bit [47:0] da, bit [47:0] sa, int nbytes);
    byte unsigned frame[$];
    for (int i = 0; i < 6; i++) frame.push_back(da[47-8*i-:8]);
    for (int i = 0; i < 6; i++) frame.push_back(sa[47-8*i-:8]);
    frame.push_back(8'h88);
    frame.push_back(8'hB5);
    while (frame.size() < nbytes) frame.push_back(8'($urandom));
    fcm_err_at[l][fcm_pushed[l]] = 1;
    fcm_queue[l].push_back(frame);
    fcm_pushed[l]++;
  endtask

  task automatic fcm_send_bad(int l, bit [47:0] da, bit [47:0] sa, int nbytes);
    fcm_send(l, da, sa, nbytes);
    void'(fcm_expect[l].pop_back());
    fcm_bad_q[l][$] = 1'b1;
  endtask

  always @(posedge clk) begin
    for (int l = 0; l < 4; l++) begin
      fci_valid[l] <= 1'b0;
      fci_last[l] <= 1'b0;
      fci_error[l] <= 1'b0;
      if (fcm_cur[l].size() == 0 && fcm_queue[l].size() > 0) begin
        fcm_cur[l] = fcm_queue[l].pop_front();
        fcm_cur_bad[l] = (fcm_bad_q[l].size() > 0) ? fcm_bad_q[l].pop_front() : 1'b0;
        fcm_idx[l] = 0;
        fcm_cur_err[l] = fcm_err_at[l].exists(fcm_popped[l]);
        fcm_popped[l]++;
      end
      if (fcm_cur[l].size() > 0 && $urandom_range(0, 1) == 1) begin
        fci_valid[l] <= 1'b1;
        fci_data[8*l+:8] <= fcm_cur[l][fcm_idx[l]];
        if (fcm_cur_err[l] && fcm_idx[l] == 10) fci_error[l] <= 1'b1;
        fcm_idx[l]++;
        if (fcm_idx[l] == fcm_cur[l].size()) begin
          fci_last[l] <= 1'b1;
          fci_error[l] <= fcm_cur_bad[l];
          fcm_cur[l].delete();
        end
      end

      // Sink toward the far framer
      if (fco_valid[l] && fco_ready[l]) begin
        fco_cur[l].push_back(fco_data[8*l+:8]);
        if (fco_last[l]) begin
          fco_frames[l]++;
          if (fco_error[l]) fail($sformatf("link %0d fast C&M frame marked with a CRC error", l));
          fcm_far_check(l, fco_cur[l]);
          fco_cur[l].delete();
        end
      end
      fco_ready[l] <= ($urandom_range(1, 100) <= fco_ready_pct);
    end
  end

  bit fcm_far_seen[4][int];
  int fcm_far_base[4];

  function automatic void fcm_far_check(int l, byte unsigned got[$]);
    int index = fcm_far_base[l] + fco_frames[l] - 1;
    if (fcm_far_gaps[l]) begin
      for (int i = fcm_far_next[l]; i < fcm_expect[l].size(); i++) begin
        if (got == fcm_expect[l][i]) begin
          fcm_far_next[l] = i + 1;
          return;
        end
      end
      fail($sformatf("link %0d fast C&M frame of %0d bytes not sent or out of order", l, got.size()));
      return;
    end
    if (index >= fcm_expect[l].size()) begin
      fail($sformatf("link %0d fast C&M frame of %0d bytes not sent", l, got.size()));
      return;
    end
    if (got != fcm_expect[l][index]) begin
      fail($sformatf("link %0d fast C&M frame %0d: %0d bytes differ from the %0d sent", l, index,
                     got.size(), fcm_expect[l][index].size()));
    end
  endfunction
