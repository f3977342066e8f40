// Registered input stage of the broadcast table bus

module cj_tbl_in #(
    parameter        LINK      = 0,
    parameter        ALL_LINKS = 0,        // 1 takes the strobes of every link
    parameter        DW        = 32,
    parameter [11:0] HIT_MASK  = 12'h000,  // address bits that must match HIT_BASE
    parameter [11:0] HIT_BASE  = 12'h000
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          reg_tbl_we,
    input  wire          reg_tbl_re,
    input  wire [   1:0] reg_tbl_link,
    input  wire [  11:0] reg_tbl_addr,
    input  wire [DW-1:0] reg_tbl_wdata,
    input  wire          reg_tbl_bank,
    output reg           tbl_we_q,
    output reg           tbl_re_q,
    output reg  [   1:0] tbl_link_q,
    output reg  [  11:0] tbl_addr_q,
    output reg  [DW-1:0] tbl_wdata_q,
    output reg           tbl_bank_q
);

  // STROBE QUALIFIER
  wire link_hit = (ALL_LINKS != 0) || (reg_tbl_link == LINK[1:0]);
  wire addr_hit = ((reg_tbl_addr & HIT_MASK) == (HIT_BASE & HIT_MASK));
  wire tbl_hit = link_hit && addr_hit;

  // STROBES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_we_q <= 1'b0;
      tbl_re_q <= 1'b0;
    end else begin
      tbl_we_q <= reg_tbl_we && tbl_hit;
      tbl_re_q <= reg_tbl_re && tbl_hit;
    end
  end

  // ADDRESS AND DATA
  always @(posedge clk) begin
    tbl_link_q  <= reg_tbl_link;
    tbl_addr_q  <= reg_tbl_addr;
    tbl_wdata_q <= reg_tbl_wdata;
    tbl_bank_q  <= reg_tbl_bank;
  end

endmodule
