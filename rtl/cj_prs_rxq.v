// Parser RX FIFO: store and forward with CRC check, frame reader and header capture

module cj_prs_rxq #(
    parameter FIFO_AW = 9,  // 512 words of 64 bits
    parameter DESC_AW = 6   // one descriptor per stored frame
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 63:0] rx_tdata,
    input  wire [  7:0] rx_tkeep,
    input  wire         rx_tlast,
    input  wire         rx_tuser,
    input  wire         rx_tvalid,
    output wire         rxq_tready,
    output wire         rxq_ev_frame,
    output wire         rxq_ev_crc,
    output wire         rxq_ev_mac_err,
    output wire         rxq_ev_overflow,
    output wire [ 10:0] rxq_ev_len,
    input  wire         dsp_credit,
    output wire         rxq_frame_start,
    output wire         rxq_wq_valid,
    output wire [ 63:0] rxq_wq_data,
    output wire [  3:0] rxq_wq_count,
    output wire         rxq_wq_last,
    input  wire         dsp_wq_pop,
    output wire         rxq_hdr_valid,
    output wire [255:0] rxq_hdr_data,
    output wire [ 10:0] rxq_hdr_len
);

  // Shared constant file, most of its names are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PTR_W = FIFO_AW + 1;
  localparam [PTR_W-1:0] FIFO_WORDS = {1'b1, {FIFO_AW{1'b0}}};
  localparam DESC_DEPTH = 1 << DESC_AW;
  localparam WQ_AW = 4;
  localparam WQ_DEPTH = 16;
  // A full control packet (25 + 1500 bytes) and its FCS must pass, so the limit is above 1522.
  localparam [11:0] LEN_LIMIT = CJ_MAX_FRAME + CJ_FCS_BYTES;
  localparam [11:0] MIN_FRAME = CJ_MIN_FRAME + CJ_FCS_BYTES;

  `include "cj_crc32_rows.vh"

  // READY
  reg rxq_ready_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxq_ready_q <= 1'b0;
    end else begin
      rxq_ready_q <= 1'b1;
    end
  end
  assign rxq_tready = rxq_ready_q;

  // Byte count of a beat; lanes are filled from lane 0
  function [3:0] keep_count;
    input [7:0] keep;
    begin
      casez (keep)
        8'b1???????: keep_count = 4'd8;
        8'b01??????: keep_count = 4'd7;
        8'b001?????: keep_count = 4'd6;
        8'b0001????: keep_count = 4'd5;
        8'b00001???: keep_count = 4'd4;
        8'b000001??: keep_count = 4'd3;
        8'b0000001?: keep_count = 4'd2;
        8'b00000001: keep_count = 4'd1;
        default:     keep_count = 4'd0;
      endcase
    end
  endfunction

  // INPUT STAGE
  reg in_valid_s1;
  reg [63:0] in_data_s1;
  reg [3:0] in_count_s1;
  reg in_last_s1;
  reg in_err_s1;
  reg in_sof_s1;
  reg in_frame_q;  // a frame is open on the bus

  wire in_take = rx_tvalid && rxq_ready_q;
  wire [3:0] in_count = keep_count(rx_tkeep);

  // A beat before tlast must be full, and the last one nonzero and
  // contiguous from lane 0. Otherwise the stored word count would not match
  // the byte length, so the frame is refused whole.
  wire        in_keep_bad = rx_tlast ? ((rx_tkeep == 8'h00) || ((rx_tkeep & (rx_tkeep + 8'h01)) != 8'h00)) :
      (rx_tkeep != 8'hFF);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
      in_count_s1 <= 4'd0;
      in_last_s1  <= 1'b0;
      in_err_s1   <= 1'b0;
      in_sof_s1   <= 1'b0;
      in_frame_q  <= 1'b0;
    end else begin
      in_valid_s1 <= in_take;
      if (in_take) begin
        in_count_s1 <= in_count;
        in_last_s1  <= rx_tlast;
        in_err_s1   <= rx_tuser || in_keep_bad;
        in_sof_s1   <= !in_frame_q;
        in_frame_q  <= !rx_tlast;
      end
    end
  end

  always @(posedge clk) begin
    if (in_take) begin
      in_data_s1 <= rx_tdata;
    end
  end

  // CRC
  // Every beat is taken as eight bytes, the lanes above the count as zeros.
  // Zeros after the last byte multiply the register by a fixed matrix, so the
  // frame is good when the register equals the residue times the matrix of
  // the missing lanes (CRC32_RES). The update is then two XOR trees of constant
  // rows with no byte-count select, because the byte-serial form through
  // cj_crc32_d64 missed 575 MHz.
  reg  [     31:0] crc_q;
  wire [     31:0] crc_state = in_sof_s1 ? CRC32_INIT_STEP : crc_step(crc_q);
  wire [     31:0] crc_next = crc_state ^ crc_load(crc_lanes(in_data_s1, in_count_s1));

  // WRITE STAGE
  reg              wr_valid_s2;
  reg  [     63:0] wr_data_s2;
  reg  [      3:0] wr_count_s2;
  reg              wr_last_s2;
  reg              wr_err_s2;
  reg              wr_sof_s2;
  reg  [     31:0] wr_res_s2;  // register value of a good frame
  reg  [PTR_W-1:0] wr_cur;  // next word to write
  reg  [PTR_W-1:0] wr_ptr;  // end of the last committed frame
  reg  [     11:0] wr_len;  // bytes of the open frame before this beat
  reg              wr_err_acc;
  reg              wr_ovf_acc;
  reg  [PTR_W-1:0] rd_ptr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q       <= CRC32_INIT;
      wr_valid_s2 <= 1'b0;
      wr_count_s2 <= 4'd0;
      wr_last_s2  <= 1'b0;
      wr_err_s2   <= 1'b0;
      wr_sof_s2   <= 1'b0;
      wr_res_s2   <= CRC32_RESIDUE;
    end else begin
      wr_valid_s2 <= in_valid_s1;
      if (in_valid_s1) begin
        crc_q       <= crc_next;
        wr_count_s2 <= in_count_s1;
        wr_last_s2  <= in_last_s1;
        wr_err_s2   <= in_err_s1;
        wr_sof_s2   <= in_sof_s1;
        wr_res_s2   <= CRC32_RES[32*in_count_s1+:32];
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid_s1) begin
      wr_data_s2 <= in_data_s1;
    end
  end

  wire [     11:0] wr_len_base = wr_sof_s2 ? 12'd0 : wr_len;
  wire [     11:0] wr_len_new = wr_len_base + {8'd0, wr_count_s2};
  wire [PTR_W-1:0] wr_used = wr_cur - rd_ptr;
  wire             wr_full = (wr_used == FIFO_WORDS);
  wire             wr_runt = wr_last_s2 && (wr_len_new < MIN_FRAME);
  wire             wr_err_any = (!wr_sof_s2 && wr_err_acc) || wr_err_s2 || wr_runt;
  wire             wr_ovf_any = (!wr_sof_s2 && wr_ovf_acc) || wr_full || (wr_len_new > LEN_LIMIT);
  wire             wr_ram_we = wr_valid_s2 && !wr_ovf_any;

  // Commit decision at tlast
  reg              desc_full;
  wire             wr_end = wr_valid_s2 && wr_last_s2;
  wire             wr_crc_ok = (crc_q == wr_res_s2);
  wire             wr_good = wr_end && !wr_ovf_any && !wr_err_any && wr_crc_ok && !desc_full;
  wire             wr_bad = wr_end && !wr_good;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_cur     <= {PTR_W{1'b0}};
      wr_ptr     <= {PTR_W{1'b0}};
      wr_len     <= 12'd0;
      wr_err_acc <= 1'b0;
      wr_ovf_acc <= 1'b0;
    end else begin
      if (wr_valid_s2) begin
        wr_len     <= (wr_len_new[11] ? 12'h800 : wr_len_new);
        wr_err_acc <= wr_err_any;
        wr_ovf_acc <= wr_ovf_any;
      end
      if (wr_good) begin
        wr_cur <= wr_cur + 1'b1;
        wr_ptr <= wr_cur + 1'b1;
      end else if (wr_bad) begin
        wr_cur <= wr_ptr;
      end else if (wr_ram_we) begin
        wr_cur <= wr_cur + 1'b1;
      end
    end
  end

  // EVENTS
  reg        ev_frame_q;
  reg        ev_crc_q;
  reg        ev_mac_q;
  reg        ev_ovf_q;
  reg [10:0] ev_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_frame_q <= 1'b0;
      ev_crc_q   <= 1'b0;
      ev_mac_q   <= 1'b0;
      ev_ovf_q   <= 1'b0;
      ev_len_q   <= 11'd0;
    end else begin
      ev_frame_q <= wr_good;
      ev_ovf_q   <= wr_end && (wr_ovf_any || (desc_full && !wr_err_any && wr_crc_ok));
      ev_mac_q   <= wr_end && !wr_ovf_any && wr_err_any;
      ev_crc_q   <= wr_end && !wr_ovf_any && !wr_err_any && !wr_crc_ok;
      if (wr_good) begin
        ev_len_q <= wr_len_new[10:0];
      end
    end
  end

  assign rxq_ev_frame    = ev_frame_q;
  assign rxq_ev_crc      = ev_crc_q;
  assign rxq_ev_mac_err  = ev_mac_q;
  assign rxq_ev_overflow = ev_ovf_q;
  assign rxq_ev_len      = ev_len_q;

  // FRAME RAM
  wire        rd_issue;
  wire [63:0] ram_rdata;

  cj_ram_dp #(
      .DW(64),
      .AW(FIFO_AW)
  ) u_ram (
      .clk  (clk),
      .wen  (wr_ram_we),
      .waddr(wr_cur[FIFO_AW-1:0]),
      .wdata(wr_data_s2),
      .ren  (rd_issue),
      .raddr(rd_ptr[FIFO_AW-1:0]),
      .rdata(ram_rdata)
  );

  // DESCRIPTOR FIFO
  reg  [     10:0] desc_len                          [0:DESC_DEPTH-1];
  reg  [DESC_AW:0] desc_wr;
  reg  [DESC_AW:0] desc_rd;
  wire             desc_empty = (desc_wr == desc_rd);
  wire             desc_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_full <= 1'b0;
      desc_wr   <= {(DESC_AW + 1) {1'b0}};
      desc_rd   <= {(DESC_AW + 1) {1'b0}};
    end else begin
      desc_wr <= desc_wr + {{DESC_AW{1'b0}}, wr_good};
      desc_rd <= desc_rd + {{DESC_AW{1'b0}}, desc_pop};
      desc_full <= ((desc_wr + {{DESC_AW{1'b0}}, wr_good}) - (desc_rd + {{DESC_AW{1'b0}}, desc_pop}))
                   == DESC_DEPTH[DESC_AW:0];
    end
  end

  always @(posedge clk) begin
    if (wr_good) begin
      desc_len[desc_wr[DESC_AW-1:0]] <= wr_len_new[10:0];
    end
  end

  // FRAME READER
  reg            rd_active;
  reg  [    7:0] rd_left;  // words still to read after the current one
  reg  [   10:0] rd_len;
  reg  [    2:0] rd_widx;  // word index, saturates at 4
  reg  [WQ_AW:0] wq_count;
  reg            rd_pend;  // read data arrives next cycle

  wire [   10:0] desc_head = desc_len[desc_rd[DESC_AW-1:0]];
  wire [    7:0] desc_words = desc_head[10:3] + {7'd0, (desc_head[2:0] != 3'd0)};
  wire           wq_room = ({1'b0, wq_count} + {{WQ_AW{1'b0}}, rd_pend}) < WQ_DEPTH;
  wire           rd_start = !rd_active && !desc_empty && dsp_credit && wq_room;
  wire           rd_cont = rd_active && wq_room;

  assign rd_issue = rd_start || rd_cont;
  assign desc_pop = rd_start;
  assign rxq_frame_start = rd_start;

  wire [ 7:0] rd_left_now = rd_start ? desc_words - 8'd1 : rd_left;
  wire [10:0] rd_len_now = rd_start ? desc_head : rd_len;
  wire [ 2:0] rd_widx_now = rd_start ? 3'd0 : rd_widx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active <= 1'b0;
      rd_left   <= 8'd0;
      rd_len    <= 11'd0;
      rd_widx   <= 3'd0;
      rd_ptr    <= {PTR_W{1'b0}};
    end else if (rd_issue) begin
      rd_active <= (rd_left_now != 8'd0);
      rd_left   <= rd_left_now - 8'd1;
      rd_len    <= rd_len_now;
      rd_widx   <= rd_widx_now[2] ? rd_widx_now : rd_widx_now + 3'd1;
      rd_ptr    <= rd_ptr + 1'b1;
    end
  end

  // Read data qualifiers, one cycle behind the issue
  reg        rv_last;
  reg [ 2:0] rv_widx;
  reg [10:0] rv_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pend <= 1'b0;
      rv_last <= 1'b0;
      rv_widx <= 3'd0;
      rv_len  <= 11'd0;
    end else begin
      rd_pend <= rd_issue;
      if (rd_issue) begin
        rv_last <= (rd_left_now == 8'd0);
        rv_widx <= rd_widx_now;
        rv_len  <= rd_len_now;
      end
    end
  end

  wire [3:0] rv_count = (rv_last && (rv_len[2:0] != 3'd0)) ? {1'b0, rv_len[2:0]} : 4'd8;

  // WORD QUEUE
  reg [63:0] wq_data[0:WQ_DEPTH-1];
  reg [3:0] wq_cnt[0:WQ_DEPTH-1];
  reg wq_last[0:WQ_DEPTH-1];
  reg [WQ_AW-1:0] wq_wr;
  reg [WQ_AW-1:0] wq_rd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_wr    <= {WQ_AW{1'b0}};
      wq_rd    <= {WQ_AW{1'b0}};
      wq_count <= {(WQ_AW + 1) {1'b0}};
    end else begin
      wq_wr    <= wq_wr + {{(WQ_AW - 1) {1'b0}}, rd_pend};
      wq_rd    <= wq_rd + {{(WQ_AW - 1) {1'b0}}, dsp_wq_pop};
      wq_count <= wq_count + {{WQ_AW{1'b0}}, rd_pend} - {{WQ_AW{1'b0}}, dsp_wq_pop};
    end
  end

  always @(posedge clk) begin
    if (rd_pend) begin
      wq_data[wq_wr] <= ram_rdata;
      wq_cnt[wq_wr]  <= rv_count;
      wq_last[wq_wr] <= rv_last;
    end
  end

  assign rxq_wq_valid = (wq_count != {(WQ_AW + 1) {1'b0}});
  assign rxq_wq_data  = wq_data[wq_rd];
  assign rxq_wq_count = wq_cnt[wq_rd];
  assign rxq_wq_last  = wq_last[wq_rd];

  // HEADER CAPTURE, first four words of every frame
  reg [63:0] hdr_word    [0:3];
  reg        hdr_valid_q;
  reg [10:0] hdr_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_q <= 1'b0;
      hdr_len_q   <= 11'd0;
    end else begin
      hdr_valid_q <= rd_pend && !rv_widx[2] && (rv_last || (rv_widx == 3'd3));
      if (rd_pend && (rv_widx == 3'd0)) begin
        hdr_len_q <= rv_len;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_pend && !rv_widx[2]) begin
      hdr_word[rv_widx[1:0]] <= ram_rdata;
    end
  end

  assign rxq_hdr_valid = hdr_valid_q;
  assign rxq_hdr_data  = {hdr_word[3], hdr_word[2], hdr_word[1], hdr_word[0]};
  assign rxq_hdr_len   = hdr_len_q;

endmodule
