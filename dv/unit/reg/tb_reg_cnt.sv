// Unit testbench of the link and port counters, run past the 32-bit wrap

module tb_reg_cnt;

  localparam int LINK_EVENTS = 24;
  localparam int PORT_EVENTS = 12;
  localparam int EV_RX_BYTES = 1;
  localparam int EV_RX_CRC = 2;
  localparam int EV_TX_BYTES = 8;
  localparam int EV_TX_FRAMES = 7;
  localparam int EV_TX_ABORT = 9;
  localparam int EV_FAILOVER = 10;
  localparam int EV_TX_HELD = 11;
  localparam int EV_HDI_FRAMES = 3;
  localparam int EV_HDI_CRC = 4;
  localparam int EV_CMT_REFUSED = 23;
  localparam int READ_HOLD = 4;
  localparam longint WRAP = 64'd1 << 32;

  logic        clk = 0;
  logic        rst_n = 0;
  logic [95:0] lnk_ev = '0;
  logic [ 3:0] cmt_refused = '0;
  logic [23:0] prs_pev = '0;
  logic [21:0] prs_pev_len = '0;
  logic [23:0] sch_pev = '0;
  logic [21:0] sch_pev_len = '0;
  logic        cnt_rd_en = 0;
  logic        cnt_rd_port = 0;
  logic [ 1:0] cnt_rd_unit = '0;
  logic [ 4:0] cnt_rd_index = '0;
  wire  [31:0] cnt_rd_data;
  wire  [ 3:0] cnt_link_err;
  wire  [ 1:0] cnt_port_err;
  wire  [ 1:0] cnt_failover;

  int          errors = 0;
  int          checked = 0;

  always #1 clk = !clk;

  cj_reg_cnt u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .lnk_ev      (lnk_ev),
      .cmt_refused (cmt_refused),
      .prs_pev     (prs_pev),
      .prs_pev_len (prs_pev_len),
      .sch_pev     (sch_pev),
      .sch_pev_len (sch_pev_len),
      .cnt_rd_en   (cnt_rd_en),
      .cnt_rd_port (cnt_rd_port),
      .cnt_rd_unit (cnt_rd_unit),
      .cnt_rd_index(cnt_rd_index),
      .cnt_rd_data (cnt_rd_data),
      .cnt_link_err(cnt_link_err),
      .cnt_port_err(cnt_port_err),
      .cnt_failover(cnt_failover)
  );

  // ERROR SUMMARIES SEEN SINCE THE LAST CHECK
  logic [3:0] link_err_seen = '0;
  logic [1:0] port_err_seen = '0;
  logic [1:0] failover_seen = '0;
  logic       seen_clear = 1'b0;

  always @(posedge clk) begin
    if (seen_clear) begin
      link_err_seen <= '0;
      port_err_seen <= '0;
      failover_seen <= '0;
    end else begin
      link_err_seen <= link_err_seen | cnt_link_err;
      port_err_seen <= port_err_seen | cnt_port_err;
      failover_seen <= failover_seen | cnt_failover;
    end
  end

  task automatic expect_summary(logic [3:0] link_err, logic [1:0] port_err, logic [1:0] failover, string after);
    repeat (8) @(negedge clk);
    checked++;
    if (link_err_seen !== link_err || port_err_seen !== port_err || failover_seen !== failover) begin
      errors++;
      $display("ERROR: after %s link error %b port error %b failover %b, expected %b %b %b", after, link_err_seen,
               port_err_seen, failover_seen, link_err, port_err, failover);
    end
    seen_clear = 1'b1;
    @(negedge clk);
    seen_clear = 1'b0;
  endtask

  // READ AND CHECK
  // The address is held for a few cycles with no event, so the read latency does not matter
  task automatic read_counter(bit port, int unit, int index, output logic [31:0] value);
    @(negedge clk);
    cnt_rd_en = 1'b1;
    cnt_rd_port = port;
    cnt_rd_unit = 2'(unit);
    cnt_rd_index = 5'(index);
    repeat (READ_HOLD) @(negedge clk);
    value = cnt_rd_data;
    cnt_rd_en = 1'b0;
  endtask

  task automatic expect_counter(bit port, int unit, int index, longint expected, string name);
    logic [31:0] value;
    logic [31:0] wanted = expected[31:0];
    read_counter(port, unit, index, value);
    checked++;
    $display("%s %0d %s: %0d, expected %0d", port ? "port" : "link", unit, name, value, wanted);
    if (value !== wanted) begin
      errors++;
      $display("ERROR: %s %0d %s reads %0d, expected %0d", port ? "port" : "link", unit, name, value, wanted);
    end
  endtask

  // EVENT DRIVERS
  task automatic link_events(int link, int index, longint count);
    @(negedge clk);
    lnk_ev[LINK_EVENTS*link+index] = 1'b1;
    repeat (count) @(negedge clk);
    lnk_ev = '0;
  endtask

  task automatic rx_events(int port, int index, int length, longint count);
    @(negedge clk);
    prs_pev[PORT_EVENTS*port+index] = 1'b1;
    prs_pev_len[11*port+:11] = 11'(length);
    repeat (count) @(negedge clk);
    prs_pev = '0;
    prs_pev_len = '0;
  endtask

  task automatic tx_events(int port, int index, int length, longint count);
    @(negedge clk);
    sch_pev[PORT_EVENTS*port+index] = 1'b1;
    sch_pev_len[11*port+:11] = 11'(length);
    repeat (count) @(negedge clk);
    sch_pev = '0;
    sch_pev_len = '0;
  endtask

  initial begin
    longint below;
    longint past;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // Plain counts
    link_events(1, 3, 5);
    expect_counter(0, 1, 3, 5, "event 3");
    expect_counter(0, 0, 3, 0, "event 3");
    rx_events(1, EV_RX_CRC, 64, 3);
    expect_counter(1, 1, EV_RX_CRC, 3, "RX_CRC");
    expect_counter(1, 0, EV_RX_CRC, 0, "RX_CRC");

    // Error summaries, and the counts that raise none
    expect_summary('0, 2'b10, '0, "RX_CRC of port 1");
    link_events(2, EV_HDI_FRAMES, 2);
    expect_summary('0, '0, '0, "HDI_FRAMES");
    link_events(2, EV_HDI_CRC, 1);
    expect_summary(4'b0100, '0, '0, "HDI_CRC");
    @(negedge clk);
    cmt_refused = 4'b1000;
    @(negedge clk);
    cmt_refused = '0;
    expect_summary('0, '0, '0, "CMT_REFUSED");
    expect_counter(0, 3, EV_CMT_REFUSED, 1, "CMT_REFUSED");
    tx_events(0, EV_TX_HELD, 0, 1);
    expect_summary('0, '0, '0, "TX_HELD");
    tx_events(1, EV_TX_ABORT, 0, 1);
    expect_summary('0, 2'b10, '0, "TX_ABORT");
    tx_events(0, EV_FAILOVER, 0, 1);
    expect_summary('0, '0, 2'b01, "FAILOVER");
    rx_events(0, EV_RX_CRC, 64, 1);
    expect_summary('0, 2'b01, '0, "RX_CRC");
    rx_events(0, EV_RX_BYTES, 64, 1);
    expect_summary('0, '0, '0, "RX_BYTES");

    // RX_BYTES of port 0 up to just below 2^32 and then past it
    below = WRAP / 1530 - 1;
    past = WRAP / 1530 + 3;
    rx_events(0, EV_RX_BYTES, 1530, below);
    expect_counter(1, 0, EV_RX_BYTES, 64 + below * 1530, "RX_BYTES below the wrap");
    rx_events(0, EV_RX_BYTES, 1530, past - below);
    expect_counter(1, 0, EV_RX_BYTES, (64 + past * 1530) % WRAP, "RX_BYTES past the wrap");

    // TX_BYTES of port 1 past 2^32, with TX_FRAMES counting one per frame
    past = WRAP / 1518 + 2;
    @(negedge clk);
    sch_pev[PORT_EVENTS+EV_TX_FRAMES] = 1'b1;
    tx_events(1, EV_TX_BYTES, 1518, past);
    expect_counter(1, 1, EV_TX_BYTES, (past * 1518) % WRAP, "TX_BYTES past the wrap");
    expect_counter(1, 1, EV_TX_FRAMES, past + 1, "TX_FRAMES");
    expect_counter(1, 0, EV_TX_BYTES, 0, "TX_BYTES");

    $display("tb_reg_cnt: %0d checks, %0d errors", checked, errors);
    if (errors == 0 && checked > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
