// Flow table of one link with its readback and the field copies the packetizer uses

module cj_pkt_ftab #(
    parameter LINK = 0
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          reg_tbl_we,
    input  wire          reg_tbl_re,
    input  wire [   1:0] reg_tbl_link,
    input  wire [  11:0] reg_tbl_addr,
    input  wire [  31:0] reg_tbl_wdata,
    input  wire          reg_tbl_bank,
    output wire [  31:0] pkt_tbl_rdata,
    output wire [  71:0] ft_en,          // bit 36b+f
    output wire [  71:0] ft_ts,
    output wire [ 431:0] ft_id,          // 6 bits at 6(36b+f)
    output wire [ 647:0] ft_cap,         // 9 bits at 9(36b+f)
    output wire [2231:0] ft_seq,         // 31 bits at 31(36b+f)
    output wire [  43:0] ft_lim,         // 11 bits at 11(2b+k), k 0 VSD, 1 Ctrl_AxC
    output wire [   3:0] ft_seg_mode,
    output wire [  43:0] ft_seg,
    output wire [  51:0] ft_vbytes,      // 13 bits at 13(2b+k)
    output wire          ft_word0_we,
    output wire [   6:0] ft_word0_slot,  // 36b+f
    output wire          ft_word0_en,
    output wire [   8:0] ft_word0_cap
);

  // Shared constant files, most of their names serve other units
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORDS = CJ_FLOWS * 8;
  localparam [11:0] FLOW_BASE = CJ_L_FLOW[13:2];
  localparam [10:0] PAY_MAX = 11'd1500;

  integer        j;

  // TABLE BUS INPUT STAGE
  wire           tbl_we_q;
  wire           tbl_re_q;
  wire    [11:0] tbl_addr_q;
  wire    [31:0] tbl_wdata_q;
  wire           tbl_bank_q;

  cj_tbl_in #(
      .LINK(LINK)
  ) u_tbl_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_tbl_we   (reg_tbl_we),
      .reg_tbl_re   (reg_tbl_re),
      .reg_tbl_link (reg_tbl_link),
      .reg_tbl_addr (reg_tbl_addr),
      .reg_tbl_wdata(reg_tbl_wdata),
      .reg_tbl_bank (reg_tbl_bank),
      .tbl_we_q     (tbl_we_q),
      .tbl_re_q     (tbl_re_q),
      /* verilator lint_off PINCONNECTEMPTY */
      .tbl_link_q   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .tbl_addr_q   (tbl_addr_q),
      .tbl_wdata_q  (tbl_wdata_q),
      .tbl_bank_q   (tbl_bank_q)
  );

  // ADDRESS DECODE
  wire [8:0] ft_widx = tbl_addr_q[8:0];
  wire ft_hit = (tbl_addr_q[11:9] == FLOW_BASE[11:9]) && (ft_widx < WORDS[8:0]);
  wire ft_we = tbl_we_q && ft_hit;
  wire ft_re = tbl_re_q && ft_hit;
  wire [5:0] ft_wflow = ft_widx[8:3];
  wire [2:0] ft_wword = ft_widx[2:0];
  wire [9:0] ft_ram_addr = {tbl_bank_q, ft_widx};
  wire [9:0] ft_wr_index = tbl_bank_q ? (WORDS[9:0] + {1'b0, ft_widx}) : {1'b0, ft_widx};

  // READBACK COPY
  // Reserved bits are dropped on the write so that they read as zero
  reg [31:0] ft_mask;

  always @(*) begin
    case (ft_wword)
      3'd0:    ft_mask = 32'h0001_FFFF;
      3'd1:    ft_mask = 32'h7FFF_FFFF;
      3'd2:    ft_mask = 32'hFFFF_FFFF;
      3'd3:    ft_mask = 32'h0000_FFFF;
      3'd4:    ft_mask = 32'h0000_FFFF;
      3'd5:    ft_mask = 32'h07FF_00FF;
      3'd6:    ft_mask = 32'h00FF_1FFF;
      default: ft_mask = 32'h0000_0000;
    endcase
  end

  wire [31:0] ft_ram_rdata;

  cj_ram_dp #(
      .DW(32),
      .AW(10)
  ) u_ram (
      .clk  (clk),
      .wen  (ft_we),
      .waddr(ft_ram_addr),
      .wdata(tbl_wdata_q & ft_mask),
      .ren  (ft_re),
      .raddr(ft_ram_addr),
      .rdata(ft_ram_rdata)
  );

  // Words never written read as zero, so the RAM needs no clearing after reset.
  reg [2*WORDS-1:0] ft_written;
  reg ft_rdok_s2;
  reg [31:0] ft_rd_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ft_written <= {(2 * WORDS) {1'b0}};
      ft_rdok_s2 <= 1'b0;
      ft_rd_s3   <= 32'd0;
    end else begin
      if (ft_we) begin
        ft_written[ft_wr_index] <= 1'b1;
      end
      ft_rdok_s2 <= ft_re && ft_written[ft_wr_index];
      ft_rd_s3   <= ft_rdok_s2 ? ft_ram_rdata : 32'd0;
    end
  end

  assign pkt_tbl_rdata = ft_rd_s3;

  // FIELD COPIES
  // Every flow's fields are read at once by the writer (the sequence start is
  // loaded for all flows on a bank change), so they stay in flops.
  reg [71:0] ft_en_q;
  reg [71:0] ft_ts_q;
  reg [431:0] ft_id_q;
  reg [647:0] ft_cap_q;
  reg [2231:0] ft_seq_q;
  reg [31:0] ft_khf_q;  // 8 bits at 8(2b+k)
  reg [43:0] ft_seg_q;
  reg [51:0] ft_vbytes_q;

  wire [6:0] ft_slot = tbl_bank_q ? (7'd36 + {1'b0, ft_wflow}) : {1'b0, ft_wflow};
  wire ft_ctl = (ft_wflow == CJ_FLOW_VSD) || (ft_wflow == CJ_FLOW_CTRL);
  wire [1:0] ft_cslot = {tbl_bank_q, ft_wflow[0]};

  genvar slot;
  generate
    for (slot = 0; slot < 72; slot = slot + 1) begin : g_slot
      localparam [6:0] SLOT_ID = slot;
      wire hit = ft_we && (ft_slot == SLOT_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ft_en_q[slot]         <= 1'b0;
          ft_ts_q[slot]         <= 1'b0;
          ft_id_q[6*slot+:6]    <= 6'd0;
          ft_cap_q[9*slot+:9]   <= 9'd0;
          ft_seq_q[31*slot+:31] <= 31'd0;
        end else if (hit) begin
          if (ft_wword == 3'd0) begin
            ft_en_q[slot]       <= tbl_wdata_q[CJ_FL_EN];
            ft_ts_q[slot]       <= tbl_wdata_q[CJ_FL_TS];
            ft_id_q[6*slot+:6]  <= tbl_wdata_q[CJ_FL_ID_LSB+:6];
            ft_cap_q[9*slot+:9] <= tbl_wdata_q[CJ_FL_CAP_LSB+:9];
          end
          if (ft_wword == 3'd1) begin
            ft_seq_q[31*slot+:31] <= tbl_wdata_q[CJ_FL_SEQ_LSB+:31];
          end
        end
      end
    end

    for (slot = 0; slot < 4; slot = slot + 1) begin : g_cslot
      localparam [1:0] SLOT_ID = slot;
      wire hit = ft_we && ft_ctl && (ft_cslot == SLOT_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ft_khf_q[8*slot+:8]      <= 8'd0;
          ft_seg_q[11*slot+:11]    <= 11'd0;
          ft_vbytes_q[13*slot+:13] <= 13'd0;
        end else if (hit) begin
          if (ft_wword == 3'd5) begin
            ft_khf_q[8*slot+:8]   <= tbl_wdata_q[CJ_FL_KHF_LSB+:8];
            ft_seg_q[11*slot+:11] <= tbl_wdata_q[CJ_FL_SEG_LSB+:11];
          end
          if (ft_wword == 3'd6) begin
            ft_vbytes_q[13*slot+:13] <= tbl_wdata_q[CJ_FL_VBYTES_LSB+:13];
          end
        end
      end
    end
  endgenerate

  // CONTROL FLOW PACKET LIMITS
  // The product is registered twice, which only matters for the pending bank.
  reg [20:0] ft_prod_s1[0:3];
  reg [10:0] ft_lim_q  [0:3];
  reg [ 3:0] ft_segm_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 0; j < 4; j = j + 1) begin
        ft_prod_s1[j] <= 21'd0;
        ft_lim_q[j]   <= 11'd0;
      end
      ft_segm_q <= 4'd0;
    end else begin
      for (j = 0; j < 4; j = j + 1) begin
        ft_prod_s1[j] <= ft_khf_q[8*j+:8] * ft_vbytes_q[13*j+:13];
        ft_lim_q[j]   <= (ft_prod_s1[j] > {10'd0, PAY_MAX}) ? PAY_MAX : ft_prod_s1[j][10:0];
        ft_segm_q[j]  <= ft_vbytes_q[13*j+:13] > {2'b00, PAY_MAX};
      end
    end
  end

  assign ft_en = ft_en_q;
  assign ft_ts = ft_ts_q;
  assign ft_id = ft_id_q;
  assign ft_cap = ft_cap_q;
  assign ft_seq = ft_seq_q;
  assign ft_lim = {ft_lim_q[3], ft_lim_q[2], ft_lim_q[1], ft_lim_q[0]};
  assign ft_seg_mode = ft_segm_q;
  assign ft_seg = ft_seg_q;
  assign ft_vbytes = ft_vbytes_q;

  // Word 0 write of this cycle, forwarded to the writer's flow lookup
  assign ft_word0_we = ft_we && (ft_wword == 3'd0);
  assign ft_word0_slot = ft_slot;
  assign ft_word0_en = tbl_wdata_q[CJ_FL_EN];
  assign ft_word0_cap = tbl_wdata_q[CJ_FL_CAP_LSB+:9];

endmodule
