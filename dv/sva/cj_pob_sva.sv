// Bound checker of the playout buffer

module cj_pob_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        clr_busy,
    input logic        prs_pb_valid,
    input logic        pob_pb_ready,
    input logic [63:0] prs_pb_data,
    input logic        prs_pb_first,
    input logic        prs_pb_last,
    input logic [ 5:0] prs_pb_flow,
    input logic [27:0] prs_pb_pos,
    input logic        axs_rd_valid,
    input logic        pob_ax_ready,
    input logic [ 4:0] axs_rd_flow,
    input logic [27:0] axs_rd_pos,
    input logic        axs_rd_bank,
    input logic        pob_ax_valid,
    input logic [63:0] pob_ax_data,
    input logic        pob_ax_hit,
    input logic        pob_ax_last,
    input logic        bld_cr_valid,
    input logic        pob_cr_ready,
    input logic [27:0] bld_cr_pos,
    input logic [ 4:0] bld_cr_nbytes,
    input logic        pob_cr_valid,
    input logic [63:0] pob_cr_data,
    input logic        pob_cr_hit,
    input logic        pob_fev_valid,
    input logic [ 5:0] pob_fev_flow,
    input logic [ 3:0] pob_fev_code,
    input logic [ 7:0] pob_fev_amount,
    input logic        reg_pob_fev_ready,
    input logic [ 3:0] fev_cnt,
    input logic        fev_push,
    input logic        fev_pop,
    input logic        rd_hold,
    input logic        crd_hold,
    input logic        rd_ev_valid,
    input logic [ 5:0] rd_ev_flow,
    input logic        crd_ev_valid,
    input logic        crd_ev_flow,
    input logic [33:0] lost_full,
    input logic        out_ram_req,
    input logic        out_ram_gnt,
    input logic [12:0] out_ram_addr,
    input logic [ 1:0] wr_bank_req,
    input logic [ 1:0] wr_bank_we,
    input logic [ 1:0] wr_bank_gnt,
    input logic        rd_vwr_en,
    input logic        wr_vwr_req,
    input logic        wr_vwr_gnt,
    input logic        rd_vrd_en,
    input logic        wr_vrd_req,
    input logic        wr_vrd_gnt,
    input logic [10:0] cfg_d,
    input logic [27:0] rd_f,
    input logic        rd_job_done,
    // writer internals
    input logic [ 3:0] wr_state,
    input logic [27:0] wr_d,
    input logic [ 8:0] wr_nbf,
    input logic [ 3:0] wq_cnt,
    input logic        wq_push,
    input logic [ 7:0] wq_done,
    input logic [ 2:0] wq_rp,
    input logic [13:0] wq_retired,
    input logic        pk_valid,
    input logic        pk_take,
    input logic        stg_take,
    input logic        stg_release,
    input logic [ 1:0] stg_full,
    input logic [ 1:0] stg_taken,
    input logic        stg_rbuf,
    input logic        stg_dbuf,
    // reader internals
    input logic        ra0_fire,
    input logic        ra0_same,
    input logic [ 3:0] rd_pend,
    input logic [ 2:0] q_cnt,
    input logic        ra3_v,
    // control path internals
    input logic        bld_cr_ctrl,
    input logic        bld_org_valid,
    input logic [12:0] bld_cr_boff,
    input logic        bld_cr_bank,
    input logic        pob_cr_last,
    input logic        wr_ctl,
    input logic [19:0] cw_d,
    input logic [ 7:0] cw_kef,
    input logic [ 7:0] cw_rh,
    input logic        c0_fire,
    input logic        c0_same,
    input logic [ 3:0] crd_pend,
    input logic        crd_job_done,
    input logic [ 2:0] crd_q_cnt,
    input logic        crd_c4_v,
    input logic [ 1:0] crd_clr,
    input logic        wr_cv_wr_req,
    input logic        wr_cv_wr_gnt,
    input logic        wr_cv_wr_par,
    input logic        wr_vwr_ctl,
    input logic        wr_vrd_ctl,
    input logic [ 3:0] wr_avw_req,
    input logic [ 3:0] wr_avw_free,
    input logic [14:0] rd_vwr_addr,
    input logic [14:0] rd_vrd_addr,
    input logic [14:0] wr_vrd_addr,
    // merged LOST counts
    input logic        ev_take_lost,
    input logic        lost_big,
    input logic [ 5:0] lost_ptr,
    // window rules
    input logic        cw_snap,
    input logic [27:0] wr_pos,
    input logic        cl_take,
    input logic [ 9:0] cl_slot0,
    input logic [ 1:0] cl_lap0,
    input logic [ 8:0] cl_vcount,
    input logic [ 2:0] wr_vwr_data,
    input logic [51:0] wr_avw_addr,
    input logic [27:0] ra0_pos,
    input logic [ 4:0] ra2_flow,
    input logic [ 9:0] ra2_slot,
    input logic        ra3_hit,
    // bank agreement
    input logic [63:0] tb_en,
    input logic [11:0] tb_nc      [64],
    input logic [15:0] tb_ring    [64],
    input logic [31:0] tb_same,
    input logic        wr_drop,
    input logic [ 8:0] wr_vcount,
    input logic        wr_cfg_same,
    input logic [ 3:0] ct_en,
    input logic [31:0] ct_khf,
    input logic [51:0] ct_vbytes,
    input logic [63:0] ct_ring,
    input logic [31:0] ct_ring_hf,
    input logic [ 7:0] lag_b0,
    input logic [ 7:0] lag_b1,
    input logic [ 1:0] ct_same
);

  localparam logic [3:0] WR_S_VRD = 4'd6;  // state encoding of cj_pob_wr
  localparam int FEV_D = 8;
  localparam int WQ_D = 8;
  localparam int QD = 4;

  // HANDSHAKES
  a_pb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    prs_pb_valid && !pob_pb_ready |=> prs_pb_valid && $stable(
      prs_pb_data
  ) && $stable(
      prs_pb_first
  ) && $stable(
      prs_pb_last
  ) && $stable(
      prs_pb_flow
  ) && $stable(
      prs_pb_pos
  ));

  a_ax_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axs_rd_valid && !pob_ax_ready |=> axs_rd_valid && $stable(
      axs_rd_flow
  ) && $stable(
      axs_rd_pos
  ) && $stable(
      axs_rd_bank
  ));

  a_cr_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    bld_cr_valid && !pob_cr_ready |=> bld_cr_valid && $stable(
      bld_cr_pos
  ) && $stable(
      bld_cr_nbytes
  ) && $stable(
      bld_cr_ctrl
  ) && $stable(
      bld_cr_boff
  ) && $stable(
      bld_cr_bank
  ));

  a_cr_req_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    bld_cr_valid |-> bld_cr_nbytes != 0 && bld_cr_nbytes <= 20);

  a_fev_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pob_fev_valid && !reg_pob_fev_ready |=> pob_fev_valid && $stable(
      pob_fev_flow
  ) && $stable(
      pob_fev_code
  ) && $stable(
      pob_fev_amount
  ));

  // EVENT PATH
  a_readers_not_held_by_events :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_hold || crd_hold) |-> clr_busy);

  a_lost_count_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rd_ev_valid && lost_full[rd_ev_flow]) && !(crd_ev_valid && lost_full[32+crd_ev_flow]));

  a_fev_amount :
  assert property (@(posedge clk) disable iff (!rst_n)
    pob_fev_valid |-> pob_fev_amount != 0 && (pob_fev_code == 4'd8 || pob_fev_amount == 1));

  a_closed_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n)
    clr_busy |-> !pob_pb_ready && !pob_ax_ready && !pob_cr_ready);

  // FIFOS
  a_fev_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fev_cnt <= FEV_D && !(fev_push && fev_cnt == FEV_D));

  a_fev_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fev_pop |-> fev_cnt != 0);

  a_wq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wq_cnt <= WQ_D && !(wq_push && wq_cnt == WQ_D));

  // The decision holds its packet until the stream stage takes it.
  a_hand_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pk_valid && !pk_take |=> pk_valid);

  // The writer decides only complete, undecided buffers and releases only decided ones, in order.
  a_stage_take :
  assert property (@(posedge clk) disable iff (!rst_n) stg_take |-> stg_full[stg_dbuf] && !stg_taken[stg_dbuf]);

  a_stage_release :
  assert property (@(posedge clk) disable iff (!rst_n) stg_release |-> stg_full[stg_rbuf] && stg_taken[stg_rbuf]);

  // NO LOST OR DOUBLED WRITE
  // Every queue entry is written exactly once: the writes granted so far equal the entries
  // retired plus those still queued and marked written.
  longint wq_writes;
  int wq_marked;
  always_comb begin
    wq_marked = 0;
    for (int i = 0; i < WQ_D; i++) begin
      if (i < int'(wq_cnt) && wq_done[3'(int'(wq_rp) + i)]) wq_marked++;
    end
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_writes <= 0;
    end else begin
      wq_writes <= wq_writes + longint'(wr_bank_gnt[0] && wr_bank_we[0]) + longint'(wr_bank_gnt[1] && wr_bank_we[1]);
    end
  end

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    wq_writes[13:0] == 14'(wq_retired + 14'(wq_marked)));

  a_job_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) q_cnt <= QD && !(ra3_v && q_cnt == QD));

  a_pend_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rd_job_done |-> rd_pend != 0);

  // WINDOW
  // An accepted packet starts strictly after f and ends before f + D.
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_state == WR_S_VRD && !wr_ctl |-> wr_d != 0 && wr_d[27:11] == 0 && {1'b0, wr_d[10:0]} + {3'd0, wr_nbf} <= {1'b0, cfg_d});

  // The reader moves to a new position only after every read of the old one has gone to the RAM.
  a_advance_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n) ra0_fire && !ra0_same |-> rd_pend == 0);

  // An accepted control packet starts strictly after fc and ends before fc + RING_HF.
  a_ctl_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_state == WR_S_VRD && wr_ctl |-> cw_d != 0 && cw_d[19:9] == 0 && {1'b0, cw_d[8:0]} + {2'b00, cw_kef} <= {2'b00, cw_rh});

  a_ctl_advance_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n) c0_fire && !c0_same |-> crd_pend == 0);

  a_ctl_pend_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) crd_job_done |-> crd_pend != 0);

  a_ctl_job_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) crd_q_cnt <= QD && !(crd_c4_v && crd_q_cnt == QD));

  // The writer never sets a control slot in the cycle the reader clears one in the same RAM.
  a_ctl_val_write_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_cv_wr_req && wr_cv_wr_gnt |-> !crd_clr[wr_cv_wr_par]);

  a_ctl_val_routed :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cv_wr_req |-> wr_vwr_ctl);

  a_f_moves_on_fire :
  assert property (@(posedge clk) disable iff (!rst_n) !ra0_fire && !bld_org_valid |=> $stable(
      rd_f
  ));

  // RAM SHARING
  // Reader and writer never use one bank in the same cycle, so no bypass is needed.
  a_bank_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) out_ram_gnt |-> !wr_bank_gnt[out_ram_addr[0]]);

  a_writer_stall_bounded_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_bank_req[0] && !wr_bank_gnt[0] ##1 wr_bank_req[0] && !wr_bank_gnt[0] |=> !(wr_bank_req[0] && !wr_bank_gnt[0]));

  a_writer_stall_bounded_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_bank_req[1] && !wr_bank_gnt[1] ##1 wr_bank_req[1] && !wr_bank_gnt[1] |=> !(wr_bank_req[1] && !wr_bank_gnt[1]));

  // A same-cycle read of a slot being validated returns the old entry; the reader's invalidate follows.
  // Control slots sit in the control reader's own RAMs, so only AxC writes share the port.
  a_val_write_single :
  assert property (@(posedge clk) disable iff (!rst_n) rd_vwr_en |-> !(wr_avw_req[rd_vwr_addr[1:0]] && wr_avw_free[rd_vwr_addr[1:0]]));

  a_val_write_ctl_only :
  assert property (@(posedge clk) disable iff (!rst_n) wr_vwr_req |-> wr_vwr_ctl);

  a_val_read_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rd_vrd_en && wr_vrd_req && !wr_vrd_ctl && wr_vrd_gnt && rd_vrd_addr[1:0] == wr_vrd_addr[1:0]));

  // SLOT SHADOW
  // Every AxC validity entry keeps the position its last set was made for and whether it has
  // been played since. The position of a packet follows it from the decision to the close.
  localparam logic [27:0] POS_MOD = 28'd157286400;

  logic [27:0] snap_f;
  logic [27:0] st_pos;
  logic [27:0] st_f;
  logic [27:0] cl_pos;
  logic [27:0] cl_f;
  logic [ 8:0] st_nbf;
  logic [ 8:0] cl_nbf;

  always_ff @(posedge clk) begin
    if (cw_snap) snap_f <= rd_f;
    if (pk_take) begin
      st_pos <= wr_pos;
      st_f   <= snap_f;
      st_nbf <= wr_nbf;
    end
    if (cl_take) begin
      cl_pos <= st_pos;
      cl_f   <= st_f;
      cl_nbf <= st_nbf;
    end
  end

  function automatic logic [27:0] pos_add(logic [27:0] pos, logic [27:0] step);
    logic [28:0] sum;
    sum = {1'b0, pos} + {1'b0, step};
    return sum >= {1'b0, POS_MOD} ? 28'(sum - {1'b0, POS_MOD}) : sum[27:0];
  endfunction

  logic        set_on [4];
  logic [14:0] set_addr[4];
  logic [ 9:0] set_k [4];
  logic [27:0] set_pos [4];
  logic [27:0] set_ahead[4];

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      set_on[b]    = wr_avw_req[b] && wr_avw_free[b];
      set_addr[b]  = {wr_avw_addr[13*b+:13], 2'(b)};
      set_k[b]     = wr_vwr_data[1:0] == cl_lap0 ? set_addr[b][9:0] - cl_slot0 :
          set_addr[b][9:0] + cfg_d[9:0] - cl_slot0;
      set_pos[b]   = pos_add(cl_pos, {18'd0, set_k[b]});
      set_ahead[b] = pos_add(set_pos[b], POS_MOD - cl_f);
    end
  end

  logic [27:0] slot_pos   [32768];
  logic        slot_played[32768];
  logic        rd_copy_played;
  logic [27:0] rd_copy_pos;
  logic [14:0] ra3_addr;
  logic        ra3_played;
  logic [27:0] ra3_slot_pos;
  logic [27:0] ra1_pos;
  logic [27:0] ra2_pos;
  logic [27:0] ra3_pos;

  // A play is a job pushed with its hit bit. A set in the same cycle is newer than the play.
  wire rd_hit = ra3_v && ra3_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < 32768; e++) begin
        slot_pos[e]    <= 28'hFFFFFFF;
        slot_played[e] <= 1'b0;
      end
    end else begin
      if (rd_hit) slot_played[ra3_addr] <= 1'b1;
      for (int b = 0; b < 4; b++) begin
        if (set_on[b]) begin
          slot_pos[set_addr[b]]    <= set_pos[b];
          slot_played[set_addr[b]] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_vrd_en) begin
      rd_copy_played <= slot_played[rd_vrd_addr];
      rd_copy_pos    <= slot_pos[rd_vrd_addr];
    end
    if (ra0_fire) ra1_pos <= ra0_pos;
    ra2_pos      <= ra1_pos;
    ra3_pos      <= ra2_pos;
    ra3_addr     <= {ra2_flow, ra2_slot};
    ra3_played   <= rd_copy_played;
    ra3_slot_pos <= rd_copy_pos;
  end

  // A slot is set only for a position of the packet inside the window of its snapshot.
  generate
    for (genvar b = 0; b < 4; b++) begin : g_set
      a_set_window :
      assert property (@(posedge clk) disable iff (!rst_n)
        set_on[b] |-> set_ahead[b] != 28'd0 && {17'd0, set_ahead[b]} < {28'd0, cfg_d} &&
          set_k[b] < {1'b0, cl_nbf} && {1'b0, set_k[b]} < {1'b0, cl_vcount});
    end
  endgenerate

  // A set is played at most once, and a hit plays the data written for the position asked.
  a_play_once :
  assert property (@(posedge clk) disable iff (!rst_n) rd_hit |-> !ra3_played);
  a_play_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) rd_hit |-> ra3_slot_pos == ra3_pos);

  // ANSWERS
  // Every accepted AxC request is answered once, in order, and no answer comes without one.
  int ax_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ax_open <= 0;
    else
      ax_open <= ax_open + int'(axs_rd_valid && pob_ax_ready) - int'(pob_ax_valid && pob_ax_last);
  end

  a_ax_answer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) ax_open >= 0 && ax_open <= 10);

  a_ax_miss_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pob_ax_valid && !pob_ax_hit |-> pob_ax_data == 64'd0);

  // Every accepted control request is answered once, in order.
  int cr_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cr_open <= 0;
    else
      cr_open <= cr_open + int'(bld_cr_valid && pob_cr_ready) - int'(pob_cr_valid && pob_cr_last);
  end

  a_cr_answer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) cr_open >= 0 && cr_open <= 10);

  a_cr_miss_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pob_cr_valid && !pob_cr_hit |-> pob_cr_data == 64'd0);

  // BANK AGREEMENT
  // The agreement bits follow the table copies one cycle late, and an accepted AxC packet
  // leaves slots invalid only when its flow differs between the banks.
  logic [31:0] same_now;
  always_comb begin
    for (int f = 0; f < 32; f++) begin
      same_now[f] = tb_en[f] == tb_en[32+f] && tb_nc[f] == tb_nc[32+f] && tb_ring[f] == tb_ring[32+f];
    end
  end

  a_same_tables :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) |-> tb_same == $past(same_now));

  a_cut_changed_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    pk_take && !wr_drop && !wr_ctl && wr_vcount != wr_nbf |-> !wr_cfg_same);

  // The control flow bits add the lag of the link to their own fields.
  logic [1:0] ct_same_now;
  always_comb begin
    for (int f = 0; f < 2; f++) begin
      ct_same_now[f] = lag_b0 == lag_b1 && ct_en[f] == ct_en[2+f] && ct_khf[8*f+:8] == ct_khf[8*(2+f)+:8] &&
          ct_vbytes[13*f+:13] == ct_vbytes[13*(2+f)+:13] && ct_ring[16*f+:16] == ct_ring[16*(2+f)+:16] &&
          ct_ring_hf[8*f+:8] == ct_ring_hf[8*(2+f)+:8];
    end
  end

  a_ctl_same_tables :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) |-> ct_same == $past(ct_same_now));

  // LOST COUNT SWEEP
  // A count above 255 leaves in full events and the sweep waits for the rest.
  a_lost_big_full_amount :
  assert property (@(posedge clk) disable iff (!rst_n) ev_take_lost && lost_big |=> pob_fev_amount == 8'd255);

  a_lost_big_sweep_stays :
  assert property (@(posedge clk) disable iff (!rst_n) ev_take_lost && lost_big |=> $stable(
      lost_ptr
  ));

  a_lost_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n) lost_ptr < 6'd34);

endmodule

bind cj_pob cj_pob_sva u_pob_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .clr_busy         (clr_busy),
    .prs_pb_valid     (prs_pb_valid),
    .pob_pb_ready     (pob_pb_ready),
    .prs_pb_data      (prs_pb_data),
    .prs_pb_first     (prs_pb_first),
    .prs_pb_last      (prs_pb_last),
    .prs_pb_flow      (prs_pb_flow),
    .prs_pb_pos       (prs_pb_pos),
    .axs_rd_valid     (axs_rd_valid),
    .pob_ax_ready     (pob_ax_ready),
    .axs_rd_flow      (axs_rd_flow),
    .axs_rd_pos       (axs_rd_pos),
    .axs_rd_bank      (axs_rd_bank),
    .pob_ax_valid     (pob_ax_valid),
    .pob_ax_data      (pob_ax_data),
    .pob_ax_hit       (pob_ax_hit),
    .pob_ax_last      (pob_ax_last),
    .bld_cr_valid     (bld_cr_valid),
    .pob_cr_ready     (pob_cr_ready),
    .bld_cr_pos       (bld_cr_pos),
    .bld_cr_nbytes    (bld_cr_nbytes),
    .pob_cr_valid     (pob_cr_valid),
    .pob_cr_data      (pob_cr_data),
    .pob_cr_hit       (pob_cr_hit),
    .pob_fev_valid    (pob_fev_valid),
    .pob_fev_flow     (pob_fev_flow),
    .pob_fev_code     (pob_fev_code),
    .pob_fev_amount   (pob_fev_amount),
    .reg_pob_fev_ready(reg_pob_fev_ready),
    .fev_cnt          (fev_cnt),
    .fev_push         (fev_push),
    .fev_pop          (fev_pop),
    .rd_hold          (u_rd.rd_hold),
    .crd_hold         (u_crd.crd_hold),
    .rd_ev_valid      (rd_ev_valid),
    .rd_ev_flow       (rd_ev_flow),
    .crd_ev_valid     (crd_ev_valid),
    .crd_ev_flow      (crd_ev_flow),
    .lost_full        (lost_full),
    .out_ram_req      (out_ram_req),
    .out_ram_gnt      (out_ram_gnt),
    .out_ram_addr     (out_ram_addr),
    .wr_bank_req      (wr_bank_req),
    .wr_bank_we       (wr_bank_we),
    .wr_bank_gnt      (wr_bank_gnt),
    .rd_vwr_en        (rd_vwr_en),
    .wr_vwr_req       (wr_vwr_req),
    .wr_vwr_gnt       (wr_vwr_gnt),
    .rd_vrd_en        (rd_vrd_en),
    .wr_vrd_req       (wr_vrd_req),
    .wr_vrd_gnt       (wr_vrd_gnt),
    .cfg_d            (cfg_d),
    .rd_f             (rd_f),
    .rd_job_done      (rd_job_done),
    .wr_state         (u_wr.wr_state),
    .wr_d             (u_wr.wr_d),
    .wr_nbf           (u_wr.wr_nbf),
    .wq_cnt           (u_wr.u_run.wq_cnt),
    .wq_push          (u_wr.u_run.wq_push),
    .wq_done          (u_wr.u_run.wq_done),
    .wq_rp            (u_wr.u_run.wq_rp),
    .wq_retired       (u_wr.u_run.wq_retired),
    .pk_valid         (u_wr.u_run.pk_valid),
    .pk_take          (u_wr.u_run.pk_take),
    .stg_take         (wr_stg_take),
    .stg_release      (wr_stg_release),
    .stg_full         (u_stage.stg_full),
    .stg_taken        (u_stage.stg_taken),
    .stg_rbuf         (u_stage.stg_rbuf),
    .stg_dbuf         (u_stage.stg_dbuf),
    .ra0_fire         (u_rd.ra0_fire),
    .ra0_same         (u_rd.ra0_same),
    .rd_pend          (u_rd.rd_pend),
    .q_cnt            (u_rd.q_cnt),
    .ra3_v            (u_rd.ra3_v),
    .bld_cr_ctrl      (bld_cr_ctrl),
    .bld_org_valid    (bld_org_valid),
    .bld_cr_boff      (bld_cr_boff),
    .bld_cr_bank      (bld_cr_bank),
    .pob_cr_last      (pob_cr_last),
    .wr_ctl           (u_wr.wr_ctl),
    .cw_d             (u_cwin.s3_d),
    .cw_kef           (u_cwin.s3_kef),
    .cw_rh            (u_cwin.s3_rh),
    .c0_fire          (u_crd.c0_fire),
    .c0_same          (u_crd.c0_same),
    .crd_pend         (u_crd.pend),
    .crd_job_done     (crd_job_done),
    .crd_q_cnt        (u_crd.q_cnt),
    .crd_c4_v         (u_crd.c4_v),
    .crd_clr          (u_crd.c4_clr),
    .wr_cv_wr_req     (wr_cv_wr_req),
    .wr_cv_wr_gnt     (wr_cv_wr_gnt),
    .wr_cv_wr_par     (wr_vwr_addr[8]),
    .wr_vwr_ctl       (wr_vwr_ctl),
    .wr_vrd_ctl       (wr_vrd_ctl),
    .wr_avw_req       (wr_avw_req),
    .wr_avw_free      (wr_avw_free),
    .rd_vwr_addr      (rd_vwr_addr),
    .rd_vrd_addr      (rd_vrd_addr),
    .wr_vrd_addr      (wr_vrd_addr),
    .ev_take_lost     (ev_take_lost),
    .lost_big         (lost_big),
    .lost_ptr         (lost_ptr),
    .cw_snap          (cw_snap),
    .wr_pos           (u_wr.wr_pos),
    .cl_take          (u_wr.u_run.cl_take),
    .cl_slot0         (u_wr.cl_slot0),
    .cl_lap0          (u_wr.cl_lap0),
    .cl_vcount        (u_wr.cl_vcount),
    .wr_vwr_data      (wr_vwr_data),
    .wr_avw_addr      (wr_avw_addr),
    .ra0_pos          (u_rd.ra0_pos),
    .ra2_flow         (u_rd.ra2_flow),
    .ra2_slot         (u_rd.ra2_slot),
    .ra3_hit          (u_rd.ra3_hit),
    .tb_en            (tb_en),
    .tb_nc            (tb_nc),
    .tb_ring          (tb_ring),
    .tb_same          (tb_same),
    .wr_drop          (u_wr.wr_drop),
    .wr_vcount        (u_wr.wr_vcount),
    .wr_cfg_same      (wr_cfg_same),
    .ct_en            (ct_en),
    .ct_khf           (ct_khf),
    .ct_vbytes        (ct_vbytes),
    .ct_ring          (ct_ring),
    .ct_ring_hf       (ct_ring_hf),
    .lag_b0           (reg_lcfg_b0[CJ_LC_LAG_LSB+:8]),
    .lag_b1           (reg_lcfg_b1[CJ_LC_LAG_LSB+:8]),
    .ct_same          (ct_same)
);
