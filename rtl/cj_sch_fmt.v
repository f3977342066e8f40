// Port beat formatter that turns TX buffer words into AXIS beats and appends the FCS.

module cj_sch_fmt (
    input wire clk,
    input wire rst_n,

    // WORD FIFO HEAD
    input  wire         word_valid,
    input  wire [127:0] word_data,
    output wire         word_pop,

    // NEXT FRAME TO FORM
    input  wire        frame_valid,
    input  wire [10:0] frame_len,
    input  wire        frame_fcs,
    input  wire        frame_id,
    output wire        frame_start,

    // ABORT CONTROL
    input  wire flush,
    input  wire close_arm,
    input  wire orphan_set,
    output wire close_busy,
    output wire close_done,

    // BUS STATUS
    output wire bus_busy,
    output wire bus_end,
    output wire bus_load,
    output wire bus_load_id,

    // AXIS
    output wire [63:0] tx_tdata,
    output wire [ 7:0] tx_tkeep,
    output wire        tx_tlast,
    output wire        tx_tuser,
    output wire        tx_tvalid,
    input  wire        tx_tready
);

  // Shared constant file, only the CRC shift and start value are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_crc32_rows.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LEN_W = 11;
  localparam [LEN_W-1:0] BEAT_BYTES = 11'd8;
  localparam [7:0] CLOSE_KEEP = 8'h01;
  localparam CRC_COLS = 96;  // register bits, then data bits

  // Row i holds the register and data bits that feed bit i after n bytes
  function [32*CRC_COLS-1:0] crc_rows;
    input integer bytes;
    integer row;
    integer col;
    reg [31:0] column;
    begin
      crc_rows = {32 * CRC_COLS{1'b0}};
      for (col = 0; col < CRC_COLS; col = col + 1) begin
        if (col < 32) begin
          column = crc_shift(32'd1 << col, 8 * bytes);
        end else if ((col - 32) / 8 < bytes) begin
          column = crc_shift(32'd1 << ((col - 32) % 8), 8 * (bytes - (col - 32) / 8));
        end else begin
          column = 32'd0;
        end
        for (row = 0; row < 32; row = row + 1) begin
          crc_rows[CRC_COLS*row+col] = column[row];
        end
      end
    end
  endfunction

  function automatic [7:0] lane_mask;
    input [3:0] count;
    begin
      case (count)
        4'd0: lane_mask = 8'h00;
        4'd1: lane_mask = 8'h01;
        4'd2: lane_mask = 8'h03;
        4'd3: lane_mask = 8'h07;
        4'd4: lane_mask = 8'h0F;
        4'd5: lane_mask = 8'h1F;
        4'd6: lane_mask = 8'h3F;
        4'd7: lane_mask = 8'h7F;
        default: lane_mask = 8'hFF;
      endcase
    end
  endfunction

  function automatic [63:0] byte_mask;
    input [7:0] lanes;
    integer lane;
    begin
      for (lane = 0; lane < 8; lane = lane + 1) begin
        byte_mask[8*lane+:8] = {8{lanes[lane]}};
      end
    end
  endfunction

  // STAGE A STATE
  reg              form_active;
  reg  [LEN_W-1:0] form_left;
  reg              form_half;
  reg              form_first;
  reg              form_fcs;
  reg              form_id;

  reg              a_valid_s1;
  reg  [     63:0] a_data_s1;
  reg  [      3:0] a_count_s1;
  reg              a_last_s1;
  reg              a_first_s1;
  reg              a_fcs_s1;
  reg              a_id_s1;

  // STAGE B STATE
  reg              b_valid_s2;
  reg  [     63:0] b_data_s2;
  reg  [      3:0] b_count_s2;
  reg              b_last_s2;
  reg              b_fcs_s2;
  reg              b_id_s2;
  reg  [     31:0] crc_s2;

  // STAGE C, THE BUS REGISTER
  reg              c_valid;
  reg  [     63:0] c_data;
  reg  [      7:0] c_keep;
  reg              c_last;
  reg              c_user;
  reg              c_close;
  reg              c_orphan;

  reg              extra_pend;
  reg  [     31:0] extra_data;
  reg  [      7:0] extra_keep;
  reg              close_pend;

  // STAGE ENABLES
  wire             c_free = !c_valid || tx_tready;
  wire             c_from_extra = c_free && extra_pend && !flush;
  wire             c_from_b = c_free && !extra_pend && b_valid_s2 && !flush;
  wire             c_from_close = c_free && !extra_pend && !b_valid_s2 && close_pend;
  wire             b_en = !b_valid_s2 || c_from_b;
  wire             a_en = !a_valid_s1 || b_en;

  // FORMATION
  wire             form_last = (form_left <= BEAT_BYTES);
  wire [      3:0] form_count = form_last ? form_left[3:0] : 4'd8;
  wire             form_fire = form_active && word_valid && a_en && !flush;

  assign frame_start = !form_active && frame_valid && !flush;
  assign word_pop = form_fire && (form_half || form_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      form_active <= 1'b0;
      form_left   <= {LEN_W{1'b0}};
      form_half   <= 1'b0;
      form_first  <= 1'b0;
      form_fcs    <= 1'b0;
      form_id     <= 1'b0;
    end else if (flush) begin
      form_active <= 1'b0;
      form_half   <= 1'b0;
    end else if (frame_start) begin
      form_active <= 1'b1;
      form_left   <= frame_len;
      form_half   <= 1'b0;
      form_first  <= 1'b1;
      form_fcs    <= frame_fcs;
      form_id     <= frame_id;
    end else if (form_fire) begin
      form_left   <= form_left - BEAT_BYTES;
      form_half   <= !form_half && !form_last;
      form_first  <= 1'b0;
      form_active <= !form_last;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_s1 <= 1'b0;
    end else if (flush) begin
      a_valid_s1 <= 1'b0;
    end else if (a_en) begin
      a_valid_s1 <= form_fire;
    end
  end

  always @(posedge clk) begin
    if (a_en && form_fire) begin
      a_data_s1  <= form_half ? word_data[127:64] : word_data[63:0];
      a_count_s1 <= form_count;
      a_last_s1  <= form_last;
      a_first_s1 <= form_first;
      a_fcs_s1   <= form_fcs;
      a_id_s1    <= form_id;
    end
  end

  // CRC AND STAGE B
  // The step is one XOR tree per bit and byte count, because the byte chain
  // of cj_crc32_d64 missed 575 MHz here. The start of a frame only picks the
  // constant register term at the end, which keeps a_first_s1 off the trees.
  wire [9*32-1:0] crc_reg_terms;
  wire [9*32-1:0] crc_init_terms;
  wire [9*32-1:0] crc_data_terms;

  genvar crc_bytes;
  genvar crc_bit;
  generate
    for (crc_bytes = 0; crc_bytes <= 8; crc_bytes = crc_bytes + 1) begin : g_crc
      localparam [32*CRC_COLS-1:0] ROWS = crc_rows(crc_bytes);
      for (crc_bit = 0; crc_bit < 32; crc_bit = crc_bit + 1) begin : g_bit
        localparam [CRC_COLS-1:0] ROW = ROWS[CRC_COLS*crc_bit+:CRC_COLS];
        assign crc_reg_terms[32*crc_bytes+crc_bit]  = ^(crc_s2 & ROW[31:0]);
        assign crc_init_terms[32*crc_bytes+crc_bit] = ^(CRC32_INIT & ROW[31:0]);
        assign crc_data_terms[32*crc_bytes+crc_bit] = ^(a_data_s1 & ROW[CRC_COLS-1:32]);
      end
    end
  endgenerate

  wire [31:0] crc_reg_term = a_first_s1 ? crc_init_terms[32*a_count_s1+:32] : crc_reg_terms[32*a_count_s1+:32];
  wire [31:0] crc_next = crc_reg_term ^ crc_data_terms[32*a_count_s1+:32];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_s2 <= 1'b0;
      crc_s2     <= CRC32_INIT;
    end else if (flush) begin
      b_valid_s2 <= 1'b0;
    end else if (b_en) begin
      b_valid_s2 <= a_valid_s1;
      if (a_valid_s1) begin
        crc_s2 <= crc_next;
      end
    end
  end

  always @(posedge clk) begin
    if (b_en && a_valid_s1) begin
      b_data_s2  <= a_data_s1 & byte_mask(lane_mask(a_count_s1));
      b_count_s2 <= a_count_s1;
      b_last_s2  <= a_last_s1;
      b_fcs_s2   <= a_fcs_s1;
      b_id_s2    <= a_id_s1;
    end
  end

  // FCS MERGE
  // The FCS is taken from the CRC register, which already holds the CRC through
  // the beat in B, so the merge needs no CRC logic on its path.
  wire [31:0] fcs = ~crc_s2;
  wire [63:0] fcs_shifted = {32'd0, fcs} << {b_count_s2, 3'b000};
  wire [31:0] fcs_rest = fcs >> {4'd8 - b_count_s2, 3'b000};
  wire        fcs_spill = b_last_s2 && b_fcs_s2 && (b_count_s2 > 4'd4);

  reg  [63:0] b_out_data;
  reg  [ 7:0] b_out_keep;
  reg         b_out_last;

  always @(*) begin
    b_out_data = b_data_s2;
    b_out_keep = 8'hFF;
    b_out_last = 1'b0;
    if (b_last_s2 && b_fcs_s2) begin
      b_out_data = b_data_s2 | fcs_shifted;
      if (!fcs_spill) begin
        b_out_keep = lane_mask(b_count_s2 + 4'd4);
        b_out_last = 1'b1;
      end
    end else if (b_last_s2) begin
      b_out_keep = lane_mask(b_count_s2);
      b_out_last = 1'b1;
    end
  end

  // BUS REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid    <= 1'b0;
      c_last     <= 1'b0;
      c_user     <= 1'b0;
      c_close    <= 1'b0;
      c_orphan   <= 1'b0;
      extra_pend <= 1'b0;
      close_pend <= 1'b0;
    end else begin
      if (c_from_extra) begin
        c_valid    <= 1'b1;
        c_last     <= 1'b1;
        c_user     <= 1'b0;
        c_close    <= 1'b0;
        c_orphan   <= 1'b0;
        extra_pend <= 1'b0;
      end else if (c_from_b) begin
        c_valid    <= 1'b1;
        c_last     <= b_out_last;
        c_user     <= 1'b0;
        c_close    <= 1'b0;
        c_orphan   <= 1'b0;
        extra_pend <= fcs_spill;
      end else if (c_from_close) begin
        c_valid    <= 1'b1;
        c_last     <= 1'b1;
        c_user     <= 1'b1;
        c_close    <= 1'b1;
        c_orphan   <= 1'b0;
        close_pend <= 1'b0;
      end else if (c_valid && tx_tready) begin
        c_valid  <= 1'b0;
        c_close  <= 1'b0;
        c_orphan <= 1'b0;
      end else if (orphan_set) begin
        c_orphan <= 1'b1;
      end
      if (flush) begin
        extra_pend <= 1'b0;
      end
      if (close_arm) begin
        close_pend <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_data <= 64'd0;
      c_keep <= 8'd0;
    end else if (c_from_extra) begin
      c_data <= {32'd0, extra_data};
      c_keep <= extra_keep;
    end else if (c_from_b) begin
      c_data <= b_out_data;
      c_keep <= b_out_keep;
    end else if (c_from_close) begin
      c_data <= 64'd0;
      c_keep <= CLOSE_KEEP;
    end
  end

  always @(posedge clk) begin
    if (c_from_b) begin
      extra_data <= fcs_rest;
      extra_keep <= lane_mask(b_count_s2 - 4'd4);
    end
  end

  // STATUS
  assign bus_busy    = c_valid;
  assign bus_end     = c_valid && c_last && !c_user && !c_orphan;
  assign bus_load    = c_from_b;
  assign bus_load_id = b_id_s2;
  assign close_busy  = close_pend || (c_valid && c_close);
  assign close_done  = c_valid && c_close && tx_tready;

  assign tx_tdata    = c_data;
  assign tx_tkeep    = c_keep;
  assign tx_tlast    = c_last;
  assign tx_tuser    = c_user;
  assign tx_tvalid   = c_valid;

endmodule
