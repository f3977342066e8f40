// AxC container mapper, scatter half: container slots from the playout buffer into IQ areas.

module cj_axc_scatter #(
    parameter LINK  = 0,
    parameter AXC_N = 32  // containers per link, a power of two
) (
    input  wire          clk,
    input  wire          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the word width field of the configuration vectors is used here
    input  wire [1023:0] reg_lcfg_b0,
    input  wire [1023:0] reg_lcfg_b1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire          reg_tbl_we,
    input  wire [   1:0] reg_tbl_link,
    input  wire [  11:0] reg_tbl_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // The scatter keeps only enable, first bit and width of a container
    input  wire [  31:0] reg_tbl_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire          reg_tbl_bank,
    input  wire          bld_sc_valid,
    output wire          axs_sc_ready,
    input  wire [  27:0] bld_sc_pos,
    input  wire          bld_sc_bank,
    output wire          axs_iq_valid,
    input  wire          bld_iq_ready,
    output wire [  63:0] axs_iq_data,
    output wire          axs_iq_last,
    output wire          axs_rd_valid,
    input  wire          pob_ax_ready,
    output wire [   4:0] axs_rd_flow,
    output wire [  27:0] axs_rd_pos,
    output wire          axs_rd_bank,
    input  wire          pob_ax_valid,
    input  wire [  63:0] pob_ax_data,
    input  wire          pob_ax_last,
    input  wire          pob_ax_hit
);

  // Shared constant headers, of which this unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NW = 40;  // IQ area words kept per half
  localparam TAG_W = 1 + 12 + 12 + 1;
  localparam TAG_AW = 4;
  localparam REQ_W = 1 + CJ_POS_W;
  localparam OUT_W = 1 + 64;
  localparam OUT_AW = 2;
  localparam [1:0] HALF_FREE = 2'd0;
  localparam [1:0] HALF_FILL = 2'd1;
  localparam [1:0] HALF_READY = 2'd2;
  localparam [13:0] AXC_WORD_BASE = CJ_L_AXC >> 2;
  localparam AXC_W = $clog2(AXC_N);

  integer i;

  // TABLE BUS INPUT STAGE
  // Word 0 carries the first bit and word 1 the width, both 12 bits, so
  // only the field of the word written is registered.
  wire [12:0] tbl_field_in = {
    reg_tbl_wdata[CJ_AX_EN],
    reg_tbl_addr[0] ? reg_tbl_wdata[CJ_AX_NC_LSB+:12] : reg_tbl_wdata[CJ_AX_FIRST_LSB+:12]
  };
  wire tbl_we_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] tbl_addr_q;  // container word in bits 6:0
  /* verilator lint_on UNUSEDSIGNAL */
  wire [12:0] tbl_wdata_q;  // enable and a 12-bit field
  wire tbl_bank_q;

  cj_tbl_in #(
      .LINK    (LINK),
      .DW      (13),
      .HIT_MASK(12'hf80),
      .HIT_BASE(AXC_WORD_BASE[11:0])
  ) u_tbl_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_tbl_we   (reg_tbl_we),
      .reg_tbl_re   (1'b0),
      .reg_tbl_link (reg_tbl_link),
      .reg_tbl_addr (reg_tbl_addr),
      .reg_tbl_wdata(tbl_field_in),
      .reg_tbl_bank (reg_tbl_bank),
      .tbl_we_q     (tbl_we_q),
      /* verilator lint_off PINCONNECTEMPTY */
      .tbl_re_q     (),
      .tbl_link_q   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .tbl_addr_q   (tbl_addr_q),
      .tbl_wdata_q  (tbl_wdata_q),
      .tbl_bank_q   (tbl_bank_q)
  );

  // CONTAINER TABLE COPY
  wire           tbl_hit;
  wire [    4:0] tbl_cont;
  wire [AXC_W:0] tbl_index;
  wire [   11:0] tbl_field = tbl_wdata_q[11:0];

  reg  [   31:0] axs_en_b0;
  reg  [   31:0] axs_en_b1;
  reg  [   31:0] axs_nz_b0;
  reg  [   31:0] axs_nz_b1;
  reg  [   11:0] axs_first                     [0:2*AXC_N-1];
  reg  [   11:0] axs_nc                        [0:2*AXC_N-1];

  // Containers past AXC_N are never written, so their mask bits stay zero
  assign tbl_hit   = tbl_we_q && ({1'b0, tbl_addr_q[6:2]} < AXC_N[5:0]);
  assign tbl_cont  = tbl_addr_q[6:2];
  assign tbl_index = {tbl_bank_q, tbl_cont[AXC_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axs_en_b0 <= 32'd0;
      axs_en_b1 <= 32'd0;
      axs_nz_b0 <= 32'd0;
      axs_nz_b1 <= 32'd0;
      for (i = 0; i < 2 * AXC_N; i = i + 1) begin
        axs_first[i] <= 12'd0;
        axs_nc[i]    <= 12'd0;
      end
    end else if (tbl_hit) begin
      if (tbl_addr_q[1:0] == 2'd0) begin
        axs_first[tbl_index] <= tbl_field;
        if (tbl_bank_q) begin
          axs_en_b1[tbl_cont] <= tbl_wdata_q[12];
        end else begin
          axs_en_b0[tbl_cont] <= tbl_wdata_q[12];
        end
      end
      if (tbl_addr_q[1:0] == 2'd1) begin
        axs_nc[tbl_index] <= tbl_field;
        if (tbl_bank_q) begin
          axs_nz_b1[tbl_cont] <= (tbl_field != 12'd0);
        end else begin
          axs_nz_b0[tbl_cont] <= (tbl_field != 12'd0);
        end
      end
    end
  end

  // REQUEST QUEUE
  wire [REQ_W-1:0] req_head;
  wire             req_empty;
  wire             req_full;
  wire             req_pop;
  wire             req_bank;
  wire [      4:0] req_cwb_raw;
  wire [      4:0] req_cwb;
  wire [      8:0] req_iq_bytes;
  wire [      5:0] req_words;

  cj_fifo #(
      .DW(REQ_W),
      .AW(1)
  ) u_req_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .clr  (1'b0),
      .push (bld_sc_valid),
      .din  ({bld_sc_bank, bld_sc_pos}),
      .pop  (req_pop),
      .dout (req_head),
      .empty(req_empty),
      .full (req_full),
      /* verilator lint_off PINCONNECTEMPTY */
      // The fill level is not needed for this queue
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign axs_sc_ready = !req_full;
  assign req_bank = req_head[CJ_POS_W];
  assign req_cwb_raw = req_bank ? reg_lcfg_b1[CJ_LC_CWB_LSB+:5] : reg_lcfg_b0[CJ_LC_CWB_LSB+:5];
  assign req_cwb      = (req_cwb_raw == 5'd0) ? 5'd1 :
                        (req_cwb_raw > CJ_CWB_MAX[4:0]) ? CJ_CWB_MAX[4:0] : req_cwb_raw;
  assign req_iq_bytes = {req_cwb, 4'b0000} - {4'b0000, req_cwb};
  assign req_words = req_iq_bytes[8:3] + {5'd0, (req_iq_bytes[2:0] != 3'd0)};

  // ISSUE
  reg  [         1:0] half_state   [0:1];
  reg  [         5:0] half_words   [0:1];
  reg                 alloc_ptr;
  reg                 iss_busy;
  reg                 iss_half;
  reg                 iss_bank;
  reg  [CJ_POS_W-1:0] iss_pos;
  reg  [        31:0] iss_pend;
  reg                 rd_valid_q;
  reg  [         4:0] rd_flow_q;
  reg  [CJ_POS_W-1:0] rd_pos_q;
  reg                 rd_bank_q;

  wire                iss_start;
  wire [        31:0] start_mask;
  wire                rd_slot_free;
  wire                tag_full;
  wire                iss_step;
  wire [         4:0] iss_cont;
  wire [        31:0] iss_onehot;
  wire [        31:0] iss_rest;
  wire [   TAG_W-1:0] tag_din;

  assign start_mask   = req_bank ? (axs_en_b1 & axs_nz_b1) : (axs_en_b0 & axs_nz_b0);
  assign iss_start    = !iss_busy && !req_empty && (half_state[alloc_ptr] == HALF_FREE);
  assign req_pop      = iss_start;

  assign rd_slot_free = !rd_valid_q || pob_ax_ready;
  assign iss_step     = iss_busy && rd_slot_free && !tag_full;

  // Lowest pending container first
  function [4:0] lowest_set;
    input [31:0] mask;
    integer b;
    begin
      lowest_set = 5'd0;
      for (b = 31; b >= 0; b = b - 1) begin
        if (mask[b]) begin
          lowest_set = b[4:0];
        end
      end
    end
  endfunction

  assign iss_cont = lowest_set(iss_pend);
  assign iss_onehot = 32'd1 << iss_cont;
  assign iss_rest = iss_pend & ~iss_onehot;
  assign tag_din = {
    iss_half,
    axs_first[{iss_bank, iss_cont[AXC_W-1:0]}],
    axs_nc[{iss_bank, iss_cont[AXC_W-1:0]}],
    (iss_rest == 32'd0)
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr  <= 1'b0;
      iss_busy   <= 1'b0;
      iss_half   <= 1'b0;
      iss_bank   <= 1'b0;
      iss_pos    <= {CJ_POS_W{1'b0}};
      iss_pend   <= 32'd0;
      rd_valid_q <= 1'b0;
      rd_flow_q  <= 5'd0;
      rd_pos_q   <= {CJ_POS_W{1'b0}};
      rd_bank_q  <= 1'b0;
    end else begin
      if (iss_start) begin
        alloc_ptr <= ~alloc_ptr;
        iss_half  <= alloc_ptr;
        iss_bank  <= req_bank;
        iss_pos   <= req_head[CJ_POS_W-1:0];
        iss_pend  <= start_mask;
        iss_busy  <= (start_mask != 32'd0);
      end else if (iss_step) begin
        iss_pend <= iss_rest;
        iss_busy <= (iss_rest != 32'd0);
      end

      if (iss_step) begin
        rd_valid_q <= 1'b1;
        rd_flow_q  <= iss_cont;
        rd_pos_q   <= iss_pos;
        rd_bank_q  <= iss_bank;
      end else if (pob_ax_ready) begin
        rd_valid_q <= 1'b0;
      end
    end
  end

  assign axs_rd_valid = rd_valid_q;
  assign axs_rd_flow  = rd_flow_q;
  assign axs_rd_pos   = rd_pos_q;
  assign axs_rd_bank  = rd_bank_q;

  // TAGS OF OUTSTANDING READS
  wire [TAG_W-1:0] tag_head;
  wire             tag_empty;
  wire             tag_pop;

  assign tag_pop = pob_ax_valid && pob_ax_last && !tag_empty;

  cj_fifo #(
      .DW(TAG_W),
      .AW(TAG_AW)
  ) u_tag_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .clr  (1'b0),
      .push (iss_step),
      .din  (tag_din),
      .pop  (tag_pop),
      .dout (tag_head),
      .empty(tag_empty),
      .full (tag_full),
      /* verilator lint_off PINCONNECTEMPTY */
      // The fill level is not needed for this queue
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // PLACEMENT STAGE 1, answer and its container
  reg        p1_valid;
  reg [63:0] p1_data;
  reg        p1_half;
  reg [11:0] p1_first;
  reg [11:0] p1_nc;
  reg [ 5:0] p1_word;
  reg        p1_done;
  reg [ 5:0] ans_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      ans_word <= 6'd0;
    end else begin
      p1_valid <= pob_ax_valid;
      if (pob_ax_valid) begin
        ans_word <= pob_ax_last ? 6'd0 : ans_word + 6'd1;
      end
    end
  end

  always @(posedge clk) begin
    p1_data  <= pob_ax_hit ? pob_ax_data : 64'd0;
    p1_half  <= tag_head[TAG_W-1];
    p1_first <= tag_head[TAG_W-2-:12];
    p1_nc    <= tag_head[12:1];
    p1_word  <= ans_word;
    p1_done  <= pob_ax_last && tag_head[0];
  end

  // BIT OFFSET AND VALID BITS OF THE PIECE
  reg         p2_valid;
  reg  [63:0] p2_data;
  reg         p2_half;
  reg  [11:0] p2_off;
  reg  [ 6:0] p2_bits;
  reg         p2_done;

  wire [12:0] p1_rem;
  wire [11:0] p1_off;

  assign p1_off = p1_first + {p1_word, 6'd0};
  assign p1_rem = {1'b0, p1_nc} - {1'b0, p1_word, 6'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= p1_valid;
    end
  end

  always @(posedge clk) begin
    p2_data <= p1_data;
    p2_half <= p1_half;
    p2_off  <= p1_off;
    p2_bits <= (p1_rem[12] || p1_rem[11:6] == 6'd0) ? {1'b0, p1_rem[5:0]} : 7'd64;
    p2_done <= p1_done;
  end

  // PLACEMENT STAGE 2, shift into a word pair and read both words
  function [63:0] bit_reverse_bytes;
    input [63:0] value;
    integer b;
    begin
      bit_reverse_bytes = 64'd0;
      for (b = 0; b < 64; b = b + 1) begin
        bit_reverse_bytes[b] = value[{b[5:3], 3'd7-b[2:0]}];
      end
    end
  endfunction

  wire [ 63:0] p2_linear;
  wire [ 63:0] p2_keep;
  wire [127:0] p2_shifted;
  wire [  6:0] p2_lo_idx;
  wire [  6:0] p2_hi_idx;
  wire [  6:0] p2_even_idx;
  wire [  6:0] p2_odd_idx;
  wire [ 63:0] p2_even_data;
  wire [ 63:0] p2_odd_data;

  assign p2_linear    = bit_reverse_bytes(p2_data);
  assign p2_keep      = (p2_bits[6]) ? {64{1'b1}} : ~({64{1'b1}} << p2_bits[5:0]);
  assign p2_shifted   = {64'd0, p2_linear & p2_keep} << p2_off[5:0];
  assign p2_lo_idx    = {1'b0, p2_off[11:6]};
  assign p2_hi_idx    = p2_lo_idx + 7'd1;
  assign p2_even_idx  = p2_off[6] ? p2_hi_idx : p2_lo_idx;
  assign p2_odd_idx   = p2_off[6] ? p2_lo_idx : p2_hi_idx;
  assign p2_even_data = bit_reverse_bytes(p2_off[6] ? p2_shifted[127:64] : p2_shifted[63:0]);
  assign p2_odd_data  = bit_reverse_bytes(p2_off[6] ? p2_shifted[63:0] : p2_shifted[127:64]);

  reg        p3_valid;
  reg        p3_half;
  reg        p3_done;
  reg [ 6:0] p3_idx   [0:1];
  reg [63:0] p3_piece [0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid <= 1'b0;
      p3_done  <= 1'b0;
    end else begin
      p3_valid <= p2_valid;
      p3_done  <= p2_valid && p2_done;
    end
  end

  always @(posedge clk) begin
    p3_half     <= p2_half;
    p3_idx[0]   <= p2_even_idx;
    p3_idx[1]   <= p2_odd_idx;
    p3_piece[0] <= p2_even_data;
    p3_piece[1] <= p2_odd_data;
  end

  // PLACEMENT STAGE 3, merge and write
  // Consecutive pieces of one container share a word, so the word written in
  // the previous cycle is forwarded because its RAM read returned the old value.
  reg  [NW-1:0] word_used [0:1];
  reg           last_wen  [0:1];
  reg           last_half [0:1];
  reg  [   6:0] last_idx  [0:1];
  reg  [  63:0] last_wdata[0:1];

  wire [  63:0] ram_rdata [0:3];
  wire [  63:0] p3_old    [0:1];
  wire [  63:0] p3_wdata  [0:1];
  wire          p3_wen    [0:1];

  genvar q;
  generate
    for (q = 0; q < 2; q = q + 1) begin : g_merge
      wire in_range;
      wire used;
      wire forward;

      assign in_range = (p3_idx[q] < NW);
      assign used = in_range && word_used[p3_half][p3_idx[q][5:0]];
      assign forward = last_wen[q] && (last_half[q] == p3_half) && (last_idx[q] == p3_idx[q]);
      assign p3_old[q] = forward ? last_wdata[q] : used ? ram_rdata[{p3_half, q[0]}] : 64'd0;
      assign p3_wdata[q] = p3_old[q] | p3_piece[q];
      assign p3_wen[q] = p3_valid && in_range;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_wen[0] <= 1'b0;
      last_wen[1] <= 1'b0;
    end else begin
      last_wen[0] <= p3_wen[0];
      last_wen[1] <= p3_wen[1];
    end
  end

  always @(posedge clk) begin
    last_half[0]  <= p3_half;
    last_half[1]  <= p3_half;
    last_idx[0]   <= p3_idx[0];
    last_idx[1]   <= p3_idx[1];
    last_wdata[0] <= p3_wdata[0];
    last_wdata[1] <= p3_wdata[1];
  end

  // DRAIN
  reg              drain_ptr;
  reg  [      5:0] drain_word;
  reg              d1_valid;
  reg              d1_used;
  reg              d1_half;
  reg              d1_parity;
  reg              d1_last;

  wire             drain_active;
  wire             drain_issue;
  wire             drain_last;
  wire [ OUT_AW:0] out_count;
  wire             out_empty;
  wire [OUT_W-1:0] out_head;

  assign drain_active = (half_state[drain_ptr] == HALF_READY);
  assign drain_issue  = drain_active && (({1'b0, out_count} + {3'b000, d1_valid}) < 4'd4);
  assign drain_last   = (drain_word == half_words[drain_ptr] - 6'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_ptr  <= 1'b0;
      drain_word <= 6'd0;
      d1_valid   <= 1'b0;
      d1_used    <= 1'b0;
      d1_half    <= 1'b0;
      d1_parity  <= 1'b0;
      d1_last    <= 1'b0;
    end else begin
      d1_valid <= drain_issue;
      if (drain_issue) begin
        d1_used    <= word_used[drain_ptr][drain_word];
        d1_half    <= drain_ptr;
        d1_parity  <= drain_word[0];
        d1_last    <= drain_last;
        drain_word <= drain_last ? 6'd0 : drain_word + 6'd1;
        if (drain_last) begin
          drain_ptr <= ~drain_ptr;
        end
      end
    end
  end

  // HALF STATE AND WORD FLAGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_state[0] <= HALF_FREE;
      half_state[1] <= HALF_FREE;
      half_words[0] <= 6'd0;
      half_words[1] <= 6'd0;
      word_used[0]  <= {NW{1'b0}};
      word_used[1]  <= {NW{1'b0}};
    end else begin
      if (iss_start) begin
        half_state[alloc_ptr] <= (start_mask == 32'd0) ? HALF_READY : HALF_FILL;
        half_words[alloc_ptr] <= req_words;
      end
      if (p3_done) begin
        half_state[p3_half] <= HALF_READY;
      end
      if (p3_wen[0]) begin
        word_used[p3_half][p3_idx[0][5:0]] <= 1'b1;
      end
      if (p3_wen[1]) begin
        word_used[p3_half][p3_idx[1][5:0]] <= 1'b1;
      end
      if (drain_issue && drain_last) begin
        half_state[drain_ptr] <= HALF_FREE;
        word_used[drain_ptr]  <= {NW{1'b0}};
      end
    end
  end

  // IQ AREA RAMS, one per half and word parity
  genvar r;
  generate
    for (r = 0; r < 4; r = r + 1) begin : g_ram
      wire       half_sel;
      wire       parity_sel;
      wire       wen;
      wire       ren;
      wire       drain_sel;
      wire [4:0] raddr;

      assign half_sel = r[1];
      assign parity_sel = r[0];
      assign wen = p3_wen[r[0]] && (p3_half == half_sel);
      assign drain_sel = drain_issue && (drain_ptr == half_sel);
      assign ren = drain_sel ? (drain_word[0] == parity_sel) : (p2_valid && (p2_half == half_sel));
      assign raddr = drain_sel ? drain_word[5:1] : (parity_sel ? p2_odd_idx[5:1] : p2_even_idx[5:1]);

      cj_ram_dp #(
          .DW(64),
          .AW(5)
      ) u_iq_ram (
          .clk  (clk),
          .wen  (wen),
          .waddr(p3_idx[r[0]][5:1]),
          .wdata(p3_wdata[r[0]]),
          .ren  (ren),
          .raddr(raddr),
          .rdata(ram_rdata[r])
      );
    end
  endgenerate

  // OUTPUT QUEUE
  wire [63:0] d1_data;

  assign d1_data = d1_used ? ram_rdata[{d1_half, d1_parity}] : 64'd0;

  cj_fifo #(
      .DW(OUT_W),
      .AW(OUT_AW)
  ) u_out_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .clr  (1'b0),
      .push (d1_valid),
      .din  ({d1_last, d1_data}),
      .pop  (bld_iq_ready),
      .dout (out_head),
      .empty(out_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // Credit-based issue never overfills this queue
      .full (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count(out_count)
  );

  assign axs_iq_valid = !out_empty;
  assign axs_iq_data  = out_head[63:0];
  assign axs_iq_last  = out_head[64];

endmodule
