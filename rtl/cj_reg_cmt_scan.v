// Commit check of one link: snooped table fields and the pairwise entity scan

module cj_reg_cmt_scan (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cm_init,
    input  wire [ 6:0] cm_init_addr,
    input  wire        sn_hit,
    input  wire [11:0] tbl_addr,
    input  wire [31:0] tbl_wdata,
    input  wire        tbl_bank,
    input  wire        cm_pbank,
    input  wire        sc_issue,
    input  wire [ 5:0] sc_i,
    input  wire [ 5:0] sc_j,
    input  wire        ck_any,
    input  wire        ck_egr,
    input  wire [11:0] ck_iq_bits,
    input  wire [ 8:0] ck_nbf,
    input  wire [10:0] ck_win,
    output reg  [ 1:0] sn_scm_en,
    output reg  [ 1:0] sn_scm_ts,
    output wire        sc_busy,
    output reg         p4_valid,
    output reg         p4_self,
    output reg         p4_cout,
    output reg         p4_pay,
    output wire        p4_ring_over,
    output wire        p4_covl,
    output wire        p4_rovl
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // TABLE WORDS SNOOPED, word index = byte offset / 4
  localparam [13:0] AXC_WORD = CJ_L_AXC >> 2;
  localparam [13:0] FLOW_WORD = CJ_L_FLOW >> 2;
  localparam [2:0] FW_CTRL = 3'd0;
  localparam [2:0] FW_RING = 3'd4;
  localparam [2:0] FW_VBYTES = 3'd6;
  localparam [20:0] PAY_MAX_BITS = 21'd12000;

  // SNOOP
  wire        sn_axc = sn_hit && (tbl_addr[11:7] == AXC_WORD[11:7]);
  wire        sn_flow = sn_hit && (tbl_addr[11:9] == FLOW_WORD[11:9]);
  wire [ 4:0] sn_cont = tbl_addr[6:2];
  wire [ 5:0] sn_fl = tbl_addr[8:3];
  wire [ 2:0] sn_fw = tbl_addr[2:0];

  reg  [ 3:0] sn_ctl_en;  // VSD and Ctrl_AxC flow enable, {bank, flow - 32}
  reg  [51:0] sn_vbytes;
  reg  [31:0] sn_ring_hf;
  wire [ 1:0] sn_sel = {tbl_bank, sn_fl[0]};
  wire        sn_ctl_flow = (sn_fl == CJ_FLOW_VSD) || (sn_fl == CJ_FLOW_CTRL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_ctl_en  <= 4'd0;
      sn_scm_en  <= 2'd0;
      sn_scm_ts  <= 2'd0;
      sn_vbytes  <= 52'd0;
      sn_ring_hf <= 32'd0;
    end else if (sn_flow) begin
      if (sn_fw == FW_CTRL && sn_ctl_flow) begin
        sn_ctl_en[sn_sel] <= tbl_wdata[CJ_FL_EN];
      end
      if (sn_fw == FW_CTRL && sn_fl == CJ_FLOW_SCM) begin
        sn_scm_en[tbl_bank] <= tbl_wdata[CJ_FL_EN];
        sn_scm_ts[tbl_bank] <= tbl_wdata[CJ_FL_TS];
      end
      if (sn_fw == FW_VBYTES && sn_ctl_flow) begin
        sn_vbytes[13*sn_sel+:13] <= tbl_wdata[CJ_FL_VBYTES_LSB+:13];
        sn_ring_hf[8*sn_sel+:8]  <= tbl_wdata[CJ_FL_RING_HF_LSB+:8];
      end
    end
  end

  // SNOOP TABLE
  // One entry per {bank, entity} holds {ring base, N_c, enable, first bit}.
  // A snooped word is merged by a read-modify-write over two cycles. Table
  // strobes come at least four cycles apart and never during a scan, because
  // the access engine serves one APB access at a time and waits for the
  // commit answer.
  localparam ST_W = 41;
  localparam ST_CONT0_LSB = 0;  // {enable, first bit}
  localparam ST_NC_LSB = 13;
  localparam ST_RING_LSB = 25;

  wire            sn_cont0 = sn_axc && (sn_fw[1:0] == 2'd0);
  wire            sn_cont1 = sn_axc && (sn_fw[1:0] == 2'd1);
  wire            sn_ring = sn_flow && (sn_fw == FW_RING);
  wire            sn_rmw = sn_cont0 || sn_cont1 || sn_ring;
  wire [     6:0] sn_entry = {tbl_bank, sn_ring ? sn_fl : {1'b0, sn_cont}};

  reg             rmw_valid_s1;
  reg  [     2:0] rmw_field_s1;  // {ring, N_c, first}
  reg  [     6:0] rmw_entry_s1;
  reg  [    15:0] rmw_data_s1;
  wire [ST_W-1:0] st_rdata;
  reg  [ST_W-1:0] st_merged;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_valid_s1 <= 1'b0;
    end else begin
      rmw_valid_s1 <= sn_rmw;
    end
  end

  always @(posedge clk) begin
    rmw_field_s1 <= {sn_ring, sn_cont1, sn_cont0};
    rmw_entry_s1 <= sn_entry;
    if (sn_ring) begin
      rmw_data_s1 <= tbl_wdata[CJ_FL_RING_LSB+:16];
    end else if (sn_cont1) begin
      rmw_data_s1 <= {4'd0, tbl_wdata[CJ_AX_NC_LSB+:12]};
    end else begin
      rmw_data_s1 <= {3'd0, tbl_wdata[CJ_AX_EN], tbl_wdata[CJ_AX_FIRST_LSB+:12]};
    end
  end

  always @(*) begin
    st_merged = st_rdata;
    if (rmw_field_s1[0]) begin
      st_merged[ST_CONT0_LSB+:13] = rmw_data_s1[12:0];
    end
    if (rmw_field_s1[1]) begin
      st_merged[ST_NC_LSB+:12] = rmw_data_s1[11:0];
    end
    if (rmw_field_s1[2]) begin
      st_merged[ST_RING_LSB+:16] = rmw_data_s1;
    end
  end

  // The sweep after reset clears every entry
  cj_ram_dp #(
      .DW(ST_W),
      .AW(7)
  ) u_snoop (
      .clk  (clk),
      .wen  (cm_init || rmw_valid_s1),
      .waddr(cm_init ? cm_init_addr : rmw_entry_s1),
      .wdata(cm_init ? {ST_W{1'b0}} : st_merged),
      .ren  (sc_issue || sn_rmw),
      .raddr(sn_rmw ? sn_entry : {cm_pbank, sc_j}),
      .rdata(st_rdata)
  );

  wire [12:0] ram_cont0 = st_rdata[ST_CONT0_LSB+:13];
  wire [11:0] ram_cont1 = st_rdata[ST_NC_LSB+:12];
  wire [15:0] ram_ring = st_rdata[ST_RING_LSB+:16];

  // SCAN PIPELINE
  // Every pair (i, j) with j >= i goes through once; j = i loads the
  // reference entity, which the pairs behind it compare against.
  reg p1_valid;
  reg p1_self;
  reg p1_ctl;
  reg p1_sel;  // which control flow
  reg p2_valid;
  reg p2_self;
  reg p2_ctl;
  reg p2_cen;
  reg p2_ren;
  reg [11:0] p2_first;
  reg [11:0] p2_nc;
  reg [18:0] p2_rstart;
  reg [10:0] p2_mul_a;
  reg [12:0] p2_mul_b;
  reg p3_valid;
  reg p3_self;
  reg p3_ctl;
  reg p3_cen;
  reg p3_ren;
  reg [11:0] p3_first;
  reg [12:0] p3_cend;
  reg p3_nc_zero;
  reg [18:0] p3_rstart;
  reg [23:0] p3_prod;
  reg [20:0] p3_pay;
  reg p4_cen;
  reg p4_ren;
  reg [11:0] p4_first;
  reg [12:0] p4_cend;
  reg [26:0] p4_rstart;
  reg [26:0] p4_rend;
  reg ri_cen;
  reg ri_ren;
  reg [11:0] ri_first;
  reg [12:0] ri_cend;
  reg [26:0] ri_rstart;
  reg [26:0] ri_rend;

  wire [1:0] p1_csel = {cm_pbank, p1_sel};
  wire p1_cflow_en = sn_ctl_en[p1_csel];
  wire [12:0] p1_vbytes = sn_vbytes[13*p1_csel+:13];
  wire [7:0] p1_ring_hf = sn_ring_hf[8*p1_csel+:8];
  wire [26:0] p3_rlen = p3_ctl ? {p3_prod, 3'd0} : {3'd0, p3_prod};
  wire p4_over = (|p4_rend[26:20]) || (p4_rend[19] && (|p4_rend[18:0]));
  assign p4_covl = p4_cen && ri_cen && ({1'b0, p4_first} < ri_cend) && ({1'b0, ri_first} < p4_cend);
  assign p4_rovl = p4_ren && ri_ren && (p4_rstart < ri_rend) && (ri_rstart < p4_rend);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
      p4_valid <= 1'b0;
    end else begin
      p1_valid <= sc_issue;
      p2_valid <= p1_valid;
      p3_valid <= p2_valid;
      p4_valid <= p3_valid;
    end
  end

  always @(posedge clk) begin
    p1_self <= (sc_i == sc_j);
    p1_ctl <= sc_j[5];
    p1_sel <= sc_j[0];

    p2_self <= p1_self;
    p2_ctl <= p1_ctl;
    p2_cen <= !p1_ctl && ck_any && ram_cont0[12];
    p2_ren    <= ck_egr && (p1_ctl ? (p1_cflow_en && (p1_vbytes != 13'd0) && (p1_ring_hf != 8'd0)) :
        ram_cont0[12]);
    p2_first <= ram_cont0[11:0];
    p2_nc <= ram_cont1;
    p2_rstart <= {ram_ring, 3'd0};
    p2_mul_a <= p1_ctl ? {3'd0, p1_ring_hf} : ck_win;
    p2_mul_b <= p1_ctl ? p1_vbytes : {1'b0, ram_cont1};

    p3_self <= p2_self;
    p3_ctl <= p2_ctl;
    p3_cen <= p2_cen;
    p3_ren <= p2_ren;
    p3_first <= p2_first;
    p3_cend <= {1'b0, p2_first} + {1'b0, p2_nc};
    p3_nc_zero <= (p2_nc == 12'd0);
    p3_rstart <= p2_rstart;
    p3_prod <= p2_mul_a * p2_mul_b;
    p3_pay <= ck_nbf * p2_nc;

    p4_self <= p3_self;
    p4_cen <= p3_cen;
    p4_ren <= p3_ren;
    p4_first <= p3_first;
    p4_cend <= p3_cend;
    p4_cout <= p3_cen && (p3_nc_zero || (p3_cend > {1'b0, ck_iq_bits}));
    p4_pay <= p3_cen && (p3_pay > PAY_MAX_BITS);
    p4_rstart <= {8'd0, p3_rstart};
    p4_rend <= {8'd0, p3_rstart} + p3_rlen;

    if (p4_valid && p4_self) begin
      ri_cen    <= p4_cen;
      ri_ren    <= p4_ren;
      ri_first  <= p4_first;
      ri_cend   <= p4_cend;
      ri_rstart <= p4_rstart;
      ri_rend   <= p4_rend;
    end
  end

  assign p4_ring_over = p4_ren && p4_over;
  assign sc_busy = p1_valid || p2_valid || p3_valid || p4_valid;

endmodule
