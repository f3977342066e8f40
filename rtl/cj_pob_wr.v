// Playout ring writer: window test, duplicate check and bit-shifted ring writes

module cj_pob_wr (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [10:0] cfg_d,
    input  wire [ 8:0] cfg_nbf_b0,
    input  wire [ 8:0] cfg_nbf_b1,
    input  wire        reg_act_bank,
    input  wire        reg_cmt_busy,
    input  wire [19:0] reg_cmt_hf,
    input  wire        stg_valid,
    input  wire [ 5:0] stg_flow,
    input  wire [27:0] stg_pos,
    output reg         wr_stg_ren,
    output reg  [ 7:0] wr_stg_raddr,
    input  wire [63:0] stg_rdata,
    output wire        wr_stg_release,
    output wire        wr_cfg_bank,
    output wire [ 4:0] wr_cfg_flow,
    input  wire [15:0] cfg_ring,
    input  wire [11:0] cfg_nc,
    input  wire        cfg_en,
    output wire        cw_snap,
    input  wire        cw_drop,
    input  wire [ 3:0] cw_code,
    input  wire [ 7:0] cw_slot0,
    input  wire [ 1:0] cw_lap0,
    input  wire [ 7:0] cw_nbf,
    input  wire [ 7:0] cw_vcount,
    input  wire [ 7:0] cw_slots,
    input  wire [15:0] cw_ring,
    input  wire [15:0] cw_ring0,
    input  wire [15:0] cw_pitch,
    input  wire [ 2:0] cw_seg,
    input  wire [15:0] cw_vlen,
    input  wire [27:0] rd_f,
    input  wire [ 9:0] rd_sf,
    input  wire [ 1:0] rd_lf,
    input  wire        rd_run,
    output wire        wr_vctl,
    output wire        wr_vrd_req,
    output wire [14:0] wr_vrd_addr,
    input  wire        wr_vrd_gnt,
    input  wire [ 2:0] vrd_data,
    output wire        wr_vwr_req,
    output wire [14:0] wr_vwr_addr,
    output wire [ 2:0] wr_vwr_data,
    input  wire        wr_vwr_gnt,
    output wire        wr_ram_req,
    output wire        wr_ram_we,
    output wire [12:0] wr_ram_addr,
    output wire [63:0] wr_ram_wdata,
    input  wire        wr_ram_gnt,
    input  wire [63:0] ram_rdata,
    output wire        wr_ev_valid,
    output wire [ 5:0] wr_ev_flow,
    output wire [ 3:0] wr_ev_code,
    input  wire        wr_ev_ready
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
  localparam [ST_W-1:0] S_RS1 = 4'd8;
  localparam [ST_W-1:0] S_RS2 = 4'd9;
  localparam [ST_W-1:0] S_RS3 = 4'd10;
  localparam [ST_W-1:0] S_HEAD = 4'd11;
  localparam [ST_W-1:0] S_STREAM = 4'd12;
  localparam [ST_W-1:0] S_DRAIN = 4'd13;
  localparam [ST_W-1:0] S_DONE = 4'd14;

  localparam FIFO_D = 4;
  localparam [20:0] HF_MOD21 = {1'b0, CJ_HF_MOD};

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
  // A ring lies inside 64 KB, so products and lengths of a valid configuration fit 19 bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [    25:0] wr_prod;
  reg  [    20:0] wr_total;
  reg  [    10:0] wr_to_end;
  reg  [     8:0] wr_n0;
  reg  [    20:0] wr_len0;
  reg             wr_second;  // second run after the ring end

  // RUN
  reg  [    18:0] run_b;
  reg  [    20:0] run_j;
  reg  [    20:0] run_len;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [     9:0] run_slot;
  reg  [     1:0] run_lap;
  reg  [     8:0] run_n;
  reg  [     8:0] run_vbase;
  reg  [    18:0] run_end;
  reg  [     5:0] run_sh;
  reg  [    12:0] run_w0;
  reg  [    12:0] run_nw;
  reg  [    63:0] run_mask_h;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    20:0] run_jsh = run_j + {15'd0, run_sh};  // only the word index is used
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [    63:0] run_mask_t;
  reg             run_prime;
  reg  [     7:0] run_src;
  reg             run_hd_need;
  reg             run_tl_need;
  reg             run_rd_wait;  // edge read data arrives this cycle
  reg             run_rd_head;
  reg  [    63:0] run_old_h;
  reg  [    63:0] run_old_t;
  reg  [    13:0] run_issued;  // staging reads issued
  reg  [    12:0] run_pushed;
  reg  [    12:0] run_committed;
  reg  [     8:0] run_vi;
  reg  [     9:0] run_vslot;
  reg  [    18:0] run_vend;

  // STREAM PIPELINE
  reg  [    13:0] st_idx_s0;  // index of the staging read in flight
  reg  [    13:0] al_idx_s1;
  reg             al_v_s1;
  reg             al_v_s2;
  reg  [    12:0] al_k_s2;
  reg  [    63:0] al_word_s2;
  reg  [    63:0] al_prev;

  // WRITE FIFO
  reg  [    12:0] wf_addr                                                           [0:FIFO_D-1];
  reg  [    63:0] wf_data                                                           [0:FIFO_D-1];
  reg  [     1:0] wf_rp;
  reg  [     1:0] wf_wp;
  reg  [     2:0] wf_cnt;

  // The first read of a primed run only loads the previous word
  wire            al_prime_s1 = run_prime && al_idx_s1 == 14'd0;
  wire [    12:0] al_k_s1 = al_idx_s1[12:0] - {12'd0, run_prime};
  wire            wf_push;
  wire            wf_pop;
  wire [     2:0] wf_inflight;
  wire            st_issue;
  wire [    13:0] st_reads;
  wire            v_eligible;
  wire            v_skip;
  wire            v_step;
  wire [    12:0] v_word;


  // AxC slots are N_c bits long; the length of a control slot comes from the window
  wire [    15:0] s5_vlen = wr_ctl ? cw_vlen : wr_nc;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    24:0] wr_total_nx = wr_nbf * s5_vlen;  // 21 bits inside a 64 KB ring
  wire [    24:0] wr_len0_nx = wr_n0 * wr_vlen;
  /* verilator lint_on UNUSEDSIGNAL */
  assign cw_snap = wr_state == S_IDLE && stg_valid;

  // CONFIGURATION LOOKUP
  assign wr_cfg_bank = wr_bank;
  assign wr_cfg_flow = wr_flow[4:0];

  // DECISION PIPELINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state      <= S_IDLE;
      wr_flow       <= 6'd0;
      wr_ctl        <= 1'b0;
      wr_sf         <= 10'd0;
      wr_lf         <= 2'd0;
      wr_run        <= 1'b0;
      wr_bank       <= 1'b0;
      wr_new        <= 1'b0;
      wr_code       <= 4'd0;
      wr_drop       <= 1'b0;
      wr_quiet      <= 1'b0;
      wr_second     <= 1'b0;
      run_hd_need   <= 1'b0;
      run_tl_need   <= 1'b0;
      run_rd_wait   <= 1'b0;
      run_rd_head   <= 1'b0;
      run_vi        <= 9'd0;
      run_committed <= 13'd0;
      run_pushed    <= 13'd0;
      run_issued    <= 14'd0;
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
          end else if (wr_flow[5] || !cfg_en || cfg_nc == 12'd0) begin
            wr_code <= CJ_FEV_EARLY;
          end else if (wr_d == 28'd0 || wr_d > CJ_POS_HALF) begin
            wr_code <= CJ_FEV_LATE;
          end else if (!wr_run || wr_d[27:11] != 17'd0 ||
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
            wr_state <= S_DONE;
          end else begin
            wr_state <= S_VRD;
          end
        end
        S_VRD: begin
          if (wr_vrd_gnt) begin
            wr_state <= S_VRES;
          end
        end
        S_VRES: begin
          if (vrd_data[2] && vrd_data[1:0] == wr_lap0) begin
            wr_drop  <= 1'b1;
            wr_state <= S_DONE;
          end else begin
            wr_second <= 1'b0;
            wr_state  <= S_RS1;
          end
        end
        S_RS1: begin
          wr_state <= S_RS2;
        end
        S_RS2: begin
          wr_state <= S_RS3;
        end
        S_RS3: begin
          run_hd_need <= run_b[5:0] != 6'd0;
          run_tl_need <= run_end[5:0] != 6'd63 && !(run_end[18:6] == run_w0 && run_b[5:0] != 6'd0);
          run_rd_wait <= 1'b0;
          wr_state    <= S_HEAD;
        end
        S_HEAD: begin
          run_rd_wait <= 1'b0;
          if (wr_ram_gnt) begin
            run_rd_wait <= 1'b1;
            run_rd_head <= run_hd_need;
            if (run_hd_need) begin
              run_hd_need <= 1'b0;
            end else begin
              run_tl_need <= 1'b0;
            end
          end
          if (!run_hd_need && !run_tl_need && !run_rd_wait) begin
            wr_state <= S_STREAM;
          end
        end
        S_STREAM: begin
          if (st_issue && run_issued + 14'd1 == st_reads) begin
            wr_state <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          if (!al_v_s1 && !al_v_s2 && wf_cnt == 3'd0 && run_vi == run_n) begin
            if (!wr_second && wr_total != wr_len0) begin
              wr_second <= 1'b1;
              wr_state  <= S_RS1;
            end else begin
              wr_state <= S_DONE;
            end
          end
        end
        S_DONE: begin
          if (wr_stg_release) begin
            wr_state <= S_IDLE;
          end
        end
        default: begin
          wr_state <= S_IDLE;
        end
      endcase

      // counters of the run
      if (wr_state == S_RS2) begin
        run_issued    <= 14'd0;
        run_pushed    <= 13'd0;
        run_committed <= 13'd0;
        run_vi        <= 9'd0;
      end else begin
        if (st_issue) begin
          run_issued <= run_issued + 14'd1;
        end
        if (wf_push) begin
          run_pushed <= run_pushed + 13'd1;
        end
        if (wf_pop) begin
          run_committed <= run_committed + 13'd1;
        end
        if (v_step) begin
          run_vi <= run_vi + 9'd1;
        end
      end
    end
  end

  // Datapath registers of the decision, no reset needed
  always @(posedge clk) begin
    // S_IDLE: differences against the reader and the activation label
    if (wr_state == S_IDLE) begin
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
      // An old-bank packet that reaches the activation label leaves its later slots invalid
      if (reg_cmt_busy && !wr_new && wr_dist[27:9] == 19'd0 && wr_dist[8:0] < wr_nbf) begin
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
    if (wr_state == S_VRES) begin
      wr_len0 <= wr_len0_nx[20:0];
    end

    // S_RS1: run parameters
    if (wr_state == S_RS1) begin
      if (!wr_second) begin
        run_b     <= {wr_ring0, 3'd0} + wr_prod[18:0];
        run_j     <= 21'd0;
        run_len   <= wr_len0;
        run_slot  <= wr_slot0;
        run_lap   <= wr_lap0;
        run_n     <= wr_n0;
        run_vbase <= 9'd0;
      end else begin
        run_b     <= {wr_ring, 3'd0};
        run_j     <= wr_len0;
        run_len   <= wr_total - wr_len0;
        run_slot  <= 10'd0;
        run_lap   <= wr_lap0 + 2'd1;
        run_n     <= wr_nbf - wr_n0;
        run_vbase <= wr_n0;
      end
    end

    // S_RS2: words, shift and edges
    if (wr_state == S_RS2) begin
      run_end    <= run_b + run_len[18:0] - 19'd1;
      run_sh     <= run_b[5:0] - run_j[5:0];
      run_w0     <= run_b[18:6];
      run_mask_h <= {64{1'b1}} >> run_b[5:0];
    end

    // S_RS3: source words, last word
    if (wr_state == S_RS3) begin
      run_nw <= run_end[18:6] - run_w0 + 13'd1;
      run_mask_t <= {64{1'b1}} << (6'd63 - run_end[5:0]);
      run_prime <= run_sh != 6'd0 && run_jsh[20:6] != 15'd0;
      run_src <= (run_sh != 6'd0 && run_jsh[20:6] != 15'd0) ? run_jsh[13:6] - 8'd1 : run_jsh[13:6];
    end else if (st_issue) begin
      run_src <= run_src + 8'd1;
    end

    // validity cursor
    if (wr_state == S_RS2) begin
      run_vslot <= run_slot;
      run_vend  <= run_b + {3'd0, wr_vlen} - 19'd1;
    end else if (v_step) begin
      run_vslot <= run_vslot + 10'd1;
      run_vend  <= run_vend + {3'd0, wr_nc};
    end
  end

  // Edge read data arrives the cycle after the grant
  wire [63:0] ram_rdata_be = {
    ram_rdata[7:0],
    ram_rdata[15:8],
    ram_rdata[23:16],
    ram_rdata[31:24],
    ram_rdata[39:32],
    ram_rdata[47:40],
    ram_rdata[55:48],
    ram_rdata[63:56]
  };
  always @(posedge clk) begin
    if (run_rd_wait) begin
      if (run_rd_head) begin
        run_old_h <= ram_rdata_be;
        run_old_t <= ram_rdata_be;
      end else begin
        run_old_t <= ram_rdata_be;
      end
    end
  end

  // EDGE READS AND WRITES
  assign wr_ram_req = (wr_state == S_HEAD && (run_hd_need || run_tl_need)) || wf_cnt != 3'd0;
  assign wr_ram_we = wr_state != S_HEAD;
  assign wr_ram_addr = wr_state == S_HEAD ? (run_hd_need ? run_w0 : run_end[18:6]) : wf_addr[wf_rp];
  assign wr_ram_wdata = wf_data[wf_rp];

  // STAGING READS
  assign st_reads = {1'b0, run_nw} + {13'd0, run_prime};
  assign wf_inflight = {2'b00, al_v_s1} + {2'b00, al_v_s2} + {2'b00, wr_stg_ren};
  assign st_issue = wr_state == S_STREAM && (wf_cnt + wf_inflight) < FIFO_D[2:0];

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
    if (wr_state == S_HEAD) begin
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

  // WRITE FIFO
  assign wf_push = al_v_s2;
  assign wf_pop  = wr_state != S_HEAD && wf_cnt != 3'd0 && wr_ram_gnt;

  always @(posedge clk) begin
    if (wf_push) begin
      wf_addr[wf_wp] <= run_w0 + al_k_s2;
      wf_data[wf_wp] <= mg_word_ne;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wf_rp  <= 2'd0;
      wf_wp  <= 2'd0;
      wf_cnt <= 3'd0;
    end else begin
      if (wf_push) begin
        wf_wp <= wf_wp + 2'd1;
      end
      if (wf_pop) begin
        wf_rp <= wf_rp + 2'd1;
      end
      wf_cnt <= wf_cnt + {2'b00, wf_push} - {2'b00, wf_pop};
    end
  end

  // VALIDITY WRITES
  // A slot becomes valid only once the word holding its last bit has been written.
  assign v_word = run_vend[18:6] - run_w0;
  assign v_eligible = (wr_state == S_STREAM || wr_state == S_DRAIN) && run_vi != run_n &&
                      v_word < run_committed;
  assign v_skip = run_vbase + run_vi >= wr_vcount;
  assign v_step = v_eligible && (v_skip || wr_vwr_gnt);

  // Control slots are addressed {flow, segment, slot}
  assign wr_vctl = wr_ctl;
  assign wr_vwr_req = v_eligible && !v_skip;
  assign wr_vwr_addr = wr_ctl ? {3'd0, wr_flow[0], wr_seg, run_vslot[7:0]} : {wr_flow[4:0], run_vslot};
  assign wr_vwr_data = {1'b1, run_lap};

  // DUPLICATE CHECK
  assign wr_vrd_req = wr_state == S_VRD;
  assign wr_vrd_addr = wr_ctl ? {3'd0, wr_flow[0], wr_seg, wr_slot0[7:0]} : {wr_flow[4:0], wr_slot0};

  assign wr_stg_release = wr_state == S_DONE && (!wr_ev_valid || wr_ev_ready);

  // EVENTS
  assign wr_ev_valid = wr_state == S_DONE && wr_drop && !wr_quiet;
  assign wr_ev_flow = wr_flow;
  assign wr_ev_code = wr_code;

endmodule
