// Egress scheduler with flow queues, token buckets, guard band, failover and two port engines.

module cj_sch (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [4095:0] reg_lcfg_b0,
    input  wire [4095:0] reg_lcfg_b1,
    // Only the port, shed and basic frame words of the global vector are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 255:0] reg_gcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire          reg_tbl_we,
    input  wire [   1:0] reg_tbl_link,
    input  wire [  11:0] reg_tbl_addr,
    input  wire [  31:0] reg_tbl_wdata,
    input  wire          reg_tbl_bank,
    input  wire [   3:0] trk_bank,
    input  wire [   3:0] pkt_desc_valid,
    output wire [   3:0] sch_desc_ready,
    input  wire [  23:0] pkt_desc_flow,
    input  wire [  31:0] pkt_desc_page,
    input  wire [  43:0] pkt_desc_len,
    input  wire [   3:0] pkt_desc_fcs,
    input  wire [  35:0] axg_next_close,
    output wire [   3:0] sch_shed,
    output wire [   3:0] sch_shed_drop,
    output wire [   7:0] sch_rd_req,
    output wire [  95:0] sch_rd_addr,
    input  wire [   7:0] pkt_rd_gnt,
    input  wire [   7:0] pkt_rd_valid,
    input  wire [ 511:0] pkt_rd_data,
    input  wire [  31:0] pkt_rd_next,
    output wire [   7:0] sch_free_valid,
    output wire [  63:0] sch_free_page,
    input  wire [   7:0] pkt_free_ready,
    output wire [ 127:0] tx_tdata,
    output wire [  15:0] tx_tkeep,
    output wire [   1:0] tx_tlast,
    output wire [   1:0] tx_tuser,
    output wire [   1:0] tx_tvalid,
    input  wire [   1:0] tx_tready,
    input  wire [   1:0] eth_link_up,
    output wire [   1:0] sch_port_failed,
    output wire [   3:0] sch_link_port,
    output wire [  23:0] sch_pev,
    output wire [  21:0] sch_pev_len,
    output wire [   3:0] sch_gap_bad
);

  // The shared constant files define more names than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CTL_N = 4;
  localparam [5:0] CTL_BASE = 6'd32;
  localparam BLACKOUT_W = 4;
  // Cycles a link stays out of the pick after a take or requeue, long enough
  // for the queue, bucket and guard state to reach the candidate registers.
  localparam [BLACKOUT_W-1:0] BLACKOUT = 4'd9;
  localparam WAIT_W = 16;
  localparam RATE_W = 16;
  localparam [5:0] FLOW_COUNT = 6'd36;
  localparam [1:0] LAST_LINK = 2'd3;
  localparam [2:0] TBL_WORD_RATE = 3'd2;
  localparam [2:0] TBL_WORD_WAIT = 3'd3;
  localparam [7:0] SWEEP_PERIOD_END = 8'd255;
  localparam [5:0] SWEEP_LAST_FLOW = 6'd35;
  localparam [7:0] CLOSE_TO_PORT = 8'd48;
  localparam STAMP_W = 16;
  localparam AXC_FLOW_W = 5;
  localparam ORDER_COUNT_W = 9;
  localparam [1:0] GRP_AXC = 2'd0;
  localparam [1:0] GRP_CTL_IDLE = 2'd3;

  genvar gl;
  genvar gp;

  // GLOBAL CONFIGURATION
  wire [       1:0] port_en = reg_gcfg[CJ_G_PORT_EN_LSB+:2];
  wire [       1:0] port_restore = reg_gcfg[CJ_G_PORT_RESTORE_LSB+:2];
  wire [      23:0] stall_limit = reg_gcfg[CJ_G_STALL_LSB+:24];
  wire [RATE_W-1:0] port_rate0 = reg_gcfg[CJ_G_PORT0_RATE_LSB+:RATE_W];
  wire [RATE_W-1:0] port_rate1 = reg_gcfg[CJ_G_PORT1_RATE_LSB+:RATE_W];
  wire [       3:0] shed_mask0 = reg_gcfg[CJ_G_SHED0_LSB+:4];
  wire [       3:0] shed_mask1 = reg_gcfg[CJ_G_SHED1_LSB+:4];
  wire [RATE_W-1:0] bf_cycles = reg_gcfg[CJ_G_BF_CYCLES_LSB+:RATE_W];
  wire [       7:0] guard_allow = reg_gcfg[CJ_G_GUARD_LSB+:8];

  // INPUT REGISTERS
  // Register the ingress bank and the port times at the input, because from
  // the port they reached the queue updates and the gap multipliers in one
  // cycle. The scheduler therefore sees a new bank one cycle after the
  // tracker switches it. The guard gets the raw bank only to precompute its
  // wait compare for the next cycle, so it agrees with this copy.
  reg  [       3:0] trk_bank_q;
  reg  [RATE_W-1:0] port_rate0_q;
  reg  [RATE_W-1:0] port_rate1_q;
  reg  [RATE_W-1:0] bf_cycles_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_bank_q   <= 4'd0;
      port_rate0_q <= {RATE_W{1'b0}};
      port_rate1_q <= {RATE_W{1'b0}};
      bf_cycles_q  <= {RATE_W{1'b0}};
    end else begin
      trk_bank_q   <= trk_bank;
      port_rate0_q <= port_rate0;
      port_rate1_q <= port_rate1;
      bf_cycles_q  <= bf_cycles;
    end
  end

  // GUARD SLACK
  // The allowed AxC wait less the close-to-port depth of an idle scheduler.
  reg [7:0] guard_slack;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_slack <= 8'd0;
    end else if (guard_allow > CLOSE_TO_PORT) begin
      guard_slack <= guard_allow - CLOSE_TO_PORT;
    end else begin
      guard_slack <= 8'd0;
    end
  end

  // ACTIVE LINK CONFIGURATION
  wire [3:0] port_pri;
  wire [3:0] port_bak;
  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_lcfg
      assign port_pri[gl] = trk_bank_q[gl] ? reg_lcfg_b1[CJ_LCFG_W*gl+CJ_LC_PORT_PRI] :
          reg_lcfg_b0[CJ_LCFG_W*gl+CJ_LC_PORT_PRI];
      assign port_bak[gl] = trk_bank_q[gl] ? reg_lcfg_b1[CJ_LCFG_W*gl+CJ_LC_PORT_BAK] :
          reg_lcfg_b0[CJ_LCFG_W*gl+CJ_LC_PORT_BAK];
    end
  endgenerate

  // ENGINE STATUS
  wire [ 1:0] eng_take_ready;
  wire [ 1:0] eng_stall_fail;
  wire [ 1:0] eng_drain_room;
  wire [ 1:0] eng_rq_valid;
  wire [ 3:0] eng_rq_link;
  wire [11:0] eng_rq_flow;
  wire [15:0] eng_rq_page;
  wire [21:0] eng_rq_len;
  wire [ 1:0] eng_rq_fcs;
  wire [31:0] eng_rq_stamp;
  wire [ 1:0] eng_rq_ready;
  wire [ 7:0] eng_held_links;
  wire [ 1:0] eng_ev_frame;
  wire [21:0] eng_ev_len;
  wire [ 1:0] eng_ev_abort;

  // PORT FAILURE
  reg  [ 1:0] link_up_q;
  reg  [ 1:0] fail_sticky;
  reg  [ 1:0] failed_q;
  reg  [ 1:0] failover_q;
  reg  [ 3:0] link_port_q;
  reg  [ 3:0] shed_q;
  reg  [ 3:0] drain_port_q;

  wire [ 1:0] fail_cause = port_en & (~link_up_q | eng_stall_fail);
  wire [ 1:0] sticky_next = (fail_sticky & ~port_restore) | fail_cause;
  wire [ 1:0] failed_next = sticky_next | ~port_en;

  wire [ 3:0] link_port_next;

  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_link_port
      assign link_port_next[gl] = (failed_q[port_pri[gl]] && !failed_q[port_bak[gl]]) ?
          port_bak[gl] : port_pri[gl];
    end
  endgenerate

  wire [3:0] shed_next;
  wire [3:0] drain_port_next;

  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_shed
      assign shed_next[gl] = (failed_q[0] && shed_mask0[gl]) || (failed_q[1] && shed_mask1[gl]);
      assign drain_port_next[gl] = !(failed_q[0] && shed_mask0[gl]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q    <= 2'b00;
      fail_sticky  <= 2'b00;
      failed_q     <= 2'b11;
      failover_q   <= 2'b00;
      link_port_q  <= 4'd0;
      shed_q       <= 4'd0;
      drain_port_q <= 4'd0;
    end else begin
      link_up_q    <= eth_link_up;
      fail_sticky  <= sticky_next;
      failed_q     <= failed_next;
      failover_q   <= sticky_next & ~fail_sticky;
      link_port_q  <= link_port_next;
      shed_q       <= shed_next;
      drain_port_q <= drain_port_next;
    end
  end

  // A link that changed port waits until the other engine has sent or
  // requeued its frames, so a flow never has frames on both ports.
  wire [3:0] link_block = (eng_held_links[3:0] & link_port_q) |
      (eng_held_links[7:4] & ~link_port_q);

  // The take sees the block a cycle late, against the port the link will
  // have then. A frame taken in the cycle before is covered by the blackout.
  reg [3:0] link_block_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_block_q <= 4'd0;
    end else begin
      link_block_q <= (eng_held_links[3:0] & link_port_next) |
          (eng_held_links[7:4] & ~link_port_next);
    end
  end

  // TABLE BUS INPUT REGISTER
  reg        tbl_we_q;
  reg [ 1:0] tbl_link_q;
  reg [11:0] tbl_addr_q;
  reg [31:0] tbl_wdata_q;
  reg        tbl_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_we_q    <= 1'b0;
      tbl_link_q  <= 2'd0;
      tbl_addr_q  <= 12'd0;
      tbl_wdata_q <= 32'd0;
      tbl_bank_q  <= 1'b0;
    end else begin
      tbl_we_q <= reg_tbl_we;
      if (reg_tbl_we) begin
        tbl_link_q  <= reg_tbl_link;
        tbl_addr_q  <= reg_tbl_addr;
        tbl_wdata_q <= reg_tbl_wdata;
        tbl_bank_q  <= reg_tbl_bank;
      end
    end
  end

  // FLOW TABLE COPY
  wire       tbl_flow_hit = tbl_we_q && (tbl_addr_q[11:9] == CJ_L_FLOW[13:11]) &&
      (tbl_addr_q[8:3] < FLOW_COUNT);
  wire [5:0] tbl_flow = tbl_addr_q[8:3];
  wire tbl_rate_we = tbl_flow_hit && (tbl_addr_q[2:0] == TBL_WORD_RATE);
  wire tbl_wait_we = tbl_flow_hit && (tbl_addr_q[2:0] == TBL_WORD_WAIT) && (tbl_flow >= CTL_BASE);

  // RATE TABLE CLEARING
  // Zeroes the rate copy after reset. APB accesses are refused for 4096
  // cycles after a core reset, so no table write arrives during the 512
  // cycles of the clear.
  localparam RATE_AW = 1 + CJ_LINK_W + CJ_FLOW_W;

  reg  [  RATE_AW:0] clr_cnt;
  wire               clr_busy = !clr_cnt[RATE_AW];
  wire [RATE_AW-1:0] clr_addr = clr_cnt[RATE_AW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_cnt <= {(RATE_AW + 1) {1'b0}};
    end else if (clr_busy) begin
      clr_cnt <= clr_cnt + 1'b1;
    end
  end

  // REFILL SWEEP
  // Every 256 cycles the sweep visits each of the 144 flows once and adds its
  // rate, read from the active bank of its link.
  reg [7:0] sweep_cnt;
  reg sweep_active;
  reg [CJ_LINK_W-1:0] sweep_link;
  reg [CJ_FLOW_W-1:0] sweep_flow;
  reg sweep_s1;
  reg sweep_clr_s1;
  reg [CJ_LINK_W-1:0] sweep_link_s1;
  reg [CJ_FLOW_W-1:0] sweep_flow_s1;
  reg refill_s2;
  reg [CJ_LINK_W-1:0] refill_link_s2;
  reg [CJ_FLOW_W-1:0] refill_flow_s2;
  reg [RATE_W-1:0] refill_rate_s2;
  reg [RATE_W-1:0] refill_burst_s2;
  reg signed [17:0] refill_room_s2;
  wire [31:0] rate_rdata;

  cj_ram_dp #(
      .DW(32),
      .AW(RATE_AW)
  ) u_rate_ram (
      .clk  (clk),
      .wen  (clr_busy || tbl_rate_we),
      .waddr(clr_busy ? clr_addr : {tbl_bank_q, tbl_link_q, tbl_flow}),
      .wdata(clr_busy ? 32'd0 : tbl_wdata_q),
      .ren  (sweep_active),
      .raddr({trk_bank_q[sweep_link], sweep_link, sweep_flow}),
      .rdata(rate_rdata)
  );

  wire [RATE_W-1:0] rate_word = rate_rdata[CJ_FL_RATE_LSB+:RATE_W];
  wire [RATE_W-1:0] burst_word = rate_rdata[CJ_FL_BURST_LSB+:RATE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_cnt       <= 8'd0;
      sweep_active    <= 1'b0;
      sweep_link      <= {CJ_LINK_W{1'b0}};
      sweep_flow      <= {CJ_FLOW_W{1'b0}};
      sweep_s1        <= 1'b0;
      sweep_clr_s1    <= 1'b1;
      sweep_link_s1   <= {CJ_LINK_W{1'b0}};
      sweep_flow_s1   <= {CJ_FLOW_W{1'b0}};
      refill_s2       <= 1'b0;
      refill_link_s2  <= {CJ_LINK_W{1'b0}};
      refill_flow_s2  <= {CJ_FLOW_W{1'b0}};
      refill_rate_s2  <= {RATE_W{1'b0}};
      refill_burst_s2 <= {RATE_W{1'b0}};
      refill_room_s2  <= 18'sd0;
    end else begin
      sweep_cnt <= sweep_cnt + 8'd1;
      if (sweep_cnt == SWEEP_PERIOD_END) begin
        sweep_active <= 1'b1;
        sweep_link   <= {CJ_LINK_W{1'b0}};
        sweep_flow   <= {CJ_FLOW_W{1'b0}};
      end else if (sweep_active) begin
        if (sweep_flow == SWEEP_LAST_FLOW) begin
          sweep_flow <= {CJ_FLOW_W{1'b0}};
          sweep_link <= sweep_link + 1'b1;
          if (sweep_link == LAST_LINK) begin
            sweep_active <= 1'b0;
          end
        end else begin
          sweep_flow <= sweep_flow + 1'b1;
        end
      end
      sweep_s1       <= sweep_active;
      sweep_clr_s1   <= clr_busy;
      sweep_link_s1  <= sweep_link;
      sweep_flow_s1  <= sweep_flow;
      // A rate word read during the clear is dropped rather than zeroed, so
      // no gate sits behind the RAM. The buckets are still at zero then,
      // where a zero rate word would have left them.
      refill_s2      <= sweep_s1 && !sweep_clr_s1;
      refill_link_s2 <= sweep_link_s1;
      refill_flow_s2 <= sweep_flow_s1;
      if (sweep_s1) begin
        refill_rate_s2  <= rate_word;
        refill_burst_s2 <= burst_word;
        refill_room_s2  <= $signed({2'b00, burst_word}) - $signed({2'b00, rate_word});
      end
    end
  end

  // QUEUES
  wire [143:0] q_nonempty;
  // The AxC buckets are still refilled, but only the control flags are read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [143:0] q_tokens;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [175:0] q_ctl_len;
  wire [ 15:0] q_ctl_fcs;
  wire [ 15:0] q_ctl_change;
  wire [  3:0] q_charge_busy;
  wire [  3:0] q_dq_ready;
  wire [  3:0] q_dq_idle;
  wire [ 31:0] q_dq_page;
  wire [ 43:0] q_dq_len;
  wire [  3:0] q_dq_fcs;
  wire [  3:0] q_rq_ready;
  wire [  3:0] q_enq_done;
  wire [ 23:0] q_enq_flow;
  wire [  3:0] q_dq_done;
  wire [  3:0] q_rq_done;

  reg  [  3:0] q_dq_valid;
  reg  [ 23:0] q_dq_flow;
  reg  [  3:0] q_rq_valid;
  reg  [ 23:0] q_rq_flow;
  reg  [ 31:0] q_rq_page;
  reg  [ 43:0] q_rq_len;
  reg  [  3:0] q_rq_fcs;
  reg  [  3:0] q_charge;
  reg  [ 23:0] q_charge_flow;
  reg  [ 43:0] q_charge_len;
  reg  [ 63:0] q_rq_stamp;

  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_queue
      localparam [1:0] LINK_ID = gl;
      wire refill_hit = refill_s2 && (refill_link_s2 == LINK_ID);
      cj_sch_queue u_queue (
          .clk            (clk),
          .rst_n          (rst_n),
          .desc_valid     (pkt_desc_valid[gl]),
          .desc_ready     (sch_desc_ready[gl]),
          .desc_flow      (pkt_desc_flow[6*gl+:6]),
          .desc_page      (pkt_desc_page[8*gl+:8]),
          .desc_len       (pkt_desc_len[11*gl+:11]),
          .desc_fcs       (pkt_desc_fcs[gl]),
          .dq_valid       (q_dq_valid[gl]),
          .dq_flow        (q_dq_flow[6*gl+:6]),
          .dq_ready       (q_dq_ready[gl]),
          .dq_idle        (q_dq_idle[gl]),
          .dq_page        (q_dq_page[8*gl+:8]),
          .dq_len         (q_dq_len[11*gl+:11]),
          .dq_fcs         (q_dq_fcs[gl]),
          .rq_valid       (q_rq_valid[gl]),
          .rq_ready       (q_rq_ready[gl]),
          .rq_flow        (q_rq_flow[6*gl+:6]),
          .rq_page        (q_rq_page[8*gl+:8]),
          .rq_len         (q_rq_len[11*gl+:11]),
          .rq_fcs         (q_rq_fcs[gl]),
          .charge_valid   (q_charge[gl]),
          .charge_flow    (q_charge_flow[6*gl+:6]),
          .charge_len     (q_charge_len[11*gl+:11]),
          .refill_valid   (refill_hit),
          .refill_flow    (refill_flow_s2),
          .refill_rate    (refill_rate_s2),
          .refill_burst   (refill_burst_s2),
          .refill_room    (refill_room_s2),
          .nonempty       (q_nonempty[36*gl+:36]),
          .tokens         (q_tokens[36*gl+:36]),
          .ctl_len        (q_ctl_len[44*gl+:44]),
          .ctl_fcs        (q_ctl_fcs[4*gl+:4]),
          .ctl_head_change(q_ctl_change[4*gl+:4]),
          .charge_busy    (q_charge_busy[gl]),
          .enq_done       (q_enq_done[gl]),
          .enq_flow       (q_enq_flow[6*gl+:6]),
          .dq_done        (q_dq_done[gl]),
          .rq_done        (q_rq_done[gl])
      );
    end
  endgenerate

  // CLOSE STAMPS
  // A descriptor waits alone in the input register of its queue, so one
  // stamp per link is enough until it is enqueued.
  reg [STAMP_W-1:0] stamp_now;
  reg [STAMP_W-1:0] close_stamp_q[0:CJ_LINKS-1];

  always @(posedge clk or negedge rst_n) begin : b_stamp
    integer l;
    if (!rst_n) begin
      stamp_now <= {STAMP_W{1'b0}};
      for (l = 0; l < CJ_LINKS; l = l + 1) begin
        close_stamp_q[l] <= {STAMP_W{1'b0}};
      end
    end else begin
      stamp_now <= stamp_now + 1'b1;
      for (l = 0; l < CJ_LINKS; l = l + 1) begin
        if (pkt_desc_valid[l] && sch_desc_ready[l]) begin
          close_stamp_q[l] <= stamp_now;
        end
      end
    end
  end

  // ORDER QUEUES
  wire [ 3:0] ord_head_valid;
  wire [ 3:0] ord_head_busy;
  wire [19:0] ord_head_flow;
  wire [63:0] ord_head_stamp;
  wire [63:0] ord_head_age;
  // The count is read only by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [35:0] ord_count;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_order
      cj_sch_order u_order (
          .clk       (clk),
          .rst_n     (rst_n),
          .now       (stamp_now),
          .push_valid(q_enq_done[gl] && !q_enq_flow[6*gl+AXC_FLOW_W]),
          .push_flow (q_enq_flow[6*gl+:AXC_FLOW_W]),
          .push_stamp(close_stamp_q[gl]),
          .pop_valid (q_dq_done[gl] && !q_dq_flow[6*gl+AXC_FLOW_W]),
          .ins_valid (q_rq_done[gl] && !q_rq_flow[6*gl+AXC_FLOW_W]),
          .ins_flow  (q_rq_flow[6*gl+:AXC_FLOW_W]),
          .ins_stamp (q_rq_stamp[STAMP_W*gl+:STAMP_W]),
          .head_valid(ord_head_valid[gl]),
          .head_busy (ord_head_busy[gl]),
          .head_flow (ord_head_flow[AXC_FLOW_W*gl+:AXC_FLOW_W]),
          .head_stamp(ord_head_stamp[STAMP_W*gl+:STAMP_W]),
          .head_age  (ord_head_age[STAMP_W*gl+:STAMP_W]),
          .count     (ord_count[ORDER_COUNT_W*gl+:ORDER_COUNT_W])
      );
    end
  endgenerate

  // GUARD BAND
  wire [ 15:0] hold;
  wire [ 15:0] held_flag;
  wire [ 15:0] q_ctl_nonempty;
  wire [  3:0] axc_queued;
  wire [511:0] wait_table;

  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_ctl_map
      assign q_ctl_nonempty[4*gl+:4] = q_nonempty[36*gl+32+:4];
      assign axc_queued[gl] = |q_nonempty[36*gl+:32];
    end
  endgenerate

  cj_sch_guard u_guard (
      .clk           (clk),
      .rst_n         (rst_n),
      .tbl_wait_we   (tbl_wait_we),
      .tbl_bank      (tbl_bank_q),
      .tbl_link      (tbl_link_q),
      .tbl_flow      (tbl_flow[1:0]),
      .tbl_wait      (tbl_wdata_q[CJ_FL_WAIT_LSB+:WAIT_W]),
      .trk_bank_next (trk_bank),
      .link_port     (link_port_q),
      .shed          (shed_q),
      .link_port_next(link_port_next),
      .shed_next     (shed_next),
      .port_rate0    (port_rate0_q),
      .port_rate1    (port_rate1_q),
      .bf_cycles     (bf_cycles_q),
      .guard_slack   (guard_slack),
      .axg_next_close(axg_next_close),
      .axc_queued    (axc_queued),
      .ctl_len       (q_ctl_len),
      .ctl_fcs       (q_ctl_fcs),
      .ctl_change    (q_ctl_change),
      .ctl_nonempty  (q_ctl_nonempty),
      .hold          (hold),
      .held          (held_flag),
      .wait_table    (wait_table)
  );

  // PORT GAP CHECK
  cj_sch_gap u_gap (
      .clk        (clk),
      .rst_n      (rst_n),
      .tbl_we     (tbl_we_q),
      .tbl_link   (tbl_link_q),
      .tbl_addr   (tbl_addr_q),
      .tbl_wdata  (tbl_wdata_q),
      .tbl_bank   (tbl_bank_q),
      .reg_lcfg_b0(reg_lcfg_b0),
      .reg_lcfg_b1(reg_lcfg_b1),
      .trk_bank   (trk_bank_q),
      .port_rate0 (port_rate0_q),
      .port_rate1 (port_rate1_q),
      .bf_cycles  (bf_cycles_q),
      .guard_slack(guard_slack),
      .wait_table (wait_table),
      .gap_bad    (sch_gap_bad)
  );

  // READY BITMAPS
  reg  [           3:0] blackout_busy;
  reg  [BLACKOUT_W-1:0] blackout                                                [0:CJ_LINKS-1];
  reg  [           3:0] axc_valid_s1;
  reg  [           3:0] axc_ok_s1;
  reg  [           3:0] axc_busy_s1;
  reg  [           3:0] axc_port_s1;
  reg  [          19:0] axc_flow_s1;
  reg  [           5:0] axc_first_s1;
  reg  [          15:0] ctl_rel_s1;
  reg  [          15:0] ctl_tok_s1;
  reg  [          15:0] ctl_idle_s1;

  wire [           3:0] link_ok = ~shed_q & ~link_block & ~blackout_busy;
  wire [           3:0] take_link_ok = ~shed_q & ~link_block_q & ~blackout_busy;

  wire [          15:0] ctl_rel_next;
  wire [          15:0] ctl_tok_next;
  wire [          15:0] ctl_idle_next;
  wire [           5:0] axc_first_next;

  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_ready_map
      assign ctl_rel_next[4*gl+:4] = q_nonempty[36*gl+32+:4] & q_tokens[36*gl+32+:4] &
          held_flag[4*gl+:4] & ~hold[4*gl+:4] & {4{link_ok[gl]}};
      assign ctl_tok_next[4*gl+:4] = q_nonempty[36*gl+32+:4] & q_tokens[36*gl+32+:4] &
          ~hold[4*gl+:4] & {4{link_ok[gl]}};
      assign ctl_idle_next[4*gl+:4] = q_nonempty[36*gl+32+:4] & ~q_tokens[36*gl+32+:4] &
          ~hold[4*gl+:4] & {4{link_ok[gl]}};
    end
  endgenerate

  // A link whose frames the other engine still holds may get back packets
  // older than every head, so its port waits for it like for a reload.
  // Ages are compared unsigned, which orders the heads totally. Equal ages
  // go to the lower link.
  assign axc_first_next[0] = ord_head_age[0+:STAMP_W] >= ord_head_age[16+:STAMP_W];
  assign axc_first_next[1] = ord_head_age[0+:STAMP_W] >= ord_head_age[32+:STAMP_W];
  assign axc_first_next[2] = ord_head_age[0+:STAMP_W] >= ord_head_age[48+:STAMP_W];
  assign axc_first_next[3] = ord_head_age[16+:STAMP_W] >= ord_head_age[32+:STAMP_W];
  assign axc_first_next[4] = ord_head_age[16+:STAMP_W] >= ord_head_age[48+:STAMP_W];
  assign axc_first_next[5] = ord_head_age[32+:STAMP_W] >= ord_head_age[48+:STAMP_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axc_valid_s1 <= 4'd0;
      axc_ok_s1    <= 4'd0;
      axc_busy_s1  <= 4'd0;
      axc_port_s1  <= 4'd0;
      axc_flow_s1  <= 20'd0;
      axc_first_s1 <= 6'd0;
      ctl_rel_s1   <= 16'd0;
      ctl_tok_s1   <= 16'd0;
      ctl_idle_s1  <= 16'd0;
    end else begin
      axc_valid_s1 <= ord_head_valid & ~shed_q;
      axc_ok_s1    <= ord_head_valid & link_ok;
      axc_busy_s1  <= (ord_head_busy | link_block) & ~shed_q;
      axc_port_s1  <= link_port_q;
      axc_flow_s1  <= ord_head_flow;
      axc_first_s1 <= axc_first_next;
      ctl_rel_s1   <= ctl_rel_next;
      ctl_tok_s1   <= ctl_tok_next;
      ctl_idle_s1  <= ctl_idle_next;
    end
  end

  // PICK
  wire [ 1:0] cand_valid;
  wire [ 3:0] cand_link;
  wire [11:0] cand_flow;
  wire [ 3:0] cand_group;
  wire [ 1:0] take;

  cj_sch_pick u_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .axc_valid (axc_valid_s1),
      .axc_ok    (axc_ok_s1),
      .axc_busy  (axc_busy_s1),
      .axc_port  (axc_port_s1),
      .axc_flow  (axc_flow_s1),
      .axc_first (axc_first_s1),
      .ctl_rel   (ctl_rel_s1),
      .ctl_tok   (ctl_tok_s1),
      .ctl_idle  (ctl_idle_s1),
      .link_port (link_port_q),
      .take      (take),
      .take_link (cand_link),
      .take_flow (cand_flow),
      .take_group(cand_group),
      .cand_valid(cand_valid),
      .cand_link (cand_link),
      .cand_flow (cand_flow),
      .cand_group(cand_group)
  );

  // TAKE
  // The candidate is checked again against the current link state because the
  // pick pipeline is a few cycles behind it.
  wire [ 1:0] take_ok;
  wire [15:0] take_page;
  wire [21:0] take_len;
  wire [ 1:0] take_fcs;
  wire [ 1:0] take_held;
  wire [31:0] take_stamp;

  generate
    for (gp = 0; gp < CJ_PORTS; gp = gp + 1) begin : g_take
      wire [1:0] link = cand_link[2*gp+:2];
      wire [5:0] flow = cand_flow[6*gp+:6];
      // A control candidate is checked against the guard once more, because
      // the pick works on hold bits a few cycles old.
      wire ctl_hold = (flow >= CTL_BASE) && hold[CTL_N*link+flow[1:0]];
      assign take_ok[gp] = cand_valid[gp] && (link_port_q[link] == gp) && take_link_ok[link] &&
          q_dq_idle[link] && !q_charge_busy[link] && !ctl_hold;
      assign take[gp] = take_ok[gp] && eng_take_ready[gp];
      assign take_page[8*gp+:8] = q_dq_page[8*link+:8];
      assign take_len[11*gp+:11] = q_dq_len[11*link+:11];
      assign take_fcs[gp] = q_dq_fcs[link];
      assign take_stamp[STAMP_W*gp+:STAMP_W] = ord_head_stamp[STAMP_W*link+:STAMP_W];
      // TX_HELD counts a control frame once, when it leaves after a hold.
      assign take_held[gp] = (flow >= CTL_BASE) && held_flag[CTL_N*link+flow[1:0]];
    end
  endgenerate

  // SHED DRAIN
  // The frame to drop is chosen a cycle ahead and registered, so the
  // dequeue starts from flops. No choice is made in the cycle of a drain,
  // because that drain may empty the chosen flow. A shed link takes no frame,
  // so a choice stays valid for the next cycle. The registered block is
  // checked again because it covers the block of the next cycle.
  reg drain_found;
  reg [1:0] drain_find_link;
  reg [5:0] drain_find_flow;
  reg drain_pick;
  reg [1:0] drain_link;
  reg [5:0] drain_flow;
  wire drain_port = drain_port_q[drain_link];
  // A requeue into a link that is shed while both ports are down can change
  // the order head between the choice and the drop, so an AxC drop checks
  // that its flow is still the head.
  wire       drain_head_ok = drain_flow[AXC_FLOW_W] || (ord_head_valid[drain_link] &&
      ord_head_flow[AXC_FLOW_W*drain_link+:AXC_FLOW_W] == drain_flow[AXC_FLOW_W-1:0]);
  wire       drain = drain_pick && shed_q[drain_link] && !link_block_q[drain_link] &&
      q_dq_ready[drain_link] && eng_drain_room[drain_port] && drain_head_ok;

  // AxC frames are dropped from the head of the order queue, and control
  // frames while that head is empty or reloading.
  wire [3:0] drain_ready;

  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_drain_ready
      assign drain_ready[gl] = shed_q[gl] && !link_block[gl] &&
          (ord_head_valid[gl] || |q_nonempty[36*gl+32+:4]);
    end
  endgenerate

  always @(*) begin : b_drain_find
    integer l;
    integer c;
    drain_found     = 1'b0;
    drain_find_link = 2'd0;
    drain_find_flow = 6'd0;
    for (l = CJ_LINKS - 1; l >= 0; l = l - 1) begin
      if (drain_ready[l]) begin
        drain_found     = 1'b1;
        drain_find_link = l[1:0];
      end
    end
    if (ord_head_valid[drain_find_link]) begin
      drain_find_flow = {1'b0, ord_head_flow[AXC_FLOW_W*drain_find_link+:AXC_FLOW_W]};
    end else begin
      for (c = CTL_N - 1; c >= 0; c = c - 1) begin
        if (q_nonempty[36*drain_find_link+32+c]) begin
          drain_find_flow = CTL_BASE + c[5:0];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_pick <= 1'b0;
      drain_link <= 2'd0;
      drain_flow <= 6'd0;
    end else begin
      drain_pick <= drain_found && !drain;
      drain_link <= drain_find_link;
      drain_flow <= drain_find_flow;
    end
  end

  // DEQUEUE, CHARGE AND REQUEUE ROUTING
  always @(*) begin : b_route
    integer l;
    integer p;
    for (l = 0; l < CJ_LINKS; l = l + 1) begin
      q_dq_valid[l] = 1'b0;
      q_dq_flow[6*l+:6] = shed_q[l] ? drain_flow : cand_flow[6*link_port_q[l]+:6];
      q_charge[l] = 1'b0;
      q_charge_flow[6*l+:6] = q_dq_flow[6*l+:6];
      q_charge_len[11*l+:11] = q_dq_len[11*l+:11];
      q_rq_valid[l] = 1'b0;
      q_rq_flow[6*l+:6] = eng_rq_flow[5:0];
      q_rq_page[8*l+:8] = eng_rq_page[7:0];
      q_rq_len[11*l+:11] = eng_rq_len[10:0];
      q_rq_fcs[l] = eng_rq_fcs[0];
      q_rq_stamp[STAMP_W*l+:STAMP_W] = eng_rq_stamp[0+:STAMP_W];
      for (p = 0; p < CJ_PORTS; p = p + 1) begin
        if (take[p] && cand_link[2*p+:2] == l[1:0]) begin
          q_dq_valid[l] = 1'b1;
          q_charge[l]   = (cand_group[2*p+:2] != GRP_AXC) && (cand_group[2*p+:2] != GRP_CTL_IDLE);
        end
      end
      if (drain && drain_link == l[1:0]) begin
        q_dq_valid[l] = 1'b1;
      end
      if (eng_rq_valid[0] && eng_rq_link[1:0] == l[1:0]) begin
        q_rq_valid[l] = 1'b1;
      end else if (eng_rq_valid[1] && eng_rq_link[3:2] == l[1:0]) begin
        q_rq_valid[l] = 1'b1;
        q_rq_flow[6*l+:6] = eng_rq_flow[11:6];
        q_rq_page[8*l+:8] = eng_rq_page[15:8];
        q_rq_len[11*l+:11] = eng_rq_len[21:11];
        q_rq_fcs[l] = eng_rq_fcs[1];
        q_rq_stamp[STAMP_W*l+:STAMP_W] = eng_rq_stamp[STAMP_W+:STAMP_W];
      end
    end
  end

  assign eng_rq_ready[0] = q_rq_ready[eng_rq_link[1:0]];
  assign eng_rq_ready[1] = q_rq_ready[eng_rq_link[3:2]] &&
      !(eng_rq_valid[0] && eng_rq_link[1:0] == eng_rq_link[3:2]);

  // BLACKOUT
  always @(posedge clk or negedge rst_n) begin : b_blackout
    integer l;
    if (!rst_n) begin
      blackout_busy <= 4'd0;
      for (l = 0; l < CJ_LINKS; l = l + 1) begin
        blackout[l] <= {BLACKOUT_W{1'b0}};
      end
    end else begin
      for (l = 0; l < CJ_LINKS; l = l + 1) begin
        if ((q_dq_valid[l] && !shed_q[l]) || (q_rq_valid[l] && q_rq_ready[l])) begin
          blackout[l]      <= BLACKOUT;
          blackout_busy[l] <= 1'b1;
        end else if (blackout[l] != {BLACKOUT_W{1'b0}}) begin
          blackout[l]      <= blackout[l] - 1'b1;
          blackout_busy[l] <= (blackout[l] != {{(BLACKOUT_W - 1) {1'b0}}, 1'b1});
        end
      end
    end
  end

  // PORT ENGINES
  generate
    for (gp = 0; gp < CJ_PORTS; gp = gp + 1) begin : g_eng
      wire [ 3:0] rd_req;
      wire [11:0] rd_addr;
      wire [ 3:0] rd_gnt;
      wire [ 3:0] rd_valid;
      wire [ 3:0] free_valid;
      wire [ 7:0] free_page;
      wire [ 3:0] free_ready;

      for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_lane
        assign sch_rd_req[2*gl+gp] = rd_req[gl];
        assign sch_rd_addr[24*gl+12*gp+:12] = rd_addr;
        assign rd_gnt[gl] = pkt_rd_gnt[2*gl+gp];
        assign rd_valid[gl] = pkt_rd_valid[2*gl+gp];
        assign sch_free_valid[2*gl+gp] = free_valid[gl];
        assign sch_free_page[16*gl+8*gp+:8] = free_page;
        assign free_ready[gl] = pkt_free_ready[2*gl+gp];
      end

      cj_sch_eng u_eng (
          .clk        (clk),
          .rst_n      (rst_n),
          .failed     (failed_q[gp]),
          .stall_limit(stall_limit),
          .stall_fail (eng_stall_fail[gp]),
          .take_ready (eng_take_ready[gp]),
          .take_valid (take_ok[gp]),
          .take_link  (cand_link[2*gp+:2]),
          .take_flow  (cand_flow[6*gp+:6]),
          .take_page  (take_page[8*gp+:8]),
          .take_len   (take_len[11*gp+:11]),
          .take_fcs   (take_fcs[gp]),
          .take_stamp (take_stamp[STAMP_W*gp+:STAMP_W]),
          .rd_req     (rd_req),
          .rd_addr    (rd_addr),
          .rd_gnt     (rd_gnt),
          .rd_valid   (rd_valid),
          .rd_data    (pkt_rd_data),
          .rd_next    (pkt_rd_next),
          .free_valid (free_valid),
          .free_page  (free_page),
          .free_ready (free_ready),
          .drain_push (drain && drain_port == gp),
          .drain_link (drain_link),
          .drain_page (q_dq_page[8*drain_link+:8]),
          .drain_room (eng_drain_room[gp]),
          .rq_valid   (eng_rq_valid[gp]),
          .rq_link    (eng_rq_link[2*gp+:2]),
          .rq_flow    (eng_rq_flow[6*gp+:6]),
          .rq_page    (eng_rq_page[8*gp+:8]),
          .rq_len     (eng_rq_len[11*gp+:11]),
          .rq_fcs     (eng_rq_fcs[gp]),
          .rq_stamp   (eng_rq_stamp[STAMP_W*gp+:STAMP_W]),
          .rq_ready   (eng_rq_ready[gp]),
          .held_links (eng_held_links[4*gp+:4]),
          .ev_frame   (eng_ev_frame[gp]),
          .ev_len     (eng_ev_len[11*gp+:11]),
          .ev_abort   (eng_ev_abort[gp]),
          .tx_tdata   (tx_tdata[64*gp+:64]),
          .tx_tkeep   (tx_tkeep[8*gp+:8]),
          .tx_tlast   (tx_tlast[gp]),
          .tx_tuser   (tx_tuser[gp]),
          .tx_tvalid  (tx_tvalid[gp]),
          .tx_tready  (tx_tready[gp])
      );
    end
  endgenerate

  // EVENTS
  // A drained frame of a shed link never reached the wire, so it counts as
  // shed on its link and not as an abort on the port.
  reg [ 1:0] ev_frame_q;
  reg [ 1:0] ev_abort_q;
  reg [ 1:0] ev_held_q;
  reg [21:0] ev_len_q;
  reg [ 3:0] shed_drop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_frame_q  <= 2'b00;
      ev_abort_q  <= 2'b00;
      ev_held_q   <= 2'b00;
      ev_len_q    <= 22'd0;
      shed_drop_q <= 4'd0;
    end else begin
      ev_frame_q  <= eng_ev_frame;
      ev_abort_q  <= eng_ev_abort;
      ev_held_q   <= take & take_held;
      ev_len_q    <= eng_ev_len & {{11{eng_ev_frame[1]}}, {11{eng_ev_frame[0]}}};
      shed_drop_q <= {4{drain}} & (4'b0001 << drain_link);
    end
  end

  generate
    for (gp = 0; gp < CJ_PORTS; gp = gp + 1) begin : g_pev
      assign sch_pev[CJ_PEV_N*gp+CJ_PEV_RX_FRAMES]   = 1'b0;
      assign sch_pev[CJ_PEV_N*gp+CJ_PEV_RX_BYTES]    = 1'b0;
      assign sch_pev[CJ_PEV_N*gp+CJ_PEV_RX_CRC]      = 1'b0;
      assign sch_pev[CJ_PEV_N*gp+CJ_PEV_RX_MAC_ERR]  = 1'b0;
      assign sch_pev[CJ_PEV_N*gp+CJ_PEV_RX_UNKNOWN]  = 1'b0;
      assign sch_pev[CJ_PEV_N*gp+CJ_PEV_RX_OVERFLOW] = 1'b0;
      assign sch_pev[CJ_PEV_N*gp+CJ_PEV_RX_BAD_HDR]  = 1'b0;
      assign sch_pev[CJ_PEV_N*gp+CJ_PEV_TX_FRAMES]   = ev_frame_q[gp];
      assign sch_pev[CJ_PEV_N*gp+CJ_PEV_TX_BYTES]    = ev_frame_q[gp];
      assign sch_pev[CJ_PEV_N*gp+CJ_PEV_TX_ABORT]    = ev_abort_q[gp];
      assign sch_pev[CJ_PEV_N*gp+CJ_PEV_FAILOVER]    = failover_q[gp];
      assign sch_pev[CJ_PEV_N*gp+CJ_PEV_TX_HELD]     = ev_held_q[gp];
    end
  endgenerate

  assign sch_pev_len     = ev_len_q;
  assign sch_port_failed = fail_sticky;
  assign sch_link_port   = link_port_q;
  assign sch_shed        = shed_q;
  assign sch_shed_drop   = shed_drop_q;

endmodule
