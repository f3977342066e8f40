// Playout ring writer stream, write queue and close stages

module cj_pob_wr_run (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         pk_valid,
    output wire         pk_take,
    input  wire         pk_drop,
    input  wire [  5:0] pk_flow,
    input  wire         pk_ctl,
    input  wire [  2:0] pk_seg,
    input  wire [  8:0] pk_nbf,
    input  wire [ 15:0] pk_ring,
    input  wire [ 15:0] pk_ring0,
    input  wire [ 15:0] pk_nc,
    input  wire [ 15:0] pk_vlen,
    input  wire [ 10:0] pk_slots,
    input  wire [  9:0] pk_slot0,
    input  wire [  1:0] pk_lap0,
    input  wire [  8:0] pk_vcount,
    input  wire [ 18:0] pk_prod,
    input  wire [ 20:0] pk_total,
    input  wire [  8:0] pk_n0,
    input  wire [ 20:0] pk_len0,
    output reg          wr_stg_ren,
    output reg  [  7:0] wr_stg_raddr,
    input  wire [ 63:0] stg_rdata,
    output wire         wr_stg_release,
    output wire         run_busy,
    output wire [  5:0] run_flow,
    output wire [  2:0] run_seg,
    output wire [  9:0] run_slot0,
    output wire [  1:0] run_lap0,
    output wire [  8:0] run_vcount,
    output wire [ 10:0] run_slots,
    output wire         cl_busy,
    output wire [  5:0] cl_flow,
    output wire [  2:0] cl_seg,
    output wire [  9:0] cl_slot0,
    output wire [  1:0] cl_lap0,
    output wire [  8:0] cl_vcount,
    output wire [ 10:0] cl_slots,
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
    input  wire [ 63:0] ram_rdata1
);

  localparam ST_W = 3;
  localparam [ST_W-1:0] S_IDLE = 3'd0;
  localparam [ST_W-1:0] S_RS1 = 3'd1;
  localparam [ST_W-1:0] S_RS2 = 3'd2;
  localparam [ST_W-1:0] S_RS3 = 3'd3;
  localparam [ST_W-1:0] S_HEAD = 3'd4;
  localparam [ST_W-1:0] S_STREAM = 3'd5;
  localparam [ST_W-1:0] S_END = 3'd6;

  localparam WQ_D = 8;  // three words in the staging pipeline and five to ride out bank conflicts
  localparam WQ_AW = 3;
  localparam CNT_W = 14;  // queue push and retire counts, wide enough for any run

  reg [ST_W-1:0] st_state;

  // PACKET OF THE STREAM STAGE
  reg st_acc;  // accepted packet, its slots will be set
  reg [5:0] st_flow;
  reg st_ctl;
  reg [2:0] st_seg;
  reg [8:0] st_nbf;
  reg [15:0] st_ring;
  reg [15:0] st_ring0;
  reg [15:0] st_nc;
  reg [15:0] st_vlen;
  reg [10:0] st_slots;
  reg [9:0] st_slot0;
  reg [1:0] st_lap0;
  reg [8:0] st_vcount;
  reg [18:0] st_prod;
  reg [20:0] st_total;
  reg [8:0] st_n0;
  reg [20:0] st_len0;
  reg st_second;  // second run after the ring end

  // RUN
  /* verilator lint_off UNUSEDSIGNAL */
  reg [18:0] run_b;
  reg [20:0] run_j;
  reg [20:0] run_len;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [9:0] run_slot;
  reg [1:0] run_lap;
  reg [8:0] run_n;
  reg [8:0] run_vbase;
  reg [18:0] run_end;
  reg [5:0] run_sh;
  reg [12:0] run_w0;
  reg [12:0] run_nw;
  reg [63:0] run_mask_h;
  reg [63:0] run_mask_t;
  reg run_prime;
  reg [7:0] run_src;
  reg run_hd_need;
  reg run_tl_need;
  reg run_rd_wait;  // edge read data arrives this cycle
  reg run_rd_head;
  reg run_rd_bank;
  reg [63:0] run_old_h;
  reg [63:0] run_old_t;
  reg [13:0] run_issued;  // staging reads issued
  reg run_inc;  // the close stage holds this run
  reg [CNT_W-1:0] run_base;  // queue pushes before the first word of the run
  /* verilator lint_off UNUSEDSIGNAL */
  wire [20:0] run_jsh = run_j + {15'd0, run_sh};  // only the word index is used
  /* verilator lint_on UNUSEDSIGNAL */

  // STREAM PIPELINE
  reg [13:0] st_idx_s0;  // index of the staging read in flight
  reg [13:0] al_idx_s1;
  reg al_v_s1;
  reg al_v_s2;
  reg [12:0] al_k_s2;
  reg [63:0] al_word_s2;
  reg [63:0] al_prev;

  // WRITE QUEUE
  reg [12:0] wq_addr[0:WQ_D-1];
  reg [63:0] wq_data[0:WQ_D-1];
  reg [WQ_D-1:0] wq_done;
  reg [WQ_AW-1:0] wq_rp;
  reg [WQ_AW-1:0] wq_wp;
  reg [WQ_AW:0] wq_cnt;
  reg [CNT_W-1:0] wq_pushes;
  reg [CNT_W-1:0] wq_retired;

  // CLOSE
  wire cl_busy_q;

  wire al_prime_s1 = run_prime && al_idx_s1 == 14'd0;
  wire [12:0] al_k_s1 = al_idx_s1[12:0] - {12'd0, run_prime};
  wire [13:0] st_reads = {1'b0, run_nw} + {13'd0, run_prime};
  wire st_issue;
  wire st_last_read;
  wire run_pushed_all;
  wire cl_take;
  wire wq_push;

  // WRITE QUEUE OFFERS
  wire [WQ_AW-1:0] wq_rp1 = wq_rp + 1'b1;
  wire wq_c0 = wq_cnt != 0 && !wq_done[wq_rp];
  wire wq_c1 = wq_cnt > 1 && !wq_done[wq_rp1] && wq_addr[wq_rp1][0] != wq_addr[wq_rp][0];
  wire [1:0] wq_req;

  // EDGE READS
  // The previous run has pushed every word, so a queued write to the edge word is the newest
  // value; it is forwarded and the RAM is not read.
  wire [12:0] ed_addr = run_hd_need ? run_w0 : run_end[18:6];
  wire ed_need = st_state == S_HEAD && (run_hd_need || run_tl_need);
  reg ed_match;
  reg [63:0] ed_fdata;
  integer qi;

  always @(*) begin
    ed_match = 1'b0;
    ed_fdata = 64'd0;
    for (qi = 0; qi < WQ_D; qi = qi + 1) begin
      // oldest first, so the youngest match is kept
      if (qi[WQ_AW:0] < wq_cnt && wq_addr[wq_rp+qi[WQ_AW-1:0]] == ed_addr) begin
        ed_match = 1'b1;
        ed_fdata = wq_data[wq_rp+qi[WQ_AW-1:0]];
      end
    end
  end

  wire ed_fwd = ed_need && ed_match && !run_rd_wait;
  wire ed_req = ed_need && !ed_match && !wq_req[ed_addr[0]];
  wire ed_gnt = ed_req && wr_bank_gnt[ed_addr[0]];

  // PACKET HANDOVER
  assign pk_take = st_state == S_IDLE && pk_valid;

  // The staging read is registered, so the buffer goes back in the cycle of the last read itself
  reg st_release_q;

  assign st_last_read = st_issue && run_issued + 14'd1 == st_reads && (st_second || st_total == st_len0);
  assign wr_stg_release = (pk_take && pk_drop) || st_release_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_release_q <= 1'b0;
    end else begin
      st_release_q <= st_last_read;
    end
  end
  assign run_pushed_all = !wr_stg_ren && !al_v_s1 && !al_v_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_state    <= S_IDLE;
      st_acc      <= 1'b0;
      st_second   <= 1'b0;
      run_hd_need <= 1'b0;
      run_tl_need <= 1'b0;
      run_rd_wait <= 1'b0;
      run_rd_head <= 1'b0;
      run_rd_bank <= 1'b0;
      run_inc     <= 1'b0;
      run_issued  <= 14'd0;
    end else begin
      case (st_state)
        S_IDLE: begin
          if (pk_take && !pk_drop) begin
            st_acc    <= 1'b1;
            st_second <= 1'b0;
            st_state  <= S_RS1;
          end
        end
        S_RS1: begin
          st_state <= S_RS2;
        end
        S_RS2: begin
          st_state <= S_RS3;
        end
        S_RS3: begin
          run_hd_need <= run_b[5:0] != 6'd0;
          run_tl_need <= run_end[5:0] != 6'd63 && !(run_end[18:6] == run_w0 && run_b[5:0] != 6'd0);
          run_rd_wait <= 1'b0;
          run_inc     <= 1'b0;
          st_state    <= S_HEAD;
        end
        S_HEAD: begin
          run_rd_wait <= 1'b0;
          if (ed_fwd || ed_gnt) begin
            run_rd_wait <= ed_gnt;
            run_rd_head <= run_hd_need;
            run_rd_bank <= ed_addr[0];
            if (run_hd_need) begin
              run_hd_need <= 1'b0;
            end else begin
              run_tl_need <= 1'b0;
            end
          end
          if (!run_hd_need && !run_tl_need && !run_rd_wait) begin
            st_state <= S_STREAM;
          end
        end
        S_STREAM: begin
          if (st_issue && run_issued + 14'd1 == st_reads) begin
            st_state <= S_END;
          end
        end
        S_END: begin
          if (run_pushed_all && (run_inc || cl_take)) begin
            if (!st_second && st_total != st_len0) begin
              st_second <= 1'b1;
              st_state  <= S_RS1;
            end else begin
              st_acc   <= 1'b0;
              st_state <= S_IDLE;
            end
          end
        end
        default: begin
          st_state <= S_IDLE;
        end
      endcase

      if (cl_take) begin
        run_inc <= 1'b1;
      end

      if (st_state == S_RS2) begin
        run_issued <= 14'd0;
      end else if (st_issue) begin
        run_issued <= run_issued + 14'd1;
      end
    end
  end

  // Packet fields, no reset needed
  always @(posedge clk) begin
    if (pk_take) begin
      st_flow   <= pk_flow;
      st_ctl    <= pk_ctl;
      st_seg    <= pk_seg;
      st_nbf    <= pk_nbf;
      st_ring   <= pk_ring;
      st_ring0  <= pk_ring0;
      st_nc     <= pk_nc;
      st_vlen   <= pk_vlen;
      st_slots  <= pk_slots;
      st_slot0  <= pk_slot0;
      st_lap0   <= pk_lap0;
      st_vcount <= pk_vcount;
      st_prod   <= pk_prod;
      st_total  <= pk_total;
      st_n0     <= pk_n0;
      st_len0   <= pk_len0;
    end

    // S_RS1: run parameters
    if (st_state == S_RS1) begin
      if (!st_second) begin
        run_b     <= {st_ring0, 3'd0} + st_prod;
        run_j     <= 21'd0;
        run_len   <= st_len0;
        run_slot  <= st_slot0;
        run_lap   <= st_lap0;
        run_n     <= st_n0;
        run_vbase <= 9'd0;
      end else begin
        run_b     <= {st_ring, 3'd0};
        run_j     <= st_len0;
        run_len   <= st_total - st_len0;
        run_slot  <= 10'd0;
        run_lap   <= st_lap0 + 2'd1;
        run_n     <= st_nbf - st_n0;
        run_vbase <= st_n0;
      end
    end

    // S_RS2: words, shift and edges
    if (st_state == S_RS2) begin
      run_end    <= run_b + run_len[18:0] - 19'd1;
      run_sh     <= run_b[5:0] - run_j[5:0];
      run_w0     <= run_b[18:6];
      run_mask_h <= {64{1'b1}} >> run_b[5:0];
    end

    // S_RS3: source words, last word, queue position of the first word
    if (st_state == S_RS3) begin
      run_nw <= run_end[18:6] - run_w0 + 13'd1;
      run_mask_t <= {64{1'b1}} << (6'd63 - run_end[5:0]);
      run_prime <= run_sh != 6'd0 && run_jsh[20:6] != 15'd0;
      run_src <= (run_sh != 6'd0 && run_jsh[20:6] != 15'd0) ? run_jsh[13:6] - 8'd1 : run_jsh[13:6];
      run_base <= wq_pushes;
    end else if (st_issue) begin
      run_src <= run_src + 8'd1;
    end
  end

  // Read data and forwarded words are in RAM byte order
  wire [63:0] ed_raw = run_rd_wait ? (run_rd_bank ? ram_rdata1 : ram_rdata0) : ed_fdata;
  wire [63:0] ed_be = {
    ed_raw[7:0],
    ed_raw[15:8],
    ed_raw[23:16],
    ed_raw[31:24],
    ed_raw[39:32],
    ed_raw[47:40],
    ed_raw[55:48],
    ed_raw[63:56]
  };
  wire ed_load = run_rd_wait || ed_fwd;
  wire ed_head = run_rd_wait ? run_rd_head : run_hd_need;

  always @(posedge clk) begin
    if (ed_load) begin
      if (ed_head) begin
        run_old_h <= ed_be;
        run_old_t <= ed_be;
      end else begin
        run_old_t <= ed_be;
      end
    end
  end

  // STAGING READS
  // Words in flight toward the queue are counted so that a push always finds room
  wire [WQ_AW:0] wq_inflight = {{WQ_AW{1'b0}}, al_v_s1} + {{WQ_AW{1'b0}}, al_v_s2} + {{WQ_AW{1'b0}}, wr_stg_ren};
  assign st_issue = st_state == S_STREAM && (wq_cnt + wq_inflight) < WQ_D;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_stg_ren <= 1'b0;
      al_v_s1    <= 1'b0;
      al_v_s2    <= 1'b0;
    end else begin
      wr_stg_ren <= st_issue;
      al_v_s1    <= wr_stg_ren;
      al_v_s2    <= al_v_s1 && !al_prime_s1;
    end
  end

  always @(posedge clk) begin
    if (st_issue) begin
      wr_stg_raddr <= run_src;
      st_idx_s0    <= run_issued;
    end
    al_idx_s1 <= st_idx_s0;
  end

  // Shift the payload into ring position: bit u of the word takes payload bit u - sh
  wire [63:0] al_cur = {
    stg_rdata[7:0],
    stg_rdata[15:8],
    stg_rdata[23:16],
    stg_rdata[31:24],
    stg_rdata[39:32],
    stg_rdata[47:40],
    stg_rdata[55:48],
    stg_rdata[63:56]
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire [127:0] al_wide = {al_prev, al_cur} >> run_sh;  // low half is the ring word
  /* verilator lint_on UNUSEDSIGNAL */
  always @(posedge clk) begin
    if (st_state == S_HEAD) begin
      al_prev <= 64'd0;
    end else if (al_v_s1) begin
      al_prev <= al_cur;
    end
    if (al_v_s1 && !al_prime_s1) begin
      al_word_s2 <= al_wide[63:0];
      al_k_s2    <= al_k_s1;
    end
  end

  // Merge the partial words at the edges
  wire [63:0] mg_mask = (al_k_s2 == 13'd0 ? run_mask_h : {64{1'b1}}) &
                        (al_k_s2 == run_nw - 13'd1 ? run_mask_t : {64{1'b1}});
  wire [63:0] mg_old = al_k_s2 == run_nw - 13'd1 ? run_old_t : run_old_h;
  wire [63:0] mg_word = (al_word_s2 & mg_mask) | (mg_old & ~mg_mask);
  wire [63:0] mg_word_ne = {
    mg_word[7:0],
    mg_word[15:8],
    mg_word[23:16],
    mg_word[31:24],
    mg_word[39:32],
    mg_word[47:40],
    mg_word[55:48],
    mg_word[63:56]
  };

  // WRITE QUEUE
  // The two oldest entries are offered, each to its own bank; the second only when it
  // lies in the other bank, so two writes of one word keep their order.
  wire wq_w0 = wq_c0 && wr_bank_gnt[wq_addr[wq_rp][0]];
  wire wq_w1 = wq_c1 && wr_bank_gnt[wq_addr[wq_rp1][0]];
  wire wq_d0 = wq_cnt != 0 && (wq_done[wq_rp] || wq_w0);
  wire wq_d1 = wq_cnt > 1 && (wq_done[wq_rp1] || wq_w1);
  wire [1:0] wq_pop_n = wq_d0 ? (wq_d1 ? 2'd2 : 2'd1) : 2'd0;

  assign wq_req[0] = (wq_c0 && !wq_addr[wq_rp][0]) || (wq_c1 && !wq_addr[wq_rp1][0]);
  assign wq_req[1] = (wq_c0 && wq_addr[wq_rp][0]) || (wq_c1 && wq_addr[wq_rp1][0]);
  assign wq_push   = al_v_s2;

  always @(posedge clk) begin
    if (wq_push) begin
      wq_addr[wq_wp] <= run_w0 + al_k_s2;
      wq_data[wq_wp] <= mg_word_ne;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_rp      <= {WQ_AW{1'b0}};
      wq_wp      <= {WQ_AW{1'b0}};
      wq_cnt     <= {(WQ_AW + 1) {1'b0}};
      wq_done    <= {WQ_D{1'b0}};
      wq_pushes  <= {CNT_W{1'b0}};
      wq_retired <= {CNT_W{1'b0}};
    end else begin
      if (wq_push) begin
        wq_wp <= wq_wp + 1'b1;
        wq_done[wq_wp] <= 1'b0;
        wq_pushes <= wq_pushes + 1'b1;
      end
      if (wq_w1 && !wq_d0) begin
        wq_done[wq_rp1] <= 1'b1;
      end
      wq_rp      <= wq_rp + {{(WQ_AW - 2) {1'b0}}, wq_pop_n};
      wq_retired <= wq_retired + {{(CNT_W - 2) {1'b0}}, wq_pop_n};
      wq_cnt     <= wq_cnt + {{WQ_AW{1'b0}}, wq_push} - {{(WQ_AW - 1) {1'b0}}, wq_pop_n};
    end
  end

  // RAM PORTS PER BANK
  // Queue writes go ahead of the edge read on a bank
  wire [11:0] bk_row0 = (wq_c0 && !wq_addr[wq_rp][0]) ? wq_addr[wq_rp][12:1] :
                        (wq_c1 && !wq_addr[wq_rp1][0]) ? wq_addr[wq_rp1][12:1] : ed_addr[12:1];
  wire [11:0] bk_row1 = (wq_c0 && wq_addr[wq_rp][0]) ? wq_addr[wq_rp][12:1] :
                        (wq_c1 && wq_addr[wq_rp1][0]) ? wq_addr[wq_rp1][12:1] : ed_addr[12:1];
  wire [63:0] bk_data0 = (wq_c0 && !wq_addr[wq_rp][0]) ? wq_data[wq_rp] : wq_data[wq_rp1];
  wire [63:0] bk_data1 = (wq_c0 && wq_addr[wq_rp][0]) ? wq_data[wq_rp] : wq_data[wq_rp1];

  assign wr_bank_req[0] = wq_req[0] || (ed_req && !ed_addr[0]);
  assign wr_bank_req[1] = wq_req[1] || (ed_req && ed_addr[0]);
  assign wr_bank_we = wq_req;
  assign wr_bank_addr = {bk_row1, bk_row0};
  assign wr_bank_wdata = {bk_data1, bk_data0};

  // CLOSE
  // A run goes to the close stage as soon as it is free, also in mid-stream
  assign cl_take = !cl_busy_q && st_acc && !run_inc &&
                   (st_state == S_HEAD || st_state == S_STREAM || st_state == S_END);

  cj_pob_wr_close u_close (
      .clk          (clk),
      .rst_n        (rst_n),
      .cl_take      (cl_take),
      .st_ctl       (st_ctl),
      .st_flow      (st_flow),
      .st_seg       (st_seg),
      .st_slot0     (st_slot0),
      .st_lap0      (st_lap0),
      .st_vcount    (st_vcount),
      .st_slots     (st_slots),
      .st_nc        (st_nc),
      .st_vlen      (st_vlen),
      .run_base     (run_base),
      .run_lap      (run_lap),
      .run_slot     (run_slot),
      .run_vbase    (run_vbase),
      .run_n        (run_n),
      .run_first_bit(run_b[5:0]),
      .wq_retired   (wq_retired),
      .cl_busy      (cl_busy_q),
      .cl_flow      (cl_flow),
      .cl_seg       (cl_seg),
      .cl_slot0     (cl_slot0),
      .cl_lap0      (cl_lap0),
      .cl_vcount    (cl_vcount),
      .cl_slots     (cl_slots),
      .wr_vwr_ctl   (wr_vwr_ctl),
      .wr_vwr_req   (wr_vwr_req),
      .wr_vwr_addr  (wr_vwr_addr),
      .wr_vwr_data  (wr_vwr_data),
      .wr_vwr_gnt   (wr_vwr_gnt),
      .wr_avw_req   (wr_avw_req),
      .wr_avw_addr  (wr_avw_addr),
      .wr_avw_free  (wr_avw_free)
  );

  // PACKETS IN FLIGHT
  assign run_busy = st_acc;
  assign run_flow = st_flow;
  assign run_seg = st_seg;
  assign run_slot0 = st_slot0;
  assign run_lap0 = st_lap0;
  assign run_vcount = st_vcount;
  assign run_slots = st_slots;
  assign cl_busy = cl_busy_q;

endmodule
