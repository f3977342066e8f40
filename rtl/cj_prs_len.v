// Payload length check of AxC, VSD and Ctrl_AxC packets against the packet's bank

module cj_prs_len (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        reg_tbl_we,
    input  wire [ 1:0] reg_tbl_link,
    input  wire [11:0] reg_tbl_addr,
    // N_c, K_hf, SEG and V are the only fields taken
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [31:0] reg_tbl_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        reg_tbl_bank,
    input  wire        prs_clr_busy,
    input  wire [ 7:0] prs_clr_addr,
    input  wire        chk_valid,
    input  wire [ 1:0] chk_link,
    input  wire        chk_bank,
    input  wire [ 5:0] chk_flow,        // container, or 32 + control flow
    input  wire [ 7:0] chk_seg,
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

  // Words 4 to 7 of flows 32 and 33 hit, and only words 5 and 6 are kept
  localparam [11:0] CTL_WORD4 = CJ_L_FLOW[13:2] + {3'd0, CJ_FLOW_VSD, 3'd0} + 12'd4;
  localparam [11:0] CTL_MASK = 12'hff4;
  localparam [1:0] WORD_KHF = 2'd1;
  localparam [1:0] WORD_V = 2'd2;

  localparam [12:0] MAX_PAY = 13'd1500;  // longest V sent whole

  // TABLE BUS INPUT STAGES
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
      .reg_tbl_wdata(reg_tbl_wdata[11:0]),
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

  wire        ct_we;
  wire [ 1:0] ct_link;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] ct_addr;  // flow in bit 3, word in bits 1:0
  wire [26:0] ct_wdata;  // bits 15:13 belong to no kept field
  /* verilator lint_on UNUSEDSIGNAL */
  wire        ct_bank;

  cj_tbl_in #(
      .ALL_LINKS(1),
      .DW       (27),
      .HIT_MASK (CTL_MASK),
      .HIT_BASE (CTL_WORD4)
  ) u_tbl_ctl (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_tbl_we   (reg_tbl_we),
      .reg_tbl_re   (1'b0),
      .reg_tbl_link (reg_tbl_link),
      .reg_tbl_addr (reg_tbl_addr),
      .reg_tbl_wdata(reg_tbl_wdata[26:0]),
      .reg_tbl_bank (reg_tbl_bank),
      .tbl_we_q     (ct_we),
      /* verilator lint_off PINCONNECTEMPTY */
      .tbl_re_q     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .tbl_link_q   (ct_link),
      .tbl_addr_q   (ct_addr),
      .tbl_wdata_q  (ct_wdata),
      .tbl_bank_q   (ct_bank)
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
      .ren  (chk_valid && !chk_flow[5]),
      .raddr({chk_link, chk_bank, chk_flow[4:0]}),
      .rdata(nc_rdata)
  );

  // K_HF, SEG AND V PER LINK, BANK AND CONTROL FLOW
  // Reset alone clears these flops. Writes during the sweep are dropped, as
  // the sweep overrides them in the N_c RAM.
  reg  [127:0] ct_khf;
  reg  [175:0] ct_segb;
  reg  [207:0] ct_vbytes;
  wire [  3:0] ct_ent = {ct_link, ct_bank, ct_addr[3]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_khf    <= 128'd0;
      ct_segb   <= 176'd0;
      ct_vbytes <= 208'd0;
    end else if (ct_we && !prs_clr_busy) begin
      if (ct_addr[1:0] == WORD_KHF) begin
        ct_khf[8*ct_ent+:8] <= ct_wdata[CJ_FL_KHF_LSB+:8];
        ct_segb[11*ct_ent+:11] <= ct_wdata[CJ_FL_SEG_LSB+:11];
      end
      if (ct_addr[1:0] == WORD_V) begin
        ct_vbytes[13*ct_ent+:13] <= ct_wdata[CJ_FL_VBYTES_LSB+:13];
      end
    end
  end

  // STAGE 1: table read
  wire [ 3:0] chk_ent = {chk_link, chk_bank, chk_flow[0]};

  reg         valid_s1;
  reg         ctl_s1;
  reg  [ 8:0] nbf_s1;
  reg  [ 7:0] seg_s1;
  reg  [ 7:0] khf_s1;
  reg  [10:0] segb_s1;
  reg  [12:0] v_s1;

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
      ctl_s1  <= chk_flow[5];
      nbf_s1  <= prs_clr_busy ? 9'd0 : {1'b0, chk_nbf_m1} + 9'd1;
      seg_s1  <= chk_seg;
      khf_s1  <= ct_khf[8*chk_ent+:8];
      segb_s1 <= ct_segb[11*chk_ent+:11];
      v_s1    <= ct_vbytes[13*chk_ent+:13];
    end
  end

  // STAGE 2: payload bits of the container, products of the control flow
  reg        valid_s2;
  reg        ctl_s2;
  reg [20:0] bits_s2;
  reg [20:0] whole_s2;  // K_hf x V
  reg [18:0] offset_s2;  // seg x SEG
  reg [10:0] segb_s2;
  reg [12:0] v_s2;
  reg        split_s2;  // V above one packet
  reg        first_s2;
  reg        none_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      ctl_s2    <= ctl_s1;
      bits_s2   <= nbf_s1 * nc_rdata;
      whole_s2  <= khf_s1 * v_s1;
      offset_s2 <= seg_s1 * segb_s1;
      segb_s2   <= segb_s1;
      v_s2      <= v_s1;
      split_s2  <= (v_s1 > MAX_PAY);
      first_s2  <= (seg_s1 == 8'd0);
      none_s2   <= (v_s1 == 13'd0) || (khf_s1 == 8'd0) || ((v_s1 > MAX_PAY) && (segb_s1 == 11'd0));
    end
  end

  // STAGE 3: byte count compare
  wire [18:0] bytes_c = {1'b0, bits_s2[20:3]} + {18'd0, (bits_s2[2:0] != 3'd0)};
  wire        axc_bad = (bytes_c != {8'd0, chk_pay_len_s2});

  // K_hf x V above 1500 is not clipped. The packetizer closes such packets
  // at 1500 bytes while the writer copies K_hf x V, so they must fail here.
  wire        whole_bad = !first_s2 || (whole_s2 != {10'd0, chk_pay_len_s2});

  wire [12:0] rest_c = v_s2 - offset_s2[12:0];
  wire [12:0] seg_len_c = (rest_c < {2'd0, segb_s2}) ? rest_c : {2'd0, segb_s2};
  wire        split_bad = (offset_s2 >= {6'd0, v_s2}) || (seg_len_c != {2'd0, chk_pay_len_s2});
  wire        ctl_bad = none_s2 || (split_s2 ? split_bad : whole_bad);

  assign len_bad = valid_s2 && (ctl_s2 ? ctl_bad : axc_bad);

endmodule
