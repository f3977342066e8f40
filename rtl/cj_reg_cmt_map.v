// Commit check of one link: slow C&M bytes per hyperframe from the map

module cj_reg_cmt_map (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cm_init,
    input  wire [ 8:0] cm_init_addr,
    input  wire        sn_hit,
    input  wire [11:0] tbl_addr,
    // Only the map entry fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [31:0] tbl_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        tbl_bank,
    input  wire        mp_start,
    input  wire        cm_pbank,
    input  wire [ 4:0] pc_cwb,
    output reg  [14:0] mp_rate        // four times the bytes per hyperframe
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [13:0] MAP_WORD = CJ_L_MAP >> 2;

  // SLOW C&M MAP
  // The slow C&M entries of both banks are kept as {slow C&M, first Y, last
  // Y}. A commit sweeps the pending bank's 256 entries during the scan and
  // sums the bytes each carries, which the line rate check compares with
  // BF_CYCLES.
  localparam MP_W = 11;

  wire sn_map = sn_hit && (tbl_addr[11:8] == MAP_WORD[11:8]);
  wire [MP_W-1:0] sn_map_entry = {
    tbl_wdata[CJ_MAP_CLASS_LSB+:4] == CJ_CLS_SCM,
    tbl_wdata[CJ_MAP_YFIRST_LSB+:5],
    tbl_wdata[CJ_MAP_YLAST_LSB+:5]
  };

  reg mp_on;
  reg [7:0] mp_x;
  reg mp_v1;
  reg mp_v2;
  reg [4:0] mp_bytes_s2;
  reg [12:0] mp_sum;
  wire [MP_W-1:0] mp_rdata;

  cj_ram_dp #(
      .DW(MP_W),
      .AW(9)
  ) u_map (
      .clk  (clk),
      .wen  (cm_init || sn_map),
      .waddr(cm_init ? cm_init_addr : {tbl_bank, tbl_addr[7:0]}),
      .wdata(cm_init ? {MP_W{1'b0}} : sn_map_entry),
      .ren  (mp_on),
      .raddr({cm_pbank, mp_x}),
      .rdata(mp_rdata)
  );

  // Bytes Y of T/8 and above do not exist
  wire mp_scm = mp_rdata[10];
  wire [4:0] mp_yfirst = mp_rdata[9:5];
  wire [4:0] mp_ylast = mp_rdata[4:0];
  wire [4:0] mp_ytop = (mp_ylast < pc_cwb) ? mp_ylast : (pc_cwb - 5'd1);
  wire mp_any = mp_scm && (mp_yfirst < pc_cwb) && (mp_yfirst <= mp_ytop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mp_on  <= 1'b0;
      mp_x   <= 8'd0;
      mp_v1  <= 1'b0;
      mp_v2  <= 1'b0;
      mp_sum <= 13'd0;
    end else begin
      mp_v1 <= mp_on;
      mp_v2 <= mp_v1;
      if (mp_start) begin
        mp_on  <= 1'b1;
        mp_x   <= 8'd0;
        mp_sum <= 13'd0;
      end else if (mp_on) begin
        mp_x  <= mp_x + 8'd1;
        mp_on <= (mp_x != 8'd255);
      end
      if (mp_v2) begin
        mp_sum <= mp_sum + {8'd0, mp_bytes_s2};
      end
    end
  end

  always @(posedge clk) begin
    mp_bytes_s2 <= mp_any ? (mp_ytop - mp_yfirst + 5'd1) : 5'd0;
    mp_rate     <= {mp_sum, 2'd0};
  end

endmodule
