  // WIDE CONTROL WORDS FROM THE PLAYOUT BUFFER
  // Twenty-byte VSD and Ctrl_AxC words on runs of consecutive basic frames, so
  // every control answer is three words long and several are due at once
  task automatic test_mut_ctrl_wide();
    /*verilator no_inline_task*/
    cfg[0].cwb = 20;
    cfg[0].beat_bytes = 8;
    cfg[0].default_map();
    for (int ns = 1; ns < 33; ns++) begin
      cfg[0].map_cls[ns] = CLS_VSD;
      cfg[0].map_cls[128+ns] = CLS_VSD;
      cfg[0].map_cls[64+ns] = CLS_CTRL;
      cfg[0].map_cls[192+ns] = CLS_CTRL;
      for (int xs = 0; xs < 4; xs++) begin
        cfg[0].map_y0[64*xs+ns] = 0;
        cfg[0].map_y1[64*xs+ns] = 19;
      end
    end
    cfg[0].delay = delay_cycles(32);
    cfg[0].lag = 2;
    axc_flow(0, 0, 96, 0, 0, 0, 1);
    for (int f = 32; f < 34; f++) begin
      cfg[0].flow_en[f] = 1;
      cfg[0].flow_id[f] = f;
      cfg[0].vbytes[f] = cfg[0].class_bytes((f == 32) ? CLS_VSD : CLS_CTRL);
      cfg[0].khf[f] = 1;
      cfg[0].ring_hf[f] = 4;
    end
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 4);

    freeze_far_end();
    check_link(0, 512);
    check_flow_counters(0, 0, 0);
    check_flow_counters(0, 32, -1);
    check_flow_counters(0, 33, -1);
  endtask

  task automatic run_test_mut(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "mut_ctrl_wide": test_mut_ctrl_wide();
      default: found = 0;
    endcase
  endtask
