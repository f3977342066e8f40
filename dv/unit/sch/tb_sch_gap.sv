// Unit testbench of the port gap check with directed placements

module tb_sch_gap;
  import cj_gap_pkg::*;

  localparam int A_AXC = 'h800 / 4;
  localparam int A_FLOW = 'h1000 / 4;
  localparam int RATE_25G = 377;  // 1.4727 cycles per 8 bytes
  localparam int BF_CYCLES = 38333;  // 149.74 cycles per basic frame
  localparam int DONE_MAX = 1280;  // done after a start, register chapter

  // REGISTER MAP OFFSETS, from cj_regmap.vh
  localparam int LC_ING_EN = 0;
  localparam int LC_PORT_PRI = 4;
  localparam int LC_BEAT_M1 = 32;
  localparam int LC_CWB = 40;
  localparam int LC_BEAT = 832;
  localparam int LC_NBF_M1 = 64;
  localparam int LC_PCM = 128;
  localparam int LC_FPI_BURST = 592;

  logic          clk = 0;
  logic          rst_n = 0;
  logic          tbl_we = 0;
  logic [   1:0] tbl_link = 0;
  logic [  11:0] tbl_addr = 0;
  logic [  31:0] tbl_wdata = 0;
  logic          tbl_bank = 0;
  logic [4095:0] lcfg_b0 = '0;
  logic [4095:0] lcfg_b1 = '0;
  logic [   3:0] trk_bank = 4'b0000;
  logic [  15:0] port_rate0 = 16'(RATE_25G);
  logic [  15:0] port_rate1 = 16'(RATE_25G);
  logic [  15:0] bf_cycles = 16'(BF_CYCLES);
  logic [   7:0] guard_allow = 8'd200;
  logic [ 511:0] wait_table = '0;
  logic          gap_start = 0;
  logic [   1:0] gap_link = 0;
  wire           gap_done;
  wire  [   1:0] done_link;
  wire           gap_bad;

  int            errors = 0;
  int            checked = 0;
  int            done_worst = 0;

  // CONFIGURATION MIRROR, {link, bank}
  bit            m_ing     [4][2];
  bit            m_port    [4][2];
  int            m_nbf     [4][2];
  int            m_cwb     [4][2];
  int            m_beat_bytes[4][2];
  int            m_beat    [4][2];
  int            m_guard = 200;
  int            m_pcm     [4][2];
  int            m_burst   [4][2];
  bit            m_cont_en [4][2][32];
  int            m_first   [4][2][32];
  int            m_nc      [4][2][32];
  int            m_phase   [4][2][32];
  bit            m_flow_en [4][2][4];
  int            m_wait    [4][2][4];
  int            m_khf     [4][2][2];
  int            m_seg     [4][2][2];
  int            m_vbytes  [4][2][2];

  always #1 clk = !clk;

  cj_sch_gap u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .tbl_we     (tbl_we),
      .tbl_link   (tbl_link),
      .tbl_addr   (tbl_addr),
      .tbl_wdata  (tbl_wdata),
      .tbl_bank   (tbl_bank),
      .reg_lcfg_b0(lcfg_b0),
      .reg_lcfg_b1(lcfg_b1),
      .trk_bank   (trk_bank),
      .port_rate0 (port_rate0),
      .port_rate1 (port_rate1),
      .bf_cycles  (bf_cycles),
      .guard_allow(guard_allow),
      .wait_table (wait_table),
      .gap_start  (gap_start),
      .gap_link   (gap_link),
      .gap_done   (gap_done),
      .done_link  (done_link),
      .gap_bad    (gap_bad)
  );

  // CONFIGURATION HELPERS
  // Table strobes are four cycles apart, as the register unit sends them
  task automatic table_write(int link, int bank, int addr, logic [31:0] data);
    @(negedge clk);
    tbl_we    = 1;
    tbl_link  = 2'(link);
    tbl_bank  = 1'(bank);
    tbl_addr  = 12'(addr);
    tbl_wdata = data;
    @(negedge clk);
    tbl_we = 0;
    repeat (2) @(negedge clk);
  endtask

  task automatic container(int link, int bank, int c, bit en, int nc, int phase, int first = 0);
    table_write(link, bank, A_AXC + 4 * c, {4'd0, 12'(first), 15'd0, en});
    table_write(link, bank, A_AXC + 4 * c + 1, {8'd0, 8'(phase), 4'd0, 12'(nc)});
    m_cont_en[link][bank][c] = en;
    m_first[link][bank][c] = first;
    m_nc[link][bank][c] = nc;
    m_phase[link][bank][c] = phase;
  endtask

  task automatic control_flow(int link, int bank, int flow, bit en, int max_wait);
    table_write(link, bank, A_FLOW + 8 * flow, {31'd0, en});
    wait_table[16*(16*bank+4*link+flow-32)+:16] = 16'(max_wait);
    m_flow_en[link][bank][flow-32] = en;
    m_wait[link][bank][flow-32] = max_wait;
  endtask

  // FLOW words 5 and 6 of VSD (32) or Ctrl_AxC (33)
  task automatic control_size(int link, int bank, int flow, int khf, int seg, int vbytes);
    table_write(link, bank, A_FLOW + 8 * flow + 5, {5'd0, 11'(seg), 8'd0, 8'(khf)});
    table_write(link, bank, A_FLOW + 8 * flow + 6, {8'd0, 8'd4, 3'd0, 13'(vbytes)});
    m_khf[link][bank][flow-32] = khf;
    m_seg[link][bank][flow-32] = seg;
    m_vbytes[link][bank][flow-32] = vbytes;
  endtask

  task automatic scalars(int link, int bank, bit ing, bit port, int nbf, int pcm, int burst = 0, int beat_bytes = 8,
                         int cwb = 20);
    logic [1023:0] word;
    int beat = int'(beat_interval(longint'(bf_cycles), cwb, beat_bytes));
    word = '0;
    word[LC_ING_EN] = ing;
    word[LC_PORT_PRI] = port;
    word[LC_BEAT_M1+:3] = 3'(beat_bytes - 1);
    word[LC_CWB+:5] = 5'(cwb);
    word[LC_BEAT+:24] = 24'(beat);
    m_cwb[link][bank] = cwb;
    m_beat_bytes[link][bank] = beat_bytes;
    m_beat[link][bank] = beat;
    word[LC_NBF_M1+:8] = 8'(nbf - 1);
    word[LC_PCM+:11] = 11'(pcm);
    word[LC_FPI_BURST+:16] = 16'(burst);
    if (bank == 0) lcfg_b0[1024*link+:1024] = word;
    else lcfg_b1[1024*link+:1024] = word;
    m_ing[link][bank] = ing;
    m_port[link][bank] = port;
    m_nbf[link][bank] = nbf;
    m_pcm[link][bank] = pcm;
    m_burst[link][bank] = burst;
  endtask

  task automatic set_guard(int guard);
    m_guard = guard;
    guard_allow = 8'(guard);
  endtask

  // RULE MODEL
  gap_check model = new;

  // Links the check counts for a commit of link, with the mirror
  function automatic void counted_links(int link, ref gap_cfg counted[$]);
    int pending = !trk_bank[link];
    bit port = m_port[link][pending];
    counted = {};
    for (int l = 0; l < 4; l++) begin
      int b = (l == link) ? pending : trk_bank[l];
      gap_cfg g;
      if (l != link && (!m_ing[l][b] || m_port[l][b] != port)) continue;
      g = new(l);
      g.nbf = m_nbf[l][b];
      g.cwb = m_cwb[l][b];
      g.beat_bytes = m_beat_bytes[l][b];
      g.beat = m_beat[l][b];
      for (int c = 0; c < 32; c++) begin
        g.axc_en[c] = m_cont_en[l][b][c];
        g.axc_first[c] = m_first[l][b][c];
        g.axc_nc[c] = m_nc[l][b][c];
        g.axc_phase[c] = m_phase[l][b][c];
      end
      for (int f = 0; f < 4; f++) begin
        g.flow_en[f] = m_flow_en[l][b][f];
        g.flow_wait[f] = m_wait[l][b][f];
      end
      g.pcm = m_pcm[l][b];
      g.fcm_burst = m_burst[l][b];
      for (int f = 0; f < 2; f++) begin
        g.khf[f] = m_khf[l][b][f];
        g.seg_bytes[f] = m_seg[l][b][f];
        g.vbytes[f] = m_vbytes[l][b][f];
      end
      counted.push_back(g);
    end
  endfunction

  function automatic bit model_bad(int link);
    gap_cfg counted[$];
    counted_links(link, counted);
    model.bf_cycles = longint'(bf_cycles);
    model.port_rate = m_port[link][!trk_bank[link]] ? longint'(port_rate1) : longint'(port_rate0);
    model.guard = m_guard;
    return model.bad(counted);
  endfunction

  function automatic int model_lowest_guard(int link);
    gap_cfg counted[$];
    void'(model_bad(link));
    counted_links(link, counted);
    return model.lowest_guard(counted);
  endfunction

  task automatic clear_all();
    for (int l = 0; l < 4; l++) begin
      for (int b = 0; b < 2; b++) begin
        scalars(l, b, 0, 0, 1, 64);
        for (int c = 0; c < 32; c++) container(l, b, c, 0, 0, 0);
        for (int f = 32; f < 36; f++) control_flow(l, b, f, 0, 0);
        for (int f = 32; f < 34; f++) control_size(l, b, f, 1, 0, 0);
      end
    end
    set_guard(200);
  endtask

  // Starts the check for link 0 and compares its answer with the rule model.
  // The intended result of each case is checked against the model as well,
  // so a model slip shows up as an error.
  task automatic expect_bad(string name, bit intended);
    bit want = model_bad(0);
    int cycles = 1;
    checked++;
    if (want !== intended) begin
      errors++;
      $display("%s: the model gives %b, the case was written for %b", name, want, intended);
    end
    if (want) $display("%s: GUARD %0d, the model refuses, %s", name, m_guard, model.why);
    else if (model.run.size() > 0)
      $display("%s: GUARD %0d, free %0.2f cycles, %0d gaps need %0.2f, m %0d", name, m_guard,
               model.free_time / 256.0, model.k, model.need / 256.0, model.m);

    // HANDSHAKE
    @(negedge clk);
    gap_start = 1;
    gap_link  = 2'd0;
    @(negedge clk);
    gap_start = 0;
    while (!gap_done && cycles <= 2 * DONE_MAX) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles > done_worst) done_worst = cycles;
    if (!gap_done) begin
      errors++;
      $display("%s: no done %0d cycles after the start", name, cycles);
    end else if (done_link !== 2'd0) begin
      errors++;
      $display("%s: done for link %0d after a start for link 0", name, done_link);
    end else if (cycles > DONE_MAX) begin
      errors++;
      $display("%s: done %0d cycles after the start, above %0d", name, cycles, DONE_MAX);
    end
    if (gap_bad !== want) begin
      errors++;
      $display("%s: gap_bad is %b, expected %b", name, gap_bad, want);
    end else begin
      $display("%s: gap_bad is %b as expected, done after %0d cycles", name, gap_bad, cycles);
    end
  endtask

  // CASES
  // Link 0 commits its pending bank 1, the other links run on bank 0. T is
  // 160 and B 64 unless a case says otherwise.

  // Two 1200-bit containers per link at N_bf 10 and 1529-byte VSD segments,
  // the example of the interface chapter
  task automatic example_link(int link, int bank, int phase, int max_wait, int beat_bytes = 8);
    scalars(link, bank, 1, 0, 10, 64, 0, beat_bytes);
    container(link, bank, 0, 1, 1200, 0, 0);
    container(link, bank, 1, 1, 1200, phase, 1200);
    control_flow(link, bank, 32, 1, max_wait);
    control_size(link, bank, 32, 1, 1500, 3000);
  endtask

  task automatic case_example();
    clear_all();
    example_link(0, 1, 2, 3000);
    set_guard(191);
    expect_bad("example, one link at N_bf 10, phases 0 and 2", 0);

    // one frame above S needs one period of maximum wait
    control_flow(0, 1, 32, 1, 1497);
    expect_bad("example, VSD maximum wait 1497", 1);
    control_flow(0, 1, 32, 1, 1498);
    expect_bad("example, VSD maximum wait 1498", 0);

    // two links leave 192.27 cycles for two gaps of 171.70
    control_flow(0, 1, 32, 1, 3000);
    example_link(1, 0, 2, 3000);
    expect_bad("example, two links, phases 0 and 2 at GUARD 191", 1);
    example_link(0, 1, 1, 3000);
    example_link(1, 0, 1, 3000);
    set_guard(122);
    expect_bad("example, two links, phases 0 and 1 at GUARD 122", 1);
    scalars(1, 0, 1, 1, 10, 64);
    expect_bad("example, other link moved to port 1", 0);
  endtask

  // B of 48 does not divide 16T, so every gap needs one beat interval more.
  // Below the lowest GUARD the model accepts, three more values are refused,
  // because the 2.81 cycles of I move the boundary by more than two.
  task automatic case_unaligned();
    int low;
    clear_all();
    example_link(0, 1, 1, 3000, 6);
    example_link(1, 0, 1, 3000, 6);
    low = model_lowest_guard(0);
    $display("B 48: lowest GUARD %0d", low);
    if (low < 3) begin
      errors++;
      $display("B 48: lowest GUARD %0d, the case needs a boundary above 2", low);
      return;
    end
    for (int guard = low - 3; guard <= low; guard++) begin
      set_guard(guard);
      expect_bad($sformatf("B 48, two links at GUARD %0d", guard), guard < low);
    end
  endtask

  task automatic case_overrun();
    clear_all();
    scalars(0, 1, 1, 0, 1, 64);
    for (int c = 0; c < 12; c++) container(0, 1, c, 1, 200, 0, 200 * c);
    control_flow(0, 1, 34, 1, 200);
    expect_bad("twelve 200-bit containers at N_bf 1", 1);
    for (int c = 6; c < 12; c++) container(0, 1, c, 0, 200, 0, 200 * c);
    expect_bad("six 200-bit containers at N_bf 1", 0);
  endtask

  task automatic case_mixed();
    clear_all();
    scalars(0, 1, 1, 0, 8, 64);
    scalars(1, 0, 1, 0, 16, 64);
    container(0, 1, 0, 1, 240, 0);
    container(1, 0, 0, 1, 240, 0);
    control_flow(0, 1, 32, 1, 1200);
    control_flow(1, 0, 34, 1, 1200);
    expect_bad("N_bf 8 and 16 on one port, light load", 0);
    container(0, 1, 0, 1, 240, 8);
    expect_bad("phase at N_bf", 1);
    container(0, 1, 0, 1, 240, 7);
    scalars(1, 0, 1, 1, 16, 64);
    expect_bad("other link moved to port 1", 0);
  endtask

  // Top-level loopback setup. Link 2 keeps its reset maximum wait of zero,
  // which link 0 must not pick up from the shared wait table.
  task automatic case_loopback();
    clear_all();
    scalars(0, 1, 1, 0, 8, 64);
    container(0, 1, 0, 1, 32, 0);
    control_flow(0, 1, 34, 1, 40000);
    expect_bad("loopback, one 32-bit container and slow C&M", 0);
  endtask

  // Full load on port 0 by the placement rule of the register chapter: link
  // 0 commits bank 1 and link 1 runs on bank 0, each with N_bf 28 and 32
  // containers of 75 bits. Container step * i mod 32 takes phase
  // spread * i / 32, from phase 0 on link 0 and 14 on link 1.
  task automatic full_load(int step, int spread, int guard, int vsd_v, int vsd_seg, int burst);
    clear_all();
    set_guard(guard);
    for (int l = 0; l < 2; l++) begin
      int b = (l == 0) ? 1 : 0;
      scalars(l, b, 1, 0, 28, 64, burst);
      for (int i = 0; i < 32; i++) begin
        int c = (step * i) % 32;
        container(l, b, c, 1, 75, 14 * l + spread * i / 32, 75 * c);
      end
      for (int f = 32; f < 36; f++) control_flow(l, b, f, 1, 30000);
      control_size(l, b, 32, 1, vsd_seg, vsd_v);
      control_size(l, b, 33, 1, 640, 640);
    end
  endtask

  // Closes over 13 basic frames, GUARD 188 by the software rule
  task automatic case_full_load();
    full_load(13, 13, 188, 640, 640, 512);
    expect_bad("full load, short control frames", 0);

    // the same sizes in the active bank of link 0 are not counted
    control_size(0, 0, 32, 1, 1500, 2400);
    expect_bad("full load, 1529-byte VSD in the active bank of link 0", 0);

    // four frames above S need four periods (16770.69 cycles) of maximum wait
    control_flow(1, 0, 35, 1, 16770);
    expect_bad("full load, fast C&M maximum wait 16770", 1);
    control_flow(1, 0, 35, 1, 16771);
    expect_bad("full load, fast C&M maximum wait 16771", 0);

    // VSD payload K_hf * V of 1143 and 1144 bytes both fit at S 121
    control_size(0, 1, 32, 1, 0, 1143);
    expect_bad("full load, VSD payload 1143", 0);
    control_size(0, 1, 32, 1, 0, 1144);
    expect_bad("full load, VSD payload 1144", 0);

    // 1529-byte VSD segments and 1518-byte fast C&M frames
    full_load(13, 13, 188, 2400, 1500, 1518);
    expect_bad("full load, long frames at GUARD 188", 1);
    set_guard(204);
    expect_bad("full load, long frames at GUARD 204", 1);
    set_guard(205);
    expect_bad("full load, long frames at GUARD 205", 0);
    if (model_lowest_guard(0) != 205) begin
      errors++;
      $display("full load, long frames: the model's lowest GUARD is %0d, the register chapter gives 205",
               model_lowest_guard(0));
    end
  endtask

  // Closes over 12 basic frames, GUARD 138 by the software rule
  task automatic case_full_load_long();
    full_load(11, 12, 138, 2400, 1500, 1518);
    expect_bad("shorter runs, long frames at GUARD 138", 0);
    set_guard(118);
    expect_bad("shorter runs, long frames at GUARD 118", 0);
    set_guard(117);
    expect_bad("shorter runs, long frames at GUARD 117", 1);
    if (model_lowest_guard(0) != 118) begin
      errors++;
      $display("shorter runs, long frames: the model's lowest GUARD is %0d, the register chapter gives 118",
               model_lowest_guard(0));
    end
  endtask

  // Eight 300-bit containers at N_bf 1 close 4 or 5 beats apart and leave
  // 12.52 cycles of the period free. Every frame is held while a descriptor
  // is queued, so a short frame needs 17 cycles, whatever S.
  task automatic case_short_gaps();
    clear_all();
    set_guard(255);
    scalars(0, 1, 1, 0, 1, 64);
    for (int c = 0; c < 8; c++) container(0, 1, c, 1, 300, 0, 300 * c);
    expect_bad("eight 300-bit containers, no control flow", 0);
    control_flow(0, 1, 34, 1, 200);
    expect_bad("eight 300-bit containers and slow C&M", 1);
  endtask

  // Eight padded packets leave 20.14 cycles of the period free at S 0. A flow
  // that cannot send a frame adds no port time, but still needs a gap of 17.
  task automatic case_no_frame();
    clear_all();
    set_guard(GAP_D + GAP_W);
    scalars(0, 1, 1, 0, 1, 64, 0);
    for (int c = 0; c < 8; c++) container(0, 1, c, 1, 200, 0, 200 * c);
    expect_bad("no control flow", 0);
    control_flow(0, 1, 32, 1, 5000);
    control_size(0, 1, 32, 0, 0, 100);
    control_flow(0, 1, 35, 1, 5000);
    expect_bad("VSD with K_hf 0 and fast C&M with burst 0", 0);
    scalars(0, 1, 1, 0, 1, 64, 63);
    expect_bad("fast C&M burst 63", 0);
    scalars(0, 1, 1, 0, 1, 64, 64);
    expect_bad("fast C&M burst 64", 1);
    scalars(0, 1, 1, 0, 1, 64, 0);
    control_size(0, 1, 32, 1, 0, 1);
    expect_bad("VSD of one byte, padded to 64", 1);
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (4) @(negedge clk);
    case_loopback();
    case_example();
    case_unaligned();
    case_overrun();
    case_mixed();
    case_full_load();
    case_full_load_long();
    case_short_gaps();
    case_no_frame();
    $display("%0d checks, %0d errors, done at most %0d cycles after the start", checked, errors, done_worst);
    if (errors == 0 && checked > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
