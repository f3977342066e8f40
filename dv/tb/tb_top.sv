// Top-level testbench: framers, MACs, APB and ToD around cj_roe_top

`timescale 1ps / 1ps

module tb_top;
  import cj_tb_pkg::*;

  // CLOCKS AND RESETS
  localparam int CLK_PS = 1740;
  localparam int PCLK_PS = 10000;

  logic clk = 1'b0;
  logic pclk = 1'b0;
  // Both resets fall at time zero, so that the asynchronous resets act
  // before the first clock edge when the design starts from random values
  logic rst_n = 1'b1;
  logic presetn = 1'b1;
  longint unsigned cycle = 0;

  // The checkers are off for the first two pclk edges of a random start,
  // because a registered output whose unit reset net powers up low (parser
  // rx_tready, scheduler tx_tvalid) sees no reset edge and keeps its random
  // value until the first clock edge, where the reset-value checks sample it.
  initial begin
    if ($test$plusargs("verilator+rand+reset")) begin
      $assertoff;
      repeat (2) @(posedge pclk);
      $asserton;
    end
  end

  // A test can run pclk at the core clock, a quarter period behind clk
  bit pclk_core = 1'b0;

  always #(CLK_PS / 2) clk = ~clk;
  always begin
    if (pclk_core) begin
      @(clk);
      #(CLK_PS / 4) pclk = clk;
    end else begin
      #(PCLK_PS / 2) pclk = ~pclk;
    end
  end
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic [3:0]   fi_valid;
  logic [255:0] fi_data;
  logic [31:0]  fi_hfn;
  logic [31:0]  fi_bf;
  logic [35:0]  fi_offset;
  logic [3:0]   fo_ready;
  wire  [3:0]   fo_valid;
  wire  [255:0] fo_data;
  wire  [31:0]  fo_hfn;
  wire  [31:0]  fo_bf;
  wire  [35:0]  fo_offset;
  logic [3:0]   fci_valid;
  logic [31:0]  fci_data;
  logic [3:0]   fci_last;
  logic [3:0]   fci_error;
  wire  [3:0]   fco_valid;
  logic [3:0]   fco_ready;
  wire  [31:0]  fco_data;
  wire  [3:0]   fco_last;
  wire  [3:0]   fco_error;
  wire  [127:0] tx_tdata;
  wire  [15:0]  tx_tkeep;
  wire  [1:0]   tx_tlast;
  wire  [1:0]   tx_tuser;
  wire  [1:0]   tx_tvalid;
  logic [1:0]   tx_tready;
  logic [127:0] rx_tdata;
  logic [15:0]  rx_tkeep;
  logic [1:0]   rx_tlast;
  logic [1:0]   rx_tuser;
  logic [1:0]   rx_tvalid;
  wire  [1:0]   rx_tready;
  logic [1:0]   eth_link_up;
  logic [63:0]  tod;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [17:0]  paddr;
  logic [31:0]  pwdata;
  logic [3:0]   pstrb;
  logic [2:0]   pprot;
  wire          pready;
  wire  [31:0]  prdata;
  wire          pslverr;
  wire          irq;

  cj_roe_top dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .fi_valid   (fi_valid),
      .fi_data    (fi_data),
      .fi_hfn     (fi_hfn),
      .fi_bf      (fi_bf),
      .fi_offset  (fi_offset),
      .fo_ready   (fo_ready),
      .fo_valid   (fo_valid),
      .fo_data    (fo_data),
      .fo_hfn     (fo_hfn),
      .fo_bf      (fo_bf),
      .fo_offset  (fo_offset),
      .fci_valid  (fci_valid),
      .fci_data   (fci_data),
      .fci_last   (fci_last),
      .fci_error  (fci_error),
      .fco_valid  (fco_valid),
      .fco_ready  (fco_ready),
      .fco_data   (fco_data),
      .fco_last   (fco_last),
      .fco_error  (fco_error),
      .tx_tdata   (tx_tdata),
      .tx_tkeep   (tx_tkeep),
      .tx_tlast   (tx_tlast),
      .tx_tuser   (tx_tuser),
      .tx_tvalid  (tx_tvalid),
      .tx_tready  (tx_tready),
      .rx_tdata   (rx_tdata),
      .rx_tkeep   (rx_tkeep),
      .rx_tlast   (rx_tlast),
      .rx_tuser   (rx_tuser),
      .rx_tvalid  (rx_tvalid),
      .rx_tready  (rx_tready),
      .eth_link_up(eth_link_up),
      .tod        (tod),
      .pclk       (pclk),
      .presetn    (presetn),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .pready     (pready),
      .prdata     (prdata),
      .pslverr    (pslverr),
      .irq        (irq)
  );

  // CHECK BOOKKEEPING
  // Every error has a kind, and dv/known_issues.txt names the kinds a listed
  // test may fail with. The counts per kind at the end of the log include the
  // errors past the print limit.
  typedef enum int {
    ERR_CHECK,       // every check without a kind of its own
    ERR_LATENCY,     // an AxC packet later than its latency bound
    ERR_PORT_GAP,    // a commit refused with PORT_GAP as the model predicts
    ERR_BOTH_PORTS   // a load on both ports where a link never arrived on both at once
  } error_kind_e;
  localparam int ERROR_KINDS = 4;
  localparam string ERROR_KIND_NAME[ERROR_KINDS] = '{"check", "latency", "port_gap", "both_ports"};

  int errors = 0;
  int errors_of_kind[ERROR_KINDS];
  int error_print_limit = 20;   // +ERROR_LIMIT=n
  string test_name;

  function automatic void fail(string msg, error_kind_e kind = ERR_CHECK);
    errors++;
    errors_of_kind[kind]++;
    if (errors <= error_print_limit) $display("ERROR [%s] @%0d: %s", ERROR_KIND_NAME[kind], cycle, msg);
  endfunction

  function automatic void report_errors();
    string counts = "";
    for (int k = 0; k < ERROR_KINDS; k++) counts = {counts, $sformatf(" %s %0d", ERROR_KIND_NAME[k], errors_of_kind[k])};
    $display("%s: %0d errors", test_name, errors);
    $display("errors by kind:%s", counts);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
  endfunction

  // TIME OF DAY
  longint unsigned tod_ps = 64'd1_000_000_000_000;
  always @(posedge clk) begin
    tod_ps <= tod_ps + CLK_PS;
    tod <= {32'(tod_ps / 64'd1_000_000_000_000), 32'((tod_ps % 64'd1_000_000_000_000) / 1000)};
  end

  // APB BFM
  // One process drives the bus and the access tasks hand it their request.
  // Every call of a task is compiled inline into the test sequence, so keeping
  // the bus cycle in one place keeps that sequence small enough to optimise.
  bit        apb_req = 1'b0;
  bit        apb_ack = 1'b0;
  bit        apb_req_write;
  int        apb_req_addr;
  bit [31:0] apb_req_data;
  bit [31:0] apb_rsp_data;
  bit        apb_rsp_err;
  int        apb_gap = 0;     // +APB_GAP=n idle pclk cycles after every access

  initial begin
    void'($value$plusargs("APB_GAP=%d", apb_gap));
    forever begin
      wait (apb_req);
      @(posedge pclk);
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= apb_req_write;
      paddr <= 18'(apb_req_addr);
      if (apb_req_write) pwdata <= apb_req_data;
      pstrb <= apb_req_write ? 4'hF : 4'h0;
      @(posedge pclk);
      penable <= 1'b1;
      do @(posedge pclk); while (!pready);
      apb_rsp_data = prdata;
      apb_rsp_err = pslverr;
      psel <= 1'b0;
      penable <= 1'b0;
      repeat (apb_gap) @(posedge pclk);
      apb_req = 1'b0;
      apb_ack = 1'b1;
    end
  end

  task automatic apb_access(input bit write, input int addr, input bit [31:0] data, output bit [31:0] rdata,
                            output bit err);
    wait (!apb_req && !apb_ack);
    apb_req_write = write;
    apb_req_addr = addr;
    apb_req_data = data;
    apb_req = 1'b1;
    wait (apb_ack);
    rdata = apb_rsp_data;
    err = apb_rsp_err;
    apb_ack = 1'b0;
  endtask

  task automatic apb_write(input int addr, input bit [31:0] data, output bit err);
    bit [31:0] unused;
    apb_access(1'b1, addr, data, unused, err);
  endtask

  task automatic apb_read(input int addr, output bit [31:0] data, output bit err);
    apb_access(1'b0, addr, 32'h0, data, err);
  endtask

  task automatic wr(input int addr, input bit [31:0] data);
    bit err;
    apb_write(addr, data, err);
    if (err) fail($sformatf("APB write 0x%05x refused", addr));
  endtask

  task automatic rd(input int addr, output bit [31:0] data);
    bit err;
    apb_read(addr, data, err);
    if (err) fail($sformatf("APB read 0x%05x refused", addr));
  endtask

  // LINK CONFIGURATION
  link_cfg cfg[4];
  bit      iq_keep[4][2400];  // IQ bit carried by an enabled container
  int      iq_owner[4][2400];
  longint  grid_origin[4] = '{-1, -1, -1, -1};   // X=0 of the activation hyperframe

  // Configuration committed in mid-traffic, active from hyperframe cfg_switch_hf
  link_cfg cfg_new[4];
  longint  cfg_switch_hf[4] = '{-1, -1, -1, -1};
  longint  grid_origin_new[4];

  function automatic bit switched_at(int l, longint hf);
    if (cfg_switch_hf[l] < 0) return 0;
    return ((hf - cfg_switch_hf[l] + 2 * HF_MOD) % HF_MOD) < HF_MOD / 2;
  endfunction

  function automatic link_cfg cfg_at(int l, longint hf);
    return switched_at(l, hf) ? cfg_new[l] : cfg[l];
  endfunction

  function automatic longint origin_at(int l, longint hf);
    return switched_at(l, hf) ? grid_origin_new[l] : grid_origin[l];
  endfunction

  function automatic int lbase(int l);
    return A_LINK0 + l * A_LINK_STRIDE;
  endfunction

  `include "cj_framer_bfm.svh"
  `include "cj_mac_bfm.svh"
  `include "cj_roe_model.svh"

  // With fast_program set, zero table words are not written. Only valid while the pending bank
  // is still all zero, as it is for the first configuration after a core reset.
  bit fast_program = 0;

  function automatic void queue_write(ref int addr[$], ref bit [31:0] data[$], input int a, input bit [31:0] d);
    addr.push_back(a);
    data.push_back(d);
  endfunction

  function automatic void queue_table(ref int addr[$], ref bit [31:0] data[$], input int a, input bit [31:0] d);
    if (fast_program && d == 0) return;
    queue_write(addr, data, a, d);
  endfunction

  // A configuration passed in goes to the pending bank and leaves the model's own maps alone
  task automatic program_link(int l, link_cfg next = null);
    link_cfg c = (next == null) ? cfg[l] : next;
    bit [1023:0] v = '0;
    int addr[$];
    bit [31:0] data[$];
    v[0] = c.ing_en;
    v[1] = c.egr_en;
    v[2] = c.timed;
    v[3] = c.msb_first;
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
    v[192+:48] = c.lmac;
    v[256+:48] = c.pmac;
    v[320+:48] = c.fsa;
    v[384+:48] = c.fmask;
    v[448+:32] = 32'(c.delay);
    v[480+:32] = 32'(c.start_ns);
    v[512+:32] = 32'(c.start_s);
    v[544+:12] = 12'(c.start_bfn);
    v[560+:8] = 8'(c.start_hfn);
    v[576+:16] = 16'(c.fcm_rate);
    v[592+:16] = 16'(c.fcm_burst);
    v[608+:16] = 16'((c.fcm_rate_egr >= 0) ? c.fcm_rate_egr : c.fcm_rate);
    v[624+:16] = 16'((c.fcm_burst_egr >= 0) ? c.fcm_burst_egr : c.fcm_burst);
    for (int y = 0; y < 20; y++) v[640+8*y+:8] = c.sync[y];
    for (int w = 0; w < 32; w++) queue_write(addr, data, lbase(l) + 4 * w, v[32*w+:32]);
    for (int x = 0; x < 256; x++) begin
      queue_table(addr, data, lbase(l) + L_MAP + 4 * x, 32'(c.map_cls[x] | (c.map_y0[x] << 4) | (c.map_y1[x] << 9)));
    end
    for (int a = 0; a < 32; a++) begin
      queue_table(addr, data, lbase(l) + L_AXC + 16 * a, 32'(c.axc_en[a] | (c.axc_m3[a] << 1) | (c.axc_first[a] << 16)));
      queue_table(addr, data, lbase(l) + L_AXC + 16 * a + 4, 32'(c.axc_nc[a] | (c.axc_phase[a] << 16)));
      queue_table(addr, data, lbase(l) + L_AXC + 16 * a + 8, 32'(c.axc_blk_log2[a] | (c.axc_nst[a] << 16)));
      queue_table(addr, data, lbase(l) + L_AXC + 16 * a + 12, 32'(c.axc_m3_bits[a]));
      if (c.axc_m3[a]) for (int w = 0; w < 8; w++) queue_write(addr, data, lbase(l) + L_MASK + 32 * a + 4 * w, c.axc_mask[a][32*w+:32]);
    end
    for (int f = 0; f < 36; f++) begin
      if (fast_program && !c.flow_en[f]) continue;
      queue_write(addr, data, lbase(l) + L_FLOW + 32 * f, 32'(c.flow_en[f] | (c.flow_ts[f] << 1) | (c.flow_id[f] << 2) |
                                                             (c.page_cap[f] << 8)));
      queue_write(addr, data, lbase(l) + L_FLOW + 32 * f + 4, 32'(c.flow_seq[f]));
      queue_write(addr, data, lbase(l) + L_FLOW + 32 * f + 8, 32'h0100_0100);
      // Non-AxC flows wait at least one packet period, as the port gap check requires
      queue_write(addr, data, lbase(l) + L_FLOW + 32 * f + 12, 32'((f >= 32) ? MDL_CTRL_WAIT : MDL_AXC_WAIT));
      queue_write(addr, data, lbase(l) + L_FLOW + 32 * f + 16, 32'(c.ring_base[f]));
      queue_write(addr, data, lbase(l) + L_FLOW + 32 * f + 20, 32'(c.khf[f] | (c.seg_bytes[f] << 16)));
      queue_write(addr, data, lbase(l) + L_FLOW + 32 * f + 24, 32'(c.vbytes[f] | (c.ring_hf[f] << 16)));
    end
    for (int id = 0; id < 64; id++) begin
      int local_flow = -1;
      for (int f = 0; f < 36; f++) if (c.flow_en[f] && c.flow_id[f] == id) local_flow = f;
      queue_table(addr, data, lbase(l) + L_RXMAP + 4 * id, (local_flow >= 0) ? 32'(local_flow | 'h100) : 32'h0);
    end

    // One write loop keeps the compiled test sequence small
    foreach (addr[i]) wr(addr[i], data[i]);
    c.build_iq_map();
    if (next != null) return;
    foreach (iq_keep[l][i]) iq_keep[l][i] = 1'b0;
    for (int a = 0; a < 32; a++) begin
      if (c.axc_en[a]) begin
        for (int i = 0; i < c.axc_nc[a]; i++) begin
          iq_keep[l][c.axc_first[a]+i] = 1'b1;
          iq_owner[l][c.axc_first[a]+i] = a;
        end
      end
    end
  endtask

  task automatic commit_link(int l, int bfn, int hfn);
    bit [31:0] status;
    // The link goes live, and its packet grid starts, one hyperframe after the
    // framer starts at the commit label, once both BFN bytes have been seen
    grid_origin[l] = (pos_of(bfn, hfn, 0) + 256) % POS_MOD;
    wr(lbase(l) + L_COMMIT, 32'h8000_0000 | (hfn << 16) | bfn);
    for (int i = 0; i < 2000; i++) begin
      rd(lbase(l) + L_STATUS, status);
      if (status[2]) begin
        fail($sformatf("link %0d commit refused, reason %0d", l, status[7:4]));
        return;
      end
      if (!status[0]) return;
    end
    fail($sformatf("link %0d commit did not complete", l));
  endtask

  // COUNTERS
  task automatic link_counter(int l, int index, output bit [31:0] value);
    rd(lbase(l) + L_LINK_CNT + 4 * index, value);
  endtask

  task automatic flow_counter(int l, int flow, int code, output bit [31:0] value);
    rd(lbase(l) + L_FLOW_CNT + 64 * flow + 4 * code, value);
  endtask

  task automatic port_counter(int p, int index, output bit [31:0] value);
    rd(A_PORT_CNT + 'h40 * p + 4 * index, value);
  endtask

  task automatic expect_link_counter(int l, int index, int expected, string name);
    bit [31:0] value;
    link_counter(l, index, value);
    if (value != expected) fail($sformatf("link %0d %s counter %0d, expected %0d", l, name, value, expected));
  endtask

  task automatic expect_flow_counter(int l, int flow, int code, int expected, string name);
    bit [31:0] value;
    flow_counter(l, flow, code, value);
    if (value != expected) fail($sformatf("link %0d flow %0d %s counter %0d, expected %0d", l, flow, name, value, expected));
  endtask

  // RESET AND START
  task automatic reset_all();
    fi_valid = '0;
    fi_data = '0;
    fi_hfn = '0;
    fi_bf = '0;
    fi_offset = '0;
    fo_ready = '0;
    fci_valid = '0;
    fci_data = '0;
    fci_last = '0;
    fci_error = '0;
    fco_ready = '1;
    rx_tdata = '0;
    rx_tkeep = '0;
    rx_tlast = '0;
    rx_tuser = '0;
    rx_tvalid = '0;
    eth_link_up = '1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    rst_n = 1'b0;
    presetn = 1'b0;
    repeat (20) @(posedge clk);
    rst_n = 1'b1;
    presetn = 1'b1;
    repeat (20) @(posedge clk);
    wait_core_ready();
  endtask

  // The core clears its flow counters after reset and refuses APB accesses meanwhile
  task automatic wait_core_ready();
    bit err = 1;
    for (int i = 0; i < 1000 && err; i++) apb_write(R_SCRATCH, 32'h0, err);
    if (err) fail("core still refuses APB accesses after reset");
  endtask

  task automatic global_setup();
    wr(R_PORT_CTRL, 32'h3);
    wr(R_PORT_STALL, 32'd100000);
    wr(R_PORT0_RATE, 32'(mdl_port_rate[0]));
    wr(R_PORT1_RATE, 32'(mdl_port_rate[1]));
    wr(R_BF_CYCLES, 32'(longint'(bf_period_milli) * 256 / 1000));
    wr(R_REORDER, 32'd40000);
    wr(R_GUARD, 32'(mdl_guard));
  endtask

  // WATCHDOG
  longint watchdog_cycles = 800_000;  // the longest test ends near 250,000 cycles
  always @(posedge clk) begin
    if (cycle > watchdog_cycles) begin
      errors++;
      errors_of_kind[ERR_CHECK]++;
      $display("ERROR [%s] @%0d: cycle watchdog expired", ERROR_KIND_NAME[ERR_CHECK], cycle);
      report_errors();
      $finish;
    end
  end

  `include "cj_tests_load.svh"
  `include "cj_tests_fault.svh"
  `include "cj_tests_regs.svh"
  `include "cj_tests_review.svh"
  `include "cj_tests_restart.svh"
  `include "cj_tests_mut.svh"
  `include "cj_tests_bank.svh"
  `include "cj_tests_commit_edge.svh"
  `include "cj_tests_keep.svh"
  `include "cj_tests_ctlkeep.svh"
  `include "cj_tests_power.svh"
  `include "cj_tests_clear.svh"
  `include "cj_tests_apb_reset.svh"
  `include "cj_tests_lock.svh"
  `include "cj_tests_bunch.svh"
  `include "cj_tests.svh"

  // TEST DISPATCH
  // Every test task is kept out of line (no_inline_task), so each test
  // compiles into its own function and one bench holds all of them. The fault
  // dispatcher waits for the flow counter sweep before it looks at the name,
  // so the regs, review and restart tests start after that sweep.
  task automatic run_named(string name);
    bit found;
    run_test(name, found);
    if (!found) run_test_apb_reset(name, found);
    if (!found) run_test_load(name, found);
    if (!found) run_test_power(name, found);
    if (!found) run_test_clear(name, found);
    if (!found) run_test_fault(name, found);
    if (!found) run_test_regs(name, found);
    if (!found) run_test_review(name, found);
    if (!found) run_test_restart(name, found);
    if (!found) run_test_bank(name, found);
    if (!found) run_test_commit_edge(name, found);
    if (!found) run_test_keep(name, found);
    if (!found) run_test_ctlkeep(name, found);
    if (!found) run_test_lock(name, found);
    if (!found) run_test_bunch(name, found);
    if (!found) fail($sformatf("unknown test %s", name));
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "loopback";
    void'($value$plusargs("ERROR_LIMIT=%d", error_print_limit));
    for (int l = 0; l < 4; l++) cfg[l] = new(l);
    for (int l = 0; l < 4; l++) for (int h = 0; h < 150; h++) last_bfn_of_hfn[l][h] = 0;
    for (int l = 0; l < 4; l++) model_reset(l);
    reset_all();
    pcap_open(0);
    pcap_open(1);
    run_named(test_name);
    $fclose(pcap_fd[0]);
    $fclose(pcap_fd[1]);
    $display("model: %0d frames checked", mdl_frames);
    report_errors();
    $finish;
  end

endmodule
