// Playout AxC reader: position tracking, slot validity and read jobs

module cj_pob_rd (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [10:0] cfg_d,
    input  wire        rd_hold,
    input  wire        bld_org_valid,
    input  wire [27:0] bld_org_pos,
    input  wire        axs_rd_valid,
    output wire        pob_ax_ready,
    input  wire [ 4:0] axs_rd_flow,
    input  wire [27:0] axs_rd_pos,
    input  wire        axs_rd_bank,
    output wire        rd_cfg_bank,
    output wire [ 4:0] rd_cfg_flow,
    input  wire [15:0] cfg_ring,
    input  wire [11:0] cfg_nc,
    output wire        rd_vrd_en,
    output wire [14:0] rd_vrd_addr,
    input  wire [ 2:0] vrd_data,
    output wire        rd_vwr_en,
    output wire [14:0] rd_vwr_addr,
    output wire [27:0] rd_f,
    output wire [ 9:0] rd_sf,
    output wire [ 1:0] rd_lf,
    output wire        rd_run,
    output wire        rd_job_valid,
    input  wire        rd_job_pop,
    output wire [18:0] rd_job_bit,
    output wire [11:0] rd_job_nbits,
    output wire        rd_job_hit,
    input  wire        rd_job_done,
    output wire        rd_ev_valid,
    output wire [ 5:0] rd_ev_flow
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam QD = 4;  // read job queue
  localparam QW = 2;

  // POSITION STATE
  reg  [27:0] rd_f_q;  // furthest fetched position
  reg  [27:0] rd_f1_q;  // f + 1 modulo P
  reg  [ 9:0] rd_sf_q;
  reg  [ 1:0] rd_lf_q;
  reg         rd_run_q;
  reg  [ 3:0] rd_pend;  // requests accepted and not yet issued to the RAM

  // STAGE 0: request register
  reg         ra0_v;
  reg  [ 4:0] ra0_flow;
  reg  [27:0] ra0_pos;
  reg  [27:0] ra0_pos1;
  reg         ra0_bank;

  // STAGE 1: validity read, configuration
  reg         ra1_v;
  reg  [ 4:0] ra1_flow;
  reg  [ 9:0] ra1_slot;
  reg  [ 1:0] ra1_lap;

  // STAGE 2: hit, invalidate, bit address
  reg         ra2_v;
  reg  [ 4:0] ra2_flow;
  reg  [ 9:0] ra2_slot;
  reg  [ 1:0] ra2_lap;
  reg  [15:0] ra2_ring;
  reg  [11:0] ra2_nc;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [21:0] ra2_prod;  // fits 19 bits when the ring lies inside 64 KB
  /* verilator lint_on UNUSEDSIGNAL */

  // STAGE 3: job
  reg         ra3_v;
  reg  [18:0] ra3_bit;
  reg  [11:0] ra3_nc;
  reg         ra3_hit;

  // JOB QUEUE
  wire [31:0] q_head;
  wire [QW:0] q_cnt;
  wire        q_empty;

  wire        ra0_same;
  wire        ra0_next;
  wire        ra0_fire;
  wire        ra0_take;
  wire [ 2:0] ra_inflight;
  wire [ 9:0] sf_next;
  wire [27:0] pos1_in;

  // Slots advance by one; any other move restarts the ring two laps on so that old tags cannot match.
  assign ra0_same = rd_run_q && ra0_pos == rd_f_q;
  assign ra0_next = rd_run_q && ra0_pos == rd_f1_q;
  assign ra_inflight = {2'b00, ra1_v} + {2'b00, ra2_v} + {2'b00, ra3_v};
  assign ra0_fire    = ra0_v && (ra0_same || rd_pend == 4'd0) &&
                       ({1'b0, q_cnt} + {1'b0, ra_inflight}) < QD[3:0];
  assign ra0_take = !rd_hold && (!ra0_v || ra0_fire);
  assign pob_ax_ready = ra0_take;
  assign sf_next = {1'b0, rd_sf_q} == cfg_d - 11'd1 ? 10'd0 : rd_sf_q + 10'd1;
  assign pos1_in = axs_rd_pos == CJ_POS_MOD - 28'd1 ? 28'd0 : axs_rd_pos + 28'd1;

  wire [27:0] org_prev = (bld_org_pos == 28'd0) ? CJ_POS_MOD - 28'd1 : bld_org_pos - 28'd1;
  wire [ 9:0] org_slot = cfg_d[9:0] - 10'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra0_v    <= 1'b0;
      ra1_v    <= 1'b0;
      ra2_v    <= 1'b0;
      ra3_v    <= 1'b0;
      rd_f_q   <= 28'd0;
      rd_f1_q  <= 28'd1;
      rd_sf_q  <= 10'd0;
      rd_lf_q  <= 2'd0;
      rd_run_q <= 1'b0;
      rd_pend  <= 4'd0;
      ra1_slot <= 10'd0;
      ra1_lap  <= 2'd0;
    end else begin
      if (ra0_take) begin
        ra0_v <= axs_rd_valid;
      end else if (ra0_fire) begin
        ra0_v <= 1'b0;
      end
      ra1_v   <= ra0_fire;
      ra2_v   <= ra1_v;
      ra3_v   <= ra2_v;
      rd_pend <= rd_pend + {3'd0, ra0_fire} - {3'd0, rd_job_done};

      // A new origin puts f just before the first egress position, on the last
      // slot, one lap on; the first read then starts a second new lap
      if (bld_org_valid) begin
        rd_f_q   <= org_prev;
        rd_f1_q  <= bld_org_pos;
        rd_sf_q  <= org_slot;
        rd_lf_q  <= rd_lf_q + 2'd1;
        rd_run_q <= 1'b1;
      end else if (ra0_fire) begin
        rd_f_q   <= ra0_pos;
        rd_f1_q  <= ra0_pos1;
        rd_run_q <= 1'b1;
        if (ra0_same) begin
          ra1_slot <= rd_sf_q;
          ra1_lap  <= rd_lf_q;
        end else if (ra0_next) begin
          rd_sf_q  <= sf_next;
          ra1_slot <= sf_next;
          if (sf_next == 10'd0) begin
            rd_lf_q <= rd_lf_q + 2'd1;
            ra1_lap <= rd_lf_q + 2'd1;
          end else begin
            ra1_lap <= rd_lf_q;
          end
        end else begin
          rd_sf_q  <= 10'd0;
          rd_lf_q  <= rd_lf_q + 2'd2;
          ra1_slot <= 10'd0;
          ra1_lap  <= rd_lf_q + 2'd2;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ra0_take) begin
      ra0_flow <= axs_rd_flow;
      ra0_pos  <= axs_rd_pos;
      ra0_pos1 <= pos1_in;
      ra0_bank <= axs_rd_bank;
    end
    if (ra0_fire) begin
      ra1_flow <= ra0_flow;
    end
    ra2_flow <= ra1_flow;
    ra2_slot <= ra1_slot;
    ra2_lap  <= ra1_lap;
    ra2_ring <= cfg_ring;
    ra2_nc   <= cfg_nc;
    ra2_prod <= ra1_slot * cfg_nc;
    ra3_bit  <= {ra2_ring, 3'd0} + ra2_prod[18:0];
    ra3_nc   <= ra2_nc;
    ra3_hit  <= vrd_data[2] && vrd_data[1:0] == ra2_lap;
  end

  // The configuration lookup is registered, so it is addressed from stage 0
  assign rd_cfg_bank = ra0_bank;
  assign rd_cfg_flow = ra0_flow;

  // VALIDITY
  assign rd_vrd_en   = ra1_v;
  assign rd_vrd_addr = {ra1_flow, ra1_slot};
  assign rd_vwr_en   = ra2_v;
  assign rd_vwr_addr = {ra2_flow, ra2_slot};

  // LOST EVENT
  assign rd_ev_valid = ra2_v && !(vrd_data[2] && vrd_data[1:0] == ra2_lap);
  assign rd_ev_flow  = {1'b0, ra2_flow};

  // JOB QUEUE
  // Never full on a push: a request only fires while queue and pipeline have room
  cj_fifo #(
      .DW(32),
      .AW(QW)
  ) u_job_q (
      .clk  (clk),
      .rst_n(rst_n),
      .clr  (1'b0),
      .push (ra3_v),
      .din  ({ra3_bit, ra3_nc, ra3_hit}),
      .pop  (rd_job_pop),
      .dout (q_head),
      .empty(q_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .full (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count(q_cnt)
  );

  assign rd_job_valid = !q_empty;
  assign rd_job_bit = q_head[31:13];
  assign rd_job_nbits = q_head[12:1];
  assign rd_job_hit = q_head[0];

  // PUBLISHED POSITION
  assign rd_f = rd_f_q;
  assign rd_sf = rd_sf_q;
  assign rd_lf = rd_lf_q;
  assign rd_run = rd_run_q;

endmodule
