// Gather FIFO that takes up to two entries per cycle into two RAM halves

module cj_axg_fifo2w #(
    parameter DW = 64,
    parameter AW = 4
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          push0,
    input  wire [DW-1:0] data0,
    input  wire          push1,
    input  wire [DW-1:0] data1,
    input  wire          pop,
    output wire [DW-1:0] head,
    output wire          nonempty,
    output wire [  AW:0] count
);

  // Even slots sit in one RAM and odd slots in the other, so two pushes
  // in one cycle never meet on a write port. Two output registers hide the
  // RAM read latency.

  reg  [  AW:0] axg_wptr;
  reg  [  AW:0] axg_rptr;
  reg           axg_rd_s1;
  reg           axg_rd_odd_s1;
  reg  [DW-1:0] axg_obuf0;
  reg  [DW-1:0] axg_obuf1;
  reg  [   1:0] axg_ocnt;

  // push1 alone is taken as a single push
  wire          axg_two = push0 && push1;
  wire          axg_any = push0 || push1;
  wire [DW-1:0] axg_first = push0 ? data0 : data1;
  wire          axg_even_we = axg_two || (axg_any && !axg_wptr[0]);
  wire          axg_odd_we = axg_two || (axg_any && axg_wptr[0]);
  wire [DW-1:0] axg_even_wd = axg_wptr[0] ? data1 : axg_first;
  wire [DW-1:0] axg_odd_wd = axg_wptr[0] ? axg_first : data1;
  wire [AW-2:0] axg_even_wa = axg_wptr[AW-1:1] + {{(AW - 2) {1'b0}}, axg_wptr[0]};
  wire [AW-2:0] axg_odd_wa = axg_wptr[AW-1:1];

  wire          axg_ram_ne = axg_wptr != axg_rptr;
  wire          axg_do_pop = pop && (axg_ocnt != 2'd0);
  wire [   1:0] axg_ocnt_left = axg_ocnt - {1'b0, axg_do_pop};
  wire          axg_rd = axg_ram_ne && (({1'b0, axg_ocnt_left} + {2'd0, axg_rd_s1}) < 3'd2);
  wire [DW-1:0] axg_even_rd;
  wire [DW-1:0] axg_odd_rd;
  wire [DW-1:0] axg_arrive = axg_rd_odd_s1 ? axg_odd_rd : axg_even_rd;

  cj_ram_dp #(
      .DW(DW),
      .AW(AW - 1)
  ) u_even (
      .clk  (clk),
      .wen  (axg_even_we),
      .waddr(axg_even_wa),
      .wdata(axg_even_wd),
      .ren  (axg_rd && !axg_rptr[0]),
      .raddr(axg_rptr[AW-1:1]),
      .rdata(axg_even_rd)
  );

  cj_ram_dp #(
      .DW(DW),
      .AW(AW - 1)
  ) u_odd (
      .clk  (clk),
      .wen  (axg_odd_we),
      .waddr(axg_odd_wa),
      .wdata(axg_odd_wd),
      .ren  (axg_rd && axg_rptr[0]),
      .raddr(axg_rptr[AW-1:1]),
      .rdata(axg_odd_rd)
  );

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_wptr      <= {(AW + 1) {1'b0}};
      axg_rptr      <= {(AW + 1) {1'b0}};
      axg_rd_s1     <= 1'b0;
      axg_rd_odd_s1 <= 1'b0;
    end else begin
      axg_wptr      <= axg_wptr + {{AW{1'b0}}, axg_any} + {{AW{1'b0}}, axg_two};
      axg_rptr      <= axg_rptr + {{AW{1'b0}}, axg_rd};
      axg_rd_s1     <= axg_rd;
      axg_rd_odd_s1 <= axg_rptr[0];
    end
  end

  // OUTPUT REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_ocnt <= 2'd0;
    end else begin
      axg_ocnt <= axg_ocnt_left + {1'b0, axg_rd_s1};
    end
  end

  always @(posedge clk) begin
    if (axg_do_pop) begin
      axg_obuf0 <= (axg_ocnt == 2'd2) ? axg_obuf1 : axg_arrive;
      if (axg_rd_s1 && axg_ocnt == 2'd2) begin
        axg_obuf1 <= axg_arrive;
      end
    end else if (axg_rd_s1) begin
      if (axg_ocnt == 2'd0) begin
        axg_obuf0 <= axg_arrive;
      end else begin
        axg_obuf1 <= axg_arrive;
      end
    end
  end

  assign head     = axg_obuf0;
  assign nonempty = axg_ocnt != 2'd0;
  assign count    = (axg_wptr - axg_rptr) + {{AW{1'b0}}, axg_rd_s1} + {{(AW - 1) {1'b0}}, axg_ocnt};

endmodule
