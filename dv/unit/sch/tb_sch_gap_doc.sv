// Unit testbench of the port gap check with directed placements

module tb_sch_gap_doc;

  localparam int A_AXC = 'h800 / 4;
  localparam int A_FLOW = 'h1000 / 4;
  localparam int RATE_25G = 377;  // 1.4727 cycles per 8 bytes
  localparam int BF_CYCLES = 38333;  // 149.74 cycles per basic frame
  localparam int DONE_MAX = 1280;  // register chapter bound on done after a start

  // REGISTER MAP OFFSETS, from cj_regmap.vh
  localparam int LC_ING_EN = 0;
  localparam int LC_PORT_PRI = 4;
  localparam int LC_BEAT_M1 = 32;
  localparam int LC_CWB = 40;
  localparam int LC_NBF_M1 = 64;
  localparam int LC_PCM = 128;
  localparam int LC_FPI_BURST = 592;
  localparam int LC_BEAT = 832;

  logic            clk = 0;
  logic            rst_n = 0;
  logic            tbl_we = 0;
  logic   [   1:0] tbl_link = 0;
  logic   [  11:0] tbl_addr = 0;
  logic   [  31:0] tbl_wdata = 0;
  logic            tbl_bank = 0;
  logic   [4095:0] lcfg_b0 = '0;
  logic   [4095:0] lcfg_b1 = '0;
  logic   [   3:0] trk_bank = 4'b0000;
  logic   [  15:0] port_rate0 = 16'(RATE_25G);
  logic   [  15:0] port_rate1 = 16'(RATE_25G);
  logic   [  15:0] bf_cycles = 16'(BF_CYCLES);
  logic   [   7:0] guard_allow = 8'd200;
  logic   [ 511:0] wait_table = '0;
  logic            gap_start = 0;
  logic   [   1:0] gap_link = 0;
  wire             gap_done;
  wire    [   1:0] done_link;
  wire             gap_bad;

  int              errors = 0;
  int              checked = 0;
  int              done_worst = 0;

  // CONFIGURATION MIRROR, {link, bank}
  bit              m_ing                      [4][2];
  bit              m_port                     [4][2];
  int              m_tbits                    [4][2];
  int              m_bbits                    [4][2];
  longint          m_beat                     [4][2];
  int              m_nbf                      [4][2];
  int              m_pcm                      [4][2];
  int              m_burst                    [4][2];
  bit              m_cont_en                  [4][2] [32];
  int              m_first                    [4][2] [32];
  int              m_nc                       [4][2] [32];
  int              m_phase                    [4][2] [32];
  bit              m_flow_en                  [4][2] [ 4];
  int              m_wait                     [4][2] [ 4];
  int              m_khf                      [4][2] [ 2];
  int              m_seg                      [4][2] [ 2];
  int              m_vbytes                   [4][2] [ 2];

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
  // Table strobes are four cycles apart, as the register unit sends them.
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

  task automatic container(int link, int bank, int c, bit en, int first, int nc, int phase);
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

  // BEAT as software writes it, round(BF_CYCLES * 16 * B / T) in 8.16
  function automatic longint beat_of(int tbits, int bbits);
    return (longint'(BF_CYCLES) * 16 * bbits * 2 + tbits) / (2 * tbits);
  endfunction

  task automatic scalars(int link, int bank, bit ing, bit port, int nbf, int pcm, int burst = 0,
                         int tbits = 160, int bbits = 64);
    logic [1023:0] word;
    word = '0;
    word[LC_ING_EN] = ing;
    word[LC_PORT_PRI] = port;
    word[LC_BEAT_M1+:3] = 3'(bbits / 8 - 1);
    word[LC_CWB+:5] = 5'(tbits / 8);
    word[LC_NBF_M1+:8] = 8'(nbf - 1);
    word[LC_PCM+:11] = 11'(pcm);
    word[LC_FPI_BURST+:16] = 16'(burst);
    word[LC_BEAT+:24] = 24'(beat_of(tbits, bbits));
    if (bank == 0) lcfg_b0[1024*link+:1024] = word;
    else lcfg_b1[1024*link+:1024] = word;
    m_ing[link][bank]   = ing;
    m_port[link][bank]  = port;
    m_tbits[link][bank] = tbits;
    m_bbits[link][bank] = bbits;
    m_beat[link][bank]  = beat_of(tbits, bbits);
    m_nbf[link][bank]   = nbf;
    m_pcm[link][bank]   = pcm;
    m_burst[link][bank] = burst;
  endtask

  // RULE MODEL
  // Written from the register chapter (port gap check) alone. Times are in
  // 1/256 cycle, products truncated to that unit.
  function automatic longint imin(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint imax(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint port_rate(bit port);
    return port ? longint'(port_rate1) : longint'(port_rate0);
  endfunction

  // Longest frame of one control flow in bytes with the FCS, zero when the
  // flow cannot send a frame
  function automatic longint flow_frame(int link, int bank, int flow);
    longint payload;
    if (!m_flow_en[link][bank][flow]) return 0;
    case (flow)
      2: return 29 + m_pcm[link][bank];
      3: return (m_burst[link][bank] >= 64) ? imin(1518, m_burst[link][bank]) : 0;
      default: begin
        if (m_vbytes[link][bank][flow] > 1500) begin
          payload = imin(m_seg[link][bank][flow], m_vbytes[link][bank][flow]);
        end else begin
          payload = imin(longint'(m_khf[link][bank][flow]) * m_vbytes[link][bank][flow], 1500);
        end
        return (payload > 0) ? imax(64, 29 + payload) : 0;
      end
    endcase
  endfunction

  function automatic longint port_time(longint bytes, bit port);
    if (bytes == 0) return 0;
    return (bytes + 20 + 7) / 8 * port_rate(port);
  endfunction

  function automatic longint close_time(int link, int bank, int c);
    longint j = (m_tbits[link][bank] + m_first[link][bank][c] + m_nc[link][bank][c] - 1) /
        m_bbits[link][bank];
    return longint'(m_phase[link][bank][c]) * bf_cycles + j * m_beat[link][bank] / 256;
  endfunction

  function automatic longint packet_time(int link, int bank, int c, bit port);
    longint q = longint'(m_nbf[link][bank]) * m_nc[link][bank][c];
    return ((q > 280) ? q / 64 + 7 : 11) * port_rate(port);
  endfunction

  function automatic bit model_bad(int link, bit trace = 0);
    int pending = !trk_bank[link];
    bit port = m_port[link][pending];
    longint bf = longint'(bf_cycles);
    longint slack = imax(0, longint'(guard_allow) - 51 - 16) * 256;
    longint period_min = -1;
    longint len_sum = 0;
    longint c_max = 0;
    longint beat_extra = 0;
    longint gap;
    longint gaps;
    longint free_time;
    int runs = 0;
    int long_flows = 0;
    int first_nbf = -1;
    bit mixed = 0;
    bit bad = 0;
    bit control = 0;
    bit counted[4];

    for (int m = 0; m < 4; m++) begin
      int b = (m == link) ? pending : trk_bank[m];
      counted[m] = (m == link) || (m_ing[m][b] && (m_port[m][b] == port));
      if (!counted[m]) continue;
      for (int f = 0; f < 4; f++) begin
        longint time_f = port_time(flow_frame(m, b, f), port);
        c_max = imax(c_max, time_f);
        if (time_f > slack) long_flows++;
        if (m_flow_en[m][b][f]) control = 1;
      end
      if ((16 * m_tbits[m][b]) % m_bbits[m][b] != 0)
        beat_extra = imax(beat_extra, m_beat[m][b] / 256);
      begin
        longint start = -1;
        longint len = 0;
        longint period = longint'(m_nbf[m][b]) * bf;
        for (int i = 0; i < 32; i++) begin
          if (!m_cont_en[m][b][i]) continue;
          if (start < 0 || close_time(m, b, i) < start) start = close_time(m, b, i);
          if (m_phase[m][b][i] >= m_nbf[m][b]) bad = 1;
        end
        if (start < 0) continue;
        for (int i = 0; i < 32; i++) begin
          longint behind = 0;
          if (!m_cont_en[m][b][i]) continue;
          for (int j = 0; j < 32; j++) begin
            if (m_cont_en[m][b][j] && close_time(m, b, j) >= close_time(m, b, i)) begin
              behind += packet_time(m, b, j, port);
            end
          end
          len = imax(len, close_time(m, b, i) - start + behind);
        end
        if (len > period) bad = 1;
        if (period_min < 0 || period < period_min) period_min = period;
        len_sum += len;
        runs++;
        if (trace)
          $display("  link %0d: run %0.2f of period %0.2f cycles", m, len / 256.0, period / 256.0);
        if (first_nbf < 0) first_nbf = m_nbf[m][b];
        else if (m_nbf[m][b] != first_nbf) mixed = 1;
      end
    end
    if (runs == 0) return 0;

    for (int m = 0; m < 4; m++) begin
      int b = (m == link) ? pending : trk_bank[m];
      if (!counted[m]) continue;
      for (int f = 0; f < 4; f++) begin
        if (m_flow_en[m][b][f] && longint'(m_wait[m][b][f]) * 256 < imax(
                1, long_flows
            ) * period_min) begin
          bad = 1;
        end
      end
    end

    gap = imax(0, c_max - slack + 10 * 256 + beat_extra);
    if (control) gap = imax(gap, 17 * 256);
    gaps = mixed ? 2 * runs + 1 : runs;
    free_time = period_min - len_sum;
    if (trace) begin
      $display("  free %0.2f, %0d gaps of %0.2f cycles, m %0d", free_time / 256.0, gaps,
               gap / 256.0, long_flows);
    end
    if (free_time < gaps * gap) bad = 1;
    return bad;
  endfunction

  // The rule model is called from this process only, so that it is compiled
  // once rather than at every check.
  int   model_link;
  bit   model_trace;
  bit   model_result;
  event model_go;
  event model_ready;

  initial begin
    forever begin
      @(model_go);
      model_result = model_bad(model_link, model_trace);
      ->model_ready;
    end
  end

  task automatic model_eval(int link, bit trace, output bit bad);
    model_link  = link;
    model_trace = trace;
    ->model_go;
    @(model_ready);
    bad = model_result;
  endtask

  task automatic clear_all();
    trk_bank = 4'b0000;
    for (int l = 0; l < 4; l++) begin
      for (int b = 0; b < 2; b++) begin
        scalars(l, b, 0, 0, 1, 64);
        for (int c = 0; c < 32; c++) container(l, b, c, 0, 0, 0, 0);
        for (int f = 32; f < 36; f++) control_flow(l, b, f, 0, 0);
        for (int f = 32; f < 34; f++) control_size(l, b, f, 1, 0, 0);
      end
    end
    guard_allow = 8'd200;
  endtask

  // HANDSHAKE
  task automatic run_check(int link, output bit bad, output int cycles);
    @(negedge clk);
    gap_start = 1;
    gap_link  = 2'(link);
    @(negedge clk);
    gap_start = 0;
    cycles = 1;
    while (!gap_done && cycles <= 4 * DONE_MAX) begin
      @(negedge clk);
      cycles++;
    end
    bad = gap_bad;
    if (!gap_done) begin
      errors++;
      $display("no done %0d cycles after the start for link %0d", cycles, link);
    end else if (done_link !== 2'(link)) begin
      errors++;
      $display("done for link %0d after a start for link %0d", done_link, link);
    end
    if (cycles > done_worst) done_worst = cycles;
    if (cycles > DONE_MAX) begin
      errors++;
      $display("done %0d cycles after the start, above %0d", cycles, DONE_MAX);
    end
  endtask

  // Starts the check for a link and compares its result with the rule model.
  // The intended result of each case is checked against the model as well,
  // so a model slip shows up as an error.
  task automatic expect_bad(string name, bit intended, int link = 0);
    bit want;
    bit got;
    bit unused;
    int cycles;
    model_eval(link, 0, want);
    run_check(link, got, cycles);
    checked++;
    if (want !== intended) begin
      errors++;
      $display("%s: the model gives %b, the case was written for %b", name, want, intended);
      model_eval(link, 1, unused);
    end
    if (got !== want) begin
      errors++;
      $display("%s: gap_bad is %b, expected %b", name, got, want);
      model_eval(link, 1, unused);
    end else begin
      $display("%s: gap_bad is %b as expected, done after %0d cycles", name, got, cycles);
    end
  endtask

  // CASES
  // Interface chapter example: two links of two 1200-bit containers at N_bf
  // 10 and a 1529-byte VSD segment, refused with phases 0 and 2 at GUARD 191
  // and with phases 0 and 1 at GUARD 122.
  task automatic case_interface_example();
    clear_all();
    for (int l = 0; l < 2; l++) begin
      int b = (l == 0) ? 1 : 0;
      scalars(l, b, 1, 0, 10, 64);
      container(l, b, 0, 1, 0, 1200, 0);
      container(l, b, 1, 1, 1200, 1200, 2);
      control_flow(l, b, 32, 1, 30000);
      control_size(l, b, 32, 1, 1500, 2400);
    end
    guard_allow = 8'd191;
    expect_bad("N_bf 10, phases 0 and 2, GUARD 191", 1);
    for (int l = 0; l < 2; l++) container(l, (l == 0) ? 1 : 0, 1, 1, 1200, 1200, 1);
    guard_allow = 8'd122;
    expect_bad("N_bf 10, phases 0 and 1, GUARD 122", 1);
    for (int l = 0; l < 2; l++) control_size(l, (l == 0) ? 1 : 0, 32, 1, 0, 100);
    expect_bad("N_bf 10, phases 0 and 1, GUARD 122, VSD of 100 bytes", 0);
  endtask

  // Register chapter example: link 0 commits bank 1 and link 1 runs on bank
  // 0, each with N_bf 28 and 32 containers of 75 bits, container (a*i mod
  // 32) at phase floor(b*i/32), link 1 from phase 14.
  task automatic full_load(int step_c, int step_phase, int pcm, int vsd_v, int vsd_seg, int burst,
                           int max_wait = 30000);
    clear_all();
    for (int l = 0; l < 2; l++) begin
      int b = (l == 0) ? 1 : 0;
      scalars(l, b, 1, 0, 28, pcm, burst);
      for (int i = 0; i < 32; i++) begin
        int c = (step_c * i) % 32;
        container(l, b, c, 1, 75 * c, 75, 14 * l + (step_phase * i) / 32);
      end
      for (int f = 32; f < 36; f++) control_flow(l, b, f, 1, max_wait);
      control_size(l, b, 32, 1, vsd_seg, vsd_v);
      control_size(l, b, 33, 1, 0, 640);
    end
  endtask

  task automatic case_register_example();
    full_load(13, 13, 64, 640, 0, 512);
    guard_allow = 8'd188;
    expect_bad("13 basic frames, GUARD 188, short control frames", 0);
    control_size(0, 1, 32, 1, 0, 1143);
    expect_bad("13 basic frames, GUARD 188, VSD V 1143", 0);
    control_size(0, 1, 32, 1, 1500, 2400);
    scalars(0, 1, 1, 0, 28, 64, 1518);
    control_size(1, 0, 32, 1, 1500, 2400);
    scalars(1, 0, 1, 0, 28, 64, 1518);
    expect_bad("13 basic frames, GUARD 188, 1529-byte VSD and 1518-byte fast C&M", 1);
    guard_allow = 8'd204;
    expect_bad("13 basic frames, GUARD 204, 1529-byte frames", 1);
    guard_allow = 8'd205;
    expect_bad("13 basic frames, GUARD 205, 1529-byte frames", 0);

    // VSD and fast C&M of both links exceed S (m = 4), so the maximum waits
    // need four periods, 16770.69 cycles
    control_flow(1, 0, 34, 1, 16770);
    expect_bad("13 basic frames, GUARD 205, slow C&M maximum wait 16770", 1);
    control_flow(1, 0, 34, 1, 16771);
    expect_bad("13 basic frames, GUARD 205, slow C&M maximum wait 16771", 0);
    full_load(13, 13, 64, 640, 0, 512, 16771);
    guard_allow = 8'd188;
    expect_bad("13 basic frames, GUARD 188, maximum waits 16771", 0);
    control_flow(0, 1, 35, 1, 16770);
    expect_bad("13 basic frames, GUARD 188, fast C&M maximum wait 16770", 1);

    // over 12 basic frames the 1529-byte frames fit from GUARD 118
    full_load(11, 12, 64, 2400, 1500, 1518);
    control_size(1, 0, 32, 1, 1500, 2400);
    guard_allow = 8'd138;
    expect_bad("12 basic frames, GUARD 138, 1529-byte frames", 0);
    guard_allow = 8'd118;
    expect_bad("12 basic frames, GUARD 118, 1529-byte frames", 0);
    guard_allow = 8'd117;
    expect_bad("12 basic frames, GUARD 117, 1529-byte frames", 1);

    // the same sizes in the active bank of link 0 are not counted
    guard_allow = 8'd118;
    control_size(0, 0, 32, 1, 2047, 2047);
    scalars(0, 0, 1, 0, 28, 1500, 1518);
    expect_bad("12 basic frames, GUARD 118, long frames in the active bank of link 0", 0);
    trk_bank = 4'b0001;
    expect_bad("12 basic frames, GUARD 118, link 0 committing a bank without containers", 0);
  endtask

  // Eight padded packets whose closes lie 5 beats (18.72 cycles) apart at N_bf
  // 1 leave 2.52 cycles free. With a control flow enabled the 17-cycle bound
  // refuses it, and seven packets leave 21.24 cycles.
  task automatic case_short_gaps();
    clear_all();
    guard_allow = 8'd255;
    scalars(0, 1, 1, 0, 1, 64);
    for (int c = 0; c < 8; c++) container(0, 1, c, 1, 320 * c, 32, 0);
    expect_bad("eight packets 18.72 cycles apart, no control flow", 0);
    control_flow(0, 1, 34, 1, 30000);
    expect_bad("eight packets 18.72 cycles apart, slow C&M enabled", 1);
    container(0, 1, 7, 0, 320 * 7, 32, 0);
    expect_bad("seven packets 18.72 cycles apart, slow C&M enabled", 0);
  endtask

  // B 24 and B 32 do not divide 16T at T 160, so G carries one beat
  // interval, and the closes move with the beat grid.
  task automatic beat_offset(int bbits);
    clear_all();
    for (int l = 0; l < 2; l++) begin
      int b = (l == 0) ? 1 : 0;
      scalars(l, b, 1, 0, 10, 64, 0, 160, (l == 0) ? bbits : 64);
      container(l, b, 0, 1, 0, 1200, 0);
      container(l, b, 1, 1, 1200, 1200, 2);
      control_flow(l, b, 32, 1, 30000);
      control_size(l, b, 32, 1, 0, 1100);
    end
  endtask

  task automatic case_beat_offset();
    beat_offset(24);
    guard_allow = 8'd195;
    expect_bad("B 24 at T 160, GUARD 195", 1);
    guard_allow = 8'd196;
    expect_bad("B 24 at T 160, GUARD 196", 0);
    beat_offset(32);
    guard_allow = 8'd193;
    expect_bad("B 32 at T 160, GUARD 193", 1);
    guard_allow = 8'd194;
    expect_bad("B 32 at T 160, GUARD 194", 0);
    beat_offset(64);
    guard_allow = 8'd192;
    expect_bad("B 64 at T 160, GUARD 192", 1);
    guard_allow = 8'd193;
    expect_bad("B 64 at T 160, GUARD 193", 0);
  endtask

  task automatic case_overrun();
    clear_all();
    scalars(0, 1, 1, 0, 1, 64);
    for (int c = 0; c < 12; c++) container(0, 1, c, 1, 200 * c, 200, 0);
    control_flow(0, 1, 34, 1, 200);
    expect_bad("twelve 200-bit containers at N_bf 1", 1);
    for (int c = 6; c < 12; c++) container(0, 1, c, 0, 200 * c, 200, 0);
    expect_bad("six 200-bit containers at N_bf 1", 0);
  endtask

  task automatic case_mixed();
    clear_all();
    scalars(0, 1, 1, 0, 8, 64);
    scalars(1, 0, 1, 0, 16, 64);
    container(0, 1, 0, 1, 0, 240, 0);
    container(1, 0, 0, 1, 0, 240, 0);
    control_flow(0, 1, 32, 1, 1200);
    control_size(0, 1, 32, 1, 0, 100);
    control_flow(1, 0, 34, 1, 2400);
    expect_bad("N_bf 8 and 16 on one port, light load", 0);
    container(0, 1, 0, 1, 0, 240, 8);
    expect_bad("phase at N_bf", 1);
    container(0, 1, 0, 1, 0, 240, 7);
    scalars(1, 0, 1, 1, 16, 64);
    expect_bad("other link moved to port 1", 0);
  endtask

  // Packets of 280 bits or less are padded and charged 11 beats, as are
  // those of 288 bits. The run of one link at S 0 is brought to its period
  // less G (10 cycles).
  task automatic case_padding();
    clear_all();
    guard_allow = 8'd0;
    scalars(0, 1, 1, 0, 8, 64, 0);
    for (int c = 0; c < 22; c++) container(0, 1, c, 1, 0, 35, 0);
    for (int c = 22; c < 25; c++) container(0, 1, c, 1, 0, 1456, 0);
    expect_bad("twenty-two 280-bit packets and three of 11648 bits", 1);
    for (int c = 22; c < 25; c++) container(0, 1, c, 1, 0, 1455, 0);
    expect_bad("twenty-two 280-bit packets and three of 11640 bits", 0);
    for (int c = 0; c < 22; c++) container(0, 1, c, 1, 0, 1, 0);
    expect_bad("twenty-two 8-bit packets and three of 11640 bits", 0);
    for (int c = 22; c < 25; c++) container(0, 1, c, 1, 0, 1456, 0);
    expect_bad("twenty-two 8-bit packets and three of 11648 bits", 1);
    for (int c = 0; c < 22; c++) container(0, 1, c, 1, 0, 36, 0);
    for (int c = 22; c < 25; c++) container(0, 1, c, 1, 0, 1455, 0);
    expect_bad("twenty-two 288-bit packets and three of 11640 bits", 0);
  endtask

  // A flow that cannot send a frame adds no port time but still needs its
  // maximum wait and the 17-cycle gaps. Seven padded packets 18.72 cycles
  // apart at N_bf 1 leave 21.23 cycles free at S 0.
  task automatic case_no_frame();
    clear_all();
    guard_allow = 8'd67;
    scalars(0, 1, 1, 0, 1, 64, 0);
    for (int c = 0; c < 7; c++) container(0, 1, c, 1, 320 * c, 32, 0);
    expect_bad("no control flow", 0);
    control_flow(0, 1, 32, 1, 5000);
    control_size(0, 1, 32, 0, 0, 100);
    expect_bad("VSD with K_hf 0", 0);
    control_flow(0, 1, 32, 1, 149);
    expect_bad("VSD with K_hf 0 and a maximum wait of 149", 1);
    control_flow(0, 1, 32, 1, 150);
    expect_bad("VSD with K_hf 0 and a maximum wait of 150", 0);
    control_flow(0, 1, 35, 1, 5000);
    scalars(0, 1, 1, 0, 1, 64, 63);
    expect_bad("fast C&M burst 63", 0);
    scalars(0, 1, 1, 0, 1, 64, 1518);
    expect_bad("fast C&M burst 1518", 1);
  endtask

  // Each link commits in turn against the others, and only the committing
  // link counts its pending bank.
  task automatic case_links();
    clear_all();
    guard_allow = 8'd200;
    for (int l = 0; l < 4; l++) begin
      scalars(l, 0, 1, l[1], 10, 64);
      scalars(l, 1, 1, l[1], 10, 64);
      container(l, 0, 0, 1, 0, 1200, 0);
      container(l, 1, 0, 1, 0, 1200, 3);
      control_flow(l, 0, 34, 1, 30000);
      control_flow(l, 1, 34, 1, 30000);
    end
    container(2, 1, 1, 1, 1200, 1200, 3);
    container(2, 1, 2, 1, 0, 1200, 4);
    container(3, 0, 1, 1, 1200, 1200, 5);
    for (int l = 0; l < 4; l++) expect_bad($sformatf("link %0d against its port", l), l == 2, l);
    scalars(3, 0, 0, 1, 10, 64);
    expect_bad("link 2 with link 3 not ingress enabled", 0, 2);
  endtask

  // Four links on port 0, the longest evaluation
  task automatic case_four_links();
    clear_all();
    guard_allow = 8'd200;
    for (int l = 0; l < 4; l++) begin
      for (int b = 0; b < 2; b++) begin
        scalars(l, b, 1, 0, 10, 64);
        container(l, b, 0, 1, 0, 600, (3 * l + b) % 10);
        control_flow(l, b, 34, 1, 30000);
      end
    end
    expect_bad("four links on port 0", 0);
    container(3, 0, 1, 1, 600, 1200, 9);
    control_flow(2, 0, 35, 1, 30000);
    scalars(2, 0, 1, 0, 10, 64, 1400);
    expect_bad("four links on port 0, fast C&M burst 1400 on link 2", 0);
    scalars(2, 0, 1, 0, 10, 64, 1518);
    expect_bad("four links on port 0, fast C&M burst 1518 on link 2", 1);
    expect_bad("four links on port 0, link 1 committing", 1, 1);
  endtask

  // A start during an evaluation restarts it for the new link, and only one
  // done follows, for that link.
  task automatic case_restart();
    bit got;
    bit want;
    int cycles;
    int full;
    int delays [$];
    case_links();
    run_check(0, got, cycles);
    full   = cycles;
    delays = '{1, 212, 423, full - 2, full + 1, full + 100};
    foreach (delays[d]) begin
      int dones = 0;
      @(negedge clk);
      gap_start = 1;
      gap_link  = 2'd0;
      @(negedge clk);
      gap_start = 0;
      for (int i = 0; i < delays[d]; i++) begin
        @(negedge clk);
        if (gap_done) dones++;
      end
      if (dones != ((delays[d] > full) ? 1 : 0)) begin
        errors++;
        $display("restart after %0d cycles: %0d dones of the first evaluation of %0d cycles",
                 delays[d], dones, full);
      end
      run_check(2, got, cycles);
      model_eval(2, 0, want);
      checked++;
      if (got !== want) begin
        errors++;
        $display("restart after %0d cycles: gap_bad %b for link 2", delays[d], got);
      end else begin
        $display(
            "restart after %0d cycles: gap_bad %b for link 2 as expected, done after %0d cycles",
            delays[d], got, cycles);
      end
      repeat (8) begin
        @(negedge clk);
        if (gap_done) begin
          errors++;
          $display("restart after %0d cycles: a second done", delays[d]);
        end
      end
    end
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (4) @(negedge clk);
    case_interface_example();
    case_register_example();
    case_short_gaps();
    case_beat_offset();
    case_overrun();
    case_mixed();
    case_padding();
    case_no_frame();
    case_four_links();
    case_restart();
    $display("%0d checks, %0d errors, done at most %0d cycles after the start", checked, errors,
             done_worst);
    if (errors == 0 && checked > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
