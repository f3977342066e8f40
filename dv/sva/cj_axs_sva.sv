// Assertions of the scatter half of the AxC container mapper.

module cj_axs_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        axs_rd_valid,
    input logic        pob_ax_ready,
    input logic [ 4:0] axs_rd_flow,
    input logic [27:0] axs_rd_pos,
    input logic        axs_rd_bank,
    input logic        pob_ax_valid,
    input logic        axs_iq_valid,
    input logic        bld_iq_ready,
    input logic [63:0] axs_iq_data,
    input logic        axs_iq_last,
    input logic        iss_step,
    input logic        tag_full,
    input logic        tag_empty,
    input logic        d1_valid,
    input logic        out_full,
    input logic        p3_valid,
    input logic        p3_half,
    input logic        p3_done,
    input logic [ 1:0] half_state_0,
    input logic [ 1:0] half_state_1,
    input logic        drain_issue,
    input logic        drain_ptr
);

  localparam [1:0] HALF_FILL = 2'd1;
  localparam [1:0] HALF_READY = 2'd2;

  logic [1:0] p3_state;
  logic [1:0] drain_state;

  assign p3_state    = p3_half ? half_state_1 : half_state_0;
  assign drain_state = drain_ptr ? half_state_1 : half_state_0;

  // HANDSHAKES
  property p_hold_rd;
    @(posedge clk) disable iff (!rst_n) axs_rd_valid && !pob_ax_ready |=> axs_rd_valid && $stable(
        axs_rd_flow
    ) && $stable(
        axs_rd_pos
    ) && $stable(
        axs_rd_bank
    );
  endproperty
  a_hold_rd :
  assert property (p_hold_rd);

  property p_hold_iq;
    @(posedge clk) disable iff (!rst_n) axs_iq_valid && !bld_iq_ready |=> axs_iq_valid && $stable(
        axs_iq_data
    ) && $stable(
        axs_iq_last
    );
  endproperty
  a_hold_iq :
  assert property (p_hold_iq);

  // QUEUES
  a_tag_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) iss_step |-> !tag_full);
  a_answer_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n) pob_ax_valid |-> !tag_empty);
  a_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) d1_valid |-> !out_full);

  // HALVES
  a_place_into_fill :
  assert property (@(posedge clk) disable iff (!rst_n) p3_valid |-> p3_state == HALF_FILL);
  a_done_from_fill :
  assert property (@(posedge clk) disable iff (!rst_n) p3_done |-> p3_state == HALF_FILL);
  a_drain_ready :
  assert property (@(posedge clk) disable iff (!rst_n) drain_issue |-> drain_state == HALF_READY);

endmodule

bind cj_axc_scatter cj_axs_sva u_cj_axs_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .axs_rd_valid(axs_rd_valid),
    .pob_ax_ready(pob_ax_ready),
    .axs_rd_flow (axs_rd_flow),
    .axs_rd_pos  (axs_rd_pos),
    .axs_rd_bank (axs_rd_bank),
    .pob_ax_valid(pob_ax_valid),
    .axs_iq_valid(axs_iq_valid),
    .bld_iq_ready(bld_iq_ready),
    .axs_iq_data (axs_iq_data),
    .axs_iq_last (axs_iq_last),
    .iss_step    (iss_step),
    .tag_full    (tag_full),
    .tag_empty   (tag_empty),
    .d1_valid    (d1_valid),
    .out_full    (u_out_fifo.full),
    .p3_valid    (p3_valid),
    .p3_half     (p3_half),
    .p3_done     (p3_done),
    .half_state_0(half_state[0]),
    .half_state_1(half_state[1]),
    .drain_issue (drain_issue),
    .drain_ptr   (drain_ptr)
);
