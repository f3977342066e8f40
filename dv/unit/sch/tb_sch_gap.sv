// Unit testbench of the port gap check with directed placements

module tb_sch_gap;

  localparam int A_AXC = 'h800 / 4;
  localparam int A_FLOW = 'h1000 / 4;
  localparam int RATE_25G = 377;  // 1.4727 cycles per 8 bytes
  localparam int BF_CYCLES = 38333;  // 149.74 cycles per basic frame
  localparam int SETTLE_TABLE = 64;
  localparam int SETTLE_SCALAR = 128;

  // REGISTER MAP OFFSETS, from cj_regmap.vh
  localparam int LC_ING_EN = 0;
  localparam int LC_PORT_PRI = 4;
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
  logic [   7:0] guard_slack = 8'd152;
  logic [ 511:0] wait_table = '0;
  wire  [   3:0] gap_bad;

  int            errors = 0;
  int            checked = 0;
  int            settle = 0;

  // CONFIGURATION MIRROR, {link, bank}
  bit            m_ing     [4][2];
  bit            m_port    [4][2];
  int            m_nbf     [4][2];
  int            m_pcm     [4][2];
  int            m_burst   [4][2];
  bit            m_cont_en [4][2][32];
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
      .guard_slack(guard_slack),
      .wait_table (wait_table),
      .gap_bad    (gap_bad)
  );

  // CONFIGURATION HELPERS
  task automatic table_write(int link, int bank, int addr, logic [31:0] data);
    @(negedge clk);
    tbl_we    = 1;
    tbl_link  = 2'(link);
    tbl_bank  = 1'(bank);
    tbl_addr  = 12'(addr);
    tbl_wdata = data;
    @(negedge clk);
    tbl_we = 0;
  endtask

  task automatic container(int link, int bank, int c, bit en, int nc, int phase);
    table_write(link, bank, A_AXC + 4 * c, {31'd0, en});
    table_write(link, bank, A_AXC + 4 * c + 1, {8'd0, 8'(phase), 4'd0, 12'(nc)});
    m_cont_en[link][bank][c] = en;
    m_nc[link][bank][c] = nc;
    m_phase[link][bank][c] = phase;
    if (settle < SETTLE_TABLE) settle = SETTLE_TABLE;
  endtask

  task automatic control_flow(int link, int bank, int flow, bit en, int max_wait);
    table_write(link, bank, A_FLOW + 8 * flow, {31'd0, en});
    wait_table[16*(16*bank+4*link+flow-32)+:16] = 16'(max_wait);
    m_flow_en[link][bank][flow-32] = en;
    m_wait[link][bank][flow-32] = max_wait;
    if (settle < SETTLE_TABLE) settle = SETTLE_TABLE;
  endtask

  // FLOW words 5 and 6 of VSD (32) or Ctrl_AxC (33)
  task automatic control_size(int link, int bank, int flow, int khf, int seg, int vbytes);
    table_write(link, bank, A_FLOW + 8 * flow + 5, {5'd0, 11'(seg), 8'd0, 8'(khf)});
    table_write(link, bank, A_FLOW + 8 * flow + 6, {8'd0, 8'd4, 3'd0, 13'(vbytes)});
    m_khf[link][bank][flow-32] = khf;
    m_seg[link][bank][flow-32] = seg;
    m_vbytes[link][bank][flow-32] = vbytes;
    if (settle < SETTLE_TABLE) settle = SETTLE_TABLE;
  endtask

  task automatic scalars(int link, int bank, bit ing, bit port, int nbf, int pcm, int burst = 0);
    logic [1023:0] word;
    word = '0;
    word[LC_ING_EN] = ing;
    word[LC_PORT_PRI] = port;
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
    settle = SETTLE_SCALAR;
  endtask

  task automatic set_guard(int slack);
    guard_slack = 8'(slack);
    settle = SETTLE_SCALAR;
  endtask

  // RULE MODEL
  // Times are in 1/256 cycle, in which R and BF are exact integers.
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

  function automatic bit model_bad(int link);
    int pending = !trk_bank[link];
    bit port = m_port[link][pending];
    longint bf = longint'(bf_cycles);
    longint period_min = -1;
    longint len_sum = 0;
    longint c_max = 0;
    longint gap;
    longint gaps;
    int runs = 0;
    int long_flows = 0;
    int first_nbf = -1;
    bit mixed = 0;
    bit bad = 0;
    bit counted[4];

    for (int m = 0; m < 4; m++) begin
      int b = (m == link) ? pending : trk_bank[m];
      counted[m] = m_ing[m][b] && (m_port[m][b] == port);
      if (!counted[m]) continue;
      for (int f = 0; f < 4; f++) begin
        longint time_f = port_time(flow_frame(m, b, f), port);
        c_max = imax(c_max, time_f);
        if (time_f > longint'(guard_slack) * 256) long_flows++;
      end
      begin
        int start = 256;
        longint len = 0;
        longint period = longint'(m_nbf[m][b]) * bf;
        bit any = 0;
        for (int i = 0; i < 32; i++) begin
          if (!m_cont_en[m][b][i]) continue;
          any = 1;
          start = (m_phase[m][b][i] < start) ? m_phase[m][b][i] : start;
          if (m_phase[m][b][i] >= m_nbf[m][b]) bad = 1;
        end
        if (!any) continue;
        for (int i = 0; i < 32; i++) begin
          longint bits = 0;
          int later = 0;
          int padded = 0;
          if (!m_cont_en[m][b][i]) continue;
          for (int j = 0; j < 32; j++) begin
            if (m_cont_en[m][b][j] && m_phase[m][b][j] >= m_phase[m][b][i]) begin
              bits += m_nc[m][b][j];
              later++;
              if (m_nbf[m][b] * m_nc[m][b][j] <= 280) padded++;
            end
          end
          len = imax(len, longint'(m_phase[m][b][i] - start) * bf +
                          (longint'(m_nbf[m][b]) * bits / 64 + 7 * later + 4 * padded) * port_rate(port));
        end
        if (len > period) bad = 1;
        if (period_min < 0 || period < period_min) period_min = period;
        len_sum += len;
        runs++;
        if (first_nbf < 0) first_nbf = m_nbf[m][b];
        else if (m_nbf[m][b] != first_nbf) mixed = 1;
      end
    end
    if (runs == 0) return 0;

    for (int m = 0; m < 4; m++) begin
      int b = (m == link) ? pending : trk_bank[m];
      if (!counted[m]) continue;
      for (int f = 0; f < 4; f++) begin
        if (m_flow_en[m][b][f] && longint'(m_wait[m][b][f]) * 256 <
            imax(1, long_flows) * period_min) begin
          bad = 1;
        end
      end
    end

    gap = imax(0, c_max - longint'(guard_slack) * 256);
    gaps = mixed ? 2 * runs + 1 : runs;
    if (period_min - len_sum < gaps * gap) bad = 1;
    return bad;
  endfunction

  // The rule model is evaluated here only, so that it is compiled once
  // rather than at every check.
  bit model_now;

  always @(posedge clk) model_now <= model_bad(0);

  task automatic clear_all();
    for (int l = 0; l < 4; l++) begin
      for (int b = 0; b < 2; b++) begin
        scalars(l, b, 0, 0, 1, 64);
        for (int c = 0; c < 32; c++) container(l, b, c, 0, 0, 0);
        for (int f = 32; f < 36; f++) control_flow(l, b, f, 0, 0);
        for (int f = 32; f < 34; f++) control_size(l, b, f, 1, 0, 0);
      end
    end
    set_guard(152);
  endtask

  // Waits out the settling time of the last change and compares link 0's
  // level with the rule model. The intended result of each case is checked
  // against the model as well, so a model slip shows up as an error.
  task automatic expect_bad(string name, bit intended);
    int settled = -1;
    bit want;
    @(posedge clk);
    @(negedge clk);
    want = model_now;
    for (int i = 1; i <= settle; i++) begin
      @(negedge clk);
      if (gap_bad[0] === want && settled < 0) settled = i;
      if (gap_bad[0] !== want) settled = -1;
    end
    checked++;
    if (want !== intended) begin
      errors++;
      $display("%s: the model gives %b, the case was written for %b", name, want, intended);
    end
    if (gap_bad[0] !== want) begin
      errors++;
      $display("%s: sch_gap_bad[0] is %b, expected %b", name, gap_bad[0], want);
    end else begin
      $display("%s: sch_gap_bad[0] is %b as expected, settled after %0d cycles", name,
               gap_bad[0], settled);
    end
    settle = 0;
  endtask

  // CASES
  // Link 0 commits its pending bank 1; link 1 runs on bank 0.
  task automatic case_example();
    clear_all();
    scalars(0, 1, 1, 0, 10, 64);
    scalars(1, 0, 1, 0, 10, 64);
    container(0, 1, 0, 1, 1200, 0);
    container(0, 1, 1, 1, 1200, 2);
    container(1, 0, 0, 1, 1200, 0);
    container(1, 0, 1, 1, 1200, 2);
    control_flow(0, 1, 32, 1, 3000);
    control_flow(1, 0, 32, 1, 3000);
    control_size(0, 1, 32, 1, 1500, 3000);
    control_size(1, 0, 32, 1, 1500, 3000);
    expect_bad("example, two links at N_bf 10", 0);

    // a maximum wait of zero on the other link refuses the commit
    control_flow(1, 0, 32, 1, 0);
    expect_bad("example, VSD maximum wait 0 on link 1", 1);

    // two frames above S need two periods of maximum wait
    control_flow(1, 0, 32, 1, 2994);
    expect_bad("example, VSD maximum wait 2994 on link 1", 1);
    control_flow(1, 0, 32, 1, 2995);
    expect_bad("example, VSD maximum wait 2995 on link 1", 0);

    // a third run of the same size leaves no room for three gaps
    control_flow(1, 0, 32, 1, 3000);
    expect_bad("example, wait restored", 0);
    scalars(2, 0, 1, 0, 10, 64);
    container(2, 0, 0, 1, 600, 5);
    expect_bad("example, third link with a 600-bit container", 1);
  endtask

  task automatic case_overrun();
    clear_all();
    scalars(0, 1, 1, 0, 1, 64);
    for (int c = 0; c < 12; c++) container(0, 1, c, 1, 200, 0);
    control_flow(0, 1, 34, 1, 200);
    expect_bad("twelve 200-bit containers at N_bf 1", 1);
    for (int c = 6; c < 12; c++) container(0, 1, c, 0, 200, 0);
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

  // Full load on port 0: link 0 commits bank 1 and link 1 runs on bank 0,
  // each with N_bf 28 and 32 containers of 75 bits in groups of three and
  // two on 13 phases (0 to 12 and 14 to 26), which leaves 366.27 cycles of
  // free time for two gaps at S 37.
  task automatic full_load(int pcm, int vsd_v, int ctrl_v, int burst);
    clear_all();
    set_guard(37);
    for (int l = 0; l < 2; l++) begin
      int b = (l == 0) ? 1 : 0;
      int c = 0;
      scalars(l, b, 1, 0, 28, pcm, burst);
      for (int p = 0; p < 13; p++) begin
        int group = (p % 2 == 0 && p < 12) ? 3 : 2;
        for (int i = 0; i < group; i++) begin
          container(l, b, c, 1, 75, 14 * l + p);
          c++;
        end
      end
      for (int f = 32; f < 36; f++) control_flow(l, b, f, 1, 30000);
      control_size(l, b, 32, 1, vsd_v, vsd_v);
      control_size(l, b, 33, 1, ctrl_v, ctrl_v);
    end
  endtask

  task automatic case_full_load();
    full_load(64, 640, 640, 512);
    expect_bad("full load, short control frames", 0);

    // the same sizes in the active bank of link 0 are not counted
    control_size(0, 0, 32, 1, 1500, 1500);
    expect_bad("full load, 1500-byte VSD in the active bank of link 0", 0);

    // VSD payload K_hf * V at the limit of 1172-byte frames
    control_size(0, 1, 32, 1, 0, 1143);
    expect_bad("full load, VSD payload 1143", 0);
    control_size(0, 1, 32, 1, 0, 1144);
    expect_bad("full load, VSD payload 1144", 1);
    control_size(0, 1, 32, 4, 0, 285);
    expect_bad("full load, VSD K_hf 4 of 285 bytes", 0);
    control_size(0, 1, 32, 4, 0, 286);
    expect_bad("full load, VSD K_hf 4 of 286 bytes", 1);
    control_size(0, 1, 32, 0, 0, 1400);
    expect_bad("full load, VSD K_hf 0", 0);
    control_size(0, 1, 32, 1, 0, 640);

    // Ctrl_AxC of the other link, with the payload capped at 1500
    control_size(1, 0, 33, 3, 0, 381);
    expect_bad("full load, link 1 Ctrl_AxC K_hf 3 of 381 bytes", 0);
    control_size(1, 0, 33, 3, 0, 382);
    expect_bad("full load, link 1 Ctrl_AxC K_hf 3 of 382 bytes", 1);
    control_size(1, 0, 33, 3, 0, 0);
    expect_bad("full load, link 1 Ctrl_AxC V 0", 0);
    control_size(1, 0, 33, 3, 0, 1000);
    expect_bad("full load, link 1 Ctrl_AxC K_hf 3 of 1000 bytes", 1);
    control_size(1, 0, 33, 1, 640, 640);

    // segmented VSD, V above 1500
    control_size(0, 1, 32, 1, 1143, 2400);
    expect_bad("full load, VSD segment 1143 of 2400", 0);
    control_size(0, 1, 32, 1, 1144, 2400);
    expect_bad("full load, VSD segment 1144 of 2400", 1);
    control_size(0, 1, 32, 1, 1500, 2400);
    expect_bad("full load, VSD segment 1500 of 2400", 1);
    control_size(0, 1, 32, 1, 0, 2400);
    expect_bad("full load, VSD segment 0 of 2400", 0);
    control_size(0, 1, 32, 1, 640, 640);

    // slow C&M segment size
    scalars(0, 1, 1, 0, 28, 1143, 512);
    expect_bad("full load, P_cm 1143", 0);
    scalars(0, 1, 1, 0, 28, 1144, 512);
    expect_bad("full load, P_cm 1144", 1);
    scalars(0, 1, 1, 0, 28, 64, 512);

    // fast C&M ingress burst of link 1
    scalars(1, 0, 1, 0, 28, 64, 1172);
    expect_bad("full load, link 1 fast C&M burst 1172", 0);
    scalars(1, 0, 1, 0, 28, 64, 1173);
    expect_bad("full load, link 1 fast C&M burst 1173", 1);
    scalars(1, 0, 1, 0, 28, 64, 65535);
    expect_bad("full load, link 1 fast C&M burst 65535", 1);
    scalars(1, 0, 1, 0, 28, 64, 512);
    expect_bad("full load, link 1 fast C&M burst 512", 0);

    // six frames above S need six periods (25156.03 cycles) of maximum wait
    control_flow(1, 0, 35, 1, 25156);
    expect_bad("full load, fast C&M maximum wait 25156", 1);
    control_flow(1, 0, 35, 1, 25157);
    expect_bad("full load, fast C&M maximum wait 25157", 0);
    control_flow(0, 1, 32, 0, 30000);
    control_flow(1, 0, 35, 1, 20963);
    expect_bad("full load, VSD of link 0 off, maximum wait 20963", 1);
    control_flow(1, 0, 35, 1, 20964);
    expect_bad("full load, VSD of link 0 off, maximum wait 20964", 0);
  endtask

  // At S 103 the limit is a 1532-byte frame, so both terms of min(SEG, V)
  // can be brought to it.
  task automatic case_segment_min();
    full_load(64, 640, 640, 512);
    set_guard(103);
    control_size(0, 1, 32, 1, 2047, 1503);
    expect_bad("S 103, VSD V 1503 under a 2047-byte segment", 0);
    control_size(0, 1, 32, 1, 2047, 1504);
    expect_bad("S 103, VSD V 1504 under a 2047-byte segment", 1);
    control_size(0, 1, 32, 1, 1503, 1600);
    expect_bad("S 103, VSD segment 1503 of 1600", 0);
    control_size(0, 1, 32, 1, 1504, 1600);
    expect_bad("S 103, VSD segment 1504 of 1600", 1);
  endtask

  // Packets of 280 bits are padded and charged 11 beats, those of 288 bits
  // 7. The run of one link at S 0 is brought to its 813-beat period.
  task automatic case_padding();
    clear_all();
    set_guard(0);
    scalars(0, 1, 1, 0, 8, 64, 0);
    for (int c = 0; c < 20; c++) container(0, 1, c, 1, 35, 0);
    for (int c = 20; c < 23; c++) container(0, 1, c, 1, 1296, 0);
    expect_bad("twenty 280-bit packets and three of 10368 bits, 814 beats", 1);
    for (int c = 20; c < 23; c++) container(0, 1, c, 1, 1293, 0);
    expect_bad("twenty 280-bit packets and three of 10344 bits, 813 beats", 0);
    for (int c = 0; c < 20; c++) container(0, 1, c, 1, 36, 0);
    for (int c = 20; c < 23; c++) container(0, 1, c, 1, 1296, 0);
    expect_bad("twenty 288-bit packets and three of 10368 bits, 737 beats", 0);
  endtask

  // One link whose run leaves 1.49 cycles of its period free, at S = 0. A
  // flow that cannot send a frame must add no port time.
  task automatic case_no_frame();
    clear_all();
    set_guard(0);
    scalars(0, 1, 1, 0, 28, 64, 0);
    container(0, 1, 0, 1, 3237, 0);
    container(0, 1, 1, 1, 3238, 0);
    expect_bad("no control flow, 1.49 cycles free at S 0", 0);
    control_flow(0, 1, 32, 1, 5000);
    control_size(0, 1, 32, 0, 0, 100);
    control_flow(0, 1, 35, 1, 5000);
    expect_bad("VSD with K_hf 0 and fast C&M with burst 0", 0);
    scalars(0, 1, 1, 0, 28, 64, 63);
    expect_bad("fast C&M burst 63", 0);
    scalars(0, 1, 1, 0, 28, 64, 64);
    expect_bad("fast C&M burst 64", 1);
    scalars(0, 1, 1, 0, 28, 64, 0);
    control_size(0, 1, 32, 1, 0, 1);
    expect_bad("VSD of one byte, padded to 64", 1);
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (4) @(negedge clk);
    case_loopback();
    case_example();
    case_overrun();
    case_mixed();
    case_full_load();
    case_segment_min();
    case_padding();
    case_no_frame();
    $display("%0d checks, %0d errors", checked, errors);
    if (errors == 0 && checked > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
