  // TABLE COPIES CLEARED BY A CORE RESET
  // Each test first writes harmful values into both banks of a table, then
  // pulses the core reset and leaves the words unwritten, so the unit must act
  // as if zero had been written.

  task automatic cl_commit_empty(int l);
    bit [31:0] status;
    wr(lbase(l) + L_COMMIT, 32'h8000_0000);
    rd(lbase(l) + L_STATUS, status);
    for (int i = 0; i < 100 && status[0]; i++) rd(lbase(l) + L_STATUS, status);
    if (status[0] || status[2]) fail($sformatf("link %0d commit of an empty bank: STATUS 0x%08x", l, status));
  endtask

  task automatic cl_core_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    wait_core_ready();
  endtask

  // SCHEDULER RATE WORD LEFT AT RESET
  // Port 0 carries an AxC link and is drained slower than that link fills it,
  // so an AxC packet is always queued. A fast C&M frame that holds tokens goes
  // ahead of AxC once it has waited its maximum wait, and one without tokens
  // waits until AxC leaves a cycle free. Links 1 and 2 send one frame each.
  // Link 2 writes FLOW word 2, link 1 leaves it at reset and so has no bucket.
  localparam int CL_WAIT      = 4000;          // FLOW word 3 of the control flows
  localparam int CL_OVERLOAD  = 3 * CL_WAIT;
  localparam int CL_READY     = 4;             // percent of cycles with tx_tready high
  localparam int CL_FCM_BYTES = 100;

  task automatic test_clear_sch_rate();
    /*verilator no_inline_task*/
    bit [47:0] da = 48'h02_BB_00_00_00_01;
    longint sent_at;
    longint lifted_at;
    longint left_at[3] = '{-1, -1, -1};
    bit [31:0] value;
    bf_period_milli = 40000;

    // Every control flow of every link with the largest rate and depth in both banks
    for (int bank = 0; bank < 2; bank++) begin
      for (int l = 0; l < 4; l++) begin
        for (int f = 32; f < 36; f++) wr(lbase(l) + L_FLOW + 32 * f + 8, 32'hFFFF_FFFF);
        cl_commit_empty(l);
      end
    end
    cl_core_reset();

    // Link 0 AxC only, links 1 and 2 fast C&M only, all on port 0 without egress
    cfg[0].default_map();
    axc_flow(0, 0, 160, 0, 0, 0, 1);
    for (int l = 1; l < 3; l++) begin
      cfg[l].default_map();
      cfg[l].flow_en[35] = 1;
      cfg[l].flow_id[35] = 35;
    end
    pw_leave[lbase(1) + L_FLOW + 32 * 35 + 8] = 1;
    global_setup();
    for (int l = 0; l < 3; l++) begin
      cfg[l].egr_en = 0;
      cfg[l].alloc_rings();
      pw_program(l, PW_MAP | PW_AXC | PW_MASK | PW_FLOW | PW_RXMAP);
      for (int f = 32; f < 36; f++) wr(lbase(l) + L_FLOW + 32 * f + 12, 32'(CL_WAIT));
      commit_link(l, 0, 0);
    end
    for (int l = 0; l < 3; l++) begin
      start_framer(l, 0, 0);
      eg_run[l] = 0;
    end
    run_hyperframes(0, 2);

    // Overload
    ready_pct[0] = CL_READY;
    repeat (2000) @(posedge clk);
    for (int l = 1; l < 3; l++) fcm_send(l, da, cfg[l].fsa, CL_FCM_BYTES);
    sent_at = longint'(cycle);
    while (longint'(cycle) < sent_at + CL_OVERLOAD) begin
      @(posedge clk);
      for (int l = 1; l < 3; l++) if (left_at[l] < 0 && fcm_tx_idx[l] > 0) left_at[l] = longint'(cycle);
    end
    ready_pct[0] = 100;
    lifted_at = longint'(cycle);
    for (int i = 0; i < 2 * CL_WAIT && left_at[1] < 0; i++) begin
      @(posedge clk);
      if (fcm_tx_idx[1] > 0) left_at[1] = longint'(cycle);
    end
    for (int l = 1; l < 3; l++) begin
      $display("link %0d: fast C&M frame on the wire %0d cycles after the hand-over", l,
               (left_at[l] < 0) ? -1 : left_at[l] - sent_at);
    end
    $display("port 0 drained again %0d cycles after the hand-over", lifted_at - sent_at);

    // Link 2 has tokens and leaves at its maximum wait while AxC is queued
    if (left_at[2] < 0 || left_at[2] >= lifted_at) fail("link 2 frame with tokens did not go ahead of queued AxC");
    else if (left_at[2] < sent_at + CL_WAIT) fail("link 2 frame left before its maximum wait, the port was not loaded");

    // Link 1 has no bucket and waits for the port to drain
    if (left_at[1] >= 0 && left_at[1] < lifted_at) begin
      fail($sformatf("link 1 frame with FLOW word 2 left at reset went ahead of queued AxC %0d cycles after the hand-over",
                     left_at[1] - sent_at));
    end
    if (left_at[1] < 0) fail("link 1 frame with FLOW word 2 left at reset never sent");

    freeze_far_end();
    expect_port_counter(0, PEV_TX_HELD, 1, "TX_HELD");
    expect_link_counter(0, LEV_PKT_NOPAGE, 0, "PKT_NOPAGE");
    for (int l = 1; l < 3; l++) expect_link_counter(l, LEV_FCI_FRAMES, 1, "FCI_FRAMES");
    port_counter(0, PEV_TX_FRAMES, value);
    if (value != tx_frames[0]) fail($sformatf("port 0 TX_FRAMES counter %0d, MAC took %0d", value, tx_frames[0]));
  endtask

  task automatic run_test_clear(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "clear_sch_rate": test_clear_sch_rate();
      default: found = 0;
    endcase
  endtask
