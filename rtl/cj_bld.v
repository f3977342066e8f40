// Egress frame builder: egress timeline, control word synthesis and the framer pull interface.

module cj_bld #(
    parameter LINK   = 0,
    parameter SLOT_W = 2   // frame slot index bits, 1 to 3
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  63:0] tod,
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
    input  wire          trk_hf_start,
    input  wire [  19:0] trk_hf_label,
    input  wire          fo_ready,
    output wire          fo_valid,
    output wire [  63:0] fo_data,
    output wire [   7:0] fo_hfn,
    output wire [   7:0] fo_bf,
    output wire [   8:0] fo_offset,
    output wire          bld_sc_valid,
    input  wire          axs_sc_ready,
    output wire [  27:0] bld_sc_pos,
    output wire          bld_sc_bank,
    input  wire          axs_iq_valid,
    output wire          bld_iq_ready,
    input  wire [  63:0] axs_iq_data,
    input  wire          axs_iq_last,
    output wire          bld_cr_valid,
    input  wire          pob_cr_ready,
    output wire          bld_cr_ctrl,
    output wire [  27:0] bld_cr_pos,
    output wire [  12:0] bld_cr_boff,
    output wire [   4:0] bld_cr_nbytes,
    output wire          bld_cr_bank,
    input  wire          pob_cr_valid,
    input  wire [  63:0] pob_cr_data,
    input  wire          pob_cr_last,
    input  wire          pob_cr_hit,
    input  wire [   7:0] hdo_byte,
    output wire          bld_cm_take,
    output wire [  19:0] bld_egr_hf,
    output wire          bld_bank,
    output wire          bld_run,
    output wire          bld_org_valid,
    output wire [  27:0] bld_org_pos,
    output wire [   1:0] bld_ev
);

  // Shared constant headers, of which this unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_FILL = 2'd1;
  localparam [1:0] SLOT_READY = 2'd2;
  localparam [1:0] SLOT_DROP = 2'd3;
  localparam SLOTS = 1 << SLOT_W;

  // CONFIGURATION
  wire [1023:0] cfg_act;
  wire [   7:0] cfg_lag_pend;
  wire [ 159:0] cfg_sync_b0;
  wire [ 159:0] cfg_sync_b1;

  assign cfg_act     = reg_act_bank ? reg_lcfg_b1 : reg_lcfg_b0;
  assign cfg_sync_b0 = reg_lcfg_b0[CJ_LC_SYNC_LSB+:160];
  assign cfg_sync_b1 = reg_lcfg_b1[CJ_LC_SYNC_LSB+:160];

  // Geometry and lag of both banks are copied into flops to keep the
  // register ports out of the beat, prefetch and assembly arithmetic. Each
  // user still selects its bank in its own cycle, so only a scalar write,
  // which goes to the pending bank, arrives one cycle later.
  reg [4:0] cfg_cwb_b0;
  reg [4:0] cfg_cwb_b1;
  reg [2:0] cfg_beat_b0;
  reg [2:0] cfg_beat_b1;
  reg [7:0] cfg_lag_b0;
  reg [7:0] cfg_lag_b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_cwb_b0  <= 5'd0;
      cfg_cwb_b1  <= 5'd0;
      cfg_beat_b0 <= 3'd0;
      cfg_beat_b1 <= 3'd0;
      cfg_lag_b0  <= 8'd0;
      cfg_lag_b1  <= 8'd0;
    end else begin
      cfg_cwb_b0  <= reg_lcfg_b0[CJ_LC_CWB_LSB+:5];
      cfg_cwb_b1  <= reg_lcfg_b1[CJ_LC_CWB_LSB+:5];
      cfg_beat_b0 <= reg_lcfg_b0[CJ_LC_BEAT_M1_LSB+:3];
      cfg_beat_b1 <= reg_lcfg_b1[CJ_LC_BEAT_M1_LSB+:3];
      cfg_lag_b0  <= reg_lcfg_b0[CJ_LC_LAG_LSB+:8];
      cfg_lag_b1  <= reg_lcfg_b1[CJ_LC_LAG_LSB+:8];
    end
  end

  assign cfg_lag_pend = reg_act_bank ? cfg_lag_b0 : cfg_lag_b1;

  // Control flows switch L hyperframes after the AxC part, with the lag of the new bank
  reg  [20:0] switch_sum;
  reg  [19:0] switch_hf;
  wire [20:0] switch_wrap;

  assign switch_wrap = switch_sum - {1'b0, CJ_HF_MOD};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_sum <= 21'd0;
      switch_hf  <= 20'd0;
    end else begin
      switch_sum <= {1'b0, reg_cmt_hf} + {13'd0, cfg_lag_pend};
      switch_hf  <= switch_wrap[20] ? switch_sum[19:0] : switch_wrap[19:0];
    end
  end

  // TIMELINE
  wire        tl_active;
  wire        tl_load;
  wire [19:0] tl_hf;
  wire [ 7:0] tl_hfn;
  wire [11:0] tl_bfn;
  wire        tl_window;
  wire        tl_go;
  wire        tl_run;
  wire        tl_drained;

  cj_bld_tl u_tl (
      .clk         (clk),
      .rst_n       (rst_n),
      .tl_en       (cfg_act[CJ_LC_EGR_EN]),
      .tl_timed    (cfg_act[CJ_LC_TIMED]),
      .tl_delay    (cfg_act[CJ_LC_DELAY_LSB+:32]),
      .tl_start_tod(cfg_act[CJ_LC_START_TOD_LSB+:64]),
      .tl_start_bfn(cfg_act[CJ_LC_START_BFN_LSB+:12]),
      .tl_start_hfn(cfg_act[CJ_LC_START_HFN_LSB+:8]),
      .tod         (tod),
      .trk_hf_start(trk_hf_start),
      .trk_hf_label(trk_hf_label),
      .tl_drained  (tl_drained),
      .tl_active   (tl_active),
      .tl_load     (tl_load),
      .tl_hf       (tl_hf),
      .tl_hfn      (tl_hfn),
      .tl_bfn      (tl_bfn),
      .tl_window   (tl_window),
      .tl_go       (tl_go),
      .tl_run      (tl_run)
  );

  // PREFETCH ISSUE
  wire             pf_late;
  wire [SLOTS-1:0] pf_slot_free;
  wire             asm_cr_credit;
  wire             pf_job_valid;
  wire [     39:0] pf_job;
  wire             pf_alloc;
  wire [      3:0] pf_alloc_tag;
  wire             pf_adv;

  cj_bld_pf #(
      .LINK  (LINK),
      .SLOT_W(SLOT_W)
  ) u_pf (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_tbl_we   (reg_tbl_we),
      .reg_tbl_link (reg_tbl_link),
      .reg_tbl_addr (reg_tbl_addr),
      .reg_tbl_wdata(reg_tbl_wdata),
      .reg_tbl_bank (reg_tbl_bank),
      .reg_act_bank (reg_act_bank),
      .reg_cmt_busy (reg_cmt_busy),
      .reg_cmt_hf   (reg_cmt_hf),
      .pf_switch_hf (switch_hf),
      .cfg_cwb_b0   (cfg_cwb_b0),
      .cfg_cwb_b1   (cfg_cwb_b1),
      .cfg_lag_b0   (cfg_lag_b0),
      .cfg_lag_b1   (cfg_lag_b1),
      .tl_active    (tl_active),
      .tl_load      (tl_load),
      .tl_hf        (tl_hf),
      .tl_hfn       (tl_hfn),
      .tl_bfn       (tl_bfn),
      .tl_window    (tl_window),
      .pf_late      (pf_late),
      .pf_slot_free (pf_slot_free),
      .pf_cr_credit (asm_cr_credit),
      .bld_sc_valid (bld_sc_valid),
      .axs_sc_ready (axs_sc_ready),
      .bld_sc_pos   (bld_sc_pos),
      .bld_sc_bank  (bld_sc_bank),
      .bld_cr_valid (bld_cr_valid),
      .pob_cr_ready (pob_cr_ready),
      .bld_cr_ctrl  (bld_cr_ctrl),
      .bld_cr_pos   (bld_cr_pos),
      .bld_cr_boff  (bld_cr_boff),
      .bld_cr_nbytes(bld_cr_nbytes),
      .bld_cr_bank  (bld_cr_bank),
      .pf_job_valid (pf_job_valid),
      .pf_job       (pf_job),
      .pf_alloc     (pf_alloc),
      .pf_alloc_tag (pf_alloc_tag),
      .pf_adv       (pf_adv)
  );

  // FRAME ASSEMBLY
  wire              asm_wen_even;
  wire              asm_wen_odd;
  wire [SLOT_W+4:0] asm_waddr;
  wire [      63:0] asm_wdata;
  wire              asm_done;
  wire [       3:0] asm_done_tag;
  wire              asm_cr_idle;

  cj_bld_asm #(
      .SLOT_W(SLOT_W)
  ) u_asm (
      .clk          (clk),
      .rst_n        (rst_n),
      .tl_active    (tl_active),
      .pf_job_valid (pf_job_valid),
      .pf_job       (pf_job),
      .cfg_cwb_b0   (cfg_cwb_b0),
      .cfg_cwb_b1   (cfg_cwb_b1),
      .cfg_sync_b0  (cfg_sync_b0),
      .cfg_sync_b1  (cfg_sync_b1),
      .cr_accept    (bld_cr_valid && pob_cr_ready),
      .pob_cr_valid (pob_cr_valid),
      .pob_cr_data  (pob_cr_data),
      .pob_cr_last  (pob_cr_last),
      .pob_cr_hit   (pob_cr_hit),
      .asm_cr_credit(asm_cr_credit),
      .axs_iq_valid (axs_iq_valid),
      .bld_iq_ready (bld_iq_ready),
      .axs_iq_data  (axs_iq_data),
      .axs_iq_last  (axs_iq_last),
      .hdo_byte     (hdo_byte),
      .bld_cm_take  (bld_cm_take),
      .asm_wen_even (asm_wen_even),
      .asm_wen_odd  (asm_wen_odd),
      .asm_waddr    (asm_waddr),
      .asm_wdata    (asm_wdata),
      .asm_done     (asm_done),
      .asm_done_tag (asm_done_tag),
      .asm_cr_idle  (asm_cr_idle)
  );

  // FRAME SLOTS, basic frames split by word parity
  wire              gen_ren;
  wire [SLOT_W+4:0] gen_raddr_even;
  wire [SLOT_W+4:0] gen_raddr_odd;
  wire [      63:0] gen_rdata_even;
  wire [      63:0] gen_rdata_odd;

  cj_ram_dp #(
      .DW(64),
      .AW(SLOT_W + 5)
  ) u_slot_even (
      .clk  (clk),
      .wen  (asm_wen_even),
      .waddr(asm_waddr),
      .wdata(asm_wdata),
      .ren  (gen_ren),
      .raddr(gen_raddr_even),
      .rdata(gen_rdata_even)
  );

  cj_ram_dp #(
      .DW(64),
      .AW(SLOT_W + 5)
  ) u_slot_odd (
      .clk  (clk),
      .wen  (asm_wen_odd),
      .waddr(asm_waddr),
      .wdata(asm_wdata),
      .ren  (gen_ren),
      .raddr(gen_raddr_odd),
      .rdata(gen_rdata_odd)
  );

  // SLOT STATE
  // A slot that the generator passes while it is still being filled is
  // dropped on completion, so late data never lands in a reused slot.
  reg  [        1:0] slot_state      [0:SLOTS-1];
  reg  [        3:0] slot_tag        [0:SLOTS-1];
  wire [  SLOTS-1:0] slot_ready;
  wire [4*SLOTS-1:0] slot_tags;
  wire               gen_release;
  wire [        3:0] gen_release_tag;
  wire               gen_off_nz;

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      wire alloc;
      wire done;
      wire release_hit;

      assign alloc = pf_alloc && (pf_alloc_tag[SLOT_W-1:0] == s);
      assign done = asm_done && (asm_done_tag == slot_tag[s]) && (asm_done_tag[SLOT_W-1:0] == s);
      assign release_hit = gen_release && (gen_release_tag == slot_tag[s]) &&
                           (gen_release_tag[SLOT_W-1:0] == s);
      assign slot_ready[s] = (slot_state[s] == SLOT_READY);
      assign slot_tags[4*s+:4] = slot_tag[s];
      assign pf_slot_free[s] = (slot_state[s] == SLOT_FREE);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_state[s] <= SLOT_FREE;
          slot_tag[s]   <= 4'd0;
        end else if (!tl_active) begin
          slot_state[s] <= SLOT_FREE;
        end else if (alloc) begin
          slot_state[s] <= SLOT_FILL;
          slot_tag[s]   <= pf_alloc_tag;
        end else begin
          case (slot_state[s])
            SLOT_FILL: begin
              if (done) begin
                slot_state[s] <= release_hit ? SLOT_FREE : SLOT_READY;
              end else if (release_hit) begin
                slot_state[s] <= SLOT_DROP;
              end
            end
            SLOT_READY: begin
              if (release_hit) begin
                slot_state[s] <= SLOT_FREE;
              end
            end
            SLOT_DROP: begin
              if (done) begin
                slot_state[s] <= SLOT_FREE;
              end
            end
            default: begin
            end
          endcase
        end
      end
    end
  endgenerate

  // PREFETCH LEAD, frames issued ahead of the generator
  reg signed [11:0] lead;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead <= 12'sd0;
    end else if (!tl_active || tl_load) begin
      lead <= 12'sd0;
    end else begin
      lead <= lead + $signed({11'd0, pf_adv}) - $signed({11'd0, gen_release});
    end
  end

  assign pf_late = (lead < 12'sd0) || ((lead == 12'sd0) && gen_off_nz);

  // OUTSTANDING SCATTER FRAMES
  reg [3:0] sc_outstanding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_outstanding <= 4'd0;
    end else begin
      sc_outstanding <= sc_outstanding + {3'd0, (bld_sc_valid && axs_sc_ready)} -
                        {3'd0, (axs_iq_valid && bld_iq_ready && axs_iq_last)};
    end
  end

  assign tl_drained = !bld_sc_valid && !bld_cr_valid && (sc_outstanding == 4'd0) && asm_cr_idle;

  // BEAT GENERATOR
  wire gen_ev_underrun;
  wire gen_ev_hf;

  cj_bld_gen #(
      .SLOT_W(SLOT_W)
  ) u_gen (
      .clk            (clk),
      .rst_n          (rst_n),
      .tl_active      (tl_active),
      .tl_load        (tl_load),
      .tl_hf          (tl_hf),
      .tl_hfn         (tl_hfn),
      .tl_go          (tl_go),
      .tl_run         (tl_run),
      .reg_act_bank   (reg_act_bank),
      .reg_cmt_busy   (reg_cmt_busy),
      .reg_cmt_hf     (reg_cmt_hf),
      .cfg_cwb_b0     (cfg_cwb_b0),
      .cfg_cwb_b1     (cfg_cwb_b1),
      .cfg_beat_b0    (cfg_beat_b0),
      .cfg_beat_b1    (cfg_beat_b1),
      .slot_ready     (slot_ready),
      .slot_tags      (slot_tags),
      .gen_ren        (gen_ren),
      .gen_raddr_even (gen_raddr_even),
      .gen_raddr_odd  (gen_raddr_odd),
      .gen_rdata_even (gen_rdata_even),
      .gen_rdata_odd  (gen_rdata_odd),
      .gen_release    (gen_release),
      .gen_release_tag(gen_release_tag),
      .gen_off_nz     (gen_off_nz),
      .fo_ready       (fo_ready),
      .fo_valid       (fo_valid),
      .fo_data        (fo_data),
      .fo_hfn         (fo_hfn),
      .fo_bf          (fo_bf),
      .fo_offset      (fo_offset),
      .bld_egr_hf     (bld_egr_hf),
      .bld_bank       (bld_bank),
      .gen_ev_underrun(gen_ev_underrun),
      .gen_ev_hf      (gen_ev_hf)
  );

  assign bld_run = tl_run;

  // The playout reader takes its origin from the start label, before the first read
  assign bld_org_valid = tl_load;
  assign bld_org_pos = {tl_hf, 8'd0};
  assign bld_ev = {gen_ev_hf, gen_ev_underrun};

endmodule
