// Unit testbench of the port gap check with directed placements

module tb_sch_gap;

  localparam int A_AXC = 'h800 / 4;
  localparam int A_FLOW = 'h1000 / 4;
  localparam int RATE_25G = 377;  // 1.4727 cycles per 8 bytes
  localparam int BF_CYCLES = 38333;  // 149.74 cycles per basic frame
  localparam int SETTLE = 64;

  // REGISTER MAP OFFSETS, from cj_regmap.vh
  localparam int LC_ING_EN = 0;
  localparam int LC_PORT_PRI = 4;
  localparam int LC_NBF_M1 = 64;
  localparam int LC_PCM = 128;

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
  endtask

  task automatic control_flow(int link, int bank, int flow, bit en, int max_wait);
    table_write(link, bank, A_FLOW + 8 * flow, {31'd0, en});
    wait_table[16*(8*bank+4*link+flow-32)+:16] = 16'(max_wait);
  endtask

  task automatic scalars(int link, int bank, bit ing, bit port, int nbf, int pcm);
    logic [1023:0] word;
    word = '0;
    word[LC_ING_EN] = ing;
    word[LC_PORT_PRI] = port;
    word[LC_NBF_M1+:8] = 8'(nbf - 1);
    word[LC_PCM+:11] = 11'(pcm);
    if (bank == 0) lcfg_b0[1024*link+:1024] = word;
    else lcfg_b1[1024*link+:1024] = word;
  endtask

  task automatic clear_all();
    for (int l = 0; l < 4; l++) begin
      for (int b = 0; b < 2; b++) begin
        scalars(l, b, 0, 0, 1, 64);
        for (int c = 0; c < 32; c++) container(l, b, c, 0, 0, 0);
        for (int f = 32; f < 36; f++) control_flow(l, b, f, 0, 0);
      end
    end
  endtask

  // Waits out the stated settling time and compares link 0's level, and
  // reports when the level first showed the expected value.
  task automatic expect_bad(string name, bit want);
    int settled = -1;
    for (int i = 1; i <= SETTLE; i++) begin
      @(negedge clk);
      if (gap_bad[0] === want && settled < 0) settled = i;
      if (gap_bad[0] !== want) settled = -1;
    end
    checked++;
    if (gap_bad[0] !== want) begin
      errors++;
      $display("%s: sch_gap_bad[0] is %b, expected %b", name, gap_bad[0], want);
    end else begin
      $display("%s: sch_gap_bad[0] is %b as expected, settled after %0d cycles", name,
               gap_bad[0], settled);
    end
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
    control_flow(0, 1, 32, 1, 1500);
    control_flow(1, 0, 32, 1, 1500);
    expect_bad("example, two links at N_bf 10", 0);

    // a maximum wait of zero on the other link refuses the commit
    control_flow(1, 0, 32, 1, 0);
    expect_bad("example, VSD maximum wait 0 on link 1", 1);

    // a third run of the same size leaves no room for three gaps
    control_flow(1, 0, 32, 1, 1500);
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

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (4) @(negedge clk);
    case_example();
    case_overrun();
    case_mixed();
    $display("%0d checks, %0d errors", checked, errors);
    if (errors == 0 && checked > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
