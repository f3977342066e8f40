// Control-word demultiplexer: subchannel map lookup and steering of control bytes

module cj_cwd #(
    parameter LINK = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        reg_tbl_we,
    input  wire        reg_tbl_re,
    input  wire [ 1:0] reg_tbl_link,
    input  wire [11:0] reg_tbl_addr,
    // a map entry uses the low 14 bits of a table word
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [31:0] reg_tbl_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        reg_tbl_bank,
    output wire [31:0] cwd_tbl_rdata,
    input  wire        trk_cw_valid,
    input  wire [63:0] trk_cw_data,
    input  wire [ 7:0] trk_cw_mask,
    input  wire [ 7:0] trk_cw_x,
    input  wire [ 4:0] trk_cw_y,
    input  wire [19:0] trk_cw_hf,
    input  wire        trk_cw_bank,
    input  wire        trk_resync,
    input  wire        trk_live,
    output wire        cwd_sw_valid,
    output wire [ 3:0] cwd_sw_class,
    output wire [ 7:0] cwd_sw_byte,
    output wire [19:0] cwd_sw_hf,
    output wire        cwd_cm_valid,
    output wire [63:0] cwd_cm_data,
    output wire [ 3:0] cwd_cm_count,
    output wire        cwd_cm_bank,
    output wire        cwd_cb_valid,
    input  wire        pkt_cb_ready,
    output wire        cwd_cb_ctrl,
    output wire [63:0] cwd_cb_data,
    output wire [ 3:0] cwd_cb_count,
    output wire        cwd_cb_hfs,
    output wire [19:0] cwd_cb_hf,
    output wire        cwd_cb_bank
);

  // The shared include files define constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MAP_AW = 9;  // two banks of 256
  localparam [11:0] MAP_WBASE = {CJ_L_MAP[13:2]};
  localparam CB_AW = 3;  // 8-entry output FIFO
  localparam CB_DEPTH = 1 << CB_AW;
  localparam CB_W = 91;

  // CB ENTRY
  localparam E_DATA_LSB = 0;
  localparam E_CNT_LSB = 64;
  localparam E_CTRL = 68;
  localparam E_HFS = 69;
  localparam E_HF_LSB = 70;
  localparam E_BANK = 90;

  // TABLE BUS INPUT STAGE
  wire                tbl_we_q;
  wire                tbl_re_q;
  wire [        11:0] tbl_addr_q;
  wire [CJ_MAP_W-1:0] tbl_wdata_q;
  wire                tbl_bank_q;

  cj_tbl_in #(
      .LINK(LINK),
      .DW  (CJ_MAP_W)
  ) u_tbl_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_tbl_we   (reg_tbl_we),
      .reg_tbl_re   (reg_tbl_re),
      .reg_tbl_link (reg_tbl_link),
      .reg_tbl_addr (reg_tbl_addr),
      .reg_tbl_wdata(reg_tbl_wdata[CJ_MAP_W-1:0]),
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

  // MAP CLEARING SWEEP
  // Zeroes both map copies after reset. APB accesses are refused for far
  // longer than the sweep after a core reset, so no table write is lost.
  reg  [MAP_AW:0] clr_cnt;
  wire            clr_busy = !clr_cnt[MAP_AW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_cnt <= {(MAP_AW + 1) {1'b0}};
    end else if (clr_busy) begin
      clr_cnt <= clr_cnt + 1'b1;
    end
  end

  // SUBCHANNEL MAP
  // Two copies written together: the lookup copy serves the datapath every
  // beat and the readback copy serves the pending-bank reads, which can come
  // in the same cycle as a lookup.
  wire                cwd_map_hit = (tbl_addr_q[11:8] == MAP_WBASE[11:8]);
  wire                map_we = clr_busy || (tbl_we_q && cwd_map_hit);
  wire [  MAP_AW-1:0] map_waddr = clr_busy ? clr_cnt[MAP_AW-1:0] : {tbl_bank_q, tbl_addr_q[7:0]};
  wire [CJ_MAP_W-1:0] map_wdata = clr_busy ? {CJ_MAP_W{1'b0}} : tbl_wdata_q;
  wire                map_rb_re = tbl_re_q && cwd_map_hit;
  wire [CJ_MAP_W-1:0] map_lookup;
  wire [CJ_MAP_W-1:0] map_readback;

  cj_ram_dp #(
      .DW(CJ_MAP_W),
      .AW(MAP_AW)
  ) u_map (
      .clk  (clk),
      .wen  (map_we),
      .waddr(map_waddr),
      .wdata(map_wdata),
      .ren  (trk_cw_valid),
      .raddr({trk_cw_bank, trk_cw_x}),
      .rdata(map_lookup)
  );

  cj_ram_dp #(
      .DW(CJ_MAP_W),
      .AW(MAP_AW)
  ) u_map_rb (
      .clk  (clk),
      .wen  (map_we),
      .waddr(map_waddr),
      .wdata(map_wdata),
      .ren  (map_rb_re),
      .raddr({tbl_bank_q, tbl_addr_q[7:0]}),
      .rdata(map_readback)
  );

  // READBACK
  reg        cwd_rd_s2;
  reg [31:0] cwd_rd_data_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cwd_rd_s2      <= 1'b0;
      cwd_rd_data_s3 <= 32'd0;
    end else begin
      cwd_rd_s2      <= map_rb_re;
      cwd_rd_data_s3 <= cwd_rd_s2 ? {{(32 - CJ_MAP_W) {1'b0}}, map_readback} : 32'd0;
    end
  end

  assign cwd_tbl_rdata = cwd_rd_data_s3;

  // STAGE 1: LOOKUP
  reg        cwd_valid_s1;
  reg [63:0] cwd_data_s1;
  reg [ 7:0] cwd_mask_s1;
  reg [ 4:0] cwd_y_s1;
  reg [19:0] cwd_hf_s1;
  reg        cwd_bank_s1;
  reg        cwd_clr_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cwd_valid_s1 <= 1'b0;
      cwd_mask_s1  <= 8'd0;
      cwd_y_s1     <= 5'd0;
      cwd_hf_s1    <= 20'd0;
      cwd_bank_s1  <= 1'b0;
      cwd_clr_s1   <= 1'b1;
    end else begin
      cwd_valid_s1 <= trk_cw_valid && !trk_resync;
      cwd_mask_s1  <= trk_cw_mask;
      cwd_y_s1     <= trk_cw_y;
      cwd_hf_s1    <= trk_cw_hf;
      cwd_bank_s1  <= trk_cw_bank;
      cwd_clr_s1   <= clr_busy;
    end
  end

  always @(posedge clk) begin
    cwd_data_s1 <= trk_cw_data;
  end

  // An entry read during the sweep counts as class none
  wire    [CJ_MAP_W-1:0] cwd_entry_s1 = cwd_clr_s1 ? {CJ_MAP_W{1'b0}} : map_lookup;

  // LANE SELECTION
  // Marked lanes are contiguous, so lane j holds Y = y + j - lowest lane.
  wire    [         3:0] cwd_class = cwd_entry_s1[CJ_MAP_CLASS_LSB+:CJ_CLASS_W];
  wire    [         4:0] cwd_yfirst = cwd_entry_s1[CJ_MAP_YFIRST_LSB+:5];
  wire    [         4:0] cwd_ylast = cwd_entry_s1[CJ_MAP_YLAST_LSB+:5];
  reg     [         2:0] cwd_low;
  reg     [         7:0] cwd_keep;
  reg     [         2:0] cwd_kfirst;
  reg     [         3:0] cwd_kcount;
  reg                    cwd_sw_here;
  reg     [         7:0] cwd_sw_b;
  reg     [         5:0] cwd_lane_y;

  integer                j;

  always @(*) begin
    cwd_low = 3'd0;
    for (j = 7; j >= 0; j = j - 1) begin
      if (cwd_mask_s1[j]) begin
        cwd_low = j[2:0];
      end
    end
    cwd_keep    = 8'd0;
    cwd_kfirst  = 3'd0;
    cwd_kcount  = 4'd0;
    cwd_sw_here = 1'b0;
    cwd_sw_b    = 8'd0;
    cwd_lane_y  = 6'd0;
    for (j = 7; j >= 0; j = j - 1) begin
      cwd_lane_y = {1'b0, cwd_y_s1} + {3'd0, j[2:0]} - {3'd0, cwd_low};
      if (cwd_mask_s1[j] && (cwd_lane_y >= {1'b0, cwd_yfirst}) && (cwd_lane_y <= {1'b0, cwd_ylast})) begin
        cwd_keep[j] = 1'b1;
        cwd_kfirst  = j[2:0];
      end
      if (cwd_mask_s1[j] && (cwd_lane_y == {1'b0, cwd_yfirst})) begin
        cwd_sw_here = 1'b1;
        cwd_sw_b    = cwd_data_s1[8*j+:8];
      end
    end
    for (j = 0; j < 8; j = j + 1) begin
      cwd_kcount = cwd_kcount + {3'd0, cwd_keep[j]};
    end
  end

  reg [63:0] cwd_kept;

  integer k;

  always @(*) begin
    for (k = 0; k < 8; k = k + 1) begin
      cwd_kept[8*k+:8] = cwd_keep[k] ? cwd_data_s1[8*k+:8] : 8'd0;
    end
  end

  wire [63:0] cwd_packed = cwd_kept >> {cwd_kfirst, 3'd0};
  wire cwd_any = cwd_valid_s1 && (cwd_kcount != 4'd0);
  wire        cwd_is_sw = (cwd_class == CJ_CLS_SYNC) || (cwd_class == CJ_CLS_HFN) ||
      (cwd_class == CJ_CLS_BFN_LO) || (cwd_class == CJ_CLS_BFN_HI);
  wire cwd_is_cm = cwd_class == CJ_CLS_SCM;
  wire cwd_is_vsd = cwd_class == CJ_CLS_VSD;
  wire cwd_is_ctrl = cwd_class == CJ_CLS_CTRL;

  // HYPERFRAME STARTS PER CONTROL FLOW
  reg cwd_seen_vsd;
  reg cwd_seen_ctrl;
  reg [19:0] cwd_hf_vsd;
  reg [19:0] cwd_hf_ctrl;

  wire cwd_cb_push = cwd_any && (cwd_is_vsd || cwd_is_ctrl) && !trk_resync && trk_live;
  wire        cwd_hfs_now = cwd_is_ctrl ? (!cwd_seen_ctrl || (cwd_hf_ctrl != cwd_hf_s1)) :
      (!cwd_seen_vsd || (cwd_hf_vsd != cwd_hf_s1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cwd_seen_vsd  <= 1'b0;
      cwd_seen_ctrl <= 1'b0;
      cwd_hf_vsd    <= 20'd0;
      cwd_hf_ctrl   <= 20'd0;
    end else if (trk_resync) begin
      cwd_seen_vsd  <= 1'b0;
      cwd_seen_ctrl <= 1'b0;
    end else if (cwd_cb_push) begin
      if (cwd_is_ctrl) begin
        cwd_seen_ctrl <= 1'b1;
        cwd_hf_ctrl   <= cwd_hf_s1;
      end else begin
        cwd_seen_vsd <= 1'b1;
        cwd_hf_vsd   <= cwd_hf_s1;
      end
    end
  end

  // STAGE 2: SW AND SLOW C&M OUTPUTS
  reg        cwd_sw_valid_s2;
  reg [ 3:0] cwd_sw_class_s2;
  reg [ 7:0] cwd_sw_byte_s2;
  reg [19:0] cwd_sw_hf_s2;
  reg        cwd_cm_valid_s2;
  reg [63:0] cwd_cm_data_s2;
  reg [ 3:0] cwd_cm_count_s2;
  reg        cwd_cm_bank_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cwd_sw_valid_s2 <= 1'b0;
      cwd_sw_class_s2 <= 4'd0;
      cwd_sw_byte_s2  <= 8'd0;
      cwd_sw_hf_s2    <= 20'd0;
      cwd_cm_valid_s2 <= 1'b0;
      cwd_cm_count_s2 <= 4'd0;
      cwd_cm_bank_s2  <= 1'b0;
    end else begin
      cwd_sw_valid_s2 <= cwd_valid_s1 && cwd_is_sw && cwd_sw_here && !trk_resync;
      cwd_sw_class_s2 <= cwd_class;
      cwd_sw_byte_s2  <= cwd_sw_b;
      cwd_sw_hf_s2    <= cwd_hf_s1;
      cwd_cm_valid_s2 <= cwd_any && cwd_is_cm && !trk_resync && trk_live;
      cwd_cm_count_s2 <= cwd_kcount;
      cwd_cm_bank_s2  <= cwd_bank_s1;
    end
  end

  always @(posedge clk) begin
    cwd_cm_data_s2 <= cwd_packed;
  end

  assign cwd_sw_valid = cwd_sw_valid_s2;
  assign cwd_sw_class = cwd_sw_class_s2;
  assign cwd_sw_byte  = cwd_sw_byte_s2;
  assign cwd_sw_hf    = cwd_sw_hf_s2;
  assign cwd_cm_valid = cwd_cm_valid_s2;
  assign cwd_cm_data  = cwd_cm_data_s2;
  assign cwd_cm_count = cwd_cm_count_s2;
  assign cwd_cm_bank  = cwd_cm_bank_s2;

  // VSD AND CTRL_AXC FIFO
  reg  [CB_W-1:0] cwd_cb_mem                             [0:CB_DEPTH-1];
  reg  [ CB_AW:0] cwd_cb_wptr;
  reg  [ CB_AW:0] cwd_cb_rptr;
  wire            cwd_cb_ne = cwd_cb_wptr != cwd_cb_rptr;
  wire            cwd_cb_pop = cwd_cb_ne && pkt_cb_ready;
  reg  [CB_W-1:0] cwd_cb_entry;

  always @(*) begin
    cwd_cb_entry                 = {CB_W{1'b0}};
    cwd_cb_entry[E_DATA_LSB+:64] = cwd_packed;
    cwd_cb_entry[E_CNT_LSB+:4]   = cwd_kcount;
    cwd_cb_entry[E_CTRL]         = cwd_is_ctrl;
    cwd_cb_entry[E_HFS]          = cwd_hfs_now;
    cwd_cb_entry[E_HF_LSB+:20]   = cwd_hf_s1;
    cwd_cb_entry[E_BANK]         = cwd_bank_s1;
  end

  always @(posedge clk) begin
    if (cwd_cb_push) begin
      cwd_cb_mem[cwd_cb_wptr[CB_AW-1:0]] <= cwd_cb_entry;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cwd_cb_wptr <= {(CB_AW + 1) {1'b0}};
      cwd_cb_rptr <= {(CB_AW + 1) {1'b0}};
    end else begin
      if (cwd_cb_push) begin
        cwd_cb_wptr <= cwd_cb_wptr + 1'b1;
      end
      if (cwd_cb_pop) begin
        cwd_cb_rptr <= cwd_cb_rptr + 1'b1;
      end
    end
  end

  wire [CB_W-1:0] cwd_cb_head = cwd_cb_mem[cwd_cb_rptr[CB_AW-1:0]];

  assign cwd_cb_valid = cwd_cb_ne;
  assign cwd_cb_data  = cwd_cb_head[E_DATA_LSB+:64];
  assign cwd_cb_count = cwd_cb_head[E_CNT_LSB+:4];
  assign cwd_cb_ctrl  = cwd_cb_head[E_CTRL];
  assign cwd_cb_hfs   = cwd_cb_head[E_HFS];
  assign cwd_cb_hf    = cwd_cb_head[E_HF_LSB+:20];
  assign cwd_cb_bank  = cwd_cb_head[E_BANK];

endmodule
