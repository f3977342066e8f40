// Unit testbench of the playout buffer behind the two-port packet arbiter

`timescale 1ns / 1ps

module tb_pob;

  `include "cj_defs.vh"
  `include "cj_regmap.vh"

  localparam int LINK = 1;
  localparam int SEED = 20261220;
  localparam int NFLOW = 32;  // local AxC flows with a table entry
  localparam int EDGE_FLOW = 10;  // only written by the window edge cases
  localparam int OFF_FLOW = 11;  // disabled container
  localparam int RX_BYTES = 4096;  // receive buffer of one port
  localparam int WIRE_EXTRA = 48;  // header, FCS, preamble and gap bytes per packet
  localparam real CYC_PER_BYTE = 8.0 / 25.0e9 * 575.0e6;
  localparam int HOLD_CYCLES = 23000;  // 40 us at 575 MHz
  localparam int PB_W = 64 + 4 + 1 + 1 + 6 + 28 + 8;

  // DUT PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1023:0] lcfg = '0;
  logic [1023:0] lcfg_b1 = '0;
  logic act_bank = 1'b0;
  logic cmt_busy = 1'b0;
  logic [19:0] cmt_hf = '0;
  logic tbl_bank = 1'b0;
  logic ax_bank;
  logic tbl_we = 1'b0;
  logic [11:0] tbl_addr = '0;
  logic [31:0] tbl_wdata = '0;
  logic [1:0] req_valid = '0;
  logic [1:0] req_last;
  logic [2*PB_W-1:0] req_data;
  logic [1:0] arb_ready;
  logic pb_valid;
  logic [PB_W-1:0] pb_bus;
  logic pb_ready;
  logic ax_valid = 1'b0;
  logic ax_ready;
  logic [4:0] ax_flow = '0;
  logic [27:0] ax_pos = '0;
  logic out_valid;
  logic [63:0] out_data;
  logic out_last;
  logic out_hit;
  logic crq_valid;
  logic crq_ctrl;
  logic [27:0] crq_pos;
  logic [12:0] crq_boff;
  logic [4:0] crq_nbytes;
  logic crq_bank;
  logic cr_ready;
  logic cr_valid;
  logic [63:0] cr_data;
  logic cr_last;
  logic cr_hit;
  logic [27:0] rd_pos;
  logic org_valid = 1'b0;
  logic [27:0] org_pos = '0;
  logic fev_valid;
  logic [5:0] fev_flow;
  logic [3:0] fev_code;
  logic [7:0] fev_amount;
  logic fev_ready;
  int fev_every = 1;  // counter unit takes one event every so many cycles

  // port word fields
  logic [63:0] pw_data[2];
  logic [3:0] pw_count[2];
  logic pw_first[2];
  logic pw_last[2];
  logic [5:0] pw_flow[2];
  logic [27:0] pw_pos[2];

  always #1 clk = !clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  for (genvar g = 0; g < 2; g++) begin : g_port
    assign req_data[g*PB_W+:PB_W] = {pw_data[g], pw_count[g], pw_first[g], pw_last[g], pw_flow[g], pw_pos[g], 8'd0};
    assign req_last[g] = pw_last[g];
  end

  cj_prs_arb #(
      .W(PB_W)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_last (req_last),
      .req_data (req_data),
      .arb_ready(arb_ready),
      .arb_valid(pb_valid),
      .arb_data (pb_bus),
      .out_ready(pb_ready)
  );

  cj_pob #(
      .LINK(LINK)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_lcfg_b0      (lcfg),
      .reg_lcfg_b1      (lcfg_b1),
      .reg_act_bank     (act_bank),
      .reg_cmt_busy     (cmt_busy),
      .reg_cmt_hf       (cmt_hf),
      .reg_tbl_we       (tbl_we),
      .reg_tbl_link     (LINK[1:0]),
      .reg_tbl_addr     (tbl_addr),
      .reg_tbl_wdata    (tbl_wdata),
      .reg_tbl_bank     (tbl_bank),
      .prs_pb_valid     (pb_valid),
      .pob_pb_ready     (pb_ready),
      .prs_pb_data      (pb_bus[111:48]),
      .prs_pb_first     (pb_bus[43]),
      .prs_pb_last      (pb_bus[42]),
      .prs_pb_flow      (pb_bus[41:36]),
      .prs_pb_pos       (pb_bus[35:8]),
      .prs_pb_seg       (pb_bus[7:0]),
      .axs_rd_valid     (ax_valid),
      .pob_ax_ready     (ax_ready),
      .axs_rd_flow      (ax_flow),
      .axs_rd_pos       (ax_pos),
      .axs_rd_bank      (ax_bank),
      .pob_ax_valid     (out_valid),
      .pob_ax_data      (out_data),
      .pob_ax_last      (out_last),
      .pob_ax_hit       (out_hit),
      .bld_cr_valid     (crq_valid),
      .pob_cr_ready     (cr_ready),
      .bld_cr_ctrl      (crq_ctrl),
      .bld_cr_pos       (crq_pos),
      .bld_cr_boff      (crq_boff),
      .bld_cr_nbytes    (crq_nbytes),
      .bld_cr_bank      (crq_bank),
      .pob_cr_valid     (cr_valid),
      .pob_cr_data      (cr_data),
      .pob_cr_last      (cr_last),
      .pob_cr_hit       (cr_hit),
      .pob_rd_pos       (rd_pos),
      .bld_org_valid    (org_valid),
      .bld_org_pos      (org_pos),
      .pob_fev_valid    (fev_valid),
      .pob_fev_flow     (fev_flow),
      .pob_fev_code     (fev_code),
      .pob_fev_amount   (fev_amount),
      .reg_pob_fev_ready(fev_ready)
  );

  assign fev_ready = (cycle % fev_every) == 0;

  // CONFIGURATION
  int payload;  // bytes per packet of a full-size flow
  int nc[NFLOW];
  int ring[NFLOW];
  bit enabled[NFLOW];
  int nflows;  // traffic flows 0 .. nflows-1
  int nread;  // flows the reader asks for at every position
  int nrepeat = 0;  // further requests of flow 0 at every position
  int win = 200;
  int nbf = 8;
  int delay = 180;  // reader lag behind the source in basic frames
  real tbf;  // cycles per basic frame of the source and the reader
  real gap;  // cycles between packets at port rate

  // bank 1 as the bench wrote it, equal to bank 0 unless a commit case changes it
  int nc_b1[NFLOW];
  int ring_b1[NFLOW];
  bit enabled_b1[NFLOW];

  // VSD and Ctrl_AxC, by [bank][flow - 32]
  bit ctl_en[2][2];
  int ctl_khf[2][2];
  int ctl_v[2][2];
  int ctl_ring[2][2];
  int ctl_rh[2][2];
  int lag[2];

  int errors = 0;

  task automatic tbl_write(input int word, input logic [31:0] value);
    @(posedge clk);
    tbl_we <= 1'b1;
    tbl_addr <= word[11:0];
    tbl_wdata <= value;
    @(posedge clk);
    tbl_we <= 1'b0;
  endtask

  // With sparse set, words whose value is zero are left at their reset value
  bit sparse = 1'b0;

  task automatic cfg_write(input int word, input logic [31:0] value);
    if (value != 32'd0 || !sparse) tbl_write(word, value);
  endtask

  task automatic configure();
    int base;
    base = 0;
    for (int c = 0; c < NFLOW; c++) begin
      ring[c] = enabled[c] ? base : 0;
      if (enabled[c]) base += ((win * nc[c] + 63) / 64) * 8;
      cfg_write((CJ_L_AXC >> 2) + 4 * c, {31'd0, enabled[c]});
      cfg_write((CJ_L_AXC >> 2) + 4 * c + 1, nc[c]);
      cfg_write((CJ_L_FLOW >> 2) + 8 * c + 4, ring[c]);
    end
    if (base > 65536) begin
      $display("ERROR rings need %0d bytes", base);
      errors++;
    end
    lcfg = '0;
    lcfg[CJ_LC_NBF_M1_LSB+:8] = nbf - 1;
    lcfg[CJ_LC_WIN_M1_LSB+:10] = 10'(win - 1);
    lcfg_b1 = lcfg;
    nc_b1 = nc;
    ring_b1 = ring;
    enabled_b1 = enabled;
  endtask

  // BANKS
  // A position is at or after h when its hyperframe is, as the units compare them.
  function automatic bit from_h(int p);
    return (p / 256 - int'(cmt_hf) + int'(CJ_HF_MOD)) % int'(CJ_HF_MOD) < int'(CJ_HF_HALF);
  endfunction

  function automatic bit same_banks(int c);
    return enabled[c] == enabled_b1[c] && nc[c] == nc_b1[c] && ring[c] == ring_b1[c];
  endfunction

  // Slot s of an old-bank packet is set valid unless it lies at or after h and the
  // flow's geometry differs between the banks.
  function automatic bit slot_kept(int c, int p, int s);
    if (!cmt_busy || from_h(p) || !from_h(pos_mod(p + s))) return 1'b1;
    return same_banks(c);
  endfunction

  assign ax_bank = cmt_busy && from_h(int'(ax_pos)) ? !act_bank : act_bank;

  // SLOT CONTENT
  // Bit i of the slot of flow c at position e; a variant marks a second copy of a packet.
  function automatic bit slot_bit(int c, int e, int i, int variant);
    int unsigned h;
    h = (c * 32'h9E3779B1) ^ (e * 32'h85EBCA6B) ^ (i * 32'hC2B2AE35) ^ (variant * 32'h27D4EB2F);
    h ^= h >> 15;
    h *= 32'h2C1B3C6D;
    h ^= h >> 12;
    return h[7];
  endfunction

  // Control packets take the geometry of the bank their first hyperframe falls in
  function automatic int ctl_bank(int p);
    return (cmt_busy && from_h(p)) ? int'(!act_bank) : int'(act_bank);
  endfunction

  function automatic int payload_bytes(int c, int p = 0);
    if (c >= NFLOW) return ctl_khf[ctl_bank(p)][c-NFLOW] * ctl_v[ctl_bank(p)][c-NFLOW];
    return (nbf * nc[c] + 7) / 8;
  endfunction

  // Byte b of the hyperframe slot of control flow c at hyperframe e
  function automatic logic [7:0] ctl_byte(int c, int e, int b, int variant);
    int unsigned h;
    h = (c * 32'h9E3779B1) ^ (e * 32'h85EBCA6B) ^ (b * 32'hC2B2AE35) ^ (variant * 32'h27D4EB2F);
    h ^= h >> 15;
    h *= 32'h2C1B3C6D;
    h ^= h >> 13;
    return h[15:8];
  endfunction

  // READER
  bit reader_on = 1'b0;
  bit window_open = 1'b0;
  bit reader_pause = 1'b0;
  longint reader_t0;
  int reader_e0;
  int reader_next;  // next position to request
  int reader_flow;
  int reads_open = 0;
  int req_flow_q[$];
  int req_pos_q[$];

  // PACKETS
  typedef struct {
    int flow;
    int pos;
    int variant;
    longint arrive;
    int outcome;  // expected: 0 accept, else the event code
    bit checked;  // outcome decided when the first word reaches the buffer
  } pkt_t;

  pkt_t port_q[2][$];
  longint backlog[2];
  longint backlog_max[2];
  longint taken_first[$];  // cycle of each packet's first word at the buffer
  int taken_port[$];

  // accepted[key] is the variant written for (flow, position)
  int accepted[longint];
  int n_sent = 0;
  int exp_ev[16];
  int got_ev[16];
  bit predict = 1'b1;

  function automatic longint key(int c, int e);
    return longint'(c) * 64'd1_000_000_000 + longint'(e);
  endfunction

  function automatic int pos_mod(longint p);
    return int'((p % CJ_POS_MOD + CJ_POS_MOD) % CJ_POS_MOD);
  endfunction

  task automatic send(input int port, input int c, input int p, input int variant, input longint at);
    pkt_t k;
    k.flow = c;
    k.pos = pos_mod(p);
    k.variant = variant;
    k.arrive = at;
    k.outcome = -1;
    k.checked = 1'b0;
    port_q[port].push_back(k);
    n_sent++;
  endtask

  // Outcome of a packet by the window rule, with f as the reader has it now.
  // Cases too close to a window edge to be sure of f at the decision are refused.
  function automatic int outcome(pkt_t k, int f, bit exact);
    longint d;
    longint reach;
    longint ahead;
    d = (longint'(k.pos) - longint'(f) + CJ_POS_MOD) % CJ_POS_MOD;
    // furthest f the reader can have when the packet is decided, at most 400 cycles from now
    reach = longint'(f);
    if (reader_on && !reader_pause) begin
      longint sched;
      sched = longint'(reader_e0) + longint'($floor(real'(cycle + 400 - reader_t0) / tbf));
      if (sched > reach) reach = sched;
    end
    ahead = longint'(k.pos) - reach;
    if (!exact && d <= CJ_POS_HALF && (ahead < 1 || (d + nbf > win && ahead + nbf <= win))) begin
      $display("ERROR stimulus: flow %0d position %0d too near a window edge (f %0d)", k.flow, k.pos, f);
      errors++;
    end
    if (!enabled[k.flow] || !window_open) return CJ_FEV_EARLY;
    if (d == 0 || d > CJ_POS_HALF) return CJ_FEV_LATE;
    if (d + nbf > win) return CJ_FEV_EARLY;
    if (accepted.exists(key(k.flow, k.pos))) return CJ_FEV_DUP;
    return 0;
  endfunction

  // PORT SOURCES
  // A packet waits in its port until its arrival time, then streams one word per cycle.
  for (genvar g = 0; g < 2; g++) begin : g_src
    int word_idx = 0;
    int nwords = 0;
    bit busy = 1'b0;

    always @(posedge clk) begin
      if (!rst_n) begin
        word_idx = 0;
      end else if (req_valid[g] && arb_ready[g]) begin
        if (word_idx == 0) begin
          taken_first.push_back(cycle);
          taken_port.push_back(g);
        end
        if (pw_last[g]) begin
          backlog[g] -= payload_bytes(port_q[g][0].flow, port_q[g][0].pos) + WIRE_EXTRA;
          void'(port_q[g].pop_front());
          word_idx = 0;
        end else begin
          word_idx++;
        end
      end
    end

    always_comb begin
      req_valid[g] = 1'b0;
      pw_data[g] = '0;
      pw_count[g] = '0;
      pw_first[g] = 1'b0;
      pw_last[g] = 1'b0;
      pw_flow[g] = '0;
      pw_pos[g] = '0;
      if (port_q[g].size() > 0 && port_q[g][0].arrive <= cycle && rst_n) begin
        automatic pkt_t k = port_q[g][0];
        automatic int nbytes = payload_bytes(k.flow, k.pos);
        automatic int nw = (nbytes + 7) / 8;
        req_valid[g] = 1'b1;
        pw_first[g] = word_idx == 0;
        pw_last[g] = word_idx == nw - 1;
        pw_count[g] = (word_idx == nw - 1 && nbytes % 8 != 0) ? 4'(nbytes % 8) : 4'd8;
        pw_flow[g] = 6'(k.flow);
        pw_pos[g] = 28'(k.pos);
        if (k.flow >= NFLOW) begin
          automatic int v = ctl_v[ctl_bank(k.pos)][k.flow-NFLOW];
          for (int j = 0; j < 8; j++) begin
            automatic int n = word_idx * 8 + j;
            if (n < nbytes) pw_data[g][8*j+:8] = ctl_byte(k.flow, k.pos / 256 + n / v, n % v, k.variant);
          end
        end else begin
          for (int j = 0; j < 8; j++) begin
            for (int b = 0; b < 8; b++) begin
              automatic int i = (word_idx * 8 + j) * 8 + (7 - b);
              automatic int slot = i / nc[k.flow];
              if (word_idx * 8 + j < nbytes && slot < nbf) begin
                pw_data[g][8*j+b] = slot_bit(k.flow, pos_mod(k.pos + slot), i % nc[k.flow], k.variant);
              end
            end
          end
        end
      end
    end
  end

  // Outcome and backlog bookkeeping as packets reach the buffer and the port
  always @(posedge clk) begin
    for (int g = 0; g < 2; g++) begin
      for (int i = 0; i < port_q[g].size(); i++) begin
        if (port_q[g][i].arrive == cycle) begin
          backlog[g] += payload_bytes(port_q[g][i].flow, port_q[g][i].pos) + WIRE_EXTRA;
        end
      end
      if (backlog[g] > backlog_max[g]) backlog_max[g] = backlog[g];
    end
    if (pb_valid && pb_ready && pb_bus[43] && port_q[arb_ready[1] ? 1 : 0][0].flow >= NFLOW) begin
      ctl_taken(port_q[arb_ready[1] ? 1 : 0][0]);
    end else if (pb_valid && pb_ready && pb_bus[43]) begin
      automatic int g = arb_ready[1] ? 1 : 0;
      automatic pkt_t k = port_q[g][0];
      k.outcome = outcome(k, rd_pos, !predict);
      exp_ev[k.outcome]++;
      if (k.outcome == 0) begin
        for (int s = 0; s < nbf; s++) begin
          if (slot_kept(k.flow, k.pos, s)) accepted[key(k.flow, pos_mod(k.pos + s))] = k.variant;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ax_valid && ax_ready) begin
      req_flow_q.push_back(ax_flow);
      req_pos_q.push_back(ax_pos);
      reads_open++;
      if (reader_flow == nread + nrepeat - 1) begin
        reader_flow <= 0;
        reader_next <= reader_next + 1;
      end else begin
        reader_flow <= reader_flow + 1;
      end
    end
  end

  always_comb begin
    ax_valid = reader_on && !reader_pause && rst_n &&
               real'(cycle - reader_t0) >= real'(reader_next - reader_e0) * tbf;
    ax_flow = 5'((reader_flow < nread) ? reader_flow : 0);
    ax_pos = 28'(pos_mod(reader_next));
  end

  // ANSWER CHECK
  int ans_word = 0;
  int hits = 0;
  int misses = 0;

  // Outputs are only taken after reset, because they are random before it
  // when the bench starts from random power-up state
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      automatic int c = req_flow_q[0];
      automatic int e = req_pos_q[0];
      automatic bit want_hit = accepted.exists(key(c, e));
      automatic logic [63:0] want = '0;
      if (want_hit) begin
        for (int j = 0; j < 8; j++) begin
          for (int b = 0; b < 8; b++) begin
            automatic int i = ans_word * 64 + j * 8 + (7 - b);
            if (i < nc[c]) want[8*j+b] = slot_bit(c, e, i, accepted[key(c, e)]);
          end
        end
      end
      if (out_hit !== want_hit || out_data !== want) begin
        if (errors < 20) begin
          $display("ERROR %0d: flow %0d position %0d word %0d hit %0b data %h, expected hit %0b data %h",
                   cycle, c, e, ans_word, out_hit, out_data, want_hit, want);
        end
        errors++;
      end
      if (out_last !== (ans_word == (nc[c] + 63) / 64 - 1)) begin
        $display("ERROR %0d: flow %0d position %0d last on word %0d", cycle, c, e, ans_word);
        errors++;
      end
      if (out_last) begin
        ans_word = 0;
        if (out_hit && cmt_busy && from_h(e)) hits_from_h++;
        if (want_hit) begin
          hits++;
          accepted.delete(key(c, e));
        end else begin
          misses++;
          exp_ev[CJ_FEV_LOST]++;
        end
        void'(req_flow_q.pop_front());
        void'(req_pos_q.pop_front());
        reads_open--;
      end else begin
        ans_word++;
      end
    end
    if (rst_n && fev_valid && fev_ready) got_ev[fev_code] += int'(fev_amount);
  end

  // TRAFFIC
  // The source makes flow c's packet at position p once basic frame p + nbf - 1 is in,
  // packets of all flows in turn, one every tbf * nbf / nflows cycles.
  longint src_t0;
  int src_p0;

  function automatic longint made_at(int p);
    return src_t0 + longint'(real'(p - src_p0 + nbf) * tbf);
  endfunction

  task automatic wait_idle();
    while (port_q[0].size() + port_q[1].size() > 0) @(posedge clk);
    repeat (600) @(posedge clk);
  endtask

  task automatic start(input int first_pos);
    wait (pb_ready === 1'b1);
    repeat (5) @(posedge clk);
    src_t0 = cycle;
    src_p0 = first_pos;
    reader_e0 = first_pos;
    reader_next = first_pos;
    reader_flow = 0;
    reader_t0 = src_t0 + longint'(real'(delay) * tbf);
    @(posedge clk);
    org_valid <= 1'b1;
    org_pos <= 28'(first_pos);
    @(posedge clk);
    org_valid <= 1'b0;
    window_open = 1'b1;
    reader_on = 1'b1;
  endtask

  // MIXED TRAFFIC, HOLD AND EDGES
  task automatic run_mix();
    int p;
    int n;
    longint release_at;
    longint hold_from;
    longint last_at;
    int f;

    nflows = 10;
    nread = 12;
    for (int c = 0; c < NFLOW; c++) begin
      nc[c] = (c % 2 == 0) ? 256 : 248;
      enabled[c] = c < nread && c != OFF_FLOW;
      if (c >= nread) nc[c] = 64;
    end
    nc[EDGE_FLOW] = 64;
    nc[OFF_FLOW] = 64;
    tbf = 150.0;
    configure();
    start(1000);

    // steady 10 Gb/s, flows alternate between ports, duplicates back to back
    n = 0;
    for (p = 1000; p < 1000 + 40 * nbf; p += nbf) begin
      for (int c = 0; c < nflows; c++) begin
        send(c % 2, c, p, 0, made_at(p) + longint'(real'(c) * tbf * nbf / nflows));
        if (n % 7 == 3) send(c % 2, c, p, 1, made_at(p) + longint'(real'(c) * tbf * nbf / nflows));
        if (n % 11 == 5) send(1 - c % 2, c, p, 2, made_at(p) + longint'(real'(c) * tbf * nbf / nflows));
        n++;
      end
    end

    // a 40 us hold, then the held packets back to back at port rate on port 0
    hold_from = made_at(p);
    release_at = hold_from + HOLD_CYCLES;
    last_at = release_at;
    for (; p < 1000 + 120 * nbf; p += nbf) begin
      for (int c = 0; c < nflows; c++) begin
        longint at;
        at = made_at(p) + longint'(real'(c) * tbf * nbf / nflows);
        if (at < release_at) at = release_at;
        if (at < last_at) at = last_at;
        last_at = at + longint'(real'(payload_bytes(c) + WIRE_EXTRA) * CYC_PER_BYTE + 0.999);
        send(0, c, p, 0, at);
      end
    end
    wait_idle();
    $display("burst after a 40 us hold: at most %0d bytes waiting at port 0", backlog_max[0]);
    if (backlog_max[0] > RX_BYTES) begin
      $display("ERROR the receive buffer of %0d bytes would overflow", RX_BYTES);
      errors++;
    end

    // window edges with the reader stopped, f then stays put
    reader_pause = 1'b1;
    while (reads_open > 0) @(posedge clk);
    repeat (50) @(posedge clk);
    predict = 1'b0;
    f = int'(rd_pos);
    send(0, EDGE_FLOW, f, 0, cycle);
    send(0, EDGE_FLOW, f - 5, 0, cycle);
    send(0, EDGE_FLOW, f + 1, 0, cycle);
    send(0, EDGE_FLOW, f + 1, 1, cycle);
    send(1, EDGE_FLOW, f + 1, 2, cycle);
    send(0, EDGE_FLOW, f + 1 + nbf, 0, cycle);
    send(1, EDGE_FLOW, f + win - nbf, 0, cycle);
    send(0, EDGE_FLOW, f + win - nbf + 1, 0, cycle);
    send(1, OFF_FLOW, f + 20, 0, cycle);
    wait_idle();
    predict = 1'b1;
    reader_pause = 1'b0;

    // the reader plays the rest of the window
    while (reader_next < f + win + 2) @(posedge clk);
    while (reads_open > 0) @(posedge clk);
  endtask

  // LINE RATE AND CAPACITY
  // One port delivers one link's packets at its line rate with the reader consuming at the same rate,
  // then a queue of packets shows how many cycles the writer needs per packet.
  task automatic run_rate(input int bytes);
    int p;
    int k;
    int first_idx;
    longint at;
    real period;
    real interval;
    int nq;

    for (int c = 0; c < NFLOW; c++) begin
      enabled[c] = 1'b0;
      nc[c] = 64;
    end
    if (bytes <= 256) begin
      nflows = 10;
      for (int c = 0; c < nflows; c++) begin
        nc[c] = bytes == 256 ? ((c % 2 == 0) ? 256 : 248) : bytes;
        enabled[c] = 1'b1;
      end
      nq = 30;
    end else begin
      nflows = 1;
      nc[0] = 1500;
      enabled[0] = 1'b1;
      nq = 16;
    end
    nread = nflows;
    delay = 40;
    interval = real'(bytes + WIRE_EXTRA) * CYC_PER_BYTE;
    tbf = interval * nflows / nbf;
    configure();
    start(2000);

    // line rate
    k = 0;
    at = made_at(2000);
    for (p = 2000; p < 2000 + 48 * nbf; p += nbf) begin
      for (int c = 0; c < nflows; c++) begin
        send(0, c, p, 0, src_t0 + longint'(real'(nbf) * tbf + real'(k) * interval));
        k++;
      end
    end
    wait_idle();
    if (backlog_max[0] > RX_BYTES) begin
      $display("ERROR line rate not sustained: %0d bytes waiting at most", backlog_max[0]);
      errors++;
    end
    $display("line rate: %0d packets of %0d bytes every %.1f cycles, at most %0d bytes waiting",
             k, bytes, interval, backlog_max[0]);

    // queue of packets all present at once
    first_idx = taken_first.size();
    for (int i = 0; i < nq; i++) begin
      send(0, i % nflows, p + (2 + i / nflows) * nbf, 0, cycle);
    end
    wait_idle();
    period = real'(taken_first[taken_first.size()-1] - taken_first[first_idx]) / real'(nq - 1);
    $display("writer: %.1f cycles per packet of %0d bytes, port interval %.1f", period, bytes, interval);
    if (period >= interval) begin
      $display("ERROR writer slower than the port");
      errors++;
    end

    while (reads_open > 0 || reader_next < p + (nq / nflows + 4) * nbf) @(posedge clk);
  endtask

  // MANY SLOTS PER PACKET
  // Packets of 128 slots of 16 bits from 30 flows close together and arrive back to back,
  // in the last round all at once.
  task automatic run_slots();
    int p;
    longint at;
    longint last_at;
    real interval;
    real period;
    longint paced_max;

    nflows = 30;
    nread = 30;
    nbf = 128;
    win = 300;
    delay = 200;
    for (int c = 0; c < NFLOW; c++) begin
      nc[c] = 16;
      enabled[c] = c < nflows;
    end
    interval = real'(payload_bytes(0) + WIRE_EXTRA) * CYC_PER_BYTE;
    tbf = 150.0;
    configure();
    start(3000);

    last_at = 0;
    for (p = 3000; p < 3000 + 3 * nbf; p += nbf) begin
      for (int c = 0; c < nflows; c++) begin
        // the last round is queued at once to show the writer period
        at = made_at(p);
        if (at < last_at && p < 3000 + 2 * nbf) at = last_at;
        last_at = at + longint'(interval + 0.999);
        send(0, c, p, 0, at);
      end
    end
    while (cycle < made_at(3000 + 2 * nbf) - 1) @(posedge clk);
    paced_max = backlog_max[0];
    wait_idle();
    if (paced_max > RX_BYTES) begin
      $display("ERROR line rate not sustained: %0d bytes waiting at most", paced_max);
      errors++;
    end
    // period over the queued round
    period = real'(taken_first[taken_first.size()-1] - taken_first[taken_first.size()-nflows]) / real'(nflows - 1);
    $display("slots: packets of %0d slots every %.1f cycles, at most %0d bytes waiting, writer %.1f cycles per packet",
             nbf, interval, paced_max, period);
    if (period >= interval) begin
      $display("ERROR writer slower than the port");
      errors++;
    end
    while (reads_open > 0 || reader_next < p + nbf) @(posedge clk);
  endtask

  // PACKETS ACROSS A COMMIT
  // Old-bank packets whose last basic frames lie at or after h, with bank 1 differing
  // from bank 0 in one field per flow. A flow that agrees in both banks keeps every slot;
  // the others leave the slots from h on invalid, and those positions count lost.
  int hits_from_h = 0;

  // The bank changes a cycle after the last write, so no write samples it as it moves
  task automatic bank1_write(input int first, input int last);
    @(posedge clk);
    tbl_bank = 1'b1;
    for (int c = first; c <= last; c++) begin
      tbl_write((CJ_L_AXC >> 2) + 4 * c, {31'd0, enabled_b1[c]});
      tbl_write((CJ_L_AXC >> 2) + 4 * c + 1, nc_b1[c]);
      tbl_write((CJ_L_FLOW >> 2) + 8 * c + 4, ring_b1[c]);
    end
    @(posedge clk);
    tbl_bank = 1'b0;
  endtask

  task automatic send_span(input int h);
    int first;
    first = h * 256 - nbf * 2 - nbf / 2;
    for (int p = first; p < h * 256; p += nbf) begin
      for (int c = 0; c < nflows; c++) begin
        send(c % 2, c, p, 0, made_at(p) + longint'(real'(c) * tbf * nbf / nflows));
      end
    end
    while (reader_next < h * 256 + nbf * 2) @(posedge clk);
    while (reads_open > 0) @(posedge clk);
  endtask

  task automatic run_commit();
    nflows = 4;
    nread = 4;
    for (int c = 0; c < NFLOW; c++) begin
      nc[c] = (c % 2 == 0) ? 256 : 248;
      enabled[c] = c < nflows;
    end
    tbf = 150.0;
    configure();

    // bank 1: flow 0 the same, flow 1 another N_c, flow 2 another ring base, flow 3 disabled
    nc_b1[1] = 256;
    ring_b1[2] = 32768;
    enabled_b1[3] = 1'b0;
    bank1_write(0, nflows - 1);
    repeat (4) @(posedge clk);
    cmt_hf = 20'd4;
    cmt_busy = 1'b1;
    start(4 * 256 - 20);
    send_span(4);

    // bank 1 agrees again for every flow
    nc_b1 = nc;
    ring_b1 = ring;
    enabled_b1 = enabled;
    bank1_write(1, nflows - 1);
    cmt_hf = 20'd5;
    send_span(5);

    // a bank 0 write gives flow 1 another N_c
    nc[1] = 256;
    cfg_write((CJ_L_AXC >> 2) + 4 + 1, nc[1]);
    cmt_hf = 20'd6;
    send_span(6);

    $display("commit: %0d slots at or after h played from old-bank packets", hits_from_h);
    if (hits_from_h != 32) begin
      $display("ERROR %0d slots at or after h played, expected 32", hits_from_h);
      errors++;
    end
  endtask

  // BANK AGREEMENT BITS
  // Random table writes to both banks against a model of the compared fields, from random
  // power-up state and again across a core reset with the banks apart.
  bit m_en[2][NFLOW];
  int m_nc[2][NFLOW];
  int m_ring[2][NFLOW];
  int same_checks = 0;
  int same_apart = 0;  // checks with some flow apart

  task automatic check_same(input string when);
    logic [NFLOW-1:0] want;
    for (int c = 0; c < NFLOW; c++) begin
      want[c] = m_en[0][c] == m_en[1][c] && m_nc[0][c] == m_nc[1][c] && m_ring[0][c] == m_ring[1][c];
    end
    same_checks++;
    if (want != '1) same_apart++;
    if (dut.tb_same !== want) begin
      if (errors < 20) $display("ERROR %0d %s: same %h, expected %h", cycle, when, dut.tb_same, want);
      errors++;
    end
  endtask

  task automatic clear_model();
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < NFLOW; c++) begin
        m_en[b][c] = 1'b0;
        m_nc[b][c] = 0;
        m_ring[b][c] = 0;
      end
    end
  endtask

  task automatic random_writes(input int n);
    int c;
    int word;
    logic [31:0] value;
    for (int i = 0; i < n; i++) begin
      // few flows and values, so the banks often agree
      c = ($urandom % 4 == 0) ? NFLOW - 1 : int'($urandom % 4);
      word = $urandom % 5;
      value = $urandom;
      tbl_bank = 1'($urandom);
      case (word)
        0: begin
          value[CJ_AX_EN] = 1'($urandom % 2);
          tbl_write((CJ_L_AXC >> 2) + 4 * c, value);
          m_en[tbl_bank][c] = value[CJ_AX_EN];
        end
        1: begin
          value[CJ_AX_NC_LSB+:12] = ($urandom % 2) ? 12'd16 : 12'd248;
          tbl_write((CJ_L_AXC >> 2) + 4 * c + 1, value);
          m_nc[tbl_bank][c] = int'(value[CJ_AX_NC_LSB+:12]);
        end
        2: begin
          value[CJ_FL_RING_LSB+:16] = ($urandom % 2) ? 16'h0000 : 16'h4000;
          tbl_write((CJ_L_FLOW >> 2) + 8 * c + 4, value);
          m_ring[tbl_bank][c] = int'(value[CJ_FL_RING_LSB+:16]);
        end
        3: tbl_write((CJ_L_AXC >> 2) + 4 * c + 2, value);
        default: tbl_write((CJ_L_FLOW >> 2) + 8 * c + 5, value);
      endcase
      repeat (4) @(posedge clk);
      check_same($sformatf("flow %0d word %0d bank %0d", c, word, tbl_bank));
    end
    tbl_bank = 1'b0;
  endtask

  task automatic run_same();
    clear_model();
    check_same("after reset");
    random_writes(400);

    // leave the banks apart, then reset
    while (dut.tb_same == '1) random_writes(1);
    @(posedge clk);
    #0.5 rst_n = 1'b0;
    clear_model();
    #1 check_same("in reset");
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    check_same("after the second reset");
    random_writes(100);
    $display("same: %0d checks, %0d with a flow apart", same_checks, same_apart);
    if (same_apart == 0 || same_apart == same_checks) begin
      $display("ERROR stimulus: the banks never agreed or never differed");
      errors++;
    end
  endtask

  // CONTROL PACKETS ACROSS A COMMIT
  // VSD packets of K_hf 2 and Ctrl_AxC packets of K_hf 3 that start before h and reach it.
  // A packet keeps its slots from h on when its flow and L agree in both banks; otherwise
  // those slots play as zeros and count lost. The bench reads every byte of each slot.
  typedef struct {
    int flow;
    int hf;
    int boff;
    int nbytes;
    bit bank;
    bit tail;  // request that reads the last byte of the slot
  } creq_t;

  creq_t crq_q[$];  // waiting at the request port
  creq_t crq_open[$];  // taken, answer pending
  int ctl_accepted[longint];  // variant written for (flow, hyperframe)
  bit ctl_old_kept[longint];  // slot at or after h kept from an old-bank packet
  bit ctl_lost_seen[longint];
  int ctl_x;  // next hyperframe to read
  int ctl_next[2];  // first hyperframe not yet covered by a packet
  int ctl_kept = 0;
  int ctl_cut = 0;
  int ctl_played_kept = 0;
  int ctl_hits = 0;
  int ctl_misses = 0;
  int cr_word = 0;

  function automatic bit ctl_same(int c);
    int f = c - NFLOW;
    return ctl_en[0][f] == ctl_en[1][f] && ctl_khf[0][f] == ctl_khf[1][f] && ctl_v[0][f] == ctl_v[1][f] &&
           ctl_ring[0][f] == ctl_ring[1][f] && ctl_rh[0][f] == ctl_rh[1][f] && lag[0] == lag[1];
  endfunction

  // Expected slots of a control packet, decided when its first word reaches the buffer
  function automatic void ctl_taken(pkt_t k);
    int b = ctl_bank(k.pos);
    int hf = k.pos / 256;
    bit reach;
    for (int s = 0; s < ctl_khf[b][k.flow-NFLOW]; s++) begin
      reach = cmt_busy && !from_h(k.pos) && from_h((hf + s) * 256);
      if (reach && !ctl_same(k.flow)) begin
        ctl_cut++;
      end else begin
        if (reach) begin
          ctl_kept++;
          ctl_old_kept[key(k.flow, hf + s)] = 1'b1;
        end
        ctl_accepted[key(k.flow, hf + s)] = k.variant;
      end
    end
  endfunction

  always_comb begin
    crq_valid = rst_n && crq_q.size() > 0;
    crq_ctrl = 1'b0;
    crq_pos = '0;
    crq_boff = '0;
    crq_nbytes = '0;
    crq_bank = 1'b0;
    if (crq_q.size() > 0) begin
      crq_ctrl = crq_q[0].flow == NFLOW + 1;
      crq_pos = 28'(crq_q[0].hf * 256);
      crq_boff = 13'(crq_q[0].boff);
      crq_nbytes = 5'(crq_q[0].nbytes);
      crq_bank = crq_q[0].bank;
    end
  end

  always @(posedge clk) begin
    if (crq_valid && cr_ready) begin
      crq_open.push_back(crq_q[0]);
      void'(crq_q.pop_front());
    end
  end

  always @(posedge clk) begin
    if (rst_n && cr_valid) begin
      automatic creq_t r = crq_open[0];
      automatic longint kk = key(r.flow, r.hf);
      automatic bit want_hit = ctl_accepted.exists(kk);
      automatic logic [63:0] want = '0;
      if (want_hit) begin
        for (int j = 0; j < 8; j++) begin
          if (cr_word * 8 + j < r.nbytes) want[8*j+:8] = ctl_byte(r.flow, r.hf, r.boff + cr_word * 8 + j, ctl_accepted[kk]);
        end
      end
      if (cr_hit !== want_hit || cr_data !== want) begin
        if (errors < 20) begin
          $display("ERROR %0d: flow %0d hyperframe %0d byte %0d hit %0b data %h, expected hit %0b data %h",
                   cycle, r.flow, r.hf, r.boff + cr_word * 8, cr_hit, cr_data, want_hit, want);
        end
        errors++;
      end
      if (cr_last !== (cr_word == (r.nbytes + 7) / 8 - 1)) begin
        $display("ERROR %0d: flow %0d hyperframe %0d byte %0d last on word %0d", cycle, r.flow, r.hf, r.boff, cr_word);
        errors++;
      end
      if (cr_last) begin
        cr_word = 0;
        if (!want_hit && !ctl_lost_seen.exists(kk)) begin
          ctl_lost_seen[kk] = 1'b1;
          exp_ev[CJ_FEV_LOST]++;
        end
        if (r.tail) begin
          if (cr_hit) ctl_hits++;
          else ctl_misses++;
          if (want_hit && cr_hit && ctl_old_kept.exists(kk)) ctl_played_kept++;
          ctl_accepted.delete(kk);
        end
        void'(crq_open.pop_front());
      end else begin
        cr_word++;
      end
    end
  end

  task automatic ctl_write(input int b);
    int w;
    @(posedge clk);
    tbl_bank = 1'(b);
    for (int f = 0; f < 2; f++) begin
      w = (CJ_L_FLOW >> 2) + 8 * (NFLOW + f);
      tbl_write(w, 32'(ctl_en[b][f]) << CJ_FL_EN);
      tbl_write(w + 4, 32'(ctl_ring[b][f]) << CJ_FL_RING_LSB);
      tbl_write(w + 5, 32'(ctl_khf[b][f]) << CJ_FL_KHF_LSB);
      tbl_write(w + 6, (32'(ctl_v[b][f]) << CJ_FL_VBYTES_LSB) | (32'(ctl_rh[b][f]) << CJ_FL_RING_HF_LSB));
    end
    @(posedge clk);
    tbl_bank = 1'b0;
    // between edges, so the checker and the unit see the lag change in the same cycle
    @(negedge clk);
    lcfg[CJ_LC_LAG_LSB+:8] = 8'(lag[0]);
    lcfg_b1[CJ_LC_LAG_LSB+:8] = 8'(lag[1]);
  endtask

  // Every byte of the slot, 16 at a time, from the bank the builder would name
  task automatic ctl_read(input int c, input int hf);
    creq_t r;
    int b;
    int v;
    b = ctl_bank(hf * 256);
    v = ctl_v[b][c-NFLOW];
    for (int o = 0; o < v; o += 16) begin
      r.flow = c;
      r.hf = hf;
      r.boff = o;
      r.nbytes = (v - o < 16) ? v - o : 16;
      r.bank = 1'(b);
      r.tail = o + 16 >= v;
      crq_q.push_back(r);
    end
  endtask

  // Hyperframes up to stop - 1, a packet of flow f starting lead[f] hyperframes before h.
  // Each packet is sent once the reader has fetched the hyperframe before it.
  task automatic ctl_run(input int h, input int lead[2], input int stop);
    int k;
    cmt_hf = 20'(h);
    for (; ctl_x < stop; ctl_x++) begin
      for (int f = 0; f < 2; f++) begin
        k = ctl_khf[ctl_bank(ctl_x * 256)][f];
        if (ctl_x >= ctl_next[f] && ctl_x + k <= stop && ((ctl_x - h + lead[f]) % k + k) % k == 0) begin
          send(f, NFLOW + f, ctl_x * 256, 0, cycle);
          ctl_next[f] = ctl_x + k;
        end
      end
      wait_idle();
      repeat (600) @(posedge clk);
      ctl_read(NFLOW, ctl_x);
      ctl_read(NFLOW + 1, ctl_x);
      while (crq_q.size() > 0 || crq_open.size() > 0) @(posedge clk);
    end
  endtask

  task automatic run_ctl_same();
    nflows = 0;
    nread = 0;
    for (int c = 0; c < NFLOW; c++) begin
      enabled[c] = 1'b0;
      nc[c] = 64;
    end
    configure();
    for (int b = 0; b < 2; b++) begin
      ctl_en[b] = '{1'b1, 1'b1};
      ctl_khf[b] = '{2, 3};
      ctl_v[b] = '{690, 152};
      ctl_ring[b] = '{0, 8192};
      ctl_rh[b] = '{8, 8};
      lag[b] = 2;
    end
    ctl_write(0);
    ctl_write(1);
    cmt_busy = 1'b1;
    cmt_hf = 20'd22;

    // origin at egress hyperframe 20, so fc is 17
    wait (pb_ready === 1'b1);
    repeat (5) @(posedge clk);
    org_valid <= 1'b1;
    org_pos <= 28'(20 * 256);
    @(posedge clk);
    org_valid <= 1'b0;
    repeat (5) @(posedge clk);
    ctl_x = 18;
    ctl_next = '{0, 0};

    // both banks equal, packets over h - 1 and h (and h + 1)
    ctl_run(22, '{1, 1}, 26);
    // Ctrl_AxC over h - 2 to h
    ctl_run(30, '{1, 2}, 34);
    // L differs
    lag[1] = 3;
    ctl_write(1);
    ctl_run(38, '{1, 1}, 42);
    // VSD ring slots differ, Ctrl_AxC agrees
    lag[1] = 2;
    ctl_rh[1][0] = 9;
    ctl_write(1);
    ctl_run(46, '{1, 1}, 50);

    $display("ctl_same: %0d slots at or after h kept, %0d played, %0d cut; %0d slots hit, %0d missed",
             ctl_kept, ctl_played_kept, ctl_cut, ctl_hits, ctl_misses);
    if (ctl_kept != 7 || ctl_played_kept != 7 || ctl_cut != 4) begin
      $display("ERROR expected 7 slots kept and played and 4 cut");
      errors++;
    end
    foreach (ctl_accepted[k]) begin
      $display("ERROR control slot %0d never read", k);
      errors++;
      break;
    end
  endtask

  // CORE RESET IN MID-PACKET
  // Reset falls while a packet streams into the buffer. A packet offered in the first cycle
  // after reset must wait for the validity sweep and is dropped as early (window not open).
  task automatic run_reset();
    int p;
    longint t_release;
    int early_takes;

    nflows = 10;
    nread = 10;
    for (int c = 0; c < NFLOW; c++) begin
      nc[c] = (c % 2 == 0) ? 256 : 248;
      enabled[c] = c < nflows;
    end
    tbf = 150.0;
    configure();
    start(1000);
    for (p = 1000; p < 1000 + 20 * nbf; p += nbf) begin
      for (int c = 0; c < nflows; c++) begin
        send(c % 2, c, p, 0, made_at(p) + longint'(real'(c) * tbf * nbf / nflows));
      end
    end
    while (taken_first.size() < 40) @(posedge clk);
    do @(posedge clk); while (!(pb_valid && pb_ready && !pb_bus[43] && !pb_bus[42]));
    #0.5 rst_n = 1'b0;
    $display("core reset at %0d in mid-packet, %0d packets taken", cycle, taken_first.size());

    // the reset clears every expectation
    port_q[0].delete();
    port_q[1].delete();
    accepted.delete();
    req_flow_q.delete();
    req_pos_q.delete();
    reads_open = 0;
    ans_word = 0;
    reader_on = 1'b0;
    window_open = 1'b0;
    backlog = '{0, 0};
    for (int i = 0; i < 16; i++) begin
      exp_ev[i] = 0;
      got_ev[i] = 0;
    end
    repeat (10) @(posedge clk);
    #0.5 rst_n = 1'b1;
    t_release = cycle;
    send(0, 3, 4000, 0, cycle);

    // nothing is taken while the validity RAM is swept
    early_takes = 0;
    repeat (32000) begin
      @(posedge clk);
      if (pb_valid && pb_ready) early_takes++;
    end
    if (early_takes != 0) begin
      $display("ERROR %0d words taken during the validity sweep", early_takes);
      errors++;
    end
    configure();
    wait (pb_ready === 1'b1);
    $display("ready again %0d cycles after reset", cycle - t_release);
    wait_idle();

    start(5000);
    for (p = 5000; p < 5000 + 20 * nbf; p += nbf) begin
      for (int c = 0; c < nflows; c++) begin
        send(c % 2, c, p, 0, made_at(p) + longint'(real'(c) * tbf * nbf / nflows));
      end
    end
    wait_idle();
    while (reads_open > 0 || reader_next < p + nbf) @(posedge clk);
  endtask

  // LOST EVENTS AT A SLOW COUNTER UNIT
  // No packet arrives, so every request of 32 flows misses, while the counter
  // unit serves this source once every fev_every cycles. The reader must
  // still take each position's requests within its basic frame.
  task automatic run_events();
    longint due;
    longint lag;
    longint lag_max = 0;
    longint held = 0;

    nflows = 0;
    nread = NFLOW;
    for (int c = 0; c < NFLOW; c++) begin
      nc[c] = 16;
      enabled[c] = 1'b1;
    end
    tbf = 150.0;
    configure();
    start(2000);
    while (reader_next < 2000 + 400) begin
      @(posedge clk);
      if ((dut.u_rd.rd_hold || dut.u_crd.crd_hold) && !dut.clr_busy) held++;
      if (ax_valid && ax_ready && reader_flow == nread - 1) begin
        due = reader_t0 + longint'(real'(reader_next - reader_e0) * tbf);
        lag = cycle - due;
        if (lag > lag_max) lag_max = lag;
      end
    end
    $display("events: %0d flows lost at every position, counter unit every %0d cycles", nread, fev_every);
    $display("events: last request of a position at most %0d cycles after it fell due, reader held %0d cycles",
             lag_max, held);
    if (lag_max >= longint'(tbf)) begin
      $display("ERROR the reader falls behind its basic frames");
      errors++;
    end
    if (held != 0) begin
      $display("ERROR the reader was held by the event path");
      errors++;
    end
    reader_pause = 1'b1;
    while (reads_open > 0) @(posedge clk);
    repeat (2000) @(posedge clk);
  endtask

  // WORST CASE OF THE LOST COUNTS
  // Every flow misses at every position, and flow 0 is asked 40 more times
  // at each position, so it misses in about half the cycles while the sweep
  // waits on the other 31 flows. Late packets keep the writer queue full, so
  // each handover of a count waits for a writer event, and the counter unit
  // takes one event in fev_every cycles. Each miss must still reach it.
  task automatic run_lost_worst();
    int lost_max = 0;
    int late_sent = 0;
    longint next_late;

    nflows = 0;
    nread = NFLOW;
    nrepeat = 40;
    for (int c = 0; c < NFLOW; c++) begin
      nc[c] = 16;
      enabled[c] = 1'b1;
    end
    tbf = 80.0;
    configure();
    start(2000);
    next_late = cycle + 100;
    while (reader_next < 2000 + 200) begin
      @(posedge clk);
      if (cycle >= next_late) begin
        send(late_sent % 2, 12, 0, 0, cycle);
        late_sent++;
        next_late = cycle + 3;
      end
      for (int c = 0; c < 34; c++) begin
        if (int'(dut.lost_cnt[c]) > lost_max) lost_max = int'(dut.lost_cnt[c]);
      end
    end
    $display("lost_worst: %0d late packets, largest LOST count waiting %0d, counter unit every %0d cycles",
             late_sent, lost_max, fev_every);
    if (lost_max <= 255) begin
      $display("ERROR stimulus: no LOST count passed 255, so the case is not reached");
      errors++;
    end
    reader_pause = 1'b1;
    while (reads_open > 0) @(posedge clk);
    wait_idle();
    repeat (4000) @(posedge clk);
  endtask

  // MAIN
  initial begin
    string mode;
    int bytes;
    if (!$value$plusargs("MODE=%s", mode)) mode = "mix";
    if (!$value$plusargs("PAYLOAD=%d", bytes)) bytes = 256;
    if (!$value$plusargs("FEV_EVERY=%d", fev_every)) fev_every = 1;
    void'($urandom(SEED));
    for (int i = 0; i < 16; i++) begin
      exp_ev[i] = 0;
      got_ev[i] = 0;
    end
    backlog = '{0, 0};
    backlog_max = '{0, 0};
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    if (mode == "rate") run_rate(bytes);
    else if (mode == "slots") run_slots();
    else if (mode == "sparse") begin
      sparse = 1'b1;
      run_slots();
    end
    else if (mode == "reset") run_reset();
    else if (mode == "commit") run_commit();
    else if (mode == "same") run_same();
    else if (mode == "ctl_same") run_ctl_same();
    else if (mode == "events") run_events();
    else if (mode == "lost_worst") run_lost_worst();
    else run_mix();
    reader_pause = 1'b1;
    repeat (20) @(posedge clk);
    while (reads_open > 0) @(posedge clk);
    repeat (200) @(posedge clk);

    foreach (accepted[k]) begin
      $display("ERROR accepted slot %0d never read", k);
      errors++;
      break;
    end
    $display("packets %0d, slots hit %0d, missed %0d", n_sent, hits, misses);
    foreach (exp_ev[i]) begin
      if (i == 0) continue;
      if (exp_ev[i] != got_ev[i]) begin
        $display("ERROR event code %0d: %0d counted, %0d expected", i, got_ev[i], exp_ev[i]);
        errors++;
      end else if (exp_ev[i] != 0) begin
        $display("event code %0d: %0d", i, got_ev[i]);
      end
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL (timeout)");
    $finish;
  end

endmodule
