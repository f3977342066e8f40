// Reader position sampler: BFN base of a link's playout reader by repeated compare and subtract

module cj_prs_rdbfn (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [27:0] pob_rd_pos,
    output wire [27:0] rdb_pos,
    output wire [27:0] rdb_base
);

  localparam [28:0] DIV_TOP = 29'd38400 << 11;  // 38400 positions per BFN, 12 quotient bits
  localparam [3:0] LAST_STEP = 4'd12;

  reg  [ 3:0] step;
  reg  [27:0] sample;
  reg  [28:0] rem;
  reg  [28:0] div;
  reg  [28:0] base;
  reg  [27:0] pos_q;
  reg  [27:0] base_q;

  wire [28:0] diff = rem - div;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step   <= 4'd0;
      sample <= 28'd0;
      rem    <= 29'd0;
      div    <= DIV_TOP;
      base   <= 29'd0;
      pos_q  <= 28'd0;
      base_q <= 28'd0;
    end else if (step == 4'd0) begin
      step   <= 4'd1;
      sample <= pob_rd_pos;
      rem    <= {1'b0, pob_rd_pos};
      div    <= DIV_TOP;
      base   <= 29'd0;
    end else begin
      if (!diff[28]) begin
        rem  <= diff;
        base <= base + div;
      end
      div <= div >> 1;
      if (step == LAST_STEP) begin
        step   <= 4'd0;
        pos_q  <= sample;
        base_q <= (!diff[28]) ? base[27:0] + div[27:0] : base[27:0];
      end else begin
        step <= step + 4'd1;
      end
    end
  end

  assign rdb_pos  = pos_q;
  assign rdb_base = base_q;

endmodule
