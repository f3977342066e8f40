// Register file, configuration banks, table bus master, counters and interrupts.

module cj_reg #(
    parameter LINKS = 4  // links with scalar banks, a commit unit and counters
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          pclk,
    input  wire          presetn,
    input  wire          psel,
    input  wire          penable,
    input  wire          pwrite,
    input  wire [  17:0] paddr,
    input  wire [  31:0] pwdata,
    input  wire [   3:0] pstrb,
    input  wire [   2:0] pprot,
    output wire          pready,
    output wire [  31:0] prdata,
    output wire          pslverr,
    output wire          irq,
    output wire [4095:0] reg_lcfg_b0,
    output wire [4095:0] reg_lcfg_b1,
    output wire [   3:0] reg_act_bank,
    output wire [   3:0] reg_cmt_busy,
    output wire [  79:0] reg_cmt_hf,
    output wire [ 255:0] reg_gcfg,
    output wire          reg_tbl_we,
    output wire          reg_tbl_re,
    output wire [   1:0] reg_tbl_link,
    output wire [  11:0] reg_tbl_addr,
    output wire [  31:0] reg_tbl_wdata,
    output wire          reg_tbl_bank,
    input  wire [ 127:0] lnk_tbl_rdata,
    input  wire [  31:0] prs_tbl_rdata,
    input  wire [ 255:0] trk_tod_cap,
    input  wire [  79:0] trk_tod_hf,
    input  wire [  79:0] trk_ing_hf,
    input  wire [   3:0] trk_bank,
    input  wire [  79:0] bld_egr_hf,
    input  wire [   3:0] bld_bank,
    input  wire [   3:0] bld_run,
    input  wire [   1:0] sch_port_failed,
    input  wire [   3:0] sch_link_port,
    input  wire [   3:0] sch_gap_bad,
    input  wire [  95:0] lnk_ev,
    input  wire [   3:0] pkt_fev_valid,
    input  wire [  23:0] pkt_fev_flow,
    input  wire [  15:0] pkt_fev_code,
    output wire [   3:0] reg_pkt_fev_ready,
    input  wire [   3:0] pob_fev_valid,
    input  wire [  23:0] pob_fev_flow,
    input  wire [  15:0] pob_fev_code,
    input  wire [  31:0] pob_fev_amount,
    output wire [   3:0] reg_pob_fev_ready,
    input  wire          prs_fev_valid,
    input  wire [   7:0] prs_fev_flow,
    input  wire [   3:0] prs_fev_code,
    output wire          reg_prs_fev_ready,
    input  wire [  23:0] prs_pev,
    input  wire [  21:0] prs_pev_len,
    input  wire [  23:0] sch_pev,
    input  wire [  21:0] sch_pev_len
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ACCESS KINDS
  localparam [2:0] K_ERR = 3'd0;
  localparam [2:0] K_REG = 3'd1;
  localparam [2:0] K_TBL = 3'd2;
  localparam [2:0] K_CNT = 3'd3;
  localparam [2:0] K_FCNT = 3'd4;
  localparam [2:0] K_CMT = 3'd5;

  // ENGINE STATES
  localparam [2:0] E_IDLE = 3'd0;
  localparam [2:0] E_DEC = 3'd1;
  localparam [2:0] E_EXEC = 3'd2;
  localparam [2:0] E_READ = 3'd3;
  localparam [2:0] E_WAIT = 3'd4;
  localparam [2:0] E_RESP = 3'd5;
  localparam [2:0] E_DONE = 3'd6;

  localparam [2:0] CNT_RD_WAIT = 3'd2;  // counter read data two cycles after its strobe
  localparam [2:0] TBL_RD_WAIT = CJ_CFG_RD_LAT;
  localparam INIT_W = 12;  // clearing sweep covers the whole flow counter RAM
  localparam FLOW_AW = $clog2(LINKS * CJ_FLOWS);

  localparam [13:0] L_TBL_END_MAP = CJ_L_MAP + 14'h0400;
  localparam [13:0] L_TBL_END_AXC = CJ_L_AXC + 14'h0200;
  localparam [13:0] L_TBL_END_MASK = CJ_L_MASK + 14'h0400;
  localparam [13:0] L_TBL_END_FLOW = CJ_L_FLOW + 14'h0480;
  localparam [13:0] L_TBL_END_RXMAP = CJ_L_RXMAP + 14'h0100;
  localparam [13:0] L_FCNT_END = CJ_L_FLOW_CNT + 14'h0900;
  localparam [13:0] L_LCNT_END = CJ_L_LINK_CNT + 14'h0060;
  localparam [11:0] G_PCNT_END = CJ_A_PORT_CNT[11:0] + 12'h080;
  localparam [11:0] G_GCFG_END = CJ_R_GUARD + 12'h004;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 2:0] reg_pprot_unused = pprot;  // protection attributes are not checked
  /* verilator lint_on UNUSEDSIGNAL */

  // APB FRONT END
  wire        apb_req;
  wire        apb_req_write;
  wire [17:0] apb_req_addr;
  wire [31:0] apb_req_wdata;
  reg         eng_ack;
  reg  [31:0] eng_rdata;  // answer, no reset
  reg         eng_err;  // answer, no reset
  reg         eng_open;

  cj_reg_apb u_apb (
      .pclk         (pclk),
      .presetn      (presetn),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .apb_req      (apb_req),
      .apb_req_write(apb_req_write),
      .apb_req_addr (apb_req_addr),
      .apb_req_wdata(apb_req_wdata),
      .core_ack     (eng_ack),
      .core_ready   (eng_open),
      .core_rdata   (eng_rdata),
      .core_err     (eng_err)
  );

  // BRIDGE, CORE SIDE
  // u_apb_alive is a reset synchronizer of presetn, so the core sees every APB
  // reset however short. It clears eng_open asynchronously, and its copy
  // through u_req_sync is safe to use in logic.
  wire apb_alive_raw;
  wire apb_alive;
  wire eng_req;
  wire eng_open_rst_n;
  reg  init_done;
  reg  eng_armed;
  reg  eng_req_seen;  // eng_req high on the previous edge

  cj_sync #(
      .WIDTH(1)
  ) u_apb_alive (
      .clk  (clk),
      .rst_n(presetn),
      .d    (1'b1),
      .q    (apb_alive_raw)
  );

  cj_sync #(
      .WIDTH(2)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({apb_alive_raw, apb_req}),
      .q    ({apb_alive, eng_req})
  );

  // Ready towards the APB side
  // Set only once the engine is idle and sees the request low, at least two
  // edges after a request raised before an APB reset can reach eng_req, so
  // such a request is taken before ready rises or never.
  assign eng_open_rst_n = rst_n && apb_alive_raw;

  always @(posedge clk or negedge eng_open_rst_n) begin
    if (!eng_open_rst_n) begin
      eng_open <= 1'b0;
    end else if (apb_alive && init_done && eng_armed && !eng_req) begin
      eng_open <= 1'b1;
    end
  end

  // CLEARING SWEEP
  reg [INIT_W-1:0] init_cnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_cnt  <= {INIT_W{1'b0}};
      init_done <= 1'b0;
    end else if (!init_done) begin
      init_cnt <= init_cnt + 1'b1;
      if (&init_cnt) begin
        init_done <= 1'b1;
      end
    end
  end

  // ENGINE REGISTERS
  reg [2:0] eng_state;
  reg eng_write;
  reg [17:0] eng_addr;
  reg [31:0] eng_wdata;
  reg [2:0] eng_kind;
  reg eng_bad;
  reg [1:0] eng_link;
  reg [2:0] eng_wait;
  reg [31:0] eng_result;
  reg eng_fail;
  reg [31:0] eng_pick;
  reg [31:0] eng_link_pick;
  reg eng_pick_link;

  // Decoded address
  wire [13:0] dec_off = eng_addr[13:0];
  wire [11:0] dec_goff = eng_addr[11:0];
  wire dec_glob = (eng_addr[17:12] == 6'd0);
  wire dec_lwin = (eng_addr[17:16] == 2'b01);
  wire [1:0] dec_link = eng_addr[15:14];
  wire dec_busy = reg_cmt_busy[dec_link];

  wire        dec_g_ro = (dec_goff[11:2] == CJ_R_ID[11:2]) || (dec_goff[11:2] == CJ_R_VERSION[11:2]) ||
      (dec_goff[11:2] == CJ_R_GSTATUS[11:2]) || (dec_goff[11:2] == CJ_R_PORT_STATUS[11:2]);
  wire        dec_g_rw = (dec_goff[11:2] == CJ_R_SCRATCH[11:2]) || (dec_goff[11:2] == CJ_R_IRQ_STATUS[11:2]) ||
      (dec_goff[11:2] == CJ_R_IRQ_ENABLE[11:2]) || (dec_goff >= CJ_R_PORT_CTRL && dec_goff < G_GCFG_END);
  wire        dec_g_cnt = (dec_goff >= CJ_A_PORT_CNT[11:0]) && (dec_goff < G_PCNT_END) &&
      (dec_goff[5:2] < CJ_PEV_N);

  wire dec_l_scalar = (dec_off < CJ_L_COMMIT);
  wire dec_l_commit = (dec_off[13:2] == CJ_L_COMMIT[13:2]);
  wire dec_l_ro = (dec_off >= CJ_L_STATUS) && (dec_off <= CJ_L_EGR_HF);
  wire        dec_l_tbl = (dec_off >= CJ_L_MAP && dec_off < L_TBL_END_MAP) ||
      (dec_off >= CJ_L_AXC && dec_off < L_TBL_END_AXC) ||
      (dec_off >= CJ_L_MASK && dec_off < L_TBL_END_MASK) ||
      (dec_off >= CJ_L_FLOW && dec_off < L_TBL_END_FLOW) ||
      (dec_off >= CJ_L_RXMAP && dec_off < L_TBL_END_RXMAP);
  wire dec_l_fcnt = (dec_off >= CJ_L_FLOW_CNT) && (dec_off < L_FCNT_END);
  wire dec_l_lcnt = (dec_off >= CJ_L_LINK_CNT) && (dec_off < L_LCNT_END);

  reg [2:0] dec_kind;
  reg dec_bad;

  always @(*) begin
    dec_kind = K_ERR;
    dec_bad  = 1'b1;
    if (dec_glob) begin
      if (dec_g_ro) begin
        dec_kind = K_REG;
        dec_bad  = eng_write;
      end else if (dec_g_rw) begin
        dec_kind = K_REG;
        dec_bad  = 1'b0;
      end else if (dec_g_cnt) begin
        dec_kind = K_CNT;
        dec_bad  = eng_write;
      end
    end else if (dec_lwin) begin
      if (dec_l_scalar) begin
        dec_kind = K_REG;
        dec_bad  = eng_write && dec_busy;
      end else if (dec_l_commit) begin
        dec_kind = K_CMT;
        dec_bad  = 1'b0;
      end else if (dec_l_ro) begin
        dec_kind = K_REG;
        dec_bad  = eng_write;
      end else if (dec_l_tbl) begin
        dec_kind = K_TBL;
        dec_bad  = eng_write && dec_busy;
      end else if (dec_l_fcnt) begin
        dec_kind = K_FCNT;
        dec_bad  = eng_write;
      end else if (dec_l_lcnt) begin
        dec_kind = K_CNT;
        dec_bad  = eng_write;
      end
    end
  end

  // CONFIGURATION STORAGE
  wire [4095:0] lcfg_b0;
  wire [4095:0] lcfg_b1;
  reg [31:0] g_scratch;
  reg [CJ_IRQ_W-1:0] g_irq_status;
  reg [CJ_IRQ_W-1:0] g_irq_enable;
  reg [255:0] g_cfg;
  reg g_irq_q;
  reg [127:0] tod_s_snap;
  reg [79:0] tod_hf_snap;

  wire [3:0] cm_act_bank;
  wire [3:0] cm_busy;
  wire [79:0] cm_hf;
  wire [3:0] cm_done;
  wire [3:0] cm_refused;
  wire [3:0] cm_answer;
  wire [3:0] cm_st_refused;
  wire [15:0] cm_st_reason;
  reg [3:0] cm_go;

  wire [3:0] cnt_link_err;
  wire [1:0] cnt_port_err;
  wire [1:0] cnt_failover;
  wire [3:0] fc_flow_err;
  wire [31:0] cnt_rd_data;
  wire fc_rd_valid;
  wire [31:0] fc_rd_data;
  reg cnt_rd_en;
  reg fc_rd_req;

  wire eng_wr_go = (eng_state == E_EXEC) && eng_write && !eng_bad && (eng_kind == K_REG);
  wire [4:0] eng_word = eng_addr[6:2];
  wire eng_pbank = ~cm_act_bank[eng_link];
  wire eng_wr_scalar = eng_wr_go && dec_lwin && dec_l_scalar;
  wire eng_wr_glob = eng_wr_go && dec_glob;
  wire eng_w1c = eng_wr_glob && (dec_goff[11:2] == CJ_R_IRQ_STATUS[11:2]);

  // WRITABLE FIELDS
  // Reserved bits are dropped on the write so that they read as zero. Scalar
  // words 26 to 31 and GUARD have no fields and keep the whole word.
  reg [31:0] scalar_mask;
  reg [31:0] gcfg_mask;

  always @(*) begin
    case (eng_word)
      5'd0:    scalar_mask = 32'h0000_003F;
      5'd1:    scalar_mask = 32'h0000_1F07;
      5'd2:    scalar_mask = 32'h03FF_00FF;
      5'd3:    scalar_mask = 32'h0000_00FF;
      5'd4:    scalar_mask = 32'hFFFF_07FF;
      5'd5:    scalar_mask = 32'h003F_FFFF;
      5'd7:    scalar_mask = 32'h0000_FFFF;
      5'd9:    scalar_mask = 32'h0000_FFFF;
      5'd11:   scalar_mask = 32'h0000_FFFF;
      5'd13:   scalar_mask = 32'h0000_FFFF;
      5'd17:   scalar_mask = 32'h00FF_0FFF;
      5'd25:   scalar_mask = 32'h0000_0FFF;
      default: scalar_mask = 32'hFFFF_FFFF;
    endcase

    case (dec_goff[4:2])
      3'd0:    gcfg_mask = 32'h0000_000F;
      3'd1:    gcfg_mask = 32'h00FF_FFFF;
      3'd2:    gcfg_mask = 32'h0000_FFFF;
      3'd3:    gcfg_mask = 32'h0000_FFFF;
      3'd4:    gcfg_mask = 32'h0000_00FF;
      3'd5:    gcfg_mask = 32'h0000_FFFF;
      3'd6:    gcfg_mask = 32'h00FF_FFFF;
      default: gcfg_mask = 32'hFFFF_FFFF;
    endcase
  end

  wire [31:0] scalar_wdata = eng_wdata & scalar_mask;

  // Scalar words. A completed commit copies the new active bank into the new
  // pending one, and an APB write in the same cycle wins. Both banks are read
  // whole by the link units, so they stay in flops.
  genvar sl;
  generate
    for (sl = 0; sl < LINKS; sl = sl + 1) begin : g_scalar
      localparam [1:0] LINK_ID = sl;
      wire                 wr_here = eng_wr_scalar && (eng_link == LINK_ID);
      reg  [CJ_LCFG_W-1:0] bank0;
      reg  [CJ_LCFG_W-1:0] bank1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank0 <= {CJ_LCFG_W{1'b0}};
          bank1 <= {CJ_LCFG_W{1'b0}};
        end else begin
          if (cm_done[sl]) begin
            if (cm_act_bank[sl]) begin
              bank0 <= bank1;
            end else begin
              bank1 <= bank0;
            end
          end
          if (wr_here) begin
            if (eng_pbank) begin
              bank1[32*eng_word+:32] <= scalar_wdata;
            end else begin
              bank0[32*eng_word+:32] <= scalar_wdata;
            end
          end
        end
      end

      assign lcfg_b0[CJ_LCFG_W*sl+:CJ_LCFG_W] = bank0;
      assign lcfg_b1[CJ_LCFG_W*sl+:CJ_LCFG_W] = bank1;
    end

    // Links past LINKS read as zero and drop scalar writes
    for (sl = LINKS; sl < CJ_LINKS; sl = sl + 1) begin : g_scalar_off
      assign lcfg_b0[CJ_LCFG_W*sl+:CJ_LCFG_W] = {CJ_LCFG_W{1'b0}};
      assign lcfg_b1[CJ_LCFG_W*sl+:CJ_LCFG_W] = {CJ_LCFG_W{1'b0}};
    end
  endgenerate

  // Global registers and interrupt status
  wire [CJ_IRQ_W-1:0] irq_set = {
    fc_flow_err, cnt_failover, cnt_port_err, cm_done, cm_refused, cnt_link_err
  };
  wire [CJ_IRQ_W-1:0] irq_clr = eng_w1c ? eng_wdata[CJ_IRQ_W-1:0] : {CJ_IRQ_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_scratch    <= 32'd0;
      g_irq_status <= {CJ_IRQ_W{1'b0}};
      g_irq_enable <= {CJ_IRQ_W{1'b0}};
      g_cfg        <= 256'd0;
      g_irq_q      <= 1'b0;
    end else begin
      // Restore requests last one cycle
      g_cfg[CJ_G_PORT_RESTORE_LSB+:2] <= 2'b00;
      g_irq_status                    <= (g_irq_status & ~irq_clr) | irq_set;
      g_irq_q                         <= |(g_irq_status & g_irq_enable);
      if (eng_wr_glob) begin
        if (dec_goff[11:2] == CJ_R_SCRATCH[11:2]) begin
          g_scratch <= eng_wdata;
        end
        if (dec_goff[11:2] == CJ_R_IRQ_ENABLE[11:2]) begin
          g_irq_enable <= eng_wdata[CJ_IRQ_W-1:0];
        end
        if (dec_goff >= CJ_R_PORT_CTRL && dec_goff < G_GCFG_END) begin
          g_cfg[32*dec_goff[4:2]+:32] <= eng_wdata & gcfg_mask;
        end
      end
    end
  end

  // TOD_NS freezes TOD_S and TOD_HF of its link for the reads that follow
  wire eng_tod_rd = (eng_state == E_EXEC) && !eng_write && (eng_kind == K_REG) && dec_lwin &&
      (dec_off[13:2] == CJ_L_TOD_NS[13:2]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_s_snap  <= 128'd0;
      tod_hf_snap <= 80'd0;
    end else if (eng_tod_rd) begin
      tod_s_snap[32*eng_link+:32]  <= trk_tod_cap[64*eng_link+32+:32];
      tod_hf_snap[20*eng_link+:20] <= trk_tod_hf[20*eng_link+:20];
    end
  end

  // READ MUX
  // First cycle picks within a link or the global block, the second picks the result.
  reg [31:0] rd_glob;
  reg [31:0] rd_link;
  reg [31:0] rd_status;
  wire [1023:0] rd_pend = eng_pbank ? lcfg_b1[CJ_LCFG_W*eng_link+:CJ_LCFG_W] :
      lcfg_b0[CJ_LCFG_W*eng_link+:CJ_LCFG_W];

  always @(*) begin
    rd_status = 32'd0;
    rd_status[CJ_ST_BUSY] = cm_busy[eng_link];
    rd_status[CJ_ST_ACT_BANK] = cm_act_bank[eng_link];
    rd_status[CJ_ST_REFUSED] = cm_st_refused[eng_link];
    rd_status[CJ_ST_REASON_LSB+:4] = cm_st_reason[4*eng_link+:4];
    rd_status[CJ_ST_EGR_RUN] = bld_run[eng_link];
    rd_status[CJ_ST_ING_BANK] = trk_bank[eng_link];
    rd_status[CJ_ST_EGR_BANK] = bld_bank[eng_link];

    rd_glob = 32'd0;
    case (dec_goff[11:2])
      CJ_R_ID[11:2]:         rd_glob = CJ_ID_VALUE;
      CJ_R_VERSION[11:2]:    rd_glob = CJ_VERSION_VALUE;
      CJ_R_SCRATCH[11:2]:    rd_glob = g_scratch;
      CJ_R_GSTATUS[11:2]: begin
        rd_glob[CJ_GS_RUN_LSB+:4]    = bld_run;
        rd_glob[CJ_GS_FAILED_LSB+:2] = sch_port_failed;
      end
      CJ_R_IRQ_STATUS[11:2]: rd_glob[CJ_IRQ_W-1:0] = g_irq_status;
      CJ_R_IRQ_ENABLE[11:2]: rd_glob[CJ_IRQ_W-1:0] = g_irq_enable;
      CJ_R_PORT_STATUS[11:2]: begin
        rd_glob[CJ_PS_FAILED_LSB+:2]    = sch_port_failed;
        rd_glob[CJ_PS_LINK_PORT_LSB+:4] = sch_link_port;
      end
      default: begin
        if (dec_goff >= CJ_R_PORT_CTRL && dec_goff < G_GCFG_END) begin
          rd_glob = g_cfg[32*dec_goff[4:2]+:32];
        end
      end
    endcase

    rd_link = 32'd0;
    if (dec_l_scalar) begin
      rd_link = rd_pend[32*eng_word+:32];
    end else begin
      case (dec_off[13:2])
        CJ_L_STATUS[13:2]: rd_link = rd_status;
        CJ_L_TOD_NS[13:2]: rd_link = trk_tod_cap[64*eng_link+:32];
        CJ_L_TOD_S[13:2]:  rd_link = tod_s_snap[32*eng_link+:32];
        CJ_L_TOD_HF[13:2]: rd_link[19:0] = tod_hf_snap[20*eng_link+:20];
        CJ_L_ING_HF[13:2]: rd_link[19:0] = trk_ing_hf[20*eng_link+:20];
        CJ_L_EGR_HF[13:2]: rd_link[19:0] = bld_egr_hf[20*eng_link+:20];
        default:           rd_link = 32'd0;
      endcase
    end
  end

  // TABLE BUS AND UNIT REQUESTS
  reg        tbl_we_q;
  reg        tbl_re_q;
  reg [ 1:0] tbl_link_q;
  reg [11:0] tbl_addr_q;
  reg [31:0] tbl_wdata_q;
  reg        tbl_bank_q;
  reg [31:0] tbl_rdata_sel;

  always @(*) begin
    tbl_rdata_sel = lnk_tbl_rdata[32*eng_link+:32] | prs_tbl_rdata;
  end

  // ACCESS ENGINE
  // One access at a time. A request is taken once eng_req has been high on
  // two edges in a row after the engine has seen it low, so neither a reset
  // nor a request that stays high can start an access twice. An APB reset
  // just after the pclk edge that raises apb_req leaves a runt that
  // u_req_sync can pass for one edge, over a payload that may mix old and
  // new bits, and the second sample drops it. The answer is held high on
  // eng_ack until the request falls.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state     <= E_IDLE;
      eng_armed     <= 1'b0;
      eng_req_seen  <= 1'b0;
      eng_ack       <= 1'b0;
      eng_write     <= 1'b0;
      eng_addr      <= 18'd0;
      eng_wdata     <= 32'd0;
      eng_kind      <= K_ERR;
      eng_bad       <= 1'b0;
      eng_link      <= 2'd0;
      eng_wait      <= 3'd0;
      eng_result    <= 32'd0;
      eng_fail      <= 1'b0;
      eng_pick      <= 32'd0;
      eng_link_pick <= 32'd0;
      eng_pick_link <= 1'b0;
      tbl_we_q      <= 1'b0;
      tbl_re_q      <= 1'b0;
      tbl_link_q    <= 2'd0;
      tbl_addr_q    <= 12'd0;
      tbl_wdata_q   <= 32'd0;
      tbl_bank_q    <= 1'b0;
      cnt_rd_en     <= 1'b0;
      fc_rd_req     <= 1'b0;
      cm_go         <= 4'd0;
    end else begin
      eng_req_seen <= eng_req;
      tbl_we_q     <= 1'b0;
      tbl_re_q     <= 1'b0;
      cnt_rd_en    <= 1'b0;
      fc_rd_req    <= 1'b0;
      cm_go        <= 4'd0;

      case (eng_state)
        E_IDLE: begin
          if (init_done && !eng_req) begin
            eng_armed <= 1'b1;
          end else if (init_done && eng_armed && eng_req_seen) begin
            eng_armed <= 1'b0;
            eng_write <= apb_req_write;
            eng_addr  <= apb_req_addr;
            eng_wdata <= apb_req_wdata;
            eng_state <= E_DEC;
          end
        end

        E_DEC: begin
          eng_kind  <= dec_kind;
          eng_bad   <= dec_bad;
          eng_link  <= dec_link;
          eng_state <= E_EXEC;
        end

        E_EXEC: begin
          eng_result <= 32'd0;
          eng_fail   <= eng_bad;
          if (eng_bad) begin
            eng_state <= E_RESP;
          end else begin
            case (eng_kind)
              K_REG: begin
                eng_pick      <= rd_glob;
                eng_link_pick <= rd_link;
                eng_pick_link <= dec_lwin;
                eng_state     <= eng_write ? E_RESP : E_READ;
              end
              K_TBL: begin
                tbl_we_q    <= eng_write;
                tbl_re_q    <= !eng_write;
                tbl_link_q  <= eng_link;
                tbl_addr_q  <= dec_off[13:2];
                tbl_wdata_q <= eng_wdata;
                tbl_bank_q  <= ~cm_act_bank[eng_link];
                eng_wait    <= TBL_RD_WAIT;
                eng_state   <= eng_write ? E_RESP : E_WAIT;
              end
              K_CNT: begin
                cnt_rd_en <= 1'b1;
                eng_wait  <= CNT_RD_WAIT;
                eng_state <= E_WAIT;
              end
              K_FCNT: begin
                fc_rd_req <= 1'b1;
                eng_state <= E_WAIT;
              end
              K_CMT: begin
                if (eng_write && eng_wdata[CJ_CMT_GO]) begin
                  cm_go[eng_link] <= 1'b1;
                  eng_state       <= E_WAIT;
                end else begin
                  eng_state <= E_RESP;
                end
              end
              default: begin
                eng_fail  <= 1'b1;
                eng_state <= E_RESP;
              end
            endcase
          end
        end

        E_READ: begin
          eng_result <= eng_pick_link ? eng_link_pick : eng_pick;
          eng_state  <= E_RESP;
        end

        E_WAIT: begin
          case (eng_kind)
            K_FCNT: begin
              if (fc_rd_valid) begin
                eng_result <= fc_rd_data;
                eng_state  <= E_RESP;
              end
            end
            K_CMT: begin
              if (cm_answer[eng_link]) begin
                eng_state <= E_RESP;
              end
            end
            K_CNT: begin
              if (eng_wait == 3'd0) begin
                eng_result <= cnt_rd_data;
                eng_state  <= E_RESP;
              end else begin
                eng_wait <= eng_wait - 3'd1;
              end
            end
            default: begin
              if (eng_wait == 3'd0) begin
                eng_result <= tbl_rdata_sel;
                eng_state  <= E_RESP;
              end else begin
                eng_wait <= eng_wait - 3'd1;
              end
            end
          endcase
        end

        E_RESP: begin
          eng_ack   <= 1'b1;
          eng_state <= E_DONE;
        end

        E_DONE: begin
          if (!eng_req) begin
            eng_ack   <= 1'b0;
            eng_armed <= 1'b1;
            eng_state <= E_IDLE;
          end
        end

        default: eng_state <= E_IDLE;
      endcase
    end
  end

  // ANSWER
  // No reset, so that a core reset cannot change an answer whose acknowledge
  // is still crossing to pclk. Written on the edge that raises eng_ack.
  always @(posedge clk) begin
    if (eng_state == E_RESP) begin
      eng_rdata <= eng_result;
      eng_err   <= eng_fail;
    end
  end

  // COMMIT, ONE PER LINK
  genvar l;
  generate
    for (l = 0; l < LINKS; l = l + 1) begin : g_cmt
      cj_reg_commit #(
          .LINK(l)
      ) u_commit (
          .clk(clk),
          .rst_n(rst_n),
          .cm_init(!init_done),
          .cm_init_addr(init_cnt[8:0]),
          .tbl_we(tbl_we_q),
          .tbl_link(tbl_link_q),
          .tbl_addr(tbl_addr_q),
          .tbl_wdata(tbl_wdata_q),
          .tbl_bank(tbl_bank_q),
          .cm_go(cm_go[l]),
          .cm_bfn(eng_wdata[CJ_CMT_BFN_LSB+:12]),
          .cm_hfn(eng_wdata[CJ_CMT_HFN_LSB+:8]),
          .pend_cfg     (cm_act_bank[l] ? lcfg_b0[CJ_LCFG_W*l+:CJ_LCFG_W] : lcfg_b1[CJ_LCFG_W*l+:CJ_LCFG_W]),
          .act_cfg      (cm_act_bank[l] ? lcfg_b1[CJ_LCFG_W*l+:CJ_LCFG_W] : lcfg_b0[CJ_LCFG_W*l+:CJ_LCFG_W]),
          .ing_hf(trk_ing_hf[20*l+:20]),
          .egr_hf(bld_egr_hf[20*l+:20]),
          .egr_run(bld_run[l]),
          .sch_gap_bad(sch_gap_bad[l]),
          .bf_cycles(reg_gcfg[CJ_G_BF_CYCLES_LSB+:16]),
          .cm_act_bank(cm_act_bank[l]),
          .cm_busy(cm_busy[l]),
          .cm_hf(cm_hf[20*l+:20]),
          .cm_done(cm_done[l]),
          .cm_refused(cm_refused[l]),
          .cm_answer(cm_answer[l]),
          .cm_st_refused(cm_st_refused[l]),
          .cm_st_reason(cm_st_reason[4*l+:4])
      );
    end

    // A commit of a link past LINKS is answered at once and does nothing
    for (l = LINKS; l < CJ_LINKS; l = l + 1) begin : g_cmt_off
      assign cm_act_bank[l] = 1'b0;
      assign cm_busy[l] = 1'b0;
      assign cm_hf[20*l+:20] = 20'd0;
      assign cm_done[l] = 1'b0;
      assign cm_refused[l] = 1'b0;
      assign cm_answer[l] = 1'b1;
      assign cm_st_refused[l] = 1'b0;
      assign cm_st_reason[4*l+:4] = 4'd0;
    end
  endgenerate

  // COUNTERS
  cj_reg_cnt #(
      .LINKS(LINKS)
  ) u_cnt (
      .clk         (clk),
      .rst_n       (rst_n),
      .lnk_ev      (lnk_ev),
      .cmt_refused (cm_refused),
      .prs_pev     (prs_pev),
      .prs_pev_len (prs_pev_len),
      .sch_pev     (sch_pev),
      .sch_pev_len (sch_pev_len),
      .cnt_rd_en   (cnt_rd_en),
      .cnt_rd_port (dec_glob),
      .cnt_rd_unit (dec_glob ? {1'b0, dec_goff[6]} : eng_link),
      .cnt_rd_index(dec_glob ? {1'b0, eng_addr[5:2]} : eng_addr[6:2]),
      .cnt_rd_data (cnt_rd_data),
      .cnt_link_err(cnt_link_err),
      .cnt_port_err(cnt_port_err),
      .cnt_failover(cnt_failover)
  );

  // Flow counter address is {link * 36 + flow, code}
  wire [CJ_GFLOW_W-1:0] fc_gflow = {eng_link, 5'd0} + {3'd0, eng_link, 2'd0} + {2'd0, dec_off[11:6]};

  cj_reg_fcnt #(
      .FLOW_AW(FLOW_AW)
  ) u_fcnt (
      .clk              (clk),
      .rst_n            (rst_n),
      .fc_init          (!init_done),
      .fc_init_addr     (init_cnt),
      .pkt_fev_valid    (pkt_fev_valid),
      .pkt_fev_flow     (pkt_fev_flow),
      .pkt_fev_code     (pkt_fev_code),
      .reg_pkt_fev_ready(reg_pkt_fev_ready),
      .pob_fev_valid    (pob_fev_valid),
      .pob_fev_flow     (pob_fev_flow),
      .pob_fev_code     (pob_fev_code),
      .pob_fev_amount   (pob_fev_amount),
      .reg_pob_fev_ready(reg_pob_fev_ready),
      .prs_fev_valid    (prs_fev_valid),
      .prs_fev_flow     (prs_fev_flow),
      .prs_fev_code     (prs_fev_code),
      .reg_prs_fev_ready(reg_prs_fev_ready),
      .fc_rd_req        (fc_rd_req),
      .fc_rd_addr       ({fc_gflow, dec_off[5:2]}),
      .fc_rd_valid      (fc_rd_valid),
      .fc_rd_data       (fc_rd_data),
      .fc_flow_err      (fc_flow_err)
  );

  // OUTPUTS
  assign irq           = g_irq_q;
  assign reg_lcfg_b0   = lcfg_b0;
  assign reg_lcfg_b1   = lcfg_b1;
  assign reg_act_bank  = cm_act_bank;
  assign reg_cmt_busy  = cm_busy;
  assign reg_cmt_hf    = cm_hf;
  assign reg_gcfg      = g_cfg;
  assign reg_tbl_we    = tbl_we_q;
  assign reg_tbl_re    = tbl_re_q;
  assign reg_tbl_link  = tbl_link_q;
  assign reg_tbl_addr  = tbl_addr_q;
  assign reg_tbl_wdata = tbl_wdata_q;
  assign reg_tbl_bank  = tbl_bank_q;

endmodule
