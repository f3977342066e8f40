// Checker for the register unit, bound into cj_reg.

module cj_reg_sva (
    input logic          clk,
    input logic          rst_n,
    input logic          pclk,
    input logic          presetn,
    input logic          psel,
    input logic          penable,
    input logic          pready,
    input logic          pslverr,
    input logic [  31:0] prdata,
    input logic          irq,
    input logic [  19:0] g_irq_status,
    input logic [  19:0] g_irq_enable,
    input logic [4095:0] reg_lcfg_b0,
    input logic [4095:0] reg_lcfg_b1,
    input logic [   3:0] reg_act_bank,
    input logic [   3:0] reg_cmt_busy,
    input logic [  79:0] reg_cmt_hf,
    input logic          reg_tbl_we,
    input logic          reg_tbl_re,
    input logic [   1:0] reg_tbl_link,
    input logic          reg_tbl_bank,
    input logic [   3:0] pkt_fev_valid,
    input logic [  23:0] pkt_fev_flow,
    input logic [  15:0] pkt_fev_code,
    input logic [   3:0] reg_pkt_fev_ready,
    input logic [   3:0] pob_fev_valid,
    input logic [  23:0] pob_fev_flow,
    input logic [  15:0] pob_fev_code,
    input logic [   3:0] reg_pob_fev_ready,
    input logic          prs_fev_valid,
    input logic [   7:0] prs_fev_flow,
    input logic [   3:0] prs_fev_code,
    input logic          reg_prs_fev_ready,
    input logic          init_done,
    input logic          fc_rd_req,
    input logic          fc_rd_valid,
    input logic [   8:0] fc_grant,
    input logic          apb_alive,
    input logic          eng_req,
    input logic          eng_ack,
    input logic          eng_armed,
    input logic          eng_open,
    input logic [   2:0] eng_state,
    input logic [  31:0] eng_rdata,
    input logic          eng_err,
    input logic          apb_req_write,
    input logic [  17:0] apb_req_addr,
    input logic [  31:0] apb_req_wdata
);

  localparam logic [2:0] E_IDLE = 3'd0;
  localparam logic [2:0] E_DEC = 3'd1;
  localparam logic [2:0] E_RESP = 3'd5;
  localparam logic [2:0] E_DONE = 3'd6;
  localparam logic [19:0] HF_MOD = 20'd614400;

  // APB
  a_pready_in_access :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> psel && penable);
  a_pslverr_with_pready :
  assert property (@(posedge pclk) disable iff (!presetn) pslverr |-> pready);
  a_prdata_zero_on_error :
  assert property (@(posedge pclk) disable iff (!presetn) pslverr |-> prdata == 32'd0);
  a_pready_one_cycle :
  assert property (@(posedge pclk) disable iff (!presetn) pready |=> !pready);

  // Bridge, core side
  a_take_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_state == E_DEC && $past(eng_state) == E_IDLE |-> $past(eng_armed && eng_req && init_done));
  a_take_on_two_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_state == E_DEC && $past(eng_state) == E_IDLE |-> $past(eng_req) && $past(eng_req, 2));
  a_armed_idle :
  assert property (@(posedge clk) disable iff (!rst_n) eng_armed |-> eng_state == E_IDLE && !eng_ack);
  a_armed_after_low :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(eng_armed) |-> !$past(eng_req));
  a_ack_rises_on_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(eng_ack) |-> $past(eng_state) == E_RESP);
  a_ack_falls_on_release :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(eng_ack) |-> !$past(eng_req));
  a_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n) eng_ack |-> eng_state == E_DONE);
  a_answer_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $changed({eng_rdata, eng_err}) |-> $rose(eng_ack));
  a_payload_stable_at_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_state == E_IDLE && eng_armed && eng_req && init_done |-> $stable(
      {apb_req_write, apb_req_addr, apb_req_wdata}
  ));
  a_open_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(eng_open) |-> $past(apb_alive && init_done && eng_armed && !eng_req));
  a_open_needs_clear :
  assert property (@(posedge clk) disable iff (!rst_n) eng_open |-> init_done);

  // Flow event handshakes
  genvar l;
  generate
    for (l = 0; l < 4; l++) begin : g_src
      a_pkt_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          pkt_fev_valid[l] && !reg_pkt_fev_ready[l] |=> pkt_fev_valid[l] &&
          $stable(
          pkt_fev_flow[6*l+:6]
      ) && $stable(
          pkt_fev_code[4*l+:4]
      ));
      a_pob_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          pob_fev_valid[l] && !reg_pob_fev_ready[l] |=> pob_fev_valid[l] &&
          $stable(
          pob_fev_flow[6*l+:6]
      ) && $stable(
          pob_fev_code[4*l+:4]
      ));
      a_pkt_ready_falls_on_push :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          reg_pkt_fev_ready[l]
      ) |-> $past(
          pkt_fev_valid[l]
      ));
      a_pob_ready_falls_on_push :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          reg_pob_fev_ready[l]
      ) |-> $past(
          pob_fev_valid[l]
      ));
      a_pkt_flow_range :
      assert property (@(posedge clk) disable iff (!rst_n) pkt_fev_valid[l] |-> pkt_fev_flow[6*l+:6] < 6'd36);
      a_pob_flow_range :
      assert property (@(posedge clk) disable iff (!rst_n) pob_fev_valid[l] |-> pob_fev_flow[6*l+:6] < 6'd36);

      // Banks
      a_flip_at_completion :
      assert property (@(posedge clk) disable iff (!rst_n) $changed(
          reg_act_bank[l]
      ) |-> $past(
          reg_cmt_busy[l]
      ) && !reg_cmt_busy[l]);
      a_completion_flips :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          reg_cmt_busy[l]
      ) |-> $changed(
          reg_act_bank[l]
      ));
      a_label_stable :
      assert property (@(posedge clk) disable iff (!rst_n) reg_cmt_busy[l] && $past(
          reg_cmt_busy[l]
      ) |-> $stable(
          reg_cmt_hf[20*l+:20]
      ));
      a_label_ahead :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          reg_cmt_busy[l]
      ) |-> $stable(
          reg_cmt_hf[20*l+:20]
      ) && $past(
          $stable(reg_cmt_hf[20*l+:20])
      ) && $past(
          $stable(reg_cmt_hf[20*l+:20]), 2
      ) && $past(
          $stable(reg_cmt_hf[20*l+:20]), 3
      ));
      a_label_range :
      assert property (@(posedge clk) disable iff (!rst_n) reg_cmt_hf[20*l+:20] < HF_MOD);
      a_pending_locked :
      assert property (@(posedge clk) disable iff (!rst_n) reg_cmt_busy[l] && $past(
          reg_cmt_busy[l]
      ) |-> $stable(
          reg_act_bank[l] ? reg_lcfg_b0[1024*l+:1024] : reg_lcfg_b1[1024*l+:1024]
      ));
      a_active_stable :
      assert property (@(posedge clk) disable iff (!rst_n) $stable(
          reg_act_bank[l]
      ) |-> $stable(
          reg_act_bank[l] ? reg_lcfg_b1[1024*l+:1024] : reg_lcfg_b0[1024*l+:1024]
      ));
    end
  endgenerate

  a_prs_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_fev_valid && !reg_prs_fev_ready |=> prs_fev_valid && $stable(
      prs_fev_flow
  ) && $stable(
      prs_fev_code
  ));
  a_prs_ready_falls_on_push :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      reg_prs_fev_ready
  ) |-> $past(
      prs_fev_valid
  ));
  a_prs_flow_range :
  assert property (@(posedge clk) disable iff (!rst_n) prs_fev_valid |-> prs_fev_flow < 8'd144);
  a_one_event_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fc_grant));
  a_no_event_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> fc_grant == 9'd0);
  a_counter_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n) fc_rd_req && init_done |-> ##3 fc_rd_valid);

  // Table bus
  a_tbl_one_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) !(reg_tbl_we && reg_tbl_re));
  a_tbl_single_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_tbl_we || reg_tbl_re |=> !reg_tbl_we && !reg_tbl_re);
  a_tbl_pending_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_tbl_we || reg_tbl_re |-> reg_tbl_bank == !reg_act_bank[reg_tbl_link]);
  // The commit snoop merges a table word over two cycles
  a_tbl_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) reg_tbl_we |=> !reg_tbl_we [* 3]);
  a_tbl_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) reg_tbl_we |-> !reg_cmt_busy[reg_tbl_link]);

  // Interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(
      |(g_irq_status & g_irq_enable)
  ));

endmodule

bind cj_reg cj_reg_sva u_cj_reg_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .pclk             (pclk),
    .presetn          (presetn),
    .psel             (psel),
    .penable          (penable),
    .pready           (pready),
    .pslverr          (pslverr),
    .prdata           (prdata),
    .irq              (irq),
    .g_irq_status     (g_irq_status),
    .g_irq_enable     (g_irq_enable),
    .reg_lcfg_b0      (reg_lcfg_b0),
    .reg_lcfg_b1      (reg_lcfg_b1),
    .reg_act_bank     (reg_act_bank),
    .reg_cmt_busy     (reg_cmt_busy),
    .reg_cmt_hf       (reg_cmt_hf),
    .reg_tbl_we       (reg_tbl_we),
    .reg_tbl_re       (reg_tbl_re),
    .reg_tbl_link     (reg_tbl_link),
    .reg_tbl_bank     (reg_tbl_bank),
    .pkt_fev_valid    (pkt_fev_valid),
    .pkt_fev_flow     (pkt_fev_flow),
    .pkt_fev_code     (pkt_fev_code),
    .reg_pkt_fev_ready(reg_pkt_fev_ready),
    .pob_fev_valid    (pob_fev_valid),
    .pob_fev_flow     (pob_fev_flow),
    .pob_fev_code     (pob_fev_code),
    .reg_pob_fev_ready(reg_pob_fev_ready),
    .prs_fev_valid    (prs_fev_valid),
    .prs_fev_flow     (prs_fev_flow),
    .prs_fev_code     (prs_fev_code),
    .reg_prs_fev_ready(reg_prs_fev_ready),
    .init_done        (init_done),
    .fc_rd_req        (fc_rd_req),
    .fc_rd_valid      (fc_rd_valid),
    .fc_grant         (u_fcnt.fc_grant),
    .apb_alive        (apb_alive),
    .eng_req          (eng_req),
    .eng_ack          (eng_ack),
    .eng_armed        (eng_armed),
    .eng_open         (eng_open),
    .eng_state        (eng_state),
    .eng_rdata        (eng_rdata),
    .eng_err          (eng_err),
    .apb_req_write    (apb_req_write),
    .apb_req_addr     (apb_req_addr),
    .apb_req_wdata    (apb_req_wdata)
);

// Checker for the APB side of the bridge, bound into cj_reg_apb.

module cj_reg_apb_sva (
    input logic        pclk,
    input logic        presetn,
    input logic        psel,
    input logic        penable,
    input logic        pready,
    input logic        pslverr,
    input logic        apb_wait,
    input logic        apb_done,
    input logic        apb_known,
    input logic        apb_start,
    input logic        apb_bad_strb,
    input logic        apb_ack_p,
    input logic        apb_ack_seen,
    input logic        apb_core_ready_p,
    input logic        apb_write_q,
    input logic [17:0] apb_addr_q,
    input logic [31:0] apb_wdata_q
);

  // APB
  a_bridge_pready_in_access :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> psel && penable);
  a_bridge_refuse_at_once :
  assert property (@(posedge pclk) disable iff (!presetn)
      psel && !penable && !apb_wait && !apb_done && apb_known && !apb_core_ready_p |=> pready && pslverr);
  a_bridge_no_refusal_unknown :
  assert property (@(posedge pclk) disable iff (!presetn)
      pslverr && !$past(apb_known) |-> $past(apb_bad_strb));

  // Request
  a_bridge_request_on_start :
  assert property (@(posedge pclk) disable iff (!presetn) $rose(apb_wait) |-> $past(apb_start));
  a_bridge_start_when_idle :
  assert property (@(posedge pclk) disable iff (!presetn)
      apb_start |-> apb_core_ready_p && !apb_ack_p && !apb_wait);
  a_bridge_payload_on_start :
  assert property (@(posedge pclk) disable iff (!presetn)
      !$past(apb_start) |-> $stable({apb_write_q, apb_addr_q, apb_wdata_q}));

  // Answer
  a_bridge_request_falls_on_answer :
  assert property (@(posedge pclk) disable iff (!presetn) $fell(apb_wait) |-> pready);
  a_bridge_answer_on_two_samples :
  assert property (@(posedge pclk) disable iff (!presetn)
      $fell(apb_wait) && !pslverr |-> $past(apb_ack_p) && $past(apb_ack_p, 2) && $past(apb_wait, 2));
  a_bridge_answer_in_time :
  assert property (@(posedge pclk) disable iff (!presetn) apb_wait && apb_ack_p && apb_ack_seen |=> pready);
  a_bridge_error_on_core_reset :
  assert property (@(posedge pclk) disable iff (!presetn)
      apb_wait && !(apb_ack_p && apb_ack_seen) && !apb_core_ready_p |=> pready && pslverr);

endmodule

bind cj_reg_apb cj_reg_apb_sva u_cj_reg_apb_sva (
    .pclk            (pclk),
    .presetn         (presetn),
    .psel            (psel),
    .penable         (penable),
    .pready          (pready),
    .pslverr         (pslverr),
    .apb_wait        (apb_wait),
    .apb_done        (apb_done),
    .apb_known       (apb_known),
    .apb_start       (apb_start),
    .apb_bad_strb    (apb_bad_strb),
    .apb_ack_p       (apb_ack_p),
    .apb_ack_seen    (apb_ack_seen),
    .apb_core_ready_p(apb_core_ready_p),
    .apb_write_q     (apb_write_q),
    .apb_addr_q      (apb_addr_q),
    .apb_wdata_q     (apb_wdata_q)
);

// Checker for the commit of one link, bound into cj_reg_commit.

module cj_reg_commit_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] cm_state,
    input logic       sc_busy,
    input logic       mp_on,
    input logic       mp_v1,
    input logic       mp_v2
);

  localparam logic [3:0] V_SCALAR = 4'd1;
  localparam logic [3:0] V_DRAIN = 4'd3;

  // SLOW C&M MAP SWEEP
  // The drain reads the line rate result when the scan pipeline is empty.
  // The map sum takes its last byte count two cycles after the last map read
  // and the rate follows a cycle later, so the sweep must have been idle in
  // the cycle before that read.
  logic mp_swept;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mp_swept <= 1'b0;
    else if (cm_state == V_SCALAR) mp_swept <= 1'b0;
    else if (mp_on) mp_swept <= 1'b1;
  end

  a_sweep_before_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_state == V_DRAIN && !sc_busy |-> mp_swept && $past(!mp_on && !mp_v1 && !mp_v2));

endmodule

bind cj_reg_commit cj_reg_commit_sva u_cj_reg_commit_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .cm_state(cm_state),
    .sc_busy (sc_busy),
    .mp_on   (u_map.mp_on),
    .mp_v1   (u_map.mp_v1),
    .mp_v2   (u_map.mp_v2)
);
