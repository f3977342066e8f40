// Per-flow packet writer of the TX buffer: appends words, takes pages and hands closed packets on

module cj_pkt_wr (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  71:0] ft_en,
    input  wire [ 647:0] ft_cap,
    input  wire [2231:0] ft_seq,
    input  wire          ft_word0_we,
    input  wire [   6:0] ft_word0_slot,
    input  wire          ft_word0_en,
    input  wire [   8:0] ft_word0_cap,
    input  wire          trk_bank,
    input  wire          sch_shed,
    input  wire          op_next_load,
    input  wire [   5:0] op_next_flow,
    input  wire          op_valid,
    output wire          op_take,
    input  wire [   5:0] op_flow,
    input  wire [  63:0] op_data,
    input  wire [   3:0] op_count,
    input  wire          op_last,
    input  wire          op_discard,
    input  wire          op_bank,
    input  wire [  27:0] op_pos,
    input  wire [   7:0] op_hfn,
    input  wire [   7:0] op_xs,
    input  wire          op_s,
    input  wire          op_e,
    input  wire          op_abort,
    input  wire [   2:0] op_lbits,
    input  wire          pg_avail,
    input  wire [   7:0] pg_page,
    input  wire          pg_none,
    input  wire [ 323:0] pg_held,
    input  wire          pg_freed,
    input  wire [   5:0] pg_freed_flow,
    output wire          pg_alloc,
    output wire [   5:0] pg_alloc_flow,
    output wire          wr_lk_we,
    output wire [   7:0] wr_lk_page,
    output wire [   7:0] wr_lk_next,
    output wire          wf_push_w,
    output wire [  11:0] wf_addr_w,
    output wire [ 127:0] wf_data_w,
    input  wire          wf_full,
    input  wire          cs_busy,
    output reg           cs_load,
    output reg  [   5:0] cs_flow,
    output reg  [   2:0] cs_status,
    output reg           cs_pages,
    output reg  [   7:0] cs_first,
    output reg  [   7:0] cs_cur,
    output reg  [  10:0] cs_len,
    output reg  [ 127:0] cs_part,
    output reg  [  63:0] cs_w1,
    output reg           cs_bank,
    output reg  [  27:0] cs_pos,
    output reg  [   7:0] cs_hfn,
    output reg  [   7:0] cs_xs,
    output reg           cs_s,
    output reg           cs_e,
    output reg           cs_abort,
    output reg  [   2:0] cs_lbits,
    output reg  [  30:0] cs_seq
);

  // Shared constant files, most of their names serve other units
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // FLOW MODES
  localparam [1:0] M_IDLE = 2'd0;
  localparam [1:0] M_OPEN = 2'd1;
  localparam [1:0] M_SKIP = 2'd2;
  localparam [1:0] M_DROP = 2'd3;

  // CLOSE STATUS
  localparam [2:0] C_KEEP = 3'd0;
  localparam [2:0] C_NOPAGE = 3'd1;
  localparam [2:0] C_CAP = 3'd2;
  localparam [2:0] C_SHED = 3'd3;
  localparam [2:0] C_DISC = 3'd4;

  localparam [11:0] LEN_MAX = CJ_FRAME_PAGES * 256;

  integer i;

  // FLOW STATE
  reg [1:0] st_mode[0:CJ_FLOWS-1];
  reg [CJ_FLOWS-1:0] st_capdrop;  // drop mode entered at the cap
  reg [CJ_FLOWS-1:0] st_pages;  // drop mode with pages still held
  reg [10:0] st_len[0:CJ_FLOWS-1];
  reg [7:0] st_first[0:CJ_FLOWS-1];
  reg [7:0] st_cur[0:CJ_FLOWS-1];
  reg [CJ_FLOWS-1:0] st_bank;
  reg [CJ_FLOWS-1:0] st_s;
  reg [30:0] st_seq[0:CJ_FLOWS-1];  // flops, since every flow can load its start in one cycle
  reg [CJ_FLOWS-1:0] st_en_prev;

  // PAYLOAD STATE RAM
  // Each flow keeps {partial word, payload of word 1, pos, HFN, X/segment} in
  // one entry. The entry is read when the word is loaded into the writer stage
  // and written back when it is taken; a write to the flow being read in the
  // same cycle is forwarded, because the RAM returns the old entry then.
  localparam SR_W = 128 + 64 + 28 + 8 + 8;

  wire [SR_W-1:0] sr_rdata;
  wire [SR_W-1:0] sr_wdata;
  wire sr_we;
  reg sr_fwd;
  reg [SR_W-1:0] sr_fwd_data;

  cj_ram_dp #(
      .DW(SR_W),
      .AW(CJ_FLOW_W)
  ) u_state (
      .clk  (clk),
      .wen  (sr_we),
      .waddr(op_flow),
      .wdata(sr_wdata),
      .ren  (op_next_load),
      .raddr(op_next_flow),
      .rdata(sr_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_fwd <= 1'b0;
    end else if (op_next_load) begin
      sr_fwd <= sr_we && (op_next_flow == op_flow);
    end
  end

  always @(posedge clk) begin
    if (op_next_load) begin
      sr_fwd_data <= sr_wdata;
    end
  end

  wire [SR_W-1:0] sr_entry = sr_fwd ? sr_fwd_data : sr_rdata;
  wire [127:0] st_part_f = sr_entry[SR_W-1-:128];
  wire [63:0] st_w1_f = sr_entry[107:44];
  wire [27:0] st_pos_f = sr_entry[43:16];
  wire [7:0] st_hfn_f = sr_entry[15:8];
  wire [7:0] st_xs_f = sr_entry[7:0];

  // FLOW LOOKUP
  // The flow fields of a word are read in the cycle it enters the writer
  // stage, so the page decision starts from flops. The copies take the
  // writer's update of the same flow in that cycle, a flow table write in
  // that cycle or while the word waits, and every page allocated or freed.
  reg [1:0] wr_mode_s1;
  reg wr_bank_s1;
  reg [10:0] wr_len_s1;
  reg [7:0] wr_cur_s1;
  reg wr_en0_s1;
  reg wr_en1_s1;
  reg [8:0] wr_cap0_s1;
  reg [8:0] wr_cap1_s1;
  reg [8:0] wr_held_s1;

  wire [35:0] ft_en_b0 = ft_en[35:0];
  wire [35:0] ft_en_b1 = ft_en[71:36];
  wire [323:0] ft_cap_b0 = ft_cap[323:0];
  wire [323:0] ft_cap_b1 = ft_cap[647:324];
  wire [5:0] look_f = op_next_flow;
  wire look_same = (look_f == op_flow);
  wire look_word0_b0 = ft_word0_we && (ft_word0_slot == {1'b0, look_f});
  wire look_word0_b1 = ft_word0_we && (ft_word0_slot == 7'd36 + {1'b0, look_f});
  wire hold_word0_b0 = ft_word0_we && (ft_word0_slot == {1'b0, op_flow});
  wire hold_word0_b1 = ft_word0_we && (ft_word0_slot == 7'd36 + {1'b0, op_flow});
  wire [8:0] look_held = pg_held[9*look_f+:9] - {8'd0, pg_freed && (pg_freed_flow == look_f)};
  wire [8:0] look_held_up = look_held + 9'd1;
  wire [8:0] hold_held = wr_held_s1 - {8'd0, pg_freed && (pg_freed_flow == op_flow)};

  // WORD DECODE
  wire [5:0] wr_f = op_flow;
  wire [1:0] wr_mode = wr_mode_s1;
  wire wr_axc = !wr_f[5];
  wire wr_fcm = (wr_f == CJ_FLOW_FCM);
  wire wr_ctl = wr_f[5] && !wr_fcm;
  wire wr_bank = (wr_mode == M_IDLE) ? op_bank : wr_bank_s1;
  wire wr_en_op = op_bank ? wr_en1_s1 : wr_en0_s1;
  wire wr_open_now = (wr_mode == M_IDLE) && wr_en_op;
  wire wr_active = wr_open_now || (wr_mode == M_OPEN);

  reg [7:0] wr_subtype;
  always @(*) begin
    case (wr_f)
      CJ_FLOW_VSD: wr_subtype = CJ_SUB_VSD;
      CJ_FLOW_CTRL: wr_subtype = CJ_SUB_CTRL;
      default: wr_subtype = CJ_SUB_SCM;
    endcase
  end

  wire [10:0] wr_len0 = wr_axc ? CJ_AXC_PAY_OFF[10:0] : (wr_ctl ? CJ_CTL_PAY_OFF[10:0] : 11'd0);
  wire [127:0] wr_part0 = wr_ctl ? {56'd0, wr_subtype, 64'd0} : 128'd0;
  wire [10:0] wr_len_q = wr_len_s1;
  wire [10:0] wr_base_len = wr_open_now ? wr_len0 : wr_len_q;
  wire [127:0] wr_base_part = wr_open_now ? wr_part0 : st_part_f;

  // APPEND
  wire [63:0] wr_mask = ~(64'hFFFF_FFFF_FFFF_FFFF << {op_count, 3'b000});
  wire [63:0] wr_data_m = (op_count[3]) ? op_data : (op_data & wr_mask);
  wire [3:0] wr_sh = wr_base_len[3:0];
  wire [191:0] wr_win = {64'd0, wr_base_part} | ({128'd0, wr_data_m} << {wr_sh, 3'b000});
  wire [4:0] wr_fill = {1'b0, wr_sh} + {1'b0, op_count};
  wire wr_complete = (wr_fill >= 5'd16);
  wire [127:0] wr_word = wr_win[127:0];
  wire [127:0] wr_part_next = wr_complete ? {64'd0, wr_win[191:128]} : wr_win[127:0];
  wire [11:0] wr_new_len = {1'b0, wr_base_len} + {8'd0, op_count};
  wire [6:0] wr_widx = wr_base_len[10:4];
  wire wr_is_w1 = (wr_widx == 7'd1) && !wr_fcm;

  // PAGES
  wire [8:0] wr_pfill = {1'b0, wr_len_q[7:0]} + {5'd0, op_count};
  wire wr_need_more = (wr_mode == M_OPEN) && (op_count != 4'd0) &&
      ((wr_len_q[7:0] == 8'd0) || (wr_pfill > 9'd256));
  wire wr_skip_alloc = op_last && op_discard;
  wire wr_need_page = (wr_open_now || wr_need_more) && !wr_skip_alloc;
  wire wr_too_long = wr_new_len > LEN_MAX;
  wire [8:0] wr_cap = wr_bank ? wr_cap1_s1 : wr_cap0_s1;
  wire [8:0] wr_held = wr_held_s1;
  wire wr_at_cap = (wr_cap != 9'd0) && (wr_held >= wr_cap);
  wire wr_fail_nopage = wr_need_page && (pg_none || wr_too_long);
  wire wr_fail_cap = wr_need_page && !wr_fail_nopage && wr_at_cap;
  wire wr_drop_now = wr_fail_nopage || wr_fail_cap;
  wire wr_page_wait = wr_need_page && !wr_drop_now && !pg_avail;

  // HANDSHAKE
  wire wr_stall = cs_busy || wf_full || wr_page_wait;
  wire wr_take = op_valid && !wr_stall;
  wire wr_alloc = wr_take && wr_need_page && !wr_drop_now;
  wire wr_keep = wr_take && wr_active && !wr_drop_now;
  wire wr_close = wr_take && op_last && (wr_active || (wr_mode == M_DROP));
  wire [7:0] wr_page_now = wr_open_now ? pg_page : wr_cur_s1;

  assign op_take = wr_take;
  assign pg_alloc = wr_alloc;
  assign pg_alloc_flow = wr_f;
  assign wr_lk_we = wr_alloc && !wr_open_now;
  assign wr_lk_page = wr_cur_s1;
  assign wr_lk_next = pg_page;
  assign wf_push_w = wr_keep && wr_complete && !wr_is_w1;
  assign wf_addr_w = {wr_page_now, wr_widx[3:0]};
  assign wf_data_w = wr_word;

  // CLOSE STATUS
  reg [2:0] wr_status;
  reg wr_pages;
  always @(*) begin
    if (op_discard) begin
      wr_status = C_DISC;
    end else if (wr_mode == M_DROP) begin
      wr_status = st_capdrop[wr_f] ? C_CAP : C_NOPAGE;
    end else if (wr_drop_now) begin
      wr_status = wr_fail_cap ? C_CAP : C_NOPAGE;
    end else if (sch_shed) begin
      wr_status = C_SHED;
    end else begin
      wr_status = C_KEEP;
    end
    if (wr_mode == M_DROP) begin
      wr_pages = st_pages[wr_f];
    end else if (wr_mode == M_OPEN) begin
      wr_pages = 1'b1;
    end else begin
      wr_pages = !wr_drop_now && !wr_skip_alloc;
    end
  end

  // Every closed packet advances the sequence, dropped ones too, except a
  // discarded slow C&M segment. An AxC packet cut short by a resynchronization
  // or a bank change is discarded but still takes its number, so the far end
  // sees the loss.
  wire wr_seq_step = wr_close && (!op_discard || wr_axc) && !wr_fcm;

  // NEXT FLOW STATE
  reg [1:0] wr_mode_next;
  always @(*) begin
    if (op_last) begin
      wr_mode_next = M_IDLE;
    end else begin
      case (wr_mode)
        M_IDLE:  wr_mode_next = !wr_en_op ? M_SKIP : (wr_drop_now ? M_DROP : M_OPEN);
        M_OPEN:  wr_mode_next = wr_drop_now ? M_DROP : M_OPEN;
        default: wr_mode_next = wr_mode;
      endcase
    end
  end

  wire wr_set_cur = wr_alloc || (wr_keep && wr_open_now);
  wire wr_bank_next = (wr_keep && wr_open_now) ? op_bank : wr_bank_s1;
  wire [10:0] wr_len_next = wr_keep ? wr_new_len[10:0] : wr_len_s1;
  wire [7:0] wr_cur_next = wr_set_cur ? pg_page : wr_cur_s1;

  // STATE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < CJ_FLOWS; i = i + 1) begin
        st_mode[i]  <= M_IDLE;
        st_len[i]   <= 11'd0;
        st_first[i] <= 8'd0;
        st_cur[i]   <= 8'd0;
        st_seq[i]   <= 31'd0;
      end
      st_capdrop <= {CJ_FLOWS{1'b0}};
      st_pages <= {CJ_FLOWS{1'b0}};
      st_bank <= {CJ_FLOWS{1'b0}};
      st_s <= {CJ_FLOWS{1'b0}};
      st_en_prev <= {CJ_FLOWS{1'b0}};
    end else begin
      if (wr_take) begin
        st_mode[wr_f] <= wr_mode_next;
      end
      if (wr_keep) begin
        st_len[wr_f] <= wr_new_len[10:0];
      end
      if (wr_set_cur) begin
        st_cur[wr_f] <= pg_page;
      end
      if (wr_keep && wr_open_now) begin
        st_bank[wr_f]  <= op_bank;
        st_s[wr_f]     <= op_s;
        st_first[wr_f] <= pg_page;
      end
      if (wr_take && wr_drop_now) begin
        st_capdrop[wr_f] <= wr_fail_cap;
        st_pages[wr_f]   <= (wr_mode == M_OPEN);
      end

      // Sequence numbers load when the flow becomes enabled in the bank in force
      for (i = 0; i < CJ_FLOWS; i = i + 1) begin
        if (ft_en[trk_bank?36+i : i] && !st_en_prev[i]) begin
          st_seq[i] <= ft_seq[31*(trk_bank?36+i : i)+:31];
        end else if (wr_seq_step && (wr_f == i[5:0])) begin
          st_seq[i] <= st_seq[i] + 31'd1;
        end
        st_en_prev[i] <= ft_en[trk_bank?36+i : i];
      end
    end
  end

  // Payload state write-back
  wire [63:0] wr_w1_next = (wr_complete && wr_is_w1) ? wr_word[127:64] : st_w1_f;
  wire [27:0] wr_pos_next = wr_open_now ? op_pos : st_pos_f;
  wire [ 7:0] wr_hfn_next = wr_open_now ? op_hfn : st_hfn_f;
  wire [ 7:0] wr_xs_next = wr_open_now ? op_xs : st_xs_f;

  assign sr_we = wr_keep;
  assign sr_wdata = {wr_part_next, wr_w1_next, wr_pos_next, wr_hfn_next, wr_xs_next};

  // LOOKUP REGISTERS
  wire look_fwd = wr_take && look_same;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_mode_s1 <= M_IDLE;
      wr_bank_s1 <= 1'b0;
      wr_len_s1  <= 11'd0;
      wr_cur_s1  <= 8'd0;
      wr_en0_s1  <= 1'b0;
      wr_en1_s1  <= 1'b0;
      wr_cap0_s1 <= 9'd0;
      wr_cap1_s1 <= 9'd0;
      wr_held_s1 <= 9'd0;
    end else if (op_next_load) begin
      wr_mode_s1 <= look_fwd ? wr_mode_next : st_mode[look_f];
      wr_bank_s1 <= look_fwd ? wr_bank_next : st_bank[look_f];
      wr_len_s1  <= look_fwd ? wr_len_next : st_len[look_f];
      wr_cur_s1  <= look_fwd ? wr_cur_next : st_cur[look_f];
      wr_en0_s1  <= look_word0_b0 ? ft_word0_en : ft_en_b0[look_f];
      wr_en1_s1  <= look_word0_b1 ? ft_word0_en : ft_en_b1[look_f];
      wr_cap0_s1 <= look_word0_b0 ? ft_word0_cap : ft_cap_b0[9*look_f+:9];
      wr_cap1_s1 <= look_word0_b1 ? ft_word0_cap : ft_cap_b1[9*look_f+:9];
      wr_held_s1 <= (pg_alloc && look_same) ? look_held_up : look_held;
    end else begin
      if (hold_word0_b0) begin
        wr_en0_s1  <= ft_word0_en;
        wr_cap0_s1 <= ft_word0_cap;
      end
      if (hold_word0_b1) begin
        wr_en1_s1  <= ft_word0_en;
        wr_cap1_s1 <= ft_word0_cap;
      end
      wr_held_s1 <= hold_held;
    end
  end

  // CLOSE HAND-OVER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_load <= 1'b0;
      cs_flow <= 6'd0;
      cs_status <= C_KEEP;
      cs_pages <= 1'b0;
      cs_first <= 8'd0;
      cs_cur <= 8'd0;
      cs_len <= 11'd0;
      cs_bank <= 1'b0;
      cs_s <= 1'b0;
      cs_e <= 1'b0;
      cs_abort <= 1'b0;
      cs_lbits <= 3'd0;
      cs_seq <= 31'd0;
    end else begin
      cs_load <= wr_close;
      if (wr_close) begin
        cs_flow <= wr_f;
        cs_status <= wr_status;
        cs_pages <= wr_pages;
        cs_first <= wr_open_now ? pg_page : st_first[wr_f];
        cs_cur <= wr_open_now ? pg_page : (wr_alloc ? pg_page : wr_cur_s1);
        cs_len <= wr_new_len[10:0];
        cs_bank <= wr_bank;
        cs_s <= wr_open_now ? op_s : st_s[wr_f];
        cs_e <= op_e;
        cs_abort <= op_abort;
        cs_lbits <= op_lbits;
        cs_seq <= st_seq[wr_f];
      end
    end
  end

  always @(posedge clk) begin
    if (wr_close) begin
      cs_part <= wr_part_next;
      cs_w1   <= wr_w1_next;
      cs_pos  <= wr_pos_next;
      cs_hfn  <= wr_hfn_next;
      cs_xs   <= wr_xs_next;
    end
  end

endmodule
