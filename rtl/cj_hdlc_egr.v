// Slow C&M transmitter: segment reassembly and the HDLC line toward the builder

module cj_hdlc_egr #(
    // Kept for a uniform instance list, not used inside
    /* verilator lint_off UNUSEDPARAM */
    parameter LINK    = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter RING_AW = 14,  // reassembly ring of 16 KB
    parameter SEG_AW  = 5    // window of 32 sequence numbers
) (
    input  wire          clk,
    input  wire          rst_n,
    // Only the bit order and segment size are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [1023:0] reg_lcfg_b0,
    input  wire [1023:0] reg_lcfg_b1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  23:0] reg_reorder_wait,
    input  wire          bld_bank,
    input  wire          prs_cm_valid,
    output wire          hdo_cm_ready,
    input  wire [  63:0] prs_cm_data,
    input  wire [   3:0] prs_cm_count,
    input  wire          prs_cm_first,
    input  wire          prs_cm_last,
    input  wire [  30:0] prs_cm_seq,
    input  wire          prs_cm_fseg,
    input  wire          prs_cm_end,
    input  wire          prs_cm_abort,
    input  wire [   2:0] prs_cm_last_bits,
    input  wire          prs_cm_cut,
    input  wire [   1:0] prs_cm_lost,
    input  wire          prs_cm_idle,
    output wire [   7:0] hdo_byte,
    input  wire          bld_cm_take,
    input  wire          bld_run,
    output wire [   2:0] hdo_ev
);

  // The shared constant files define far more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BYTE_AW = RING_AW;
  localparam USED_W = BYTE_AW + 1;
  localparam SEGS = 1 << SEG_AW;
  localparam IDX_W = SEG_AW + 1;  // index or count 0..SEGS
  localparam WOFF_W = USED_W + 1;  // window offset, one bit of headroom
  localparam [USED_W-1:0] RING_BYTES = {1'b1, {BYTE_AW{1'b0}}};
  localparam [30:0] BEHIND = 31'd1024;  // repeats recognised this far behind the head
  localparam [1:0] IN_IDLE = 2'd0;
  localparam [1:0] IN_CALC = 2'd1;
  localparam [1:0] IN_STREAM = 2'd2;
  localparam [1:0] IN_PREP = 2'd3;
  localparam DQ_AW = 5;  // 32 frames queued for the line
  localparam DQ_W = BYTE_AW + USED_W + 3 + USED_W;
  localparam PR_W = USED_W + 5;  // window start, 32 places of P_cm and one more

  // CONFIGURATION
  wire ho_msb = bld_bank ? reg_lcfg_b1[CJ_LC_CM_MSB_FIRST] : reg_lcfg_b0[CJ_LC_CM_MSB_FIRST];
  wire [10:0] ho_pcm = bld_bank ? reg_lcfg_b1[CJ_LC_PCM_LSB+:11] : reg_lcfg_b0[CJ_LC_PCM_LSB+:11];
  reg [10:0] pcm_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcm_q <= 11'd0;
    end else begin
      pcm_q <= ho_pcm;
    end
  end

  // REASSEMBLY WINDOW
  // Place n of the window starts n * P_cm past rs_fb + rs_base whatever frame
  // it belongs to, so its address never depends on an incomplete frame. The
  // three maps are relative to the head rs_f0.
  reg [1:0] in_state;
  reg rs_sync;  // rs_f0 is a valid head or reference
  reg rs_hunt;  // no window, waiting for a first segment
  reg rs_tail;  // the frame last counted may still send segments
  reg [30:0] rs_next;  // number that continues that frame
  reg [2*SEGS-1:0] rs_dmap;  // numbers discarded while the window was open
  reg rs_dval;  // rs_dmax is valid
  reg [30:0] rs_dmax;  // highest number discarded
  reg rs_lowv;  // rs_low is valid
  reg [30:0] rs_low;  // first head after a reset or an egress stop
  reg [30:0] rs_f0;
  reg [SEGS-1:0] rs_map;
  reg [SEGS-1:0] rs_fmap;
  reg [SEGS-1:0] rs_emap;
  reg [USED_W-1:0] rs_base;  // window start past the write pointer
  reg rs_force;
  reg [23:0] rs_timer;
  reg [BYTE_AW-1:0] rs_fb;
  reg [USED_W-1:0] rs_used;

  // SEGMENT IN FLIGHT
  reg [30:0] sg_seq;
  reg [SEG_AW-1:0] sg_lo;  // low bits of the distance, ready a cycle early
  reg [30:0] sg_d;
  reg sg_fseg;
  reg sg_follow;  // number is rs_next
  reg sg_above;  // number is above rs_dmax
  reg sg_below;  // number is below rs_low
  reg sg_end;
  reg sg_abort;
  reg [2:0] sg_lbits;
  reg sg_cut;  // header alone, nothing to store
  reg sg_cut_bad;  // cut, with a length the length rule refuses
  reg sg_acc;
  reg sg_ovf;
  reg [SEG_AW-1:0] sg_idx;
  reg [WOFF_W-1:0] sg_woff;
  reg [10:0] sg_bytes;

  // TX DESCRIPTORS
  reg [DQ_W-1:0] dq_mem[0:(1<<DQ_AW)-1];
  reg [DQ_AW-1:0] dq_wptr;
  reg [DQ_AW-1:0] dq_rptr;
  reg [DQ_AW:0] dq_cnt;
  wire dq_full = (dq_cnt == {1'b1, {DQ_AW{1'b0}}});
  wire dq_pop;
  wire tx_free_valid;
  wire [USED_W-1:0] tx_free_len;
  wire tx_sent;

  // EGRESS STOP
  // When a running timeline stops, the window, the ring, the descriptor queue
  // and the line are emptied once the input is between segments. The queued
  // frames, a frame cut on the line and the frames held in the window count
  // one each, a cycle at a time, while the input waits.
  reg fl_run_q;
  reg fl_req;
  reg fl_drain;  // queued segments from before the stop are discarded
  reg fl_any_q;  // window held a segment
  reg [SEG_AW-1:0] fl_top_q;  // highest held place
  reg [DQ_AW+1:0] fl_left;
  wire [IDX_W-1:0] fl_held;  // frames in the window, taken in idle cycles
  wire tx_busy;
  wire fl_busy = fl_req || (fl_left != {(DQ_AW + 2) {1'b0}});

  // HEAD DECODE
  wire [SEGS-1:0] rs_map_inc = rs_map + {{(SEGS - 1) {1'b0}}, 1'b1};
  wire rs_hole = (rs_map != {SEGS{1'b0}}) && ((rs_map_inc & rs_map) != {SEGS{1'b0}});
  wire rs_idle = (in_state == IN_IDLE);
  wire rs_move;
  wire dc_dirty;
  wire dc_complete;
  wire dc_broken;
  wire dc_good;
  wire dc_later_end;
  wire dc_later_drop;
  wire dc_empty_drop;
  wire [IDX_W-1:0] dc_shift_end;
  wire [IDX_W-1:0] dc_shift_drop;
  wire [USED_W-1:0] dc_len;
  wire [USED_W-1:0] dc_adv;
  wire [USED_W-1:0] dc_base_end;
  wire [USED_W-1:0] dc_base_drop;
  wire [10:0] dc_slack;
  wire [2:0] dc_lbits;
  wire dc_at_disc;
  wire dc_over_end;
  wire dc_over_drop;
  wire dc_low_far;
  wire dc_follow;
  wire rs_expired;
  wire end_we;
  wire [10:0] end_bytes;

  cj_hdlc_tx_head #(
      .SEG_AW(SEG_AW),
      .USED_W(USED_W)
  ) u_head (
      .clk             (clk),
      .rst_n           (rst_n),
      .pcm_q           (pcm_q),
      .rs_idle         (rs_idle),
      .rs_move         (rs_move),
      .rs_map          (rs_map),
      .rs_fmap         (rs_fmap),
      .rs_emap         (rs_emap),
      .rs_dmap         (rs_dmap[SEGS-1:0]),
      .rs_f0           (rs_f0),
      .rs_base         (rs_base),
      .rs_dval         (rs_dval),
      .rs_dmax         (rs_dmax),
      .rs_low          (rs_low),
      .rs_tail         (rs_tail),
      .rs_next         (rs_next),
      .rs_hole         (rs_hole),
      .rs_timer        (rs_timer),
      .reg_reorder_wait(reg_reorder_wait),
      .end_we          (end_we),
      .end_addr        (sg_seq[SEG_AW-1:0]),
      .end_bytes       (end_bytes),
      .end_lbits       (sg_lbits),
      .end_abort       (sg_abort),
      .dc_dirty        (dc_dirty),
      .dc_complete     (dc_complete),
      .dc_broken       (dc_broken),
      .dc_good         (dc_good),
      .dc_later_end    (dc_later_end),
      .dc_later_drop   (dc_later_drop),
      .dc_empty_drop   (dc_empty_drop),
      .dc_shift_end    (dc_shift_end),
      .dc_shift_drop   (dc_shift_drop),
      .dc_len          (dc_len),
      .dc_adv          (dc_adv),
      .dc_base_end     (dc_base_end),
      .dc_base_drop    (dc_base_drop),
      .dc_slack        (dc_slack),
      .dc_lbits        (dc_lbits),
      .dc_at_disc      (dc_at_disc),
      .dc_over_end     (dc_over_end),
      .dc_over_drop    (dc_over_drop),
      .dc_low_far      (dc_low_far),
      .dc_follow       (dc_follow),
      .rs_expired      (rs_expired),
      .fl_held         (fl_held)
  );

  // HEAD MOVE
  wire rs_ready = rs_idle && !dc_dirty && !fl_busy;
  wire fl_go = fl_req && rs_idle && !dc_dirty;
  wire rs_commit = rs_ready && dc_complete && (!dc_good || !dq_full);
  wire rs_keep = rs_commit && dc_good;
  // A frame with a discarded segment cannot complete, so it is dropped as
  // soon as it reaches the head instead of holding the line queue for the
  // reorder time. Its loss was counted at the discard.
  wire rs_drop = rs_ready && !dc_complete && (dc_broken || rs_expired || rs_force || dc_at_disc);
  assign rs_move = rs_commit || rs_drop;
  wire mv_over = rs_commit ? dc_over_end : dc_over_drop;
  wire mv_count = rs_drop ? !(dc_over_drop || dc_follow) : !dc_good;
  wire [IDX_W-1:0] mv_shift = rs_commit ? dc_shift_end : dc_shift_drop;
  wire mv_empty = rs_drop && dc_empty_drop;
  wire mv_later = rs_commit ? dc_later_end : dc_later_drop;
  wire [USED_W-1:0] rs_adv = dc_adv;

  reg [USED_W-1:0] rs_base_next;
  always @(*) begin
    if (!mv_later) begin
      rs_base_next = {USED_W{1'b0}};
    end else if (rs_keep) begin
      rs_base_next = {{(USED_W - 11) {1'b0}}, dc_slack};
    end else if (rs_commit) begin
      rs_base_next = dc_base_end;
    end else begin
      rs_base_next = dc_base_drop;
    end
  end

  // INPUT
  wire in_take = prs_cm_valid && ((in_state == IN_STREAM) || (rs_idle && !prs_cm_first));
  wire in_start = prs_cm_valid && prs_cm_first && rs_ready && !rs_move && !rs_force && !dc_broken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_run_q <= 1'b0;
      fl_req   <= 1'b0;
      fl_drain <= 1'b0;
      fl_left  <= {(DQ_AW + 2) {1'b0}};
    end else begin
      fl_run_q <= bld_run;
      if (fl_run_q && !bld_run) begin
        fl_req <= 1'b1;
      end else if (fl_go) begin
        fl_req <= 1'b0;
      end
      if (fl_run_q && !bld_run) begin
        fl_drain <= 1'b1;
      end else if (prs_cm_idle) begin
        fl_drain <= 1'b0;
      end
      if (fl_go) begin
        fl_left <= {1'b0, dq_cnt} + {{(DQ_AW + 1) {1'b0}}, tx_busy} + {1'b0, fl_held};
      end else if (fl_left != {(DQ_AW + 2) {1'b0}}) begin
        fl_left <= fl_left - 1'b1;
      end
    end
  end
  assign hdo_cm_ready = in_take;

  // Place and room, one cycle after the sequence difference
  wire [USED_W-1:0] rs_free = RING_BYTES - rs_used;
  wire [SEG_AW-1:0] pr_idx = sg_lo;
  wire [PR_W-1:0] pr_idx_off = {{(PR_W - SEG_AW) {1'b0}}, pr_idx} * {{(PR_W - 11) {1'b0}}, pcm_q};
  wire [PR_W-1:0] pr_base = {{(PR_W - USED_W) {1'b0}}, rs_base};
  wire [PR_W-1:0] pr_pcm = {{(PR_W - 11) {1'b0}}, pcm_q};
  wire [PR_W-1:0] pr_free = {{(PR_W - USED_W) {1'b0}}, rs_free};
  reg pr_room;
  reg pr_room0;
  reg [WOFF_W-1:0] pr_woff;

  always @(posedge clk) begin
    pr_room  <= (pr_base + pr_idx_off + pr_pcm <= pr_free);
    pr_room0 <= (pr_base + pr_pcm <= pr_free);
    pr_woff  <= pr_base[WOFF_W-1:0] + pr_idx_off[WOFF_W-1:0];
  end

  // Judgement on the first word
  wire cl_behind = (sg_d >= (31'h7FFF_FFFF - BEHIND + 31'd1));
  wire cl_win = (sg_d[30:SEG_AW] == {(31 - SEG_AW) {1'b0}});
  wire [SEG_AW-1:0] cl_idx = sg_d[SEG_AW-1:0];
  wire cl_empty = (rs_map == {SEGS{1'b0}});
  wire cl_fits = cl_win && pr_room;

  // An empty window meets a segment it cannot place as if it were hunting.
  // A segment inside the 32 numbers but past the head waits instead, so the
  // numbers it would skip are dropped and counted before it is judged again.
  wire cl_skip = cl_win && (cl_idx != {SEG_AW{1'b0}});
  wire cl_open = !rs_sync || rs_hunt || (cl_empty && !cl_behind && !cl_fits && !cl_skip);
  wire [SEG_AW-1:0] cl_place = cl_open ? {SEG_AW{1'b0}} : cl_idx;
  // Numbers below the first head after a reset were never judged, so a
  // segment there belongs to a frame not yet counted and is discarded as one
  wire cl_old = rs_sync && cl_behind && sg_below;
  wire cl_repeat = (rs_sync && cl_behind && !sg_below) || (!cl_open && cl_win && rs_map[cl_idx]);
  wire cl_new_head = cl_open && !cl_repeat && !cl_old && sg_fseg && pr_room0;
  wire cl_place_ok = !cl_open && !cl_repeat && cl_fits;
  wire cl_late = !cl_open && !cl_repeat && !cl_old && !cl_fits;

  // A segment never waits for the line side. When the head is a good complete
  // frame and the descriptor queue is full, the forced move could only come
  // after the line starts its next frame, so the segment is discarded and
  // counted instead. The queue state is the one of this judgement cycle.
  // A cut segment of a valid length is discarded wherever it would be stored
  // or would wait, so it is counted as lost and its number recorded.
  wire sg_drop = sg_cut && !sg_cut_bad;
  wire cl_lose = (cl_late && ((dc_complete && dc_good && dq_full) || sg_drop))
      || (cl_place_ok && sg_drop);
  wire cl_wait = cl_late && !cl_lose;
  wire cl_head = cl_new_head && !sg_drop;
  wire cl_acc = cl_head || (cl_place_ok && !sg_drop);
  wire cl_discard = !cl_acc && !cl_repeat && !cl_late && !cl_lose;
  wire cl_gone = cl_discard || cl_lose;

  // A segment without F that continues the frame last dropped or discarded
  // belongs to a frame already counted
  wire cl_follow = rs_tail && !sg_fseg && sg_follow;

  // Per-word bound against P_cm
  // The room left in the segment comes from registers alone, so the word
  // count from the input port meets only a 4-bit compare before the end
  // list and ring write enables. It gives the same result as comparing
  // sg_bytes + in_count with P_cm.
  wire [3:0] in_count = (prs_cm_count > 4'd8) ? 4'd8 : prs_cm_count;
  wire [WOFF_W-1:0] in_end_woff = sg_woff + {{(WOFF_W - 4) {1'b0}}, in_count};
  wire [10:0] in_bytes = sg_bytes + {7'd0, in_count};
  wire [11:0] in_room = {1'b0, pcm_q} - {1'b0, sg_bytes};  // negative past P_cm
  wire in_room_wide = !in_room[11] && (in_room[10:4] != 7'd0);
  wire in_fits = in_room_wide || (!in_room[11] && (in_room[3:0] >= in_count));
  wire in_full = (in_room == {8'd0, in_count});
  wire in_word = in_take && (in_state == IN_STREAM);
  wire in_wr = in_word && sg_acc && !sg_cut && !sg_ovf && in_fits;
  wire in_seg_end = in_word && prs_cm_last;
  wire in_seg_ok = !sg_cut && !sg_ovf && in_fits && (sg_end || in_full);
  assign end_we = in_seg_end && sg_acc && in_seg_ok && sg_end;
  assign end_bytes = in_bytes;

  wire [30:0] pp_dmax_d = sg_seq - rs_dmax;
  // Only the sign is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [30:0] pp_low_d = sg_seq - rs_low;
  /* verilator lint_on UNUSEDSIGNAL */

  // Length of a cut segment against the length rule
  wire [10:0] in_cut_len = prs_cm_data[10:0];
  wire in_cut_bad = (in_cut_len > pcm_q) || (!prs_cm_end && (in_cut_len != pcm_q));

  // LOST AT THE INPUT QUEUES
  // Both ports can lose a segment in one cycle, so the losses are counted
  // here and added to the reassembly count in cycles it does not use.
  reg [5:0] ls_pend;
  wire       ev1_busy = (rs_move && mv_count) || ((in_state == IN_CALC) && cl_gone && !cl_follow)
      || (fl_left != {(DQ_AW + 2) {1'b0}});
  wire ls_emit = !ev1_busy && (ls_pend != 6'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_pend <= 6'd0;
    end else begin
      ls_pend <= ls_pend + {5'd0, prs_cm_lost[0]} + {5'd0, prs_cm_lost[1]} - {5'd0, ls_emit};
    end
  end

  reg [2:0] ev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_state <= IN_IDLE;
      rs_sync  <= 1'b0;
      rs_hunt  <= 1'b1;
      rs_tail  <= 1'b0;
      rs_next  <= 31'd0;
      rs_dmap  <= {(2 * SEGS) {1'b0}};
      rs_dval  <= 1'b0;
      rs_dmax  <= 31'd0;
      rs_lowv  <= 1'b0;
      rs_low   <= 31'd0;
      rs_f0    <= 31'd0;
      rs_map   <= {SEGS{1'b0}};
      rs_fmap  <= {SEGS{1'b0}};
      rs_emap  <= {SEGS{1'b0}};
      rs_base  <= {USED_W{1'b0}};
      rs_force <= 1'b0;
      rs_timer <= 24'd0;
      rs_fb    <= {BYTE_AW{1'b0}};
      sg_acc   <= 1'b0;
      sg_ovf   <= 1'b0;
      sg_idx   <= {SEG_AW{1'b0}};
      sg_woff  <= {WOFF_W{1'b0}};
      sg_bytes <= 11'd0;
      ev_q     <= 3'd0;
    end else begin
      ev_q <= 3'd0;
      rs_timer <= !rs_hole ? 24'd0 : ((rs_timer == 24'hFFFFFF) ? rs_timer : rs_timer + 24'd1);

      // HEAD MOVES
      if (rs_move) begin
        ev_q[1]  <= mv_count;
        rs_force <= 1'b0;
        rs_timer <= 24'd0;
        rs_f0    <= rs_f0 + {{(31 - IDX_W) {1'b0}}, mv_shift};
        rs_map   <= mv_empty ? {SEGS{1'b0}} : (rs_map >> mv_shift);
        rs_fmap  <= mv_empty ? {SEGS{1'b0}} : (rs_fmap >> mv_shift);
        rs_emap  <= mv_empty ? {SEGS{1'b0}} : (rs_emap >> mv_shift);
        rs_base  <= rs_base_next;
        rs_hunt  <= mv_empty;
        rs_dmap  <= rs_dmap >> mv_shift;
        if (mv_over) begin
          rs_dval <= 1'b0;
        end
        if (dc_low_far) begin
          rs_lowv <= 1'b0;
        end
        if ((mv_empty && mv_count) || (rs_drop && dc_follow)) begin
          rs_tail <= mv_empty;
          rs_next <= rs_f0 + {{(31 - IDX_W) {1'b0}}, mv_shift};
        end
        if (rs_keep) begin
          rs_fb <= rs_fb + rs_adv[BYTE_AW-1:0];
        end
      end

      case (in_state)
        IN_PREP: begin
          in_state <= IN_CALC;
        end
        // A segment beyond the window or the ring space goes back to the
        // input while the frame at the head leaves, and is judged again.
        IN_CALC: begin
          in_state <= cl_wait ? IN_IDLE : IN_STREAM;
          rs_force <= cl_wait;
          sg_acc   <= cl_acc;
          sg_ovf   <= 1'b0;
          sg_idx   <= cl_place;
          sg_woff  <= cl_open ? {1'b0, rs_base} : pr_woff;
          sg_bytes <= 11'd0;
          ev_q[2]  <= cl_repeat;
          ev_q[1]  <= cl_gone && !cl_follow;
          if (cl_gone && !rs_hunt && (sg_d[30:SEG_AW+1] == {(30 - SEG_AW) {1'b0}})) begin
            rs_dmap[sg_d[SEG_AW:0]] <= 1'b1;
          end
          if (cl_head) begin
            rs_dmap <= {(2 * SEGS) {1'b0}};
            rs_lowv <= !rs_sync;
            rs_low  <= sg_seq;
            rs_sync <= 1'b1;
            rs_hunt <= 1'b0;
            rs_f0   <= sg_seq;
            if (sg_above) begin
              rs_dval <= 1'b0;
            end
          end
          if (cl_discard && rs_sync && !cl_old) begin
            rs_hunt <= 1'b1;
          end
          if (cl_gone) begin
            rs_tail <= !sg_end;
            rs_next <= sg_seq + 31'd1;
          end
          if (cl_gone && sg_above) begin
            rs_dval <= 1'b1;
            rs_dmax <= sg_seq;
          end
        end
        IN_STREAM: begin
          if (in_word) begin
            sg_woff  <= in_end_woff;
            sg_bytes <= in_bytes;
            sg_ovf   <= sg_ovf || !in_fits;
          end
          if (in_seg_end) begin
            in_state <= IN_IDLE;
            if (sg_acc && in_seg_ok) begin
              rs_map[sg_idx]  <= 1'b1;
              rs_fmap[sg_idx] <= sg_fseg;
              rs_emap[sg_idx] <= sg_end;
            end
          end
        end
        default: begin
          if (in_start) begin
            in_state <= IN_PREP;
          end
        end
      endcase

      // EGRESS STOP
      // A segment that continues a frame counted here is not counted again
      if (fl_go) begin
        rs_dmap  <= {(2 * SEGS) {1'b0}};
        rs_lowv  <= 1'b0;
        rs_sync  <= 1'b0;
        rs_hunt  <= 1'b1;
        rs_tail  <= fl_any_q;
        rs_next  <= rs_f0 + {{(31 - SEG_AW) {1'b0}}, fl_top_q} + 31'd1;
        rs_dval  <= 1'b0;
        rs_map   <= {SEGS{1'b0}};
        rs_fmap  <= {SEGS{1'b0}};
        rs_emap  <= {SEGS{1'b0}};
        rs_base  <= {USED_W{1'b0}};
        rs_force <= 1'b0;
        rs_timer <= 24'd0;
        rs_fb    <= {BYTE_AW{1'b0}};
      end
      if (fl_left != {(DQ_AW + 2) {1'b0}}) begin
        ev_q[1] <= 1'b1;
      end
      if (ls_emit) begin
        ev_q[1] <= 1'b1;
      end
      ev_q[0] <= tx_sent;
    end
  end

  // The sequence number is only registered here, and its comparisons are made
  // in IN_PREP, which keeps the input port off the 31-bit subtracts.
  always @(posedge clk) begin
    if (in_start) begin
      sg_seq     <= prs_cm_seq;
      sg_lo      <= prs_cm_seq[SEG_AW-1:0] - rs_f0[SEG_AW-1:0];
      sg_fseg    <= prs_cm_fseg;
      sg_end     <= prs_cm_end;
      sg_abort   <= prs_cm_abort;
      sg_lbits   <= prs_cm_last_bits;
      sg_cut     <= prs_cm_cut || fl_drain;
      sg_cut_bad <= prs_cm_cut && !fl_drain && in_cut_bad;
    end
    if (in_state == IN_PREP) begin
      sg_d      <= sg_seq - rs_f0;
      sg_follow <= (sg_seq == rs_next);
      sg_above  <= !rs_dval || ((pp_dmax_d != 31'd0) && !pp_dmax_d[30]);
      sg_below  <= rs_lowv && pp_low_d[30];
    end
  end

  // Highest held place, for the egress stop
  integer top;
  always @(posedge clk) begin
    fl_any_q <= (rs_map != {SEGS{1'b0}});
    fl_top_q <= {SEG_AW{1'b0}};
    for (top = 0; top < SEGS; top = top + 1) begin
      if (rs_map[top]) begin
        fl_top_q <= top[SEG_AW-1:0];
      end
    end
  end

  assign hdo_ev = ev_q;

  // RING SPACE
  // A frame frees its own bytes and the window space left ahead of it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_used <= {USED_W{1'b0}};
    end else if (fl_go) begin
      rs_used <= {USED_W{1'b0}};
    end else begin
      rs_used <= rs_used + (rs_keep ? rs_adv : {USED_W{1'b0}})
          - (tx_free_valid ? tx_free_len : {USED_W{1'b0}});
    end
  end

  // TX DESCRIPTOR QUEUE
  wire            dq_push = rs_keep;
  wire [DQ_W-1:0] dq_head = dq_mem[dq_rptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_wptr <= {DQ_AW{1'b0}};
      dq_rptr <= {DQ_AW{1'b0}};
      dq_cnt  <= {(DQ_AW + 1) {1'b0}};
    end else if (fl_go) begin
      dq_wptr <= {DQ_AW{1'b0}};
      dq_rptr <= {DQ_AW{1'b0}};
      dq_cnt  <= {(DQ_AW + 1) {1'b0}};
    end else begin
      if (dq_push) begin
        dq_wptr <= dq_wptr + 1'b1;
      end
      if (dq_pop) begin
        dq_rptr <= dq_rptr + 1'b1;
      end
      dq_cnt <= dq_cnt + {{DQ_AW{1'b0}}, dq_push} - {{DQ_AW{1'b0}}, dq_pop};
    end
  end

  always @(posedge clk) begin
    if (dq_push) begin
      dq_mem[dq_wptr] <= {rs_fb + rs_base[BYTE_AW-1:0], dc_len, dc_lbits, rs_adv};
    end
  end

  // RING
  wire               rd_en;
  wire [BYTE_AW-1:0] rd_addr;
  wire [        7:0] rd_byte;

  cj_hdlc_tx_ring #(
      .BYTE_AW(BYTE_AW)
  ) u_ring (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_wr   (in_wr),
      .in_addr (rs_fb + sg_woff[BYTE_AW-1:0]),
      .in_data (prs_cm_data),
      .in_count(in_count),
      .rd_en   (rd_en),
      .rd_addr (rd_addr),
      .rd_byte (rd_byte)
  );

  // LINE SIDE

  cj_hdlc_tx_line #(
      .RING_AW(BYTE_AW)
  ) u_line (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_msb     (ho_msb),
      .dq_valid    (dq_cnt != {(DQ_AW + 1) {1'b0}}),
      .dq_base     (dq_head[DQ_W-1-:BYTE_AW]),
      .dq_len      (dq_head[2*USED_W+2:USED_W+3]),
      .dq_last_bits(dq_head[USED_W+2:USED_W]),
      .dq_free     (dq_head[USED_W-1:0]),
      .dq_pop      (dq_pop),
      .rd_en       (rd_en),
      .rd_addr     (rd_addr),
      .rd_data     (rd_byte),
      .free_valid  (tx_free_valid),
      .free_len    (tx_free_len),
      .hdo_byte    (hdo_byte),
      .bld_cm_take (bld_cm_take),
      .flush       (fl_go),
      .busy        (tx_busy),
      .sent        (tx_sent)
  );

endmodule
