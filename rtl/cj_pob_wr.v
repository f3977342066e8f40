// Playout ring writer: window decision and duplicate check ahead of the stream stage

module cj_pob_wr (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 10:0] cfg_d,
    input  wire [  8:0] cfg_nbf_b0,
    input  wire [  8:0] cfg_nbf_b1,
    input  wire         reg_act_bank,
    input  wire         reg_cmt_busy,
    input  wire [ 19:0] reg_cmt_hf,
    input  wire         stg_valid,
    input  wire [  5:0] stg_flow,
    input  wire [ 27:0] stg_pos,
    output wire         wr_stg_take,
    output wire         wr_stg_ren,
    output wire [  7:0] wr_stg_raddr,
    input  wire [ 63:0] stg_rdata,
    output wire         wr_stg_release,
    output wire         wr_cfg_bank,
    output wire [  4:0] wr_cfg_flow,
    input  wire [ 15:0] cfg_ring,
    input  wire [ 11:0] cfg_nc,
    input  wire         cfg_en,
    input  wire         cfg_same,
    output wire         cw_snap,
    input  wire         cw_drop,
    input  wire [  3:0] cw_code,
    input  wire [  7:0] cw_slot0,
    input  wire [  1:0] cw_lap0,
    input  wire [  7:0] cw_nbf,
    input  wire [  7:0] cw_vcount,
    input  wire [  7:0] cw_slots,
    input  wire [ 15:0] cw_ring,
    input  wire [ 15:0] cw_ring0,
    input  wire [ 15:0] cw_pitch,
    input  wire [  2:0] cw_seg,
    input  wire [ 15:0] cw_vlen,
    input  wire [ 27:0] rd_f,
    input  wire [  9:0] rd_sf,
    input  wire [  1:0] rd_lf,
    input  wire         rd_run,
    output wire         wr_vrd_ctl,
    output wire         wr_vrd_req,
    output wire [ 14:0] wr_vrd_addr,
    input  wire         wr_vrd_gnt,
    input  wire [  2:0] vrd_data,
    output wire         wr_vwr_ctl,
    output wire         wr_vwr_req,
    output wire [ 11:0] wr_vwr_addr,
    output wire [  2:0] wr_vwr_data,
    input  wire         wr_vwr_gnt,
    output wire [  3:0] wr_avw_req,
    output wire [ 51:0] wr_avw_addr,
    input  wire [  3:0] wr_avw_free,
    output wire [  1:0] wr_bank_req,
    output wire [  1:0] wr_bank_we,
    output wire [ 23:0] wr_bank_addr,
    output wire [127:0] wr_bank_wdata,
    input  wire [  1:0] wr_bank_gnt,
    input  wire [ 63:0] ram_rdata0,
    input  wire [ 63:0] ram_rdata1,
    output wire         wr_ev_valid,
    output wire [  5:0] wr_ev_flow,
    output wire [  3:0] wr_ev_code,
    input  wire         wr_ev_ready
);

  // Block-wide constants, most of them are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ST_W = 4;
  localparam [ST_W-1:0] S_IDLE = 4'd0;
  localparam [ST_W-1:0] S_D1 = 4'd1;
  localparam [ST_W-1:0] S_D2 = 4'd2;
  localparam [ST_W-1:0] S_D3 = 4'd3;
  localparam [ST_W-1:0] S_D4 = 4'd4;
  localparam [ST_W-1:0] S_D5 = 4'd5;
  localparam [ST_W-1:0] S_VRD = 4'd6;
  localparam [ST_W-1:0] S_VRES = 4'd7;
  localparam [ST_W-1:0] S_EVENT = 4'd8;
  localparam [ST_W-1:0] S_HAND = 4'd9;

  localparam [20:0] HF_MOD21 = {1'b0, CJ_HF_MOD};
  localparam [28:0] POS_NEG_HALF = 29'd0 - {1'b0, CJ_POS_HALF};  // -P/2 in 29 bits

  reg  [ST_W-1:0] wr_state;

  // PACKET DECISION
  reg  [     5:0] wr_flow;
  reg  [     9:0] wr_sf;
  reg  [     1:0] wr_lf;
  reg             wr_run;
  reg  [    28:0] wr_d_raw;
  reg  [    27:0] wr_d;
  reg  [    20:0] wr_hf_raw;
  reg  [    20:0] wr_hf;
  reg  [    28:0] wr_dist_raw;
  reg  [    27:0] wr_dist;
  reg             wr_new;  // packet at or after the activation label
  reg             wr_bank;
  reg  [     8:0] wr_nbf;
  reg  [    15:0] wr_ring;
  reg  [    15:0] wr_ring0;  // first run base, segment offset included
  reg  [    15:0] wr_nc;  // slot pitch in bits
  reg  [    15:0] wr_vlen;  // bits of one slot that must land before it is valid
  reg  [    10:0] wr_slots;
  reg  [     2:0] wr_seg;
  reg             wr_ctl;  // VSD or Ctrl_AxC packet
  reg  [    11:0] wr_slot_raw;
  reg  [     9:0] wr_slot0;
  reg  [     1:0] wr_lap0;
  reg  [     8:0] wr_vcount;  // slots that may become valid
  reg  [     3:0] wr_code;
  reg             wr_drop;
  reg             wr_quiet;  // dropped without an event
  reg             wr_inflight_hit;  // first slot among the slots of a packet still being written
  reg  [    27:0] wr_pos;
  reg  [    28:0] wr_live_raw;  // p - f at the validity read
  // A ring lies inside 64 KB, so products and lengths of a valid configuration fit 19 bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [    25:0] wr_prod;
  reg  [    20:0] wr_total;
  reg  [    10:0] wr_to_end;
  reg  [     8:0] wr_n0;
  reg  [    20:0] wr_len0;
  /* verilator lint_on UNUSEDSIGNAL */

  // PACKETS IN FLIGHT
  wire            run_busy;
  wire [     5:0] run_flow;
  wire [     2:0] run_seg;
  wire [     9:0] run_slot0;
  wire [     1:0] run_lap0;
  wire [     8:0] run_vcount;
  wire [    10:0] run_slots;
  wire            cl_busy;
  wire [     5:0] cl_flow;
  wire [     2:0] cl_seg;
  wire [     9:0] cl_slot0;
  wire [     1:0] cl_lap0;
  wire [     8:0] cl_vcount;
  wire [    10:0] cl_slots;
  wire            pk_take;

  // AxC slots are N_c bits long; the length of a control slot comes from the window
  wire [    15:0] s5_vlen = wr_ctl ? cw_vlen : wr_nc;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    24:0] wr_total_nx = wr_nbf * s5_vlen;  // 21 bits inside a 64 KB ring
  wire [    24:0] wr_len0_nx = wr_n0 * wr_vlen;
  /* verilator lint_on UNUSEDSIGNAL */
  assign cw_snap = wr_state == S_IDLE && stg_valid;
  assign wr_stg_take = cw_snap;

  // CONFIGURATION LOOKUP
  assign wr_cfg_bank = wr_bank;
  assign wr_cfg_flow = wr_flow[4:0];

  // SLOT COMPARE
  // A packet is a duplicate of one in flight when its first slot and lap are among the
  // slots that packet sets: after its first slot on its lap, or past the ring end on the next lap.
  function automatic covers;
    input [5:0] flow_a;
    input [2:0] seg_a;
    input [9:0] slot_a;
    input [1:0] lap_a;
    input [5:0] flow_b;
    input [2:0] seg_b;
    input [9:0] slot_b;
    input [1:0] lap_b;
    input [8:0] count_b;
    input [10:0] slots_b;
    reg [10:0] same_lap;
    reg [11:0] next_lap;
    begin
      same_lap = {1'b0, slot_a} - {1'b0, slot_b};
      next_lap = {2'b00, slot_a} + {1'b0, slots_b} - {2'b00, slot_b};
      covers = flow_a == flow_b && seg_a == seg_b &&
               ((lap_a == lap_b && slot_a >= slot_b && same_lap < {2'b00, count_b}) ||
                (lap_a == lap_b + 2'd1 && next_lap < {3'b000, count_b}));
    end
  endfunction

  wire cmp_run = run_busy && covers(
      wr_flow,
      wr_seg,
      wr_slot0,
      wr_lap0,
      run_flow,
      run_seg,
      run_slot0,
      run_lap0,
      run_vcount,
      run_slots
  );
  wire cmp_cl = cl_busy && covers(
      wr_flow, wr_seg, wr_slot0, wr_lap0, cl_flow, cl_seg, cl_slot0, cl_lap0, cl_vcount, cl_slots
  );

  // LATE AT THE VALIDITY READ
  // The reader can fetch the first position between the snapshot and the validity read and
  // clear the slot, so the window is tested again against f as it stood at the read.
  wire live_late = !wr_ctl && (wr_live_raw[28] ? wr_live_raw > POS_NEG_HALF :
                               (wr_live_raw == 29'd0 || wr_live_raw[27:0] > CJ_POS_HALF));

  // DECISION PIPELINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state        <= S_IDLE;
      wr_flow         <= 6'd0;
      wr_ctl          <= 1'b0;
      wr_sf           <= 10'd0;
      wr_lf           <= 2'd0;
      wr_run          <= 1'b0;
      wr_bank         <= 1'b0;
      wr_new          <= 1'b0;
      wr_code         <= 4'd0;
      wr_drop         <= 1'b0;
      wr_quiet        <= 1'b0;
      wr_inflight_hit <= 1'b0;
    end else begin
      case (wr_state)
        S_IDLE: begin
          if (stg_valid) begin
            wr_flow  <= stg_flow;
            wr_ctl   <= stg_flow[5] && stg_flow[4:1] == 4'd0;
            wr_sf    <= rd_sf;
            wr_lf    <= rd_lf;
            wr_run   <= rd_run;
            wr_state <= S_D1;
          end
        end
        S_D1: begin
          wr_state <= S_D2;
        end
        S_D2: begin
          wr_new   <= reg_cmt_busy && wr_hf < {1'b0, CJ_HF_HALF};
          wr_bank  <= (reg_cmt_busy && wr_hf < {1'b0, CJ_HF_HALF}) ? ~reg_act_bank : reg_act_bank;
          wr_state <= S_D3;
        end
        S_D3: begin
          // lookup data arrives in S_D4
          wr_state <= S_D4;
        end
        S_D4: begin
          wr_drop  <= 1'b1;
          wr_quiet <= wr_flow[5] && !wr_ctl;
          if (wr_ctl) begin
            wr_drop <= cw_drop;
            wr_code <= cw_code;
          end else if (wr_flow[5] || !cfg_en || cfg_nc == 12'd0 || !wr_run) begin
            wr_code <= CJ_FEV_EARLY;
          end else if (wr_d == 28'd0 || wr_d > CJ_POS_HALF) begin
            wr_code <= CJ_FEV_LATE;
          end else if (wr_d[27:11] != 17'd0 ||
                       {1'b0, wr_d[10:0]} + {3'd0, wr_nbf} > {1'b0, cfg_d}) begin
            wr_code <= CJ_FEV_EARLY;
          end else begin
            wr_drop <= 1'b0;
            wr_code <= CJ_FEV_DUP;
          end
          wr_state <= S_D5;
        end
        S_D5: begin
          if (wr_drop) begin
            wr_state <= wr_quiet ? S_HAND : S_EVENT;
          end else begin
            wr_state <= S_VRD;
          end
        end
        S_VRD: begin
          // the compare is taken in the cycle of the validity read
          if (wr_vrd_gnt) begin
            wr_inflight_hit <= cmp_run || cmp_cl;
            wr_state        <= S_VRES;
          end
        end
        S_VRES: begin
          if ((vrd_data[2] && vrd_data[1:0] == wr_lap0) || wr_inflight_hit) begin
            wr_drop  <= 1'b1;
            wr_state <= S_EVENT;
          end else if (live_late) begin
            wr_drop  <= 1'b1;
            wr_code  <= CJ_FEV_LATE;
            wr_state <= S_EVENT;
          end else begin
            wr_state <= S_HAND;
          end
        end
        S_EVENT: begin
          if (wr_ev_ready) begin
            wr_state <= S_HAND;
          end
        end
        S_HAND: begin
          if (pk_take) begin
            wr_state <= S_IDLE;
          end
        end
        default: begin
          wr_state <= S_IDLE;
        end
      endcase
    end
  end

  // Datapath registers of the decision, no reset needed
  always @(posedge clk) begin
    // S_IDLE: differences against the reader and the activation label
    if (wr_state == S_IDLE) begin
      wr_pos      <= stg_pos;
      wr_d_raw    <= {1'b0, stg_pos} - {1'b0, rd_f};
      wr_hf_raw   <= {1'b0, stg_pos[27:8]} - {1'b0, reg_cmt_hf};
      wr_dist_raw <= {1'b0, reg_cmt_hf, 8'd0} - {1'b0, stg_pos};
    end

    // S_D1: reduce modulo P
    if (wr_state == S_D1) begin
      wr_hf   <= wr_hf_raw[20] ? wr_hf_raw + HF_MOD21 : wr_hf_raw;
      wr_d    <= wr_d_raw[28] ? wr_d_raw[27:0] + CJ_POS_MOD : wr_d_raw[27:0];
      wr_dist <= wr_dist_raw[28] ? wr_dist_raw[27:0] + CJ_POS_MOD : wr_dist_raw[27:0];
    end

    // S_D3: bank known, lookup issued
    if (wr_state == S_D3) begin
      wr_nbf      <= wr_bank ? cfg_nbf_b1 : cfg_nbf_b0;
      wr_slot_raw <= {2'b00, wr_sf} + {1'b0, wr_d[10:0]};
    end

    // S_D4: configuration of the packet
    if (wr_state == S_D4 && wr_ctl) begin
      wr_ring   <= cw_ring;
      wr_ring0  <= cw_ring0;
      wr_nc     <= cw_pitch;
      wr_slots  <= {3'd0, cw_slots};
      wr_seg    <= cw_seg;
      wr_nbf    <= {1'b0, cw_nbf};
      wr_slot0  <= {2'd0, cw_slot0};
      wr_lap0   <= cw_lap0;
      wr_vcount <= {1'b0, cw_vcount};
    end else if (wr_state == S_D4) begin
      wr_ring  <= cfg_ring;
      wr_ring0 <= cfg_ring;
      wr_nc    <= {4'd0, cfg_nc};
      wr_slots <= cfg_d;
      wr_seg   <= 3'd0;
      if (wr_slot_raw >= {1'b0, cfg_d}) begin
        wr_slot0 <= wr_slot_raw[9:0] - cfg_d[9:0];
        wr_lap0  <= wr_lf + 2'd1;
      end else begin
        wr_slot0 <= wr_slot_raw[9:0];
        wr_lap0  <= wr_lf;
      end
      // An old-bank packet that reaches the activation label leaves its later slots invalid,
      // unless the new bank places them the same way
      if (reg_cmt_busy && !wr_new && !cfg_same && wr_dist[27:9] == 19'd0 && wr_dist[8:0] < wr_nbf) begin
        wr_vcount <= wr_dist[8:0];
      end else begin
        wr_vcount <= wr_nbf;
      end
    end

    // S_D5: ring geometry
    if (wr_state == S_D5) begin
      wr_vlen   <= s5_vlen;
      wr_prod   <= wr_slot0 * wr_nc;
      wr_total  <= wr_total_nx[20:0];
      wr_to_end <= wr_slots - {1'b0, wr_slot0};
    end

    // S_VRD: first run length
    if (wr_state == S_VRD) begin
      wr_n0 <= wr_to_end < {2'b00, wr_nbf} ? wr_to_end[8:0] : wr_nbf;
    end
    if (wr_state == S_VRD && wr_vrd_gnt) begin
      wr_live_raw <= {1'b0, wr_pos} - {1'b0, rd_f};
    end
    if (wr_state == S_VRES) begin
      wr_len0 <= wr_len0_nx[20:0];
    end
  end

  // DUPLICATE CHECK
  assign wr_vrd_ctl = wr_ctl;
  assign wr_vrd_req = wr_state == S_VRD;
  assign wr_vrd_addr = wr_ctl ? {3'd0, wr_flow[0], wr_seg, wr_slot0[7:0]} : {wr_flow[4:0], wr_slot0};

  // EVENTS
  assign wr_ev_valid = wr_state == S_EVENT;
  assign wr_ev_flow = wr_flow;
  assign wr_ev_code = wr_code;

  // STREAM AND CLOSE
  cj_pob_wr_run u_run (
      .clk           (clk),
      .rst_n         (rst_n),
      .pk_valid      (wr_state == S_HAND),
      .pk_take       (pk_take),
      .pk_drop       (wr_drop),
      .pk_flow       (wr_flow),
      .pk_ctl        (wr_ctl),
      .pk_seg        (wr_seg),
      .pk_nbf        (wr_nbf),
      .pk_ring       (wr_ring),
      .pk_ring0      (wr_ring0),
      .pk_nc         (wr_nc),
      .pk_vlen       (wr_vlen),
      .pk_slots      (wr_slots),
      .pk_slot0      (wr_slot0),
      .pk_lap0       (wr_lap0),
      .pk_vcount     (wr_vcount),
      .pk_prod       (wr_prod[18:0]),
      .pk_total      (wr_total),
      .pk_n0         (wr_n0),
      .pk_len0       (wr_len0),
      .wr_stg_ren    (wr_stg_ren),
      .wr_stg_raddr  (wr_stg_raddr),
      .stg_rdata     (stg_rdata),
      .wr_stg_release(wr_stg_release),
      .run_busy      (run_busy),
      .run_flow      (run_flow),
      .run_seg       (run_seg),
      .run_slot0     (run_slot0),
      .run_lap0      (run_lap0),
      .run_vcount    (run_vcount),
      .run_slots     (run_slots),
      .cl_busy       (cl_busy),
      .cl_flow       (cl_flow),
      .cl_seg        (cl_seg),
      .cl_slot0      (cl_slot0),
      .cl_lap0       (cl_lap0),
      .cl_vcount     (cl_vcount),
      .cl_slots      (cl_slots),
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
      .ram_rdata0    (ram_rdata0),
      .ram_rdata1    (ram_rdata1)
  );

endmodule
