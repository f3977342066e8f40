// Builder prefetch issue: walks the egress labels, reads the subchannel map and requests each basic frame.

module cj_bld_pf #(
    parameter LINK   = 0,
    parameter SLOT_W = 2   // frame slot index bits, 1 to 3
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   reg_tbl_we,
    input  wire [            1:0] reg_tbl_link,
    input  wire [           11:0] reg_tbl_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // A map entry uses the low 14 bits of the table word
    input  wire [           31:0] reg_tbl_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   reg_tbl_bank,
    input  wire                   reg_act_bank,
    input  wire                   reg_cmt_busy,
    input  wire [           19:0] reg_cmt_hf,
    input  wire [           19:0] pf_switch_hf,
    input  wire [            4:0] cfg_cwb_b0,
    input  wire [            4:0] cfg_cwb_b1,
    input  wire [            7:0] cfg_lag_b0,
    input  wire [            7:0] cfg_lag_b1,
    input  wire                   tl_active,
    input  wire                   tl_load,
    input  wire [           19:0] tl_hf,
    input  wire [            7:0] tl_hfn,
    input  wire [           11:0] tl_bfn,
    input  wire                   tl_window,
    input  wire                   pf_late,
    input  wire [(1<<SLOT_W)-1:0] pf_slot_free,
    input  wire                   pf_cr_credit,
    output wire                   bld_sc_valid,
    input  wire                   axs_sc_ready,
    output wire [           27:0] bld_sc_pos,
    output wire                   bld_sc_bank,
    output wire                   bld_cr_valid,
    input  wire                   pob_cr_ready,
    output wire                   bld_cr_ctrl,
    output wire [           27:0] bld_cr_pos,
    output wire [           12:0] bld_cr_boff,
    output wire [            4:0] bld_cr_nbytes,
    output wire                   bld_cr_bank,
    output wire                   pf_job_valid,
    output wire [           39:0] pf_job,
    output wire                   pf_alloc,
    output wire [            3:0] pf_alloc_tag,
    output wire                   pf_adv
);

  // Shared constant headers, of which this unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "cj_bld_funcs.vh"

  localparam [13:0] MAP_WORD_BASE = CJ_L_MAP >> 2;
  localparam [2:0] WAIT_FRAME = 3'd1;
  localparam [2:0] WAIT_HF = 3'd4;

  // TABLE BUS INPUT STAGE
  wire                map_we;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        11:0] map_addr_q;  // map entry in bits 7:0
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         7:0] map_waddr = map_addr_q[7:0];
  wire [CJ_MAP_W-1:0] map_wdata;
  wire                map_wbank;

  cj_tbl_in #(
      .LINK    (LINK),
      .DW      (CJ_MAP_W),
      .HIT_MASK(12'hf00),
      .HIT_BASE(MAP_WORD_BASE[11:0])
  ) u_tbl_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_tbl_we   (reg_tbl_we),
      .reg_tbl_re   (1'b0),
      .reg_tbl_link (reg_tbl_link),
      .reg_tbl_addr (reg_tbl_addr),
      .reg_tbl_wdata(reg_tbl_wdata[CJ_MAP_W-1:0]),
      .reg_tbl_bank (reg_tbl_bank),
      .tbl_we_q     (map_we),
      /* verilator lint_off PINCONNECTEMPTY */
      .tbl_re_q     (),
      .tbl_link_q   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .tbl_addr_q   (map_addr_q),
      .tbl_wdata_q  (map_wdata),
      .tbl_bank_q   (map_wbank)
  );

  // MAP CLEARING SWEEP
  // Both banks are zeroed together after reset. The register unit refuses
  // table writes for longer than the sweep, and no lookup is issued until it
  // ends, so the copy is never seen before it is cleared.
  reg  [8:0] clr_cnt;
  wire       clr_busy = !clr_cnt[8];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_cnt <= 9'd0;
    end else if (clr_busy) begin
      clr_cnt <= clr_cnt + 9'd1;
    end
  end

  wire [         7:0] map_ram_waddr = clr_busy ? clr_cnt[7:0] : map_waddr;
  wire [CJ_MAP_W-1:0] map_ram_wdata = clr_busy ? {CJ_MAP_W{1'b0}} : map_wdata;

  // SUBCHANNEL MAP COPY
  // One RAM per bank, because a commit in progress reads both banks at once
  wire [CJ_MAP_W-1:0] map_rdata_b0;
  wire [CJ_MAP_W-1:0] map_rdata_b1;
  wire                m_load;
  reg  [         7:0] n_x;

  cj_ram_dp #(
      .DW(CJ_MAP_W),
      .AW(8)
  ) u_map_b0 (
      .clk  (clk),
      .wen  (clr_busy || (map_we && !map_wbank)),
      .waddr(map_ram_waddr),
      .wdata(map_ram_wdata),
      .ren  (m_load),
      .raddr(n_x),
      .rdata(map_rdata_b0)
  );

  cj_ram_dp #(
      .DW(CJ_MAP_W),
      .AW(8)
  ) u_map_b1 (
      .clk  (clk),
      .wen  (clr_busy || (map_we && map_wbank)),
      .waddr(map_ram_waddr),
      .wdata(map_ram_wdata),
      .ren  (m_load),
      .raddr(n_x),
      .rdata(map_rdata_b1)
  );

  // NEXT LABEL
  reg  [19:0] n_hf;
  reg  [ 7:0] n_hfn;
  reg  [11:0] n_bfn;
  reg  [ 3:0] n_tag;

  // FRAME IN THE DECISION STAGE
  reg         m_valid;
  reg  [19:0] m_hf;
  reg  [ 7:0] m_hfn;
  reg  [11:0] m_bfn;
  reg  [ 7:0] m_x;
  reg  [ 3:0] m_tag;
  reg  [ 2:0] m_wait;

  wire        m_ready;
  wire        m_done;

  assign m_load = tl_active && tl_window && !clr_busy && (!m_valid || m_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_hf    <= 20'd0;
      n_hfn   <= 8'd0;
      n_bfn   <= 12'd0;
      n_x     <= 8'd0;
      n_tag   <= 4'd0;
      m_valid <= 1'b0;
      m_hf    <= 20'd0;
      m_hfn   <= 8'd0;
      m_bfn   <= 12'd0;
      m_x     <= 8'd0;
      m_tag   <= 4'd0;
      m_wait  <= 3'd0;
    end else if (!tl_active || tl_load) begin
      n_hf    <= tl_hf;
      n_hfn   <= tl_hfn;
      n_bfn   <= tl_bfn;
      n_x     <= 8'd0;
      n_tag   <= 4'd0;
      m_valid <= 1'b0;
      m_wait  <= 3'd0;
    end else begin
      if (m_wait != 3'd0) begin
        m_wait <= m_wait - 3'd1;
      end
      if (m_done && !m_load) begin
        m_valid <= 1'b0;
      end
      if (m_load) begin
        m_valid <= 1'b1;
        m_hf    <= n_hf;
        m_hfn   <= n_hfn;
        m_bfn   <= n_bfn;
        m_x     <= n_x;
        m_tag   <= n_tag;
        m_wait  <= (n_x == 8'd0) ? WAIT_HF : WAIT_FRAME;
        n_x     <= n_x + 8'd1;
        n_tag   <= n_tag + 4'd1;
        if (n_x == 8'hff) begin
          n_hf <= (n_hf == CJ_HF_MOD - 20'd1) ? 20'd0 : n_hf + 20'd1;
          if (n_hfn == CJ_HFN_MOD[7:0] - 8'd1) begin
            n_hfn <= 8'd0;
            n_bfn <= n_bfn + 12'd1;
          end else begin
            n_hfn <= n_hfn + 8'd1;
          end
        end
      end
    end
  end

  // BANKS AND CONTROL FLOW POSITION OF THE FRAME
  reg  [20:0] bk_diff_axc;
  reg  [20:0] bk_diff_ctl;
  reg         m_bank_axc;
  reg         m_bank_ctl;
  reg  [20:0] m_hfl_diff;
  reg  [19:0] m_hfl;

  wire [ 7:0] m_lag;

  assign m_lag = m_bank_ctl ? cfg_lag_b1 : cfg_lag_b0;

  wire bk_after_axc = hf_after(bk_diff_axc);
  wire bk_after_ctl = hf_after(bk_diff_ctl);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_diff_axc <= 21'd0;
      bk_diff_ctl <= 21'd0;
      m_bank_axc  <= 1'b0;
      m_bank_ctl  <= 1'b0;
      m_hfl_diff  <= 21'd0;
      m_hfl       <= 20'd0;
    end else begin
      bk_diff_axc <= {1'b0, m_hf} - {1'b0, reg_cmt_hf};
      bk_diff_ctl <= {1'b0, m_hf} - {1'b0, pf_switch_hf};
      m_bank_axc  <= (reg_cmt_busy && bk_after_axc) ? !reg_act_bank : reg_act_bank;
      m_bank_ctl  <= (reg_cmt_busy && bk_after_ctl) ? !reg_act_bank : reg_act_bank;
      m_hfl_diff  <= {1'b0, m_hf} - {13'd0, m_lag};
      m_hfl       <= m_hfl_diff[20] ? (m_hfl_diff[19:0] + CJ_HF_MOD) : m_hfl_diff[19:0];
    end
  end

  // MAP ENTRY OF THE FRAME
  reg  [ 3:0] d_class;
  reg  [ 4:0] d_yfirst;
  reg  [ 4:0] d_ylast;
  reg  [ 4:0] d_nbytes;
  reg         d_cb;
  reg         d_ctrl;

  wire [13:0] ent_ctl;
  wire [13:0] ent_axc;
  wire [ 3:0] ent_ctl_class;
  wire [ 3:0] ent_axc_class;
  wire        ent_ctl_cb;
  wire        ent_axc_cb;
  wire [13:0] ent_sel;
  wire [ 3:0] ent_class;
  wire [ 4:0] ent_yfirst;
  wire [ 4:0] ent_ylast;
  wire [ 4:0] ent_cwb;
  wire [ 4:0] ent_ylast_eff;
  wire        ent_empty;

  assign ent_ctl = m_bank_ctl ? map_rdata_b1 : map_rdata_b0;
  assign ent_axc = m_bank_axc ? map_rdata_b1 : map_rdata_b0;
  assign ent_ctl_class = ent_ctl[CJ_MAP_CLASS_LSB+:CJ_CLASS_W];
  assign ent_axc_class = ent_axc[CJ_MAP_CLASS_LSB+:CJ_CLASS_W];
  assign ent_ctl_cb = (ent_ctl_class == CJ_CLS_VSD) || (ent_ctl_class == CJ_CLS_CTRL);
  assign ent_axc_cb = (ent_axc_class == CJ_CLS_VSD) || (ent_axc_class == CJ_CLS_CTRL);

  // VSD and Ctrl_AxC positions follow the control bank and the rest the AxC bank
  assign ent_sel = ent_ctl_cb ? ent_ctl : ent_axc;
  assign ent_class     = (ent_ctl_cb || !ent_axc_cb) ? ent_sel[CJ_MAP_CLASS_LSB+:CJ_CLASS_W] : CJ_CLS_NONE;
  assign ent_yfirst = ent_sel[CJ_MAP_YFIRST_LSB+:5];
  assign ent_ylast = ent_sel[CJ_MAP_YLAST_LSB+:5];
  assign ent_cwb = cwb_clamp(m_bank_axc ? cfg_cwb_b1 : cfg_cwb_b0);
  assign ent_ylast_eff = (ent_ylast >= ent_cwb) ? ent_cwb - 5'd1 : ent_ylast;
  assign ent_empty = (ent_ylast_eff < ent_yfirst);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_class  <= CJ_CLS_NONE;
      d_yfirst <= 5'd0;
      d_ylast  <= 5'd0;
      d_nbytes <= 5'd0;
      d_cb     <= 1'b0;
      d_ctrl   <= 1'b0;
    end else begin
      d_class  <= ent_empty ? CJ_CLS_NONE : ent_class;
      d_yfirst <= ent_yfirst;
      d_ylast  <= ent_ylast_eff;
      d_nbytes <= ent_empty ? 5'd0 : ent_ylast_eff - ent_yfirst + 5'd1;
      d_cb     <= ent_ctl_cb && !ent_empty;
      d_ctrl   <= (ent_ctl_class == CJ_CLS_CTRL);
    end
  end

  // DECISION
  reg  [12:0] off_vsd;
  reg  [12:0] off_ctl;
  reg         sc_valid_q;
  reg  [27:0] sc_pos_q;
  reg         sc_bank_q;
  reg         cr_valid_q;
  reg         cr_ctrl_q;
  reg  [27:0] cr_pos_q;
  reg  [12:0] cr_boff_q;
  reg  [ 4:0] cr_nbytes_q;
  reg         cr_bank_q;

  wire [12:0] m_boff;
  wire        sc_free;
  wire        cr_free;
  wire        m_issue;
  wire        m_skip;

  assign m_ready = tl_active && m_valid && (m_wait == 3'd0);
  assign m_boff = (m_x == 8'd0) ? 13'd0 : (d_ctrl ? off_ctl : off_vsd);
  assign sc_free = !sc_valid_q || axs_sc_ready;
  assign cr_free = !cr_valid_q || pob_cr_ready;
  assign m_skip = m_ready && pf_late;
  assign m_issue = m_ready && !pf_late && pf_slot_free[m_tag[SLOT_W-1:0]] && sc_free &&
                   (!d_cb || (cr_free && pf_cr_credit));
  assign m_done = m_skip || m_issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_vsd     <= 13'd0;
      off_ctl     <= 13'd0;
      sc_valid_q  <= 1'b0;
      sc_pos_q    <= 28'd0;
      sc_bank_q   <= 1'b0;
      cr_valid_q  <= 1'b0;
      cr_ctrl_q   <= 1'b0;
      cr_pos_q    <= 28'd0;
      cr_boff_q   <= 13'd0;
      cr_nbytes_q <= 5'd0;
      cr_bank_q   <= 1'b0;
    end else begin
      if (m_done) begin
        if (m_x == 8'd0) begin
          off_vsd <= 13'd0;
          off_ctl <= 13'd0;
        end
        if (d_cb && d_ctrl) begin
          off_ctl <= m_boff + {8'd0, d_nbytes};
        end
        if (d_cb && !d_ctrl) begin
          off_vsd <= m_boff + {8'd0, d_nbytes};
        end
      end

      if (m_issue) begin
        sc_valid_q <= 1'b1;
        sc_pos_q   <= {m_hf, m_x};
        sc_bank_q  <= m_bank_axc;
      end else if (axs_sc_ready) begin
        sc_valid_q <= 1'b0;
      end

      if (m_issue && d_cb) begin
        cr_valid_q  <= 1'b1;
        cr_ctrl_q   <= d_ctrl;
        cr_pos_q    <= {m_hfl, 8'd0};
        cr_boff_q   <= m_boff;
        cr_nbytes_q <= d_nbytes;
        cr_bank_q   <= m_bank_ctl;
      end else if (pob_cr_ready) begin
        cr_valid_q <= 1'b0;
      end
    end
  end

  assign bld_sc_valid  = sc_valid_q;
  assign bld_sc_pos    = sc_pos_q;
  assign bld_sc_bank   = sc_bank_q;
  assign bld_cr_valid  = cr_valid_q;
  assign bld_cr_ctrl   = cr_ctrl_q;
  assign bld_cr_pos    = cr_pos_q;
  assign bld_cr_boff   = cr_boff_q;
  assign bld_cr_nbytes = cr_nbytes_q;
  assign bld_cr_bank   = cr_bank_q;

  // JOB FOR THE ASSEMBLER
  assign pf_job_valid  = m_issue;
  assign pf_job        = {d_cb, m_bank_axc, d_class, d_yfirst, d_ylast, m_bfn, m_hfn, m_tag};
  assign pf_alloc      = m_issue;
  assign pf_alloc_tag  = m_tag;
  assign pf_adv        = m_done;

endmodule
