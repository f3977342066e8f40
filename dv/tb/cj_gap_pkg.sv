// Reference model of the port gap check and of the GUARD rule of software

package cj_gap_pkg;

  localparam int GAP_D = 51;  // close-to-port depth
  localparam int GAP_W = 16;  // take to first beat of a non-AxC frame
  localparam int GAP_J = 4;  // beat tolerance of the framer
  localparam int GAP_DQ = 38;  // close to queued descriptor
  localparam int GAP_NEW_HEAD = 4;  // hold of a frame new at the head of its flow
  localparam int GAP_TARGET = 200;
  localparam int GAP_UNIT = 256;  // model times are in 1/256 cycle

  // One link as the check counts it, with the bank it is counted with
  class gap_cfg;
    int     link;
    int     nbf = 1;
    int     cwb = 20;  // T/8
    int     beat_bytes = 8;  // B/8
    longint beat;  // BEAT, 8.16 fixed point
    bit     axc_en[32];
    int     axc_first[32];
    int     axc_nc[32];
    int     axc_phase[32];
    bit     flow_en[4];  // flows 32 to 35
    longint flow_wait[4];  // FLOW word 3, cycles
    int     pcm = 64;
    int     fcm_burst;
    int     khf[2];
    int     seg_bytes[2];
    int     vbytes[2];

    function new(int link_index = 0);
      link = link_index;
      foreach (axc_en[i]) begin
        axc_en[i] = 0;
        axc_first[i] = 0;
        axc_nc[i] = 0;
        axc_phase[i] = 0;
      end
      foreach (flow_en[f]) begin
        flow_en[f] = 0;
        flow_wait[f] = 0;
      end
      foreach (khf[f]) begin
        khf[f] = 1;
        seg_bytes[f] = 0;
        vbytes[f] = 0;
      end
    endfunction

    function bit has_axc();
      foreach (axc_en[i]) if (axc_en[i]) return 1;
      return 0;
    endfunction

    // B divides 16T
    function bit beats_aligned();
      return beat_bytes > 0 && (16 * cwb) % beat_bytes == 0;
    endfunction

    // Beat of the basic frame that carries the last bit of container i
    function int close_beat(int i);
      return (8 * cwb + axc_first[i] + axc_nc[i] - 1) / (8 * beat_bytes);
    endfunction
  endclass

  // Rounded beat interval for BF_CYCLES, T = 8 * cwb and B = 8 * beat_bytes
  function automatic longint beat_interval(longint bf_cycles, int cwb, int beat_bytes);
    if (cwb <= 0) return 0;
    return (bf_cycles * 32 * beat_bytes + cwb) / (2 * cwb);
  endfunction

  // Commit refusal BEAT: 2 * |BEAT * T - 16 * B * BF_CYCLES| > T
  function automatic bit beat_refused(longint beat, longint bf_cycles, int cwb, int beat_bytes);
    longint diff = beat * 8 * cwb - 16 * 8 * beat_bytes * bf_cycles;
    if (diff < 0) diff = -diff;
    return 2 * diff > 8 * cwb;
  endfunction

  // Longest frame of flow 32 + f in bytes with the FCS, zero when it sends none
  function automatic longint flow_bytes(gap_cfg c, int f);
    longint payload;
    if (!c.flow_en[f]) return 0;
    case (f)
      2: return 29 + c.pcm;
      3: return (c.fcm_burst < 64) ? 0 : ((c.fcm_burst < 1518) ? c.fcm_burst : 1518);
      default: begin
        if (c.vbytes[f] <= 1500) begin
          payload = longint'(c.khf[f]) * c.vbytes[f];
          if (payload > 1500) payload = 1500;
        end else begin
          payload = (c.seg_bytes[f] < c.vbytes[f]) ? c.seg_bytes[f] : c.vbytes[f];
        end
        if (payload == 0) return 0;
        return (29 + payload > 64) ? 29 + payload : 64;
      end
    endcase
  endfunction

  class gap_check;
    longint bf_cycles = 38333;  // 8.8 fixed point
    longint port_rate = 377;  // 8.8 fixed point
    int     guard = 200;

    // FIGURES OF THE LAST EVALUATION, 1/256 cycle
    longint run[$];  // per counted link with an enabled container
    longint period_min;
    longint free_time;
    longint c_max;
    longint gap;
    longint need;
    longint slack;
    int     k;
    int     m;
    string  why;

    function longint frame_time(longint bytes);
      if (bytes == 0) return 0;
      return (bytes + 27) / 8 * port_rate;
    endfunction

    function longint close_time(gap_cfg c, int i);
      return longint'(c.axc_phase[i]) * bf_cycles + longint'(c.close_beat(i)) * c.beat / 256;
    endfunction

    // Port time the check charges to the packet of container i
    function longint packet_time(gap_cfg c, int i);
      longint q = longint'(c.nbf) * c.axc_nc[i];
      return ((q > 280) ? q / 64 + 7 : 11) * port_rate;
    endfunction

    // Port time of the packet on the wire
    function longint wire_time(gap_cfg c, int i);
      longint q = longint'(c.nbf) * c.axc_nc[i];
      return ((q > 280) ? (q + 63) / 64 + 6 : 11) * port_rate;
    endfunction

    function longint run_length(gap_cfg c);
      longint first = -1;
      longint length = 0;
      for (int i = 0; i < 32; i++) begin
        if (c.axc_en[i] && (first < 0 || close_time(c, i) < first)) first = close_time(c, i);
      end
      for (int i = 0; i < 32; i++) begin
        longint behind = 0;
        if (!c.axc_en[i]) continue;
        for (int j = 0; j < 32; j++) begin
          if (c.axc_en[j] && close_time(c, j) >= close_time(c, i)) behind += packet_time(c, j);
        end
        if (close_time(c, i) - first + behind > length) length = close_time(c, i) - first + behind;
      end
      return length;
    endfunction

    function longint slack_of(int a);
      return (a > GAP_D + GAP_W) ? longint'(a - GAP_D - GAP_W) * GAP_UNIT : 0;
    endfunction

    // Verdict for the links counted on one port; 1 refuses with PORT_GAP
    function bit bad(gap_cfg counted[$]);
      longint run_sum = 0;
      longint wait_need;
      longint beat_extra = 0;
      int first_n = -1;
      bit mixed = 0;
      bit any_flow = 0;
      run = {};
      period_min = 0;
      free_time = 0;
      c_max = 0;
      gap = 0;
      need = 0;
      k = 0;
      m = 0;
      why = "";
      slack = slack_of(guard);

      // RUNS
      foreach (counted[n]) begin
        gap_cfg c = counted[n];
        longint period = longint'(c.nbf) * bf_cycles;
        if (!c.has_axc()) continue;
        for (int i = 0; i < 32; i++) begin
          if (c.axc_en[i] && c.axc_phase[i] >= c.nbf) begin
            why = $sformatf("link %0d container %0d at phase %0d of N_bf %0d", c.link, i, c.axc_phase[i], c.nbf);
            return 1;
          end
        end
        run.push_back(run_length(c));
        run_sum += run[$];
        if (run[$] > period) begin
          why = $sformatf("link %0d run %0.2f cycles over its period %0.2f", c.link, run[$] / 256.0, period / 256.0);
          return 1;
        end
        if (first_n < 0 || period < period_min) period_min = period;
        if (first_n < 0) first_n = c.nbf;
        else if (c.nbf != first_n) mixed = 1;
        if (!c.beats_aligned() && c.beat / 256 > beat_extra) beat_extra = c.beat / 256;
      end
      if (run.size() == 0) return 0;
      k = mixed ? 2 * run.size() + 1 : run.size();

      // LONGEST FRAME AND FLOWS ABOVE S
      foreach (counted[n]) begin
        for (int f = 0; f < 4; f++) begin
          longint time_f = frame_time(flow_bytes(counted[n], f));
          if (counted[n].flow_en[f]) any_flow = 1;
          if (time_f > c_max) c_max = time_f;
          if (time_f > slack) m++;
        end
      end

      // MAXIMUM WAITS
      wait_need = ((m > 1) ? m : 1) * period_min;
      foreach (counted[n]) begin
        for (int f = 0; f < 4; f++) begin
          if (counted[n].flow_en[f] && counted[n].flow_wait[f] * GAP_UNIT < wait_need) begin
            why = $sformatf("link %0d flow %0d maximum wait %0d cycles below %0.2f", counted[n].link, 32 + f,
                            counted[n].flow_wait[f], wait_need / 256.0);
            return 1;
          end
        end
      end

      // FREE TIME AGAINST THE GAPS
      free_time = period_min - run_sum;
      gap = c_max - slack + (2 * GAP_J + 2) * GAP_UNIT + beat_extra;
      need = k * ((gap > 0) ? gap : 0);
      if (any_flow && need < k * (GAP_D - GAP_DQ + GAP_NEW_HEAD) * GAP_UNIT) begin
        need = k * (GAP_D - GAP_DQ + GAP_NEW_HEAD) * GAP_UNIT;
      end
      if (free_time < need) begin
        why = $sformatf("free %0.2f cycles, %0d gaps need %0.2f", free_time / 256.0, k, need / 256.0);
        return 1;
      end
      return 0;
    endfunction

    // Lowest GUARD the check accepts, -1 when none does
    function int lowest_guard(gap_cfg counted[$]);
      int keep = guard;
      int low = -1;
      for (int a = 0; a < 256 && low < 0; a++) begin
        guard = a;
        if (!bad(counted)) low = a;
      end
      guard = keep;
      return low;
    endfunction

    // Longest wait of an AxC packet behind other AxC packets of the port, over
    // two periods of the longest N, with aligned framers and grids and the
    // port free before the first close
    function longint axc_wait(gap_cfg counted[$]);
      longint due[$];
      longint length[$];
      int order[$];
      longint free_at = 0;
      longint worst = 0;
      int nbf = 1;
      foreach (counted[n]) if (counted[n].nbf > nbf) nbf = counted[n].nbf;
      foreach (counted[n]) begin
        gap_cfg c = counted[n];
        for (int start = 0; start < 2 * nbf; start += c.nbf) begin
          for (int i = 0; i < 32; i++) begin
            if (!c.axc_en[i]) continue;
            due.push_back(longint'(start) * bf_cycles + close_time(c, i));
            length.push_back(wire_time(c, i));
          end
        end
      end
      foreach (due[i]) order.push_back(i);
      order.sort() with (due[item]);
      foreach (order[n]) begin
        longint start = (free_at > due[order[n]]) ? free_at : due[order[n]];
        if (start - due[order[n]] > worst) worst = start - due[order[n]];
        free_at = start + length[order[n]];
      end
      return worst;
    endfunction

    // GUARD by the software rule: 200 less the longest AxC wait and 2J + 1,
    // rounded down
    function int rule_guard(gap_cfg counted[$]);
      longint a = (GAP_TARGET - 2 * GAP_J - 1) * GAP_UNIT - axc_wait(counted);
      if (a < 0) return 0;
      return int'(a / GAP_UNIT);
    endfunction
  endclass

endpackage
