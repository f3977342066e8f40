// Playout control reader: VSD and Ctrl_AxC hyperframe slots, segment validity and read jobs

module cj_pob_crd (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        crd_hold,
    input  wire [ 7:0] cfg_lag,
    input  wire        bld_org_valid,
    input  wire [19:0] bld_org_hf,
    input  wire        bld_cr_valid,
    output wire        pob_cr_ready,
    input  wire        bld_cr_ctrl,
    input  wire [19:0] bld_cr_hf,
    input  wire [12:0] bld_cr_boff,
    input  wire [ 4:0] bld_cr_nbytes,
    input  wire        bld_cr_bank,
    input  wire        act_bank,
    input  wire [ 3:0] ct_en,
    input  wire [63:0] ct_ring,
    input  wire [43:0] ct_seg,
    input  wire [51:0] ct_vbytes,
    input  wire [31:0] ct_ring_hf,
    output wire [39:0] crd_fc,
    output wire [15:0] crd_sf,
    output wire [ 3:0] crd_lf,
    output wire [ 1:0] crd_run,
    output wire        crd_job_valid,
    input  wire        crd_job_pop,
    output wire [18:0] crd_job_bit,
    output wire [11:0] crd_job_nbits,
    output wire        crd_job_hit,
    input  wire        crd_job_done,
    input  wire        clr_busy,
    input  wire [10:0] clr_addr,
    input  wire        wr_cv_rd_req,
    input  wire [11:0] wr_cv_rd_addr,
    output wire        wr_cv_rd_gnt,
    output wire [ 2:0] cv_rdata,
    input  wire        wr_cv_wr_req,
    input  wire [11:0] wr_cv_wr_addr,
    input  wire [ 2:0] wr_cv_wr_data,
    output wire        wr_cv_wr_gnt,
    output wire        crd_ev_valid,
    output wire        crd_ev_flow
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam QD = 4;  // read job queue
  localparam QW = 2;
  localparam CV_AW = 11;  // {flow, segment pair, slot}
  localparam [20:0] HF_MOD21 = {1'b0, CJ_HF_MOD};

  // WINDOW STATE PER FLOW
  reg [19:0] fc_q[0:1];  // furthest fetched hyperframe
  reg [19:0] fc1_q[0:1];  // fc + 1 modulo 614400
  reg [7:0] sf_q[0:1];
  reg [1:0] lf_q[0:1];
  reg [1:0] run_q;
  reg [1:0] lost_q;  // LOST already counted for hyperframe fc
  reg [3:0] pend;  // requests fired and not yet read from the RAM

  // ORIGIN
  reg [2:0] org_v;
  reg [20:0] org_raw;
  reg [19:0] org_hf;
  reg [7:0] org_rh0;
  reg [7:0] org_rh1;

  // STAGE 0: request register
  reg c0_v;
  reg c0_flow;
  reg [19:0] c0_hf;
  reg [19:0] c0_hf1;
  reg [12:0] c0_boff;
  reg [4:0] c0_nbytes;
  reg c0_en;
  reg [15:0] c0_ring;
  reg [10:0] c0_segb;
  reg [12:0] c0_v_bytes;
  reg [7:0] c0_rh;

  // STAGE 1: slot known
  reg c1_v;
  reg c1_flow;
  reg [7:0] c1_slot;
  reg [1:0] c1_lap;
  reg [12:0] c1_boff;
  reg [13:0] c1_end;
  reg [4:0] c1_nbytes;
  reg c1_en;
  reg [15:0] c1_ring;
  reg [10:0] c1_segb;
  reg [12:0] c1_v_bytes;

  // STAGE 2: segment bounds and slot offset
  reg c2_v;
  reg c2_flow;
  reg [7:0] c2_slot;
  reg [1:0] c2_lap;
  reg [12:0] c2_boff;
  reg [13:0] c2_end;
  reg [4:0] c2_nbytes;
  reg c2_ok;
  reg c2_segm;
  reg [13:0] c2_bound[1:7];
  reg [15:0] c2_base;
  reg [15:0] c2_prod;
  reg [12:0] c2_v_bytes;

  // STAGE 3: segments, validity read
  reg c3_v;
  reg c3_flow;
  reg [7:0] c3_slot;
  reg [1:0] c3_lap;
  reg [4:0] c3_nbytes;
  reg c3_ok;
  reg [6:0] c3_first_ge;
  reg [6:0] c3_last_ge;
  reg c3_seg_end;
  reg [15:0] c3_byte;

  // STAGE 4: hit, invalidate, LOST
  wire c4_hit;
  reg c4_v;
  reg c4_flow;
  reg [1:0] c4_lap;
  reg [4:0] c4_nbytes;
  reg c4_ok;
  reg [2:0] c4_seg_first;
  reg [2:0] c4_seg_last;
  reg c4_seg_end;
  reg [15:0] c4_byte;
  reg [CV_AW-1:0] c4_addr_first;
  reg [CV_AW-1:0] c4_addr_last;

  // JOB QUEUE
  wire [31:0] q_head;
  wire [QW:0] q_cnt;
  wire q_empty;

  // EVENT REGISTER
  reg ev_valid_q;
  reg ev_flow_q;

  // STAGE 0
  wire [1:0] in_ent = {bld_cr_bank, bld_cr_ctrl};
  wire c0_same = run_q[c0_flow] && c0_hf == fc_q[c0_flow];
  wire c0_next = run_q[c0_flow] && c0_hf == fc1_q[c0_flow];
  wire [2:0] c_inflight = {2'b00, c1_v} + {2'b00, c2_v} + {2'b00, c3_v} + {2'b00, c4_v};
  wire c0_fire;
  wire c0_take;
  wire [8:0] sf_inc = {1'b0, sf_q[c0_flow]} + 9'd1;
  wire sf_wrap = sf_inc >= {1'b0, c0_rh};

  // A new hyperframe waits until every earlier request has read the RAM, so
  // the writer cannot reuse the slot of the old fc under a queued read.
  assign c0_fire = c0_v && org_v == 3'd0 && (c0_same || pend == 4'd0) &&
                   ({1'b0, q_cnt} + {1'b0, c_inflight}) < QD[3:0];
  assign c0_take = !crd_hold && (!c0_v || c0_fire);
  assign pob_cr_ready = c0_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c0_v <= 1'b0;
    end else if (c0_take) begin
      c0_v <= bld_cr_valid;
    end else if (c0_fire) begin
      c0_v <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (c0_take) begin
      c0_flow    <= bld_cr_ctrl;
      c0_hf      <= bld_cr_hf;
      c0_hf1     <= bld_cr_hf == CJ_HF_MOD - 20'd1 ? 20'd0 : bld_cr_hf + 20'd1;
      c0_boff    <= bld_cr_boff;
      c0_nbytes  <= bld_cr_nbytes;
      c0_en      <= ct_en[in_ent];
      c0_ring    <= ct_ring[16*in_ent+:16];
      c0_segb    <= ct_seg[11*in_ent+:11];
      c0_v_bytes <= ct_vbytes[13*in_ent+:13];
      c0_rh      <= ct_ring_hf[8*in_ent+:8];
    end
  end

  // ORIGIN AND POSITION UPDATE
  // The origin puts fc L + 1 hyperframes before the first egress hyperframe,
  // on the last slot, one lap on; the first read then opens slot 0.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [20:0] org_mod = org_raw[20] ? org_raw + HF_MOD21 : org_raw;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [19:0] org_prev = org_hf == 20'd0 ? CJ_HF_MOD - 20'd1 : org_hf - 20'd1;

  always @(posedge clk) begin
    if (bld_org_valid) begin
      org_raw <= {1'b0, bld_org_hf} - {13'd0, cfg_lag};
      org_rh0 <= ct_ring_hf[8*{act_bank, 1'b0}+:8];
      org_rh1 <= ct_ring_hf[8*{act_bank, 1'b1}+:8];
    end
    if (org_v[0]) begin
      org_hf <= org_mod[19:0];
    end
  end

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      org_v   <= 3'd0;
      run_q   <= 2'b00;
      lost_q  <= 2'b00;
      pend    <= 4'd0;
      c1_slot <= 8'd0;
      c1_lap  <= 2'd0;
      for (i = 0; i < 2; i = i + 1) begin
        fc_q[i]  <= 20'd0;
        fc1_q[i] <= 20'd1;
        sf_q[i]  <= 8'd0;
        lf_q[i]  <= 2'd0;
      end
    end else begin
      org_v <= {org_v[1:0], bld_org_valid};
      pend  <= pend + {3'd0, c0_fire} - {3'd0, crd_job_done};

      if (org_v[1]) begin
        run_q    <= 2'b11;
        lost_q   <= 2'b00;
        fc_q[0]  <= org_prev;
        fc_q[1]  <= org_prev;
        fc1_q[0] <= org_hf;
        fc1_q[1] <= org_hf;
        sf_q[0]  <= org_rh0 - 8'd1;
        sf_q[1]  <= org_rh1 - 8'd1;
        lf_q[0]  <= lf_q[0] + 2'd1;
        lf_q[1]  <= lf_q[1] + 2'd1;
      end else if (c0_fire) begin
        fc_q[c0_flow]  <= c0_hf;
        fc1_q[c0_flow] <= c0_hf1;
        run_q[c0_flow] <= 1'b1;
        if (c0_same) begin
          c1_slot <= sf_q[c0_flow];
          c1_lap  <= lf_q[c0_flow];
        end else if (c0_next) begin
          lost_q[c0_flow] <= 1'b0;
          if (sf_wrap) begin
            sf_q[c0_flow] <= 8'd0;
            lf_q[c0_flow] <= lf_q[c0_flow] + 2'd1;
            c1_slot       <= 8'd0;
            c1_lap        <= lf_q[c0_flow] + 2'd1;
          end else begin
            sf_q[c0_flow] <= sf_inc[7:0];
            c1_slot       <= sf_inc[7:0];
            c1_lap        <= lf_q[c0_flow];
          end
        end else begin
          // Any other move restarts the ring two laps on so that old tags cannot match
          lost_q[c0_flow] <= 1'b0;
          sf_q[c0_flow]   <= 8'd0;
          lf_q[c0_flow]   <= lf_q[c0_flow] + 2'd2;
          c1_slot         <= 8'd0;
          c1_lap          <= lf_q[c0_flow] + 2'd2;
        end
      end

      if (c4_v && c4_ok && !c4_hit) begin
        lost_q[c4_flow] <= 1'b1;
      end
    end
  end

  // STAGE 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_v <= 1'b0;
      c2_v <= 1'b0;
      c3_v <= 1'b0;
      c4_v <= 1'b0;
    end else begin
      c1_v <= c0_fire;
      c2_v <= c1_v;
      c3_v <= c2_v;
      c4_v <= c3_v;
    end
  end

  always @(posedge clk) begin
    if (c0_fire) begin
      c1_flow    <= c0_flow;
      c1_boff    <= c0_boff;
      c1_end     <= {1'b0, c0_boff} + {9'd0, c0_nbytes};
      c1_nbytes  <= c0_nbytes;
      c1_en      <= c0_en;
      c1_ring    <= c0_ring;
      c1_segb    <= c0_segb;
      c1_v_bytes <= c0_v_bytes;
    end
  end

  // STAGE 2
  /* verilator lint_off UNUSEDSIGNAL */
  wire [20:0] c1_prod = c1_slot * c1_v_bytes;  // a ring lies inside 64 KB
  /* verilator lint_on UNUSEDSIGNAL */
  wire [13:0] c1_seg1 = {3'd0, c1_segb};
  wire [13:0] c1_seg2 = {2'd0, c1_segb, 1'b0};
  wire [13:0] c1_seg4 = {1'd0, c1_segb, 2'b0};

  always @(posedge clk) begin
    c2_flow <= c1_flow;
    c2_slot <= c1_slot;
    c2_lap <= c1_lap;
    c2_boff <= c1_boff;
    c2_end <= c1_end;
    c2_nbytes <= c1_nbytes;
    c2_ok <= c1_en && c1_v_bytes != 13'd0 && c1_nbytes != 5'd0 && c1_end <= {1'b0, c1_v_bytes};
    c2_segm <= c1_v_bytes > 13'd1500 && c1_segb != 11'd0;
    c2_bound[1] <= c1_seg1;
    c2_bound[2] <= c1_seg2;
    c2_bound[3] <= c1_seg2 + c1_seg1;
    c2_bound[4] <= c1_seg4;
    c2_bound[5] <= c1_seg4 + c1_seg1;
    c2_bound[6] <= c1_seg4 + c1_seg2;
    c2_bound[7] <= {c1_segb, 3'd0} - c1_seg1;
    c2_base <= c1_ring + {3'd0, c1_boff};
    c2_prod <= c1_prod[15:0];
    c2_v_bytes <= c1_v_bytes;
  end

  // STAGE 3
  reg     [6:0] c2_first_ge;
  reg     [6:0] c2_last_ge;
  reg           c2_bound_end;
  integer       k;

  always @(*) begin
    c2_bound_end = c2_end == {1'b0, c2_v_bytes};
    for (k = 1; k < 8; k = k + 1) begin
      c2_first_ge[k-1] = c2_segm && {1'b0, c2_boff} >= c2_bound[k];
      c2_last_ge[k-1]  = c2_segm && c2_end > c2_bound[k];
      c2_bound_end     = c2_bound_end || (c2_segm && c2_end == c2_bound[k]);
    end
  end

  always @(posedge clk) begin
    c3_flow     <= c2_flow;
    c3_slot     <= c2_slot;
    c3_lap      <= c2_lap;
    c3_nbytes   <= c2_nbytes;
    c3_ok       <= c2_ok;
    c3_first_ge <= c2_first_ge;
    c3_last_ge  <= c2_last_ge;
    c3_seg_end  <= c2_bound_end;
    c3_byte     <= c2_base + c2_prod;
  end

  // Segment index from the thermometer of bounds passed
  function [2:0] therm_index;
    input [6:0] therm;
    begin
      therm_index = {2'd0, therm[0]} + {2'd0, therm[1]} + {2'd0, therm[2]} + {2'd0, therm[3]} +
                    {2'd0, therm[4]} + {2'd0, therm[5]} + {2'd0, therm[6]};
    end
  endfunction

  wire [2:0] c3_seg_first = therm_index(c3_first_ge);
  wire [2:0] c3_seg_last = therm_index(c3_last_ge);

  // Even and odd segments sit in separate RAMs, so both segments of a request
  // that crosses a boundary are read in one cycle.
  wire [1:0] c3_pair_even = c3_seg_first[0] ? c3_seg_last[2:1] : c3_seg_first[2:1];
  wire [1:0] c3_pair_odd = c3_seg_first[0] ? c3_seg_first[2:1] : c3_seg_last[2:1];
  wire [CV_AW-1:0] c3_addr_even = {c3_flow, c3_pair_even, c3_slot};
  wire [CV_AW-1:0] c3_addr_odd = {c3_flow, c3_pair_odd, c3_slot};

  always @(posedge clk) begin
    c4_flow       <= c3_flow;
    c4_lap        <= c3_lap;
    c4_nbytes     <= c3_nbytes;
    c4_ok         <= c3_ok;
    c4_seg_first  <= c3_seg_first;
    c4_seg_last   <= c3_seg_last;
    c4_seg_end    <= c3_seg_end;
    c4_byte       <= c3_byte;
    c4_addr_first <= {c3_flow, c3_seg_first[2:1], c3_slot};
    c4_addr_last  <= {c3_flow, c3_seg_last[2:1], c3_slot};
  end

  // STAGE 4
  wire [2:0] cv_rd_data[0:1];
  wire [2:0] c4_ent_first = cv_rd_data[c4_seg_first[0]];
  wire [2:0] c4_ent_last = cv_rd_data[c4_seg_last[0]];
  assign c4_hit = c4_ok && c4_ent_first[2] && c4_ent_first[1:0] == c4_lap &&
                      c4_ent_last[2] && c4_ent_last[1:0] == c4_lap;

  // A segment is emptied once its last byte is read, hit or miss, which also
  // clears a validity set late by a writer working from an old snapshot.
  wire             c4_clr_first = c4_v && c4_ok && c4_seg_first != c4_seg_last;
  wire             c4_clr_last = c4_v && c4_ok && c4_seg_end;
  wire [      1:0] c4_clr;
  wire [CV_AW-1:0] c4_clr_addr                                                 [0:1];

  assign c4_clr[0] = (c4_clr_first && !c4_seg_first[0]) || (c4_clr_last && !c4_seg_last[0]);
  assign c4_clr[1] = (c4_clr_first && c4_seg_first[0]) || (c4_clr_last && c4_seg_last[0]);
  assign c4_clr_addr[0] = c4_seg_first[0] ? c4_addr_last : c4_addr_first;
  assign c4_clr_addr[1] = c4_seg_first[0] ? c4_addr_first : c4_addr_last;

  // SEGMENT VALIDITY RAMS
  // Reset sweep, reader and writer in that order on each port.
  reg wr_cv_rd_par;
  wire wr_cv_rd_p = wr_cv_rd_addr[8];
  wire wr_cv_wr_p = wr_cv_wr_addr[8];
  wire [CV_AW-1:0] wr_cv_rd_a = {wr_cv_rd_addr[11:9], wr_cv_rd_addr[7:0]};
  wire [CV_AW-1:0] wr_cv_wr_a = {wr_cv_wr_addr[11:9], wr_cv_wr_addr[7:0]};

  assign wr_cv_rd_gnt = !c3_v;
  assign wr_cv_wr_gnt = !clr_busy && !c4_clr[wr_cv_wr_p];

  always @(posedge clk) begin
    wr_cv_rd_par <= wr_cv_rd_p;
  end

  assign cv_rdata = cv_rd_data[wr_cv_rd_par];

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_cv
      wire wr_wen = wr_cv_wr_req && wr_cv_wr_gnt && wr_cv_wr_p == p;

      cj_ram_dp #(
          .DW(3),
          .AW(CV_AW)
      ) u_cv_ram (
          .clk  (clk),
          .wen  (clr_busy || c4_clr[p] || wr_wen),
          .waddr(clr_busy ? clr_addr : (c4_clr[p] ? c4_clr_addr[p] : wr_cv_wr_a)),
          .wdata((clr_busy || c4_clr[p]) ? 3'b000 : wr_cv_wr_data),
          .ren  (c3_v || (wr_cv_rd_req && wr_cv_rd_p == p)),
          .raddr(c3_v ? (p == 0 ? c3_addr_even : c3_addr_odd) : wr_cv_rd_a),
          .rdata(cv_rd_data[p])
      );
    end
  endgenerate

  // JOB QUEUE
  // Never full on a push: a request only fires while queue and pipeline have room
  cj_fifo #(
      .DW(32),
      .AW(QW)
  ) u_job_q (
      .clk  (clk),
      .rst_n(rst_n),
      .clr  (1'b0),
      .push (c4_v),
      .din  ({c4_byte, 3'd0, 4'd0, c4_nbytes, 3'd0, c4_hit}),
      .pop  (crd_job_pop),
      .dout (q_head),
      .empty(q_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .full (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count(q_cnt)
  );

  assign crd_job_valid = !q_empty;
  assign crd_job_bit   = q_head[31:13];
  assign crd_job_nbits = q_head[12:1];
  assign crd_job_hit   = q_head[0];

  // LOST EVENTS
  // Counted once per flow and hyperframe, at the first request that misses.
  wire ev_push = c4_v && c4_ok && !c4_hit && !lost_q[c4_flow];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= 1'b0;
    end else begin
      ev_valid_q <= ev_push;
    end
  end

  always @(posedge clk) begin
    if (ev_push) begin
      ev_flow_q <= c4_flow;
    end
  end

  assign crd_ev_valid = ev_valid_q;
  assign crd_ev_flow = ev_flow_q;

  // PUBLISHED WINDOW
  assign crd_fc = {fc_q[1], fc_q[0]};
  assign crd_sf = {sf_q[1], sf_q[0]};
  assign crd_lf = {lf_q[1], lf_q[0]};
  assign crd_run = run_q;

endmodule
