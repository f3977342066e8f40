// AxC payload length check against ceil(N_bf x N_c / 8) of the packet's bank

module cj_prs_len (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        reg_tbl_we,
    input  wire [ 1:0] reg_tbl_link,
    input  wire [11:0] reg_tbl_addr,
    input  wire [11:0] reg_tbl_wdata,
    input  wire        reg_tbl_bank,
    input  wire        prs_clr_busy,
    input  wire [ 7:0] prs_clr_addr,
    input  wire        chk_valid,
    input  wire [ 1:0] chk_link,
    input  wire        chk_bank,
    input  wire [ 4:0] chk_axc,
    input  wire [ 7:0] chk_nbf_m1,
    input  wire [10:0] chk_pay_len_s2,  // two cycles after chk_valid
    output wire        len_bad
);

  // Shared constant files, most of their names are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Container word 1 of every container: word address 0x200 + 4c + 1
  localparam [11:0] AXC_WORD1 = CJ_L_AXC[13:2] + 12'd1;
  localparam [11:0] AXC_MASK = 12'hf83;

  // TABLE BUS INPUT STAGE
  wire        nc_we;
  wire [ 1:0] nc_link;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] nc_addr;  // container in bits 6:2
  /* verilator lint_on UNUSEDSIGNAL */
  wire        nc_bank;
  wire [11:0] nc_wdata;

  cj_tbl_in #(
      .ALL_LINKS(1),
      .DW       (12),
      .HIT_MASK (AXC_MASK),
      .HIT_BASE (AXC_WORD1)
  ) u_tbl_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_tbl_we   (reg_tbl_we),
      .reg_tbl_re   (1'b0),
      .reg_tbl_link (reg_tbl_link),
      .reg_tbl_addr (reg_tbl_addr),
      .reg_tbl_wdata(reg_tbl_wdata),
      .reg_tbl_bank (reg_tbl_bank),
      .tbl_we_q     (nc_we),
      /* verilator lint_off PINCONNECTEMPTY */
      .tbl_re_q     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .tbl_link_q   (nc_link),
      .tbl_addr_q   (nc_addr),
      .tbl_wdata_q  (nc_wdata),
      .tbl_bank_q   (nc_bank)
  );

  // N_C PER LINK, BANK AND CONTAINER
  wire [11:0] nc_rdata;

  cj_ram_dp #(
      .DW(12),
      .AW(8)
  ) u_nc (
      .clk  (clk),
      .wen  (prs_clr_busy || nc_we),
      .waddr(prs_clr_busy ? prs_clr_addr : {nc_link, nc_bank, nc_addr[6:2]}),
      .wdata(prs_clr_busy ? 12'd0 : nc_wdata),
      .ren  (chk_valid),
      .raddr({chk_link, chk_bank, chk_axc}),
      .rdata(nc_rdata)
  );

  // STAGE 1: table read
  reg       valid_s1;
  reg [8:0] nbf_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= chk_valid;
    end
  end

  // A check during the sweep must see N_c as zero. N_bf is zeroed in its
  // place, which keeps the RAM read data straight into the multiplier.
  always @(posedge clk) begin
    if (chk_valid) begin
      nbf_s1 <= prs_clr_busy ? 9'd0 : {1'b0, chk_nbf_m1} + 9'd1;
    end
  end

  // STAGE 2: payload bits of the configuration
  reg        valid_s2;
  reg [20:0] bits_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      bits_s2 <= nbf_s1 * nc_rdata;
    end
  end

  // STAGE 3: byte count compare
  wire [18:0] bytes_c = {1'b0, bits_s2[20:3]} + {18'd0, (bits_s2[2:0] != 3'd0)};

  assign len_bad = valid_s2 && (bytes_c != {8'd0, chk_pay_len_s2});

endmodule
