  // COMMIT WITH BUSY RISING AT AN INGRESS HYPERFRAME START

  // Completion of the COMMIT write over the sweep, in core cycles after the
  // framer beat that starts the hyperframe. BUSY rises a few cycles before the
  // write completes and the tracker takes the beat a few cycles after it is
  // sent, so the window spans both latencies with margin.
  localparam int EDGE_FIRST = -2;
  localparam int EDGE_LAST = 18;

  // Cycle of the framer beat that starts hyperframe hf of link 0
  function automatic longint edge_hf_cycle(longint hf);
    longint period = longint'(bf_period_milli) * 256 / 1000;
    longint p = fr_pos[0] / 256 * 256;
    if (!src_time[0].exists(p)) p = (p + POS_MOD - 256) % POS_MOD;
    return src_time[0][p] + (hf - p / 256) * period;
  endfunction

  // Write COMMIT with GO for label h from the clock edge of cycle go, so that
  // the SETUP phase starts at the next pclk edge, then fold the new bank into
  // the model once the commit is done. done is the cycle in which the write
  // completed.
  task automatic edge_commit(link_cfg next, int h, longint go, output longint done);
    bit [31:0] status;
    bank_expect(next, h);
    do @(posedge clk); while (cycle < go);
    if (cycle != go) fail($sformatf("COMMIT write for label %0d placed at cycle %0d, %0d late", h, cycle, cycle - go));
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | ((h % 150) << 16) | (h / 150));
    done = cycle;
    read_status(0, status);
    if (status[2] || !status[0]) fail($sformatf("link 0 commit at hyperframe %0d not accepted, STATUS 0x%08x", h, status));
    wait_commit_done(0, 4000);
    bank_fold(next);
  endtask

  // Live commits of link 0 that flip the slow C&M bit order and move
  // container 1 between phases 1 and 2, each for the label two hyperframes
  // after the one whose start it meets. APB runs at the core clock, so the
  // COMMIT write moves by one core cycle per commit. N_bf 3 leaves a packet
  // open at every hyperframe start. Container 0 is kept by every commit and
  // sends that packet whole, and container 1 discards it, so a bank taken a
  // hyperframe early moves container 1's packet grid.
  task automatic test_commit_edge();
    /*verilator no_inline_task*/
    link_cfg next;
    longint go;
    longint done;
    longint start;
    longint latency;
    longint hf;
    int h;
    string offsets = "";
    pclk_core = 1'b1;
    bf_period_milli = 20000;
    cfg[0].cwb = 2;
    cfg[0].lag = 0;
    cfg[0].default_map();
    cfg[0].win = 128;
    cfg[0].delay = delay_cycles(64);
    cfg[0].nbf = 3;
    axc_flow(0, 0, 30, 0, 2, 0, 1);
    axc_flow(0, 1, 44, 40, 1, 0, 2);
    fast_program = 1;
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 1);

    // Write latency, from a commit in the middle of a hyperframe
    next = new cfg[0];
    next.msb_first = 1;
    program_link(0, next);
    hf = fr_pos[0] / 256 + 1;
    go = edge_hf_cycle(hf) + (edge_hf_cycle(hf + 1) - edge_hf_cycle(hf)) / 2;
    edge_commit(next, int'(hf + 2), go, done);
    latency = done - go;
    $display("link 0: COMMIT write completes %0d cycles after it starts", latency);

    // Sweep of the write across the hyperframe start
    for (int offset = EDGE_FIRST; offset <= EDGE_LAST; offset++) begin
      int errors_before = errors;
      next = new cfg[0];
      next.msb_first = !cfg[0].msb_first;
      next.axc_phase[1] = 3 - cfg[0].axc_phase[1];
      program_link(0, next);
      hf = fr_pos[0] / 256 + 1;
      while (edge_hf_cycle(hf) - latency + offset < longint'(cycle) + 16) hf++;
      start = edge_hf_cycle(hf);
      h = int'((hf + 2) % HF_MOD);
      edge_commit(next, h, start - latency + offset, done);
      offsets = {offsets, $sformatf(" %0d", done - start)};
      $display("link 0: commit at hyperframe %0d, write in cycles %0d to %0d from the start of hyperframe %0d, %0d new errors",
               h, offset - latency, done - start, hf, errors - errors_before);
    end
    $display("link 0: writes completed at%s cycles after a hyperframe start", offsets);
    run_hyperframes(0, 1);
    fast_program = 0;
    freeze_far_end();
    bank_check('{2, 1});
  endtask

  task automatic run_test_commit_edge(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "commit_edge": test_commit_edge();
      default: found = 0;
    endcase
  endtask
