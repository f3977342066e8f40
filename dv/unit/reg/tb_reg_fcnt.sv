module tb_reg_fcnt;

  localparam int SOURCES = 9;
  localparam int EVENTS = 40;
  localparam int WAIT_LIMIT = 12;  // cycles a lone source may wait for ready
  localparam int CODE_LOST = 8;

  logic        clk = 0;
  logic        rst_n = 0;
  logic        fc_init = 1;
  logic [11:0] fc_init_addr = '0;
  logic [ 3:0] pkt_fev_valid = '0;
  logic [23:0] pkt_fev_flow = '0;
  logic [15:0] pkt_fev_code = '0;
  logic [ 3:0] pob_fev_valid = '0;
  logic [23:0] pob_fev_flow = '0;
  logic [15:0] pob_fev_code = '0;
  logic [31:0] pob_fev_amount = '0;
  logic        prs_fev_valid = 0;
  logic [ 7:0] prs_fev_flow = '0;
  logic [ 3:0] prs_fev_code = '0;
  logic        fc_rd_req = 0;
  logic [11:0] fc_rd_addr = '0;
  wire  [ 3:0] reg_pkt_fev_ready;
  wire  [ 3:0] reg_pob_fev_ready;
  wire         reg_prs_fev_ready;
  wire         fc_rd_valid;
  wire  [31:0] fc_rd_data;
  wire  [ 3:0] fc_flow_err;
  int          errors = 0;

  always #1 clk = !clk;

  cj_reg_fcnt dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .fc_init          (fc_init),
      .fc_init_addr     (fc_init_addr),
      .pkt_fev_valid    (pkt_fev_valid),
      .pkt_fev_flow     (pkt_fev_flow),
      .pkt_fev_code     (pkt_fev_code),
      .reg_pkt_fev_ready(reg_pkt_fev_ready),
      .pob_fev_valid    (pob_fev_valid),
      .pob_fev_flow     (pob_fev_flow),
      .pob_fev_code     (pob_fev_code),
      .pob_fev_amount   (pob_fev_amount),
      .reg_pob_fev_ready(reg_pob_fev_ready),
      .prs_fev_valid    (prs_fev_valid),
      .prs_fev_flow     (prs_fev_flow),
      .prs_fev_code     (prs_fev_code),
      .reg_prs_fev_ready(reg_prs_fev_ready),
      .fc_rd_req        (fc_rd_req),
      .fc_rd_addr       (fc_rd_addr),
      .fc_rd_valid      (fc_rd_valid),
      .fc_rd_data       (fc_rd_data),
      .fc_flow_err      (fc_flow_err)
  );

  // SOURCE ACCESS
  function automatic bit source_ready(int s);
    if (s < 4) return reg_pkt_fev_ready[s];
    if (s < 8) return reg_pob_fev_ready[s-4];
    return reg_prs_fev_ready;
  endfunction

  function automatic int source_gflow(int s);
    if (s < 8) return (s % 4) * 36 + s;
    return 3 * 36 + 20;
  endfunction

  // The playout sources merge LOST events, so each of their events counts more than one
  function automatic int source_amount(int s);
    if (s >= 4 && s < 8) return s - 3;
    return 1;
  endfunction

  task automatic drive(int s, bit valid);
    if (s < 4) begin
      pkt_fev_valid[s] = valid;
      pkt_fev_flow[6*s+:6] = 6'(s);
      pkt_fev_code[4*s+:4] = 4'(CODE_LOST);
    end else if (s < 8) begin
      pob_fev_valid[s-4] = valid;
      pob_fev_flow[6*(s-4)+:6] = 6'(s);
      pob_fev_code[4*(s-4)+:4] = 4'(CODE_LOST);
      pob_fev_amount[8*(s-4)+:8] = 8'(source_amount(s));
    end else begin
      prs_fev_valid = valid;
      prs_fev_flow  = 8'(source_gflow(s));
      prs_fev_code  = 4'(CODE_LOST);
    end
  endtask

  // One source alone sends its events, each taken within the wait limit
  task automatic lone_source(int s);
    int sent = 0;
    int wait_cycles = 0;
    @(negedge clk);
    drive(s, 1);
    while (sent < EVENTS) begin
      @(negedge clk);
      if (source_ready(s)) begin
        sent++;
        wait_cycles = 0;
      end else begin
        wait_cycles++;
        if (wait_cycles > WAIT_LIMIT) begin
          $display("ERROR: source %0d alone waits %0d cycles for ready after %0d events", s, wait_cycles, sent);
          errors++;
          break;
        end
      end
    end
    drive(s, 0);
    repeat (20) @(negedge clk);
  endtask

  task automatic check_count(int s, int expected);
    @(negedge clk);
    fc_rd_addr = 12'({8'(source_gflow(s)), 4'(CODE_LOST)});
    fc_rd_req  = 1;
    @(negedge clk);
    fc_rd_req = 0;
    while (!fc_rd_valid) @(negedge clk);
    if (fc_rd_data != 32'(expected)) begin
      $display("ERROR: source %0d counts %0d LOST, expected %0d", s, fc_rd_data, expected);
      errors++;
    end
    repeat (4) @(negedge clk);
  endtask

  // SEQUENCE
  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1;
    for (int a = 0; a < 4096; a++) begin
      fc_init_addr <= 12'(a);
      @(posedge clk);
    end
    fc_init <= 0;
    repeat (4) @(posedge clk);

    // Each source after each other source, so the pointer starts everywhere
    for (int first = 0; first < SOURCES; first++) begin
      for (int s = 0; s < SOURCES; s++) begin
        lone_source(first);
        lone_source(s);
      end
    end

    // Every source ran once per loop as the first and once as the second
    for (int s = 0; s < SOURCES; s++) check_count(s, 2 * SOURCES * EVENTS * source_amount(s));

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("ERROR: time-out");
    $display("FAIL");
    $finish;
  end

endmodule
