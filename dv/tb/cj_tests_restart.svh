  // EGRESS RESTART

  // Commit link 0 two hyperframes ahead of its ingress with the given bank, and follow it in the model
  // With lap_from set, h is moved on until h + lag is one ring slot past
  // lap_from modulo the four-hyperframe control ring
  task automatic commit_ahead(link_cfg next, output int h, input longint lap_from = -1);
    bit [31:0] value;
    bit [31:0] status;
    program_link(0, next);
    rd(lbase(0) + L_ING_HF, value);
    h = (value[19:0] + 2) % HF_MOD;
    if (lap_from >= 0) while (((longint'(h) + next.lag) - lap_from) % 4 != 1) h = (h + 1) % HF_MOD;
    cfg_new[0] = next;
    grid_origin_new[0] = longint'(h) * 256;
    cfg_switch_hf[0] = h;
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | ((h % 150) << 16) | (h / 150));
    rd(lbase(0) + L_STATUS, status);
    if (status[2] || !status[0]) fail($sformatf("link 0 commit at hyperframe %0d not accepted, STATUS 0x%08x", h, status));
    for (int i = 0; i < 4000 && status[0]; i++) rd(lbase(0) + L_STATUS, status);
    if (status[0]) fail($sformatf("link 0 commit at hyperframe %0d still busy", h));

    // Both banks carry the same datapath, so the model goes on with one configuration
    cfg[0] = next;
    grid_origin[0] = grid_origin_new[0];
    cfg_switch_hf[0] = -1;

    // Every flow is back on the old side, so the next commit opens a new grid only at its own label
    foreach (mdl_new_side[0][f]) mdl_new_side[0][f] = 0;
  endtask

  // Egress is stopped while packets keep arriving, then started again. The reader must not take
  // what was written for its old timeline, so every control byte is either its own source or zero.
  task automatic test_egress_restart();
    /*verilator no_inline_task*/
    link_cfg next;
    bit [31:0] value;
    longint first_label;
    int h;
    int stop_hf;
    int seq;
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
    global_setup();
    start_link(0, 0, 0);
    while (!eg_locked[0]) @(posedge clk);
    first_label = eg_pos[0] / 256;
    run_hyperframes(0, 2);

    // Stop egress so that the control reader halts one slot past the first slot of its ring.
    // The commit completes when egress reaches h + L.
    next = new cfg[0];
    next.egr_en = 0;
    commit_ahead(next, h, first_label);
    stop_hf = h + cfg[0].lag;
    $display("link 0: egress disabled at hyperframe %0d, first label %0d", stop_hf, first_label);
    run_hyperframes(0, 1);
    rd(R_GSTATUS, value);
    if (value[0]) fail($sformatf("GSTATUS 0x%08x, egress of link 0 still running after it was disabled", value));
    deframer_restart(0);
    for (int i = 0; i < 2000; i++) begin
      @(posedge clk);
      if (fo_valid[0]) begin
        fail("fo_valid of link 0 high while egress is disabled");
        break;
      end
    end

    // Packets arriving meanwhile fill the control rings for the stopped timeline
    run_hyperframes(0, 3);

    // Ctrl_AxC sends nothing across the restart, so its slots must play as zeros
    seq = int'(mdl_seq_next[0][33]);
    for (int k = 0; k < 12; k++) rules.push_back('{33, seq + k, IMP_DROP, 0});
    next = new cfg[0];
    next.egr_en = 1;
    commit_ahead(next, h);
    for (int k = -1; k < 8; k++) begin
      int hf = (h + k) % HF_MOD;
      ctrl_either_zero[0][hf] = 1;
      if (k < 3) for (int x = 0; x < 256; x++) either_zero[0][longint'(hf) * 256 + x] = 1;
    end
    $display("link 0: egress enabled at hyperframe %0d, Ctrl_AxC sequence %0d to %0d dropped", h, seq, seq + 11);
    while (!eg_locked[0]) @(posedge clk);
    rd(R_GSTATUS, value);
    if (!value[0]) fail($sformatf("GSTATUS 0x%08x, egress of link 0 not running after it was enabled", value));
    run_hyperframes(0, 8);

    freeze_far_end();
    check_link(0, 1024);
    for (int f = 32; f < 34; f++) expect_flow_counter(0, f, FEV_DUP, 0, "DUP");
    expect_flow_counter(0, 0, FEV_DUP, 0, "DUP");
    expect_flow_counter(0, 0, FEV_ALIGN, 0, "ALIGN");
  endtask

  task automatic run_test_restart(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "egress_restart": test_egress_restart();
      default: run_test_mut(name, found);
    endcase
  endtask
