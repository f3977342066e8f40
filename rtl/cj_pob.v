// Playout buffer of one link: per-flow rings indexed by position with lap-tagged validity

module cj_pob #(
    parameter LINK    = 0,
    parameter FLOW_AW = 5,   // AxC flows with validity, 32
    parameter SLOT_AW = 10,  // validity slots per flow, the largest window 1024
    parameter RING_AW = 13   // ring RAM words of 64 bits, 8192 (64 KB)
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [1023:0] reg_lcfg_b0,
    input  wire [1023:0] reg_lcfg_b1,
    input  wire          reg_act_bank,
    input  wire          reg_cmt_busy,
    input  wire [  19:0] reg_cmt_hf,
    input  wire          reg_tbl_we,
    input  wire [   1:0] reg_tbl_link,
    input  wire [  11:0] reg_tbl_addr,
    input  wire [  31:0] reg_tbl_wdata,
    input  wire          reg_tbl_bank,
    input  wire          prs_pb_valid,
    output wire          pob_pb_ready,
    input  wire [  63:0] prs_pb_data,
    input  wire          prs_pb_first,
    input  wire          prs_pb_last,
    input  wire [   5:0] prs_pb_flow,
    input  wire [  27:0] prs_pb_pos,
    input  wire [   7:0] prs_pb_seg,
    input  wire          axs_rd_valid,
    output wire          pob_ax_ready,
    input  wire [   4:0] axs_rd_flow,
    input  wire [  27:0] axs_rd_pos,
    input  wire          axs_rd_bank,
    output wire          pob_ax_valid,
    output wire [  63:0] pob_ax_data,
    output wire          pob_ax_last,
    output wire          pob_ax_hit,
    input  wire          bld_cr_valid,
    output wire          pob_cr_ready,
    input  wire          bld_cr_ctrl,
    input  wire [  27:0] bld_cr_pos,
    input  wire [  12:0] bld_cr_boff,
    input  wire [   4:0] bld_cr_nbytes,
    input  wire          bld_cr_bank,
    output wire          pob_cr_valid,
    output wire [  63:0] pob_cr_data,
    output wire          pob_cr_last,
    output wire          pob_cr_hit,
    output wire [  27:0] pob_rd_pos,
    input  wire          bld_org_valid,
    input  wire [  27:0] bld_org_pos,
    output wire          pob_fev_valid,
    output wire [   5:0] pob_fev_flow,
    output wire [   3:0] pob_fev_code,
    output wire [   7:0] pob_fev_amount,
    input  wire          reg_pob_fev_ready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam VAL_AW = 15;  // {flow, slot} on the unit ports
  localparam VAL_RAM_AW = FLOW_AW + SLOT_AW;  // entries held
  localparam CLR_AW = (VAL_RAM_AW > 11) ? VAL_RAM_AW : 11;  // the control RAMs need 2048
  localparam FEV_D = 8;
  localparam [11:0] TBL_AXC_W = CJ_L_AXC[13:2];
  localparam [11:0] TBL_FLOW_W = CJ_L_FLOW[13:2];
  localparam [2:0] FLOW_RING_WORD = 3'd4;  // flow table word of the ring base

  // LINK CONFIGURATION
  // Only the window and the control lag are taken from the active bank
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1023:0] lcfg_act = reg_act_bank ? reg_lcfg_b1 : reg_lcfg_b0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [10:0] cfg_d = {1'b0, lcfg_act[CJ_LC_WIN_M1_LSB+:10]} + 11'd1;
  wire [8:0] cfg_nbf_b0 = {1'b0, reg_lcfg_b0[CJ_LC_NBF_M1_LSB+:8]} + 9'd1;
  wire [8:0] cfg_nbf_b1 = {1'b0, reg_lcfg_b1[CJ_LC_NBF_M1_LSB+:8]} + 9'd1;

  // TABLE COPIES
  // Ring bases, widths and enables are kept in flops because the writer and
  // the reader look them up in the same cycle.
  reg [15:0] tb_ring[0:63];  // {bank, flow}
  reg [11:0] tb_nc[0:63];
  reg [63:0] tb_en;
  reg [31:0] tb_same;  // enable, N_c and ring base agree in both banks
  integer tb_i;

  // TABLE BUS INPUT STAGE
  wire tbl_we_q;
  wire [11:0] tbl_addr_q;
  wire [31:0] tbl_wdata_q;
  wire tbl_bank_q;

  cj_tbl_in #(
      .LINK(LINK)
  ) u_tbl_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_tbl_we   (reg_tbl_we),
      .reg_tbl_re   (1'b0),
      .reg_tbl_link (reg_tbl_link),
      .reg_tbl_addr (reg_tbl_addr),
      .reg_tbl_wdata(reg_tbl_wdata),
      .reg_tbl_bank (reg_tbl_bank),
      .tbl_we_q     (tbl_we_q),
      /* verilator lint_off PINCONNECTEMPTY */
      .tbl_re_q     (),
      .tbl_link_q   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .tbl_addr_q   (tbl_addr_q),
      .tbl_wdata_q  (tbl_wdata_q),
      .tbl_bank_q   (tbl_bank_q)
  );

  wire [11:0] tbl_axc = tbl_addr_q - TBL_AXC_W;
  wire [11:0] tbl_flow = tbl_addr_q - TBL_FLOW_W;
  wire tbl_axc_hit = tbl_we_q && tbl_addr_q >= TBL_AXC_W && tbl_axc < 12'd128;
  wire        tbl_flow_hit = tbl_we_q && tbl_addr_q >= TBL_FLOW_W && tbl_flow < 12'd256 &&
                             tbl_flow[2:0] == FLOW_RING_WORD;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_en <= 64'd0;
      for (tb_i = 0; tb_i < 64; tb_i = tb_i + 1) begin
        tb_nc[tb_i]   <= 12'd0;
        tb_ring[tb_i] <= 16'd0;
      end
    end else begin
      if (tbl_axc_hit && tbl_axc[1:0] == 2'd0) begin
        tb_en[{tbl_bank_q, tbl_axc[6:2]}] <= tbl_wdata_q[CJ_AX_EN];
      end
      if (tbl_axc_hit && tbl_axc[1:0] == 2'd1) begin
        tb_nc[{tbl_bank_q, tbl_axc[6:2]}] <= tbl_wdata_q[CJ_AX_NC_LSB+:12];
      end
      if (tbl_flow_hit) begin
        tb_ring[{tbl_bank_q, tbl_flow[7:3]}] <= tbl_wdata_q[CJ_FL_RING_LSB+:16];
      end
    end
  end

  // BANK AGREEMENT
  // Compared in full every cycle, so a table write is seen one cycle after it lands.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_same <= {32{1'b1}};
    end else begin
      for (tb_i = 0; tb_i < 32; tb_i = tb_i + 1) begin
        tb_same[tb_i] <= tb_en[tb_i] == tb_en[32+tb_i] && tb_nc[tb_i] == tb_nc[32+tb_i] &&
            tb_ring[tb_i] == tb_ring[32+tb_i];
      end
    end
  end

  // Lookups answer one cycle after the address
  wire        wr_cfg_bank;
  wire [ 4:0] wr_cfg_flow;
  wire        rd_cfg_bank;
  wire [ 4:0] rd_cfg_flow;
  reg  [15:0] wr_cfg_ring;
  reg  [11:0] wr_cfg_nc;
  reg         wr_cfg_en;
  reg         wr_cfg_same;
  reg  [15:0] rd_cfg_ring;
  reg  [11:0] rd_cfg_nc;

  always @(posedge clk) begin
    wr_cfg_ring <= tb_ring[{wr_cfg_bank, wr_cfg_flow}];
    wr_cfg_nc   <= tb_nc[{wr_cfg_bank, wr_cfg_flow}];
    wr_cfg_en   <= tb_en[{wr_cfg_bank, wr_cfg_flow}];
    wr_cfg_same <= tb_same[wr_cfg_flow];
    rd_cfg_ring <= tb_ring[{rd_cfg_bank, rd_cfg_flow}];
    rd_cfg_nc   <= tb_nc[{rd_cfg_bank, rd_cfg_flow}];
  end

  // VALIDITY CLEAR
  // Validity RAM content is unknown after reset, so it is swept to zero before any port opens.
  reg              clr_busy;
  reg [CLR_AW-1:0] clr_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_busy <= 1'b1;
      clr_addr <= {CLR_AW{1'b0}};
    end else if (clr_busy) begin
      clr_addr <= clr_addr + 1'b1;
      if (clr_addr == {CLR_AW{1'b1}}) begin
        clr_busy <= 1'b0;
      end
    end
  end

  // STAGING
  wire        stg_valid;
  wire [ 5:0] stg_flow;
  wire [27:0] stg_pos;
  wire [ 7:0] stg_seg;
  wire        wr_stg_take;
  wire        wr_stg_ren;
  wire [ 7:0] wr_stg_raddr;
  wire [63:0] stg_rdata;
  wire        wr_stg_release;

  cj_pob_stage u_stage (
      .clk           (clk),
      .rst_n         (rst_n),
      .stg_hold      (clr_busy),
      .prs_pb_valid  (prs_pb_valid),
      .pob_pb_ready  (pob_pb_ready),
      .prs_pb_data   (prs_pb_data),
      .prs_pb_first  (prs_pb_first),
      .prs_pb_last   (prs_pb_last),
      .prs_pb_flow   (prs_pb_flow),
      .prs_pb_pos    (prs_pb_pos),
      .prs_pb_seg    (prs_pb_seg),
      .stg_valid     (stg_valid),
      .stg_flow      (stg_flow),
      .stg_pos       (stg_pos),
      .stg_seg       (stg_seg),
      .wr_stg_take   (wr_stg_take),
      .wr_stg_ren    (wr_stg_ren),
      .wr_stg_raddr  (wr_stg_raddr),
      .stg_rdata     (stg_rdata),
      .wr_stg_release(wr_stg_release)
  );

  // AXC READER
  wire              rd_vrd_en;
  wire [VAL_AW-1:0] rd_vrd_addr;
  wire              rd_vwr_en;
  wire [VAL_AW-1:0] rd_vwr_addr;
  wire [       2:0] ax_vrd_data;
  wire [      27:0] rd_f;
  wire [       9:0] rd_sf;
  wire [       1:0] rd_lf;
  wire              rd_run;
  wire              rd_job_valid;
  wire              rd_job_pop;
  wire [      18:0] rd_job_bit;
  wire [      11:0] rd_job_nbits;
  wire              rd_job_hit;
  wire              rd_job_done;
  wire              rd_ev_valid;
  wire [       5:0] rd_ev_flow;

  cj_pob_rd u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_d        (cfg_d),
      .rd_hold      (clr_busy),
      .bld_org_valid(bld_org_valid),
      .bld_org_pos  (bld_org_pos),
      .axs_rd_valid (axs_rd_valid),
      .pob_ax_ready (pob_ax_ready),
      .axs_rd_flow  (axs_rd_flow),
      .axs_rd_pos   (axs_rd_pos),
      .axs_rd_bank  (axs_rd_bank),
      .rd_cfg_bank  (rd_cfg_bank),
      .rd_cfg_flow  (rd_cfg_flow),
      .cfg_ring     (rd_cfg_ring),
      .cfg_nc       (rd_cfg_nc),
      .rd_vrd_en    (rd_vrd_en),
      .rd_vrd_addr  (rd_vrd_addr),
      .vrd_data     (ax_vrd_data),
      .rd_vwr_en    (rd_vwr_en),
      .rd_vwr_addr  (rd_vwr_addr),
      .rd_f         (rd_f),
      .rd_sf        (rd_sf),
      .rd_lf        (rd_lf),
      .rd_run       (rd_run),
      .rd_job_valid (rd_job_valid),
      .rd_job_pop   (rd_job_pop),
      .rd_job_bit   (rd_job_bit),
      .rd_job_nbits (rd_job_nbits),
      .rd_job_hit   (rd_job_hit),
      .rd_job_done  (rd_job_done),
      .rd_ev_valid  (rd_ev_valid),
      .rd_ev_flow   (rd_ev_flow)
  );

  // CONTROL FLOW TABLE
  wire [ 3:0] ct_en;
  wire [63:0] ct_ring;
  wire [31:0] ct_khf;
  wire [43:0] ct_seg;
  wire [51:0] ct_vbytes;
  wire [31:0] ct_ring_hf;

  cj_pob_ctab u_ctab (
      .clk       (clk),
      .rst_n     (rst_n),
      .tbl_we    (tbl_we_q),
      .tbl_addr  (tbl_addr_q),
      .tbl_wdata (tbl_wdata_q),
      .tbl_bank  (tbl_bank_q),
      .ct_en     (ct_en),
      .ct_ring   (ct_ring),
      .ct_khf    (ct_khf),
      .ct_seg    (ct_seg),
      .ct_vbytes (ct_vbytes),
      .ct_ring_hf(ct_ring_hf)
  );

  // CONTROL BANK AGREEMENT
  // The lag belongs to the link, so an L that differs clears both bits.
  reg     [1:0] ct_same;  // enable, K_hf, V, ring base, ring slots and L agree
  wire          cfg_lag_same = reg_lcfg_b0[CJ_LC_LAG_LSB+:8] == reg_lcfg_b1[CJ_LC_LAG_LSB+:8];
  integer       ct_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_same <= 2'b11;
    end else begin
      for (ct_i = 0; ct_i < 2; ct_i = ct_i + 1) begin
        ct_same[ct_i] <= cfg_lag_same && ct_en[ct_i] == ct_en[2+ct_i] &&
            ct_khf[8*ct_i+:8] == ct_khf[8*(2+ct_i)+:8] &&
            ct_vbytes[13*ct_i+:13] == ct_vbytes[13*(2+ct_i)+:13] &&
            ct_ring[16*ct_i+:16] == ct_ring[16*(2+ct_i)+:16] &&
            ct_ring_hf[8*ct_i+:8] == ct_ring_hf[8*(2+ct_i)+:8];
      end
    end
  end

  // CONTROL READER
  // A control request names a hyperframe, so its X is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       7:0] cr_pos_x = bld_cr_pos[7:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      39:0] crd_fc;
  wire [      15:0] crd_sf;
  wire [       3:0] crd_lf;
  wire [       1:0] crd_run;
  wire              crd_job_valid;
  wire              crd_job_pop;
  wire [      18:0] crd_job_bit;
  wire [      11:0] crd_job_nbits;
  wire              crd_job_hit;
  wire              crd_job_done;
  wire              wr_cv_rd_req;
  wire              wr_cv_rd_gnt;
  wire [       2:0] cv_rdata;
  wire              wr_cv_wr_req;
  wire              wr_cv_wr_gnt;
  wire              crd_ev_valid;
  wire              crd_ev_flow;
  wire              wr_vrd_ctl;
  wire              wr_vwr_ctl;
  wire [VAL_AW-1:0] wr_vrd_addr;
  wire [      11:0] wr_vwr_addr;
  wire [       2:0] wr_vwr_data;
  wire [       2:0] wr_vrd_data;
  wire [       3:0] wr_avw_req;
  wire [      51:0] wr_avw_addr;
  wire [       3:0] wr_avw_free;

  cj_pob_crd u_crd (
      .clk          (clk),
      .rst_n        (rst_n),
      .crd_hold     (clr_busy),
      .cfg_lag      (lcfg_act[CJ_LC_LAG_LSB+:8]),
      .bld_org_valid(bld_org_valid),
      .bld_org_hf   (bld_org_pos[27:8]),
      .bld_cr_valid (bld_cr_valid),
      .pob_cr_ready (pob_cr_ready),
      .bld_cr_ctrl  (bld_cr_ctrl),
      .bld_cr_hf    (bld_cr_pos[27:8]),
      .bld_cr_boff  (bld_cr_boff),
      .bld_cr_nbytes(bld_cr_nbytes),
      .bld_cr_bank  (bld_cr_bank),
      .act_bank     (reg_act_bank),
      .ct_en        (ct_en),
      .ct_ring      (ct_ring),
      .ct_seg       (ct_seg),
      .ct_vbytes    (ct_vbytes),
      .ct_ring_hf   (ct_ring_hf),
      .crd_fc       (crd_fc),
      .crd_sf       (crd_sf),
      .crd_lf       (crd_lf),
      .crd_run      (crd_run),
      .crd_job_valid(crd_job_valid),
      .crd_job_pop  (crd_job_pop),
      .crd_job_bit  (crd_job_bit),
      .crd_job_nbits(crd_job_nbits),
      .crd_job_hit  (crd_job_hit),
      .crd_job_done (crd_job_done),
      .clr_busy     (clr_busy),
      .clr_addr     (clr_addr[10:0]),
      .wr_cv_rd_req (wr_cv_rd_req),
      .wr_cv_rd_addr(wr_vrd_addr[11:0]),
      .wr_cv_rd_gnt (wr_cv_rd_gnt),
      .cv_rdata     (cv_rdata),
      .wr_cv_wr_req (wr_cv_wr_req),
      .wr_cv_wr_addr(wr_vwr_addr[11:0]),
      .wr_cv_wr_data(wr_vwr_data),
      .wr_cv_wr_gnt (wr_cv_wr_gnt),
      .crd_ev_valid (crd_ev_valid),
      .crd_ev_flow  (crd_ev_flow)
  );

  // CONTROL WINDOW
  wire        cw_snap;
  wire        cw_drop;
  wire [ 3:0] cw_code;
  wire [ 7:0] cw_slot0;
  wire [ 1:0] cw_lap0;
  wire [ 7:0] cw_nbf;
  wire [ 7:0] cw_vcount;
  wire [ 7:0] cw_slots;
  wire [15:0] cw_ring;
  wire [15:0] cw_ring0;
  wire [15:0] cw_pitch;
  wire [ 2:0] cw_seg;
  wire [15:0] cw_vlen;

  cj_pob_cwin u_cwin (
      .clk         (clk),
      .rst_n       (rst_n),
      .cw_snap     (cw_snap),
      .stg_ctl_flow(stg_flow[0]),
      .stg_hf      (stg_pos[27:8]),
      .stg_seg     (stg_seg),
      .reg_act_bank(reg_act_bank),
      .reg_cmt_busy(reg_cmt_busy),
      .reg_cmt_hf  (reg_cmt_hf),
      .ct_same     (ct_same),
      .ct_en       (ct_en),
      .ct_ring     (ct_ring),
      .ct_khf      (ct_khf),
      .ct_seg      (ct_seg),
      .ct_vbytes   (ct_vbytes),
      .ct_ring_hf  (ct_ring_hf),
      .crd_fc      (crd_fc),
      .crd_sf      (crd_sf),
      .crd_lf      (crd_lf),
      .crd_run     (crd_run),
      .cw_drop     (cw_drop),
      .cw_code     (cw_code),
      .cw_slot0    (cw_slot0),
      .cw_lap0     (cw_lap0),
      .cw_nbf      (cw_nbf),
      .cw_vcount   (cw_vcount),
      .cw_slots    (cw_slots),
      .cw_ring     (cw_ring),
      .cw_ring0    (cw_ring0),
      .cw_pitch    (cw_pitch),
      .cw_seg      (cw_seg),
      .cw_vlen     (cw_vlen)
  );

  // READ ENGINE
  wire        out_ram_req;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [12:0] out_ram_addr;  // high bits are unused at a reduced RING_AW
  /* verilator lint_on UNUSEDSIGNAL */
  wire        out_ram_gnt;
  wire [63:0] out_ram_rdata;

  cj_pob_out u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .ax_job_valid(rd_job_valid),
      .ax_job_pop  (rd_job_pop),
      .ax_job_bit  (rd_job_bit),
      .ax_job_nbits(rd_job_nbits),
      .ax_job_hit  (rd_job_hit),
      .ax_job_done (rd_job_done),
      .cr_job_valid(crd_job_valid),
      .cr_job_pop  (crd_job_pop),
      .cr_job_bit  (crd_job_bit),
      .cr_job_nbits(crd_job_nbits),
      .cr_job_hit  (crd_job_hit),
      .cr_job_done (crd_job_done),
      .out_ram_req (out_ram_req),
      .out_ram_addr(out_ram_addr),
      .out_ram_gnt (out_ram_gnt),
      .ram_rdata   (out_ram_rdata),
      .pob_ax_valid(pob_ax_valid),
      .pob_ax_data (pob_ax_data),
      .pob_ax_last (pob_ax_last),
      .pob_ax_hit  (pob_ax_hit),
      .pob_cr_valid(pob_cr_valid),
      .pob_cr_data (pob_cr_data),
      .pob_cr_last (pob_cr_last),
      .pob_cr_hit  (pob_cr_hit)
  );

  // RING WRITER
  wire         wr_vrd_req;
  wire         wr_vrd_gnt;
  wire         wr_vwr_req;
  wire         wr_vwr_gnt;
  wire [  1:0] wr_bank_req;
  wire [  1:0] wr_bank_we;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 23:0] wr_bank_addr;  // high bits are unused at a reduced RING_AW
  /* verilator lint_on UNUSEDSIGNAL */
  wire [127:0] wr_bank_wdata;
  wire [  1:0] wr_bank_gnt;
  wire [ 63:0] bank_rdata                                                 [0:1];
  wire         wr_ev_valid;
  wire [  5:0] wr_ev_flow;
  wire [  3:0] wr_ev_code;
  wire         wr_ev_ready;

  cj_pob_wr u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_d         (cfg_d),
      .cfg_nbf_b0    (cfg_nbf_b0),
      .cfg_nbf_b1    (cfg_nbf_b1),
      .reg_act_bank  (reg_act_bank),
      .reg_cmt_busy  (reg_cmt_busy),
      .reg_cmt_hf    (reg_cmt_hf),
      .stg_valid     (stg_valid),
      .stg_flow      (stg_flow),
      .stg_pos       (stg_pos),
      .wr_stg_take   (wr_stg_take),
      .wr_stg_ren    (wr_stg_ren),
      .wr_stg_raddr  (wr_stg_raddr),
      .stg_rdata     (stg_rdata),
      .wr_stg_release(wr_stg_release),
      .wr_cfg_bank   (wr_cfg_bank),
      .wr_cfg_flow   (wr_cfg_flow),
      .cfg_ring      (wr_cfg_ring),
      .cfg_nc        (wr_cfg_nc),
      .cfg_en        (wr_cfg_en),
      .cfg_same      (wr_cfg_same),
      .cw_snap       (cw_snap),
      .cw_drop       (cw_drop),
      .cw_code       (cw_code),
      .cw_slot0      (cw_slot0),
      .cw_lap0       (cw_lap0),
      .cw_nbf        (cw_nbf),
      .cw_vcount     (cw_vcount),
      .cw_slots      (cw_slots),
      .cw_ring       (cw_ring),
      .cw_ring0      (cw_ring0),
      .cw_pitch      (cw_pitch),
      .cw_seg        (cw_seg),
      .cw_vlen       (cw_vlen),
      .rd_f          (rd_f),
      .rd_sf         (rd_sf),
      .rd_lf         (rd_lf),
      .rd_run        (rd_run),
      .wr_vrd_ctl    (wr_vrd_ctl),
      .wr_vrd_req    (wr_vrd_req),
      .wr_vrd_addr   (wr_vrd_addr),
      .wr_vrd_gnt    (wr_vrd_gnt),
      .vrd_data      (wr_vrd_data),
      .wr_vwr_ctl    (wr_vwr_ctl),
      .wr_vwr_req    (wr_vwr_req),
      .wr_vwr_addr   (wr_vwr_addr),
      .wr_vwr_data   (wr_vwr_data),
      .wr_vwr_gnt    (wr_vwr_gnt),
      .wr_avw_req    (wr_avw_req),
      .wr_avw_addr   (wr_avw_addr),
      .wr_avw_free   (wr_avw_free),
      .wr_bank_req   (wr_bank_req),
      .wr_bank_we    (wr_bank_we),
      .wr_bank_addr  (wr_bank_addr),
      .wr_bank_wdata (wr_bank_wdata),
      .wr_bank_gnt   (wr_bank_gnt),
      .ram_rdata0    (bank_rdata[0]),
      .ram_rdata1    (bank_rdata[1]),
      .wr_ev_valid   (wr_ev_valid),
      .wr_ev_flow    (wr_ev_flow),
      .wr_ev_code    (wr_ev_code),
      .wr_ev_ready   (wr_ev_ready)
  );

  // VALIDITY RAM
  // Four banks by slot bits [1:0], so the writer can set four consecutive slots in a cycle.
  // The reader owns a bank's ports when it needs them; the writer waits on that bank only.
  // Control slots live in the control reader's own validity RAMs.
  wire       wr_ax_vrd_req = wr_vrd_req && !wr_vrd_ctl;
  reg        wr_vrd_ctl_q;
  reg  [1:0] rd_vbank_q;
  reg  [1:0] wr_vbank_q;
  wire [2:0] val_rdata                                 [0:3];

  assign wr_cv_rd_req = wr_vrd_req && wr_vrd_ctl;
  assign wr_cv_wr_req = wr_vwr_req && wr_vwr_ctl;
  assign wr_vrd_gnt   = wr_vrd_ctl ? wr_cv_rd_gnt : !(rd_vrd_en && rd_vrd_addr[1:0] == wr_vrd_addr[1:0]);
  assign wr_vwr_gnt = wr_cv_wr_gnt;

  always @(posedge clk) begin
    wr_vrd_ctl_q <= wr_vrd_ctl;
    rd_vbank_q   <= rd_vrd_addr[1:0];
    wr_vbank_q   <= wr_vrd_addr[1:0];
  end

  assign ax_vrd_data = val_rdata[rd_vbank_q];
  assign wr_vrd_data = wr_vrd_ctl_q ? cv_rdata : val_rdata[wr_vbank_q];

  // Reduced sizes keep the low flow and slot bits; bits [1:0] select the bank
  /* verilator lint_off UNUSEDSIGNAL */
  function [VAL_RAM_AW-3:0] val_row;
    input [VAL_AW-1:0] addr;
    begin
      val_row = {addr[10+:FLOW_AW], addr[2+:SLOT_AW-2]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  genvar v;
  generate
    for (v = 0; v < 4; v = v + 1) begin : g_val
      wire rd_here = rd_vrd_en && rd_vrd_addr[1:0] == v;
      wire inv_here = rd_vwr_en && rd_vwr_addr[1:0] == v;
      wire clr_here = clr_busy && clr_addr[1:0] == v;
      wire wen = clr_here || inv_here || (wr_avw_req[v] && wr_avw_free[v]);

      assign wr_avw_free[v] = !clr_busy && !inv_here;

      cj_ram_dp #(
          .DW(3),
          .AW(VAL_RAM_AW - 2)
      ) u_val_ram (
          .clk(clk),
          .wen(wen),
          .waddr(clr_busy ? clr_addr[VAL_RAM_AW-1:2] : (inv_here ? val_row(
              rd_vwr_addr
          ) : val_row(
              {wr_avw_addr[13*v+:13], 2'b00}
          ))),
          .wdata((clr_busy || inv_here) ? 3'b000 : wr_vwr_data),
          .ren(rd_here || (wr_ax_vrd_req && wr_vrd_addr[1:0] == v)),
          .raddr(rd_here ? val_row(rd_vrd_addr) : val_row(wr_vrd_addr)),
          .rdata(val_rdata[v])
      );
    end
  endgenerate

  // RING RAM BANKS
  // On each bank the read engine goes first unless the writer has lost there twice in a row.
  reg  [3:0] arb_starve;  // two bits per bank
  reg        arb_rd_bank;
  wire [1:0] arb_rd_on;

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire conflict = out_ram_req && out_ram_addr[0] == b && wr_bank_req[b];
      wire wr_first = arb_starve[2*b+:2] == 2'd2;
      wire bank_rd;
      wire bank_wr;

      assign arb_rd_on[b] = !(conflict && wr_first);
      assign wr_bank_gnt[b] = wr_bank_req[b] && !(conflict && !wr_first);
      assign bank_rd = out_ram_gnt && out_ram_addr[0] == b;
      assign bank_wr = wr_bank_gnt[b];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          arb_starve[2*b+:2] <= 2'd0;
        end else if (bank_wr) begin
          arb_starve[2*b+:2] <= 2'd0;
        end else if (wr_bank_req[b] && !wr_first) begin
          arb_starve[2*b+:2] <= arb_starve[2*b+:2] + 2'd1;
        end
      end

      cj_ram_sp #(
          .DW(64),
          .AW(RING_AW - 1)
      ) u_ring_ram (
          .clk  (clk),
          .en   (bank_rd || bank_wr),
          .we   (bank_wr && wr_bank_we[b]),
          .addr (bank_rd ? out_ram_addr[RING_AW-1:1] : wr_bank_addr[12*b+:RING_AW-1]),
          .wdata(wr_bank_wdata[64*b+:64]),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  assign out_ram_gnt = out_ram_req && arb_rd_on[out_ram_addr[0]];

  always @(posedge clk) begin
    arb_rd_bank <= out_ram_addr[0];
  end

  assign out_ram_rdata = bank_rdata[arb_rd_bank];

  // FLOW EVENTS
  // LOST is merged per flow and handed to the counter unit by a sweep, so the
  // readers never wait for it. Writer events still queue one by one.
  localparam LOST_FLOWS = 34;  // 32 AxC, then VSD and Ctrl_AxC
  localparam AMT_W = CJ_FEV_AMOUNT_W;
  localparam [5:0] LOST_LAST = LOST_FLOWS - 1;
  localparam [AMT_W-1:0] AMT_ONE = 1;

  // A flow misses at most once per cycle and the sweep comes back to it
  // within a thousand cycles, so 10 bits never fill. One event carries at
  // most 255, and the sweep stays on the flow until the rest has gone.
  localparam LOST_W = 10;
  localparam [LOST_W-1:0] LOST_ONE = 1;
  localparam [LOST_W-1:0] LOST_AMT_MAX = {{(LOST_W - AMT_W) {1'b0}}, {AMT_W{1'b1}}};

  // writer event queue
  reg [5:0] fev_flow[0:FEV_D-1];
  reg [3:0] fev_code[0:FEV_D-1];
  reg [2:0] fev_rp;
  reg [2:0] fev_wp;
  reg [3:0] fev_cnt;
  wire fev_push = wr_ev_valid && wr_ev_ready;
  wire fev_pop;

  // merged LOST counts
  reg [LOST_W-1:0] lost_cnt[0:LOST_FLOWS-1];
  wire [LOST_FLOWS-1:0] lost_full;
  reg [5:0] lost_ptr;
  wire [LOST_W-1:0] lost_head = lost_cnt[lost_ptr];
  wire lost_pend = lost_head != {LOST_W{1'b0}};
  wire lost_big = lost_head > LOST_AMT_MAX;
  wire [AMT_W-1:0] lost_give = lost_big ? {AMT_W{1'b1}} : lost_head[AMT_W-1:0];
  wire [5:0] crd_ev_gflow = {5'b10000, crd_ev_flow};

  // output register
  reg ev_valid;
  reg [5:0] ev_flow;
  reg [3:0] ev_code;
  reg [AMT_W-1:0] ev_amount;
  reg ev_lost_turn;
  wire ev_free = !ev_valid || reg_pob_fev_ready;
  wire ev_take_lost = ev_free && lost_pend && (ev_lost_turn || fev_cnt == 4'd0);
  wire ev_take_wr = ev_free && fev_cnt != 4'd0 && !ev_take_lost;

  assign wr_ev_ready = fev_cnt != FEV_D[3:0];
  assign fev_pop     = ev_take_wr;

  always @(posedge clk) begin
    if (fev_push) begin
      fev_flow[fev_wp] <= wr_ev_flow;
      fev_code[fev_wp] <= wr_ev_code;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fev_rp  <= 3'd0;
      fev_wp  <= 3'd0;
      fev_cnt <= 4'd0;
    end else begin
      if (fev_push) begin
        fev_wp <= fev_wp + 3'd1;
      end
      if (fev_pop) begin
        fev_rp <= fev_rp + 3'd1;
      end
      fev_cnt <= fev_cnt + {3'd0, fev_push} - {3'd0, fev_pop};
    end
  end

  // A count taken by the sweep keeps what the event could not carry and adds
  // the miss of the same cycle. A full count stays full, which the checker
  // rules out.
  genvar lf;
  generate
    for (lf = 0; lf < LOST_FLOWS; lf = lf + 1) begin : g_lost
      wire hit = (rd_ev_valid && rd_ev_flow == lf) || (crd_ev_valid && crd_ev_gflow == lf);
      wire taken = ev_take_lost && lost_ptr == lf;
      wire [LOST_W-1:0] base = taken ? lost_cnt[lf] - {{(LOST_W - AMT_W) {1'b0}}, lost_give} : lost_cnt[lf];

      assign lost_full[lf] = &lost_cnt[lf];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lost_cnt[lf] <= {LOST_W{1'b0}};
        end else if (hit && (taken || !lost_full[lf])) begin
          lost_cnt[lf] <= base + LOST_ONE;
        end else begin
          lost_cnt[lf] <= base;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_ptr     <= 6'd0;
      ev_valid     <= 1'b0;
      ev_lost_turn <= 1'b0;
    end else begin
      if (!lost_pend || (ev_take_lost && !lost_big)) begin
        lost_ptr <= (lost_ptr == LOST_LAST) ? 6'd0 : lost_ptr + 6'd1;
      end
      if (ev_take_lost) begin
        ev_lost_turn <= 1'b0;
      end else if (ev_take_wr) begin
        ev_lost_turn <= 1'b1;
      end
      if (ev_take_lost || ev_take_wr) begin
        ev_valid <= 1'b1;
      end else if (reg_pob_fev_ready) begin
        ev_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ev_take_lost) begin
      ev_flow   <= lost_ptr;
      ev_code   <= CJ_FEV_LOST;
      ev_amount <= lost_give;
    end else if (ev_take_wr) begin
      ev_flow   <= fev_flow[fev_rp];
      ev_code   <= fev_code[fev_rp];
      ev_amount <= AMT_ONE;
    end
  end

  assign pob_fev_valid = ev_valid;
  assign pob_fev_flow = ev_flow;
  assign pob_fev_code = ev_code;
  assign pob_fev_amount = ev_amount;

  assign pob_rd_pos = rd_f;

endmodule
