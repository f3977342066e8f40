`timescale 1ps / 1ps

module tb_top_reset_gl;

  localparam CLK_PS = 1740;
  localparam PCLK_PS = 10000;
  localparam RESET_CYCLES = 40;
  localparam RUN_CYCLES = 600;
  localparam REPORT_LIMIT = 10;  // messages per output

  reg          clk = 1'b0;
  reg          pclk = 1'b0;
  reg          rst_n = 1'b0;
  reg          presetn = 1'b0;

  always #(CLK_PS / 2) clk = ~clk;
  always #(PCLK_PS / 2) pclk = ~pclk;

  // DUT PORTS
  reg  [  3:0] fi_valid = 4'd0;
  reg  [255:0] fi_data = 256'd0;
  reg  [ 31:0] fi_hfn = 32'd0;
  reg  [ 31:0] fi_bf = 32'd0;
  reg  [ 35:0] fi_offset = 36'd0;
  reg  [  3:0] fo_ready = 4'd0;
  wire [  3:0] fo_valid;
  wire [255:0] fo_data;
  wire [ 31:0] fo_hfn;
  wire [ 31:0] fo_bf;
  wire [ 35:0] fo_offset;
  reg  [  3:0] fci_valid = 4'd0;
  reg  [ 31:0] fci_data = 32'd0;
  reg  [  3:0] fci_last = 4'd0;
  reg  [  3:0] fci_error = 4'd0;
  wire [  3:0] fco_valid;
  reg  [  3:0] fco_ready = 4'hF;
  wire [ 31:0] fco_data;
  wire [  3:0] fco_last;
  wire [  3:0] fco_error;
  wire [127:0] tx_tdata;
  wire [ 15:0] tx_tkeep;
  wire [  1:0] tx_tlast;
  wire [  1:0] tx_tuser;
  wire [  1:0] tx_tvalid;
  reg  [  1:0] tx_tready = 2'b11;
  reg  [127:0] rx_tdata = 128'd0;
  reg  [ 15:0] rx_tkeep = 16'd0;
  reg  [  1:0] rx_tlast = 2'd0;
  reg  [  1:0] rx_tuser = 2'd0;
  reg  [  1:0] rx_tvalid = 2'd0;
  wire [  1:0] rx_tready;
  reg  [  1:0] eth_link_up = 2'b11;
  reg  [ 63:0] tod = 64'd0;
  reg          psel = 1'b0;
  reg          penable = 1'b0;
  reg          pwrite = 1'b0;
  reg  [ 17:0] paddr = 18'd0;
  reg  [ 31:0] pwdata = 32'd0;
  reg  [  3:0] pstrb = 4'd0;
  reg  [  2:0] pprot = 3'd0;
  wire         pready;
  wire [ 31:0] prdata;
  wire         pslverr;
  wire         irq;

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

  // CONTROL OUTPUT CHECK
  // Outputs are sampled on the falling edge, after the gates have settled. A
  // stream's sideband only counts in a cycle where its valid is 1.
  integer errors = 0;
  integer checked = 0;
  integer unknown_count[0:9];
  reg [8*16-1:0] output_name[0:9];
  reg checking = 1'b0;

  task check_known(input integer index, input [8*16-1:0] name, input [63:0] value, input known);
    begin
      output_name[index] = name;
      if (known !== 1'b1) begin
        if (unknown_count[index] < REPORT_LIMIT)
          $display("ERROR unknown %0s %0b at %0t", name, value, $time);
        unknown_count[index] = unknown_count[index] + 1;
        errors = errors + 1;
      end
    end
  endtask

  integer lane;
  reg fo_known;
  reg fco_known;
  reg tx_known;

  always @(negedge clk) begin
    if (checking) begin
      checked = checked + 1;
      check_known(0, "fo_valid", fo_valid, (^fo_valid) !== 1'bx);
      check_known(1, "fco_valid", fco_valid, (^fco_valid) !== 1'bx);
      check_known(2, "tx_tvalid", tx_tvalid, (^tx_tvalid) !== 1'bx);
      check_known(3, "rx_tready", rx_tready, (^rx_tready) !== 1'bx);
      check_known(4, "irq", irq, irq !== 1'bx);

      fo_known  = 1'b1;
      fco_known = 1'b1;
      tx_known  = 1'b1;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        if (fo_valid[lane] === 1'b1 && (^{fo_data[64*lane+:64], fo_hfn[8*lane+:8],
            fo_bf[8*lane+:8], fo_offset[9*lane+:9]}) === 1'bx)
          fo_known = 1'b0;
        if (fco_valid[lane] === 1'b1 && (^{fco_data[8*lane+:8], fco_last[lane],
            fco_error[lane]}) === 1'bx)
          fco_known = 1'b0;
      end
      for (lane = 0; lane < 2; lane = lane + 1)
      if (tx_tvalid[lane] === 1'b1 && (^{tx_tkeep[8*lane+:8], tx_tlast[lane], tx_tuser[lane]}) === 1'bx)
        tx_known = 1'b0;
      check_known(5, "fo sideband", fo_valid, fo_known);
      check_known(6, "fco sideband", fco_valid, fco_known);
      check_known(7, "tx sideband", tx_tvalid, tx_known);
    end
  end

  always @(negedge pclk) begin
    if (checking) begin
      check_known(8, "pready", pready, pready !== 1'bx);
      check_known(9, "pslverr", pslverr, pslverr !== 1'bx);
    end
  end

  // SEQUENCE
  integer index;
  initial begin
    for (index = 0; index <= 9; index = index + 1) unknown_count[index] = 0;

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n   = 1'b1;
    presetn = 1'b1;
    @(posedge clk) checking = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
    checking = 1'b0;

    $display("%0d core cycles checked after reset", checked);
    for (index = 0; index <= 9; index = index + 1)
    if (unknown_count[index] != 0)
      $display("unknown %0s in %0d cycles", output_name[index], unknown_count[index]);
    if (errors == 0 && checked == RUN_CYCLES) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
