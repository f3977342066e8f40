// Playout control window: acceptance, slot and ring geometry of a VSD or Ctrl_AxC packet

module cj_pob_cwin (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cw_snap,
    input  wire        stg_ctl_flow,
    input  wire [19:0] stg_hf,
    input  wire [ 7:0] stg_seg,
    input  wire        reg_act_bank,
    input  wire        reg_cmt_busy,
    input  wire [19:0] reg_cmt_hf,
    input  wire [ 1:0] ct_same,
    input  wire [ 3:0] ct_en,
    input  wire [63:0] ct_ring,
    input  wire [31:0] ct_khf,
    input  wire [43:0] ct_seg,
    input  wire [51:0] ct_vbytes,
    input  wire [31:0] ct_ring_hf,
    input  wire [39:0] crd_fc,
    input  wire [15:0] crd_sf,
    input  wire [ 3:0] crd_lf,
    input  wire [ 1:0] crd_run,
    output wire        cw_drop,
    output wire [ 3:0] cw_code,
    output wire [ 7:0] cw_slot0,
    output wire [ 1:0] cw_lap0,
    output wire [ 7:0] cw_nbf,
    output wire [ 7:0] cw_vcount,
    output wire [ 7:0] cw_slots,
    output wire [15:0] cw_ring,
    output wire [15:0] cw_ring0,
    output wire [15:0] cw_pitch,
    output wire [ 2:0] cw_seg,
    output wire [15:0] cw_vlen
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [12:0] SEG_V_MIN = 13'd1501;  // V above one packet payload is cut into segments
  localparam [20:0] HF_MOD21 = {1'b0, CJ_HF_MOD};

  // S1: SNAPSHOT
  reg        s1_flow;
  reg [ 7:0] s1_seg;
  reg [ 7:0] s1_sf;
  reg [ 1:0] s1_lf;
  reg        s1_run;
  reg [20:0] s1_d_raw;
  reg [20:0] s1_b_raw;
  reg [20:0] s1_dist_raw;

  always @(posedge clk) begin
    if (cw_snap) begin
      s1_flow     <= stg_ctl_flow;
      s1_seg      <= stg_seg;
      s1_sf       <= crd_sf[8*stg_ctl_flow+:8];
      s1_lf       <= crd_lf[2*stg_ctl_flow+:2];
      s1_run      <= crd_run[stg_ctl_flow];
      s1_d_raw    <= {1'b0, stg_hf} - {1'b0, crd_fc[20*stg_ctl_flow+:20]};
      s1_b_raw    <= {1'b0, stg_hf} - {1'b0, reg_cmt_hf};
      s1_dist_raw <= {1'b0, reg_cmt_hf} - {1'b0, stg_hf};
    end
  end

  // S2: MODULAR DIFFERENCES
  reg         s2_flow;
  reg  [ 7:0] s2_seg;
  reg  [ 7:0] s2_sf;
  reg  [ 1:0] s2_lf;
  reg         s2_run;
  reg  [19:0] s2_d;
  reg  [19:0] s2_b;
  reg  [19:0] s2_dist;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [20:0] s1_d_mod = s1_d_raw[20] ? s1_d_raw + HF_MOD21 : s1_d_raw;
  wire [20:0] s1_b_mod = s1_b_raw[20] ? s1_b_raw + HF_MOD21 : s1_b_raw;
  wire [20:0] s1_dist_mod = s1_dist_raw[20] ? s1_dist_raw + HF_MOD21 : s1_dist_raw;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    s2_flow <= s1_flow;
    s2_seg  <= s1_seg;
    s2_sf   <= s1_sf;
    s2_lf   <= s1_lf;
    s2_run  <= s1_run;
    s2_d    <= s1_d_mod[19:0];
    s2_b    <= s1_b_mod[19:0];
    s2_dist <= s1_dist_mod[19:0];
  end

  // S3: BANK AND CONFIGURATION
  reg         s3_new;
  reg  [ 7:0] s3_seg;
  reg  [ 1:0] s3_lf;
  reg         s3_run;
  reg  [19:0] s3_d;
  reg  [19:0] s3_dist;
  reg  [ 9:0] s3_slot_raw;
  reg         s3_en;
  reg  [15:0] s3_ring;
  reg  [ 7:0] s3_khf;
  reg  [10:0] s3_segb;
  reg  [12:0] s3_v;
  reg  [ 7:0] s3_rh;
  reg         s3_same;  // flow and L agree in both banks

  wire        s2_new = reg_cmt_busy && s2_b < CJ_HF_HALF;
  wire [ 1:0] s2_ent = {s2_new ? ~reg_act_bank : reg_act_bank, s2_flow};

  always @(posedge clk) begin
    s3_new      <= s2_new;
    s3_seg      <= s2_seg;
    s3_lf       <= s2_lf;
    s3_run      <= s2_run;
    s3_d        <= s2_d;
    s3_dist     <= s2_dist;
    s3_slot_raw <= {2'b00, s2_sf} + {1'b0, s2_d[8:0]};
    s3_en       <= ct_en[s2_ent];
    s3_ring     <= ct_ring[16*s2_ent+:16];
    s3_khf      <= ct_khf[8*s2_ent+:8];
    s3_segb     <= ct_seg[11*s2_ent+:11];
    s3_v        <= ct_vbytes[13*s2_ent+:13];
    s3_rh       <= ct_ring_hf[8*s2_ent+:8];
    s3_same     <= ct_same[s2_flow];
  end

  // S4: DECISION
  reg s4_drop;
  reg [3:0] s4_code;
  reg [7:0] s4_slot0;
  reg [1:0] s4_lap0;
  reg [7:0] s4_kef;
  reg [7:0] s4_vcount;
  reg [7:0] s4_rh;
  reg [15:0] s4_ring;
  reg [13:0] s4_segoff;
  reg [2:0] s4_seg;
  reg [12:0] s4_v;
  reg [10:0] s4_segb;
  reg s4_segm;

  wire s3_segm = s3_v >= SEG_V_MIN;
  wire [7:0] s3_kef = s3_segm ? 8'd1 : s3_khf;
  wire [13:0] s3_segoff = (s3_seg[0] ? {3'd0, s3_segb} : 14'd0) +
                          (s3_seg[1] ? {2'd0, s3_segb, 1'b0} : 14'd0) +
                          (s3_seg[2] ? {1'd0, s3_segb, 2'b0} : 14'd0);
  wire s3_seg_bad = s3_segm ? (s3_seg[7:3] != 5'd0 || s3_segoff >= {1'b0, s3_v}) : s3_seg != 8'd0;
  wire s3_off = !s3_en || s3_v == 13'd0 || s3_rh == 8'd0 || s3_kef == 8'd0 || s3_seg_bad;
  wire s3_late = s3_d == 20'd0 || s3_d >= CJ_HF_HALF;
  wire s3_early = !s3_run || s3_d[19:9] != 11'd0 || {1'b0, s3_d[8:0]} + {2'b00, s3_kef} > {2'b00, s3_rh};
  wire s3_cut = reg_cmt_busy && !s3_new && !s3_same && s3_dist[19:8] == 12'd0 && s3_dist[7:0] < s3_kef;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_drop <= 1'b1;
      s4_code <= CJ_FEV_EARLY;
    end else begin
      s4_drop <= s3_off || s3_late || s3_early;
      if (s3_off) begin
        s4_code <= CJ_FEV_EARLY;
      end else if (s3_late) begin
        s4_code <= CJ_FEV_LATE;
      end else if (s3_early) begin
        s4_code <= CJ_FEV_EARLY;
      end else begin
        s4_code <= CJ_FEV_DUP;
      end
    end
  end

  always @(posedge clk) begin
    if (s3_slot_raw >= {2'b00, s3_rh}) begin
      s4_slot0 <= s3_slot_raw[7:0] - s3_rh;
      s4_lap0  <= s3_lf + 2'd1;
    end else begin
      s4_slot0 <= s3_slot_raw[7:0];
      s4_lap0  <= s3_lf;
    end
    // An old-bank packet that reaches the activation hyperframe leaves its later slots invalid,
    // unless its flow and the lag are the same in both banks
    s4_vcount <= s3_cut ? s3_dist[7:0] : s3_kef;
    s4_kef    <= s3_kef;
    s4_rh     <= s3_rh;
    s4_ring   <= s3_ring;
    s4_segoff <= s3_segm ? s3_segoff : 14'd0;
    s4_seg    <= s3_segm ? s3_seg[2:0] : 3'd0;
    s4_v      <= s3_v;
    s4_segb   <= s3_segb;
    s4_segm   <= s3_segm;
  end

  // S5: BYTES OF THE SLOT
  reg  [15:0] s5_vlen;
  wire [13:0] s4_rest = {1'b0, s4_v} - s4_segoff;

  always @(posedge clk) begin
    if (!s4_segm) begin
      s5_vlen <= {s4_v, 3'd0};
    end else if (s4_rest < {3'd0, s4_segb}) begin
      s5_vlen <= {s4_rest[12:0], 3'd0};
    end else begin
      s5_vlen <= {2'd0, s4_segb, 3'd0};
    end
  end

  // OUTPUTS
  assign cw_drop   = s4_drop;
  assign cw_code   = s4_code;
  assign cw_slot0  = s4_slot0;
  assign cw_lap0   = s4_lap0;
  assign cw_nbf    = s4_kef;
  assign cw_vcount = s4_vcount;
  assign cw_slots  = s4_rh;
  assign cw_ring   = s4_ring;
  assign cw_ring0  = s4_ring + {2'd0, s4_segoff};
  assign cw_pitch  = {s4_v, 3'd0};
  assign cw_seg    = s4_seg;
  assign cw_vlen   = s5_vlen;

endmodule
