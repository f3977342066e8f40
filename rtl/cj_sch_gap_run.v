// Container pass of one link for the port gap check, both banks in turn

module cj_sch_gap_run #(
    parameter [1:0] LINK = 2'd0
) (
    input wire clk,
    input wire rst_n,

    // TABLE WRITES, decoded by the gap check
    input wire [ 1:0] tbl_link,
    input wire        tbl_bank,
    input wire [31:0] tbl_wdata,
    input wire        axc_we,
    input wire        axc_w0,
    input wire        axc_w1,
    input wire [ 4:0] axc_cont,
    input wire        ctl_we,

    // CONFIGURATION OF BOTH BANKS
    input wire        trk_bank,
    input wire [ 8:0] nbf_b0,
    input wire [ 8:0] nbf_b1,
    input wire [15:0] rate_b0,
    input wire [15:0] rate_b1,
    input wire [ 8:0] small_nc_b0,
    input wire [ 8:0] small_nc_b1,
    input wire [15:0] bf_cycles,

    // RESULTS PER BANK, {bank 1, bank 0}
    output reg  [ 1:0] run_any,
    output reg  [ 1:0] run_bad_phase,
    output wire [63:0] run_len
);

  // The shared constant files define more names than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CONT = 32;
  localparam CONT_W = 5;
  localparam NC_W = 12;
  localparam SUM_W = 17;  // 32 containers of up to 4095 bits
  localparam BEATS_W = 16;
  localparam TIME_W = 32;  // cycles in 8.8 fixed point
  localparam [CONT_W-1:0] LAST_CONT = 5'd31;
  localparam STAGES = 8;
  localparam [BEATS_W-1:0] BEATS_MAX = {BEATS_W{1'b1}};
  localparam [TIME_W:0] TIME_MAX = {1'b0, {TIME_W{1'b1}}};
  localparam [9:0] PACKET_BEATS = 10'd7;  // overhead of every packet
  localparam [9:0] PAD_BEATS = 10'd4;  // extra for a padded packet

  genvar gb;
  genvar gk;

  // CONTAINER COPIES
  // Kept in flops because every pass step compares one container against all
  // others of its bank.
  reg [CONT*2-1:0] cont_en;
  reg [NC_W-1:0] cont_nc[0:CONT*2-1];  // {bank, container}
  reg [7:0] cont_phase[0:CONT*2-1];

  generate
    for (gk = 0; gk < CONT * 2; gk = gk + 1) begin : g_cont
      wire hit = (tbl_link == LINK) && ({tbl_bank, axc_cont} == gk);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cont_en[gk]    <= 1'b0;
          cont_nc[gk]    <= {NC_W{1'b0}};
          cont_phase[gk] <= 8'd0;
        end else begin
          if (axc_w0 && hit) begin
            cont_en[gk] <= tbl_wdata[CJ_AX_EN];
          end
          if (axc_w1 && hit) begin
            cont_nc[gk]    <= tbl_wdata[CJ_AX_NC_LSB+:NC_W];
            cont_phase[gk] <= tbl_wdata[CJ_AX_PHASE_LSB+:8];
          end
        end
      end
    end
  endgenerate

  // PASS CONTROL
  // The link walks its containers one per cycle, alternating between its
  // two banks, and restarts on the written bank after a table write or on the
  // pending bank after a bank change.
  reg               bank_q;
  reg               pass_bank;
  reg  [CONT_W-1:0] pass_index;
  reg  [STAGES-1:0] stage_valid;
  wire              write_here = (axc_we || ctl_we) && (tbl_link == LINK);
  wire              restart = write_here || (trk_bank != bank_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q      <= 1'b0;
      pass_bank   <= 1'b1;
      pass_index  <= {CONT_W{1'b0}};
      stage_valid <= {STAGES{1'b0}};
    end else begin
      bank_q <= trk_bank;
      if (restart) begin
        pass_bank   <= write_here ? tbl_bank : !trk_bank;
        pass_index  <= {CONT_W{1'b0}};
        stage_valid <= {STAGES{1'b0}};
      end else begin
        pass_index <= pass_index + 1'b1;
        if (pass_index == LAST_CONT) begin
          pass_bank <= !pass_bank;
        end
        stage_valid <= {stage_valid[STAGES-2:0], 1'b1};
      end
    end
  end

  // STAGE 1, the container under test
  reg       bank_s1;
  reg       first_s1;
  reg       last_s1;
  reg       en_s1;
  reg [7:0] phase_s1;

  always @(posedge clk) begin
    bank_s1  <= pass_bank;
    first_s1 <= (pass_index == {CONT_W{1'b0}});
    last_s1  <= (pass_index == LAST_CONT);
    en_s1    <= cont_en[{pass_bank, pass_index}];
    phase_s1 <= cont_phase[{pass_bank, pass_index}];
  end

  // STAGE 2, containers at or after it
  reg             bank_s2;
  reg             first_s2;
  reg             last_s2;
  reg             en_s2;
  reg  [     7:0] phase_s2;
  reg  [CONT-1:0] later_s2;
  reg  [CONT-1:0] padded_s2;
  reg  [NC_W-1:0] nc_s2                                             [0:CONT-1];
  wire [     8:0] small_nc_s1 = bank_s1 ? small_nc_b1 : small_nc_b0;

  generate
    for (gk = 0; gk < CONT; gk = gk + 1) begin : g_later
      localparam [CONT_W-1:0] SLOT = gk;
      wire later = cont_en[{bank_s1, SLOT}] && (cont_phase[{bank_s1, SLOT}] >= phase_s1);

      always @(posedge clk) begin
        later_s2[gk]  <= later;
        padded_s2[gk] <= later && (cont_nc[{bank_s1, SLOT}] <= {3'd0, small_nc_s1});
        nc_s2[gk]     <= later ? cont_nc[{bank_s1, SLOT}] : {NC_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    bank_s2  <= bank_s1;
    first_s2 <= first_s1;
    last_s2  <= last_s1;
    en_s2    <= en_s1;
    phase_s2 <= phase_s1;
  end

  // STAGE 3, sums in groups of four
  reg        bank_s3;
  reg        first_s3;
  reg        last_s3;
  reg        en_s3;
  reg [ 7:0] phase_s3;
  reg [13:0] part_nc   [0:7];
  reg [ 2:0] part_count[0:7];
  reg [ 2:0] part_small[0:7];

  generate
    for (gk = 0; gk < 8; gk = gk + 1) begin : g_part
      always @(posedge clk) begin
        part_nc[gk] <= {2'd0, nc_s2[4*gk]} + {2'd0, nc_s2[4*gk+1]} +
          {2'd0, nc_s2[4*gk+2]} + {2'd0, nc_s2[4*gk+3]};
        part_count[gk] <= {2'd0, later_s2[4*gk]} + {2'd0, later_s2[4*gk+1]} +
          {2'd0, later_s2[4*gk+2]} + {2'd0, later_s2[4*gk+3]};
        part_small[gk] <= {2'd0, padded_s2[4*gk]} + {2'd0, padded_s2[4*gk+1]} +
          {2'd0, padded_s2[4*gk+2]} + {2'd0, padded_s2[4*gk+3]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    bank_s3  <= bank_s2;
    first_s3 <= first_s2;
    last_s3  <= last_s2;
    en_s3    <= en_s2;
    phase_s3 <= phase_s2;
  end

  // STAGE 4, totals
  reg             bank_s4;
  reg             first_s4;
  reg             last_s4;
  reg             en_s4;
  reg [      7:0] phase_s4;
  reg [SUM_W-1:0] nc_s4;
  reg [      5:0] count_s4;
  reg [      5:0] small_s4;

  always @(posedge clk) begin
    bank_s4 <= bank_s3;
    first_s4 <= first_s3;
    last_s4 <= last_s3;
    en_s4 <= en_s3;
    phase_s4 <= phase_s3;
    nc_s4 <= {3'd0, part_nc[0]} + {3'd0, part_nc[1]} + {3'd0, part_nc[2]} +
        {3'd0, part_nc[3]} + {3'd0, part_nc[4]} + {3'd0, part_nc[5]} +
        {3'd0, part_nc[6]} + {3'd0, part_nc[7]};
    count_s4 <= {3'd0, part_count[0]} + {3'd0, part_count[1]} + {3'd0, part_count[2]} +
        {3'd0, part_count[3]} + {3'd0, part_count[4]} + {3'd0, part_count[5]} +
        {3'd0, part_count[6]} + {3'd0, part_count[7]};
    small_s4 <= {3'd0, part_small[0]} + {3'd0, part_small[1]} + {3'd0, part_small[2]} +
        {3'd0, part_small[3]} + {3'd0, part_small[4]} + {3'd0, part_small[5]} +
        {3'd0, part_small[6]} + {3'd0, part_small[7]};
  end

  // STAGE 5, bits and overhead beats
  // A packet of more than 280 bits is charged 7 beats of overhead and a
  // padded one 11.
  wire [      8:0] nbf_s4 = bank_s4 ? nbf_b1 : nbf_b0;
  reg              bank_s5;
  reg              first_s5;
  reg              last_s5;
  reg              en_s5;
  reg              bad_phase_s5;
  reg  [      7:0] phase_s5;
  reg  [SUM_W+8:0] bits_s5;
  reg  [      9:0] overhead_s5;

  always @(posedge clk) begin
    bank_s5      <= bank_s4;
    first_s5     <= first_s4;
    last_s5      <= last_s4;
    en_s5        <= en_s4;
    bad_phase_s5 <= en_s4 && ({1'b0, phase_s4} >= nbf_s4);
    phase_s5     <= phase_s4;
    bits_s5      <= nbf_s4 * nc_s4;
    overhead_s5  <= ({4'd0, count_s4} * PACKET_BEATS) + ({4'd0, small_s4} * PAD_BEATS);
  end

  // STAGE 6, beats charged to the containers at or after it
  // The bit count is divided by 64 bits per beat, rounding down.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W+8:0] bits_wide = bits_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SUM_W+3:0] beats_wide = {1'b0, bits_wide[SUM_W+8:6]} + {{(SUM_W - 6) {1'b0}}, overhead_s5};
  reg bank_s6;
  reg first_s6;
  reg last_s6;
  reg en_s6;
  reg bad_phase_s6;
  reg [7:0] phase_s6;
  reg [BEATS_W-1:0] beats_s6;
  reg [15:0] rate_s6;

  always @(posedge clk) begin
    bank_s6 <= bank_s5;
    first_s6 <= first_s5;
    last_s6 <= last_s5;
    en_s6 <= en_s5;
    bad_phase_s6 <= bad_phase_s5;
    phase_s6 <= phase_s5;
    beats_s6     <= (beats_wide > {{(SUM_W + 4 - BEATS_W) {1'b0}}, BEATS_MAX}) ? BEATS_MAX :
        beats_wide[BEATS_W-1:0];
    rate_s6 <= bank_s5 ? rate_b1 : rate_b0;
  end

  // STAGE 7, time in 8.8 cycles
  reg              bank_s7;
  reg              first_s7;
  reg              last_s7;
  reg              en_s7;
  reg              bad_phase_s7;
  reg [       7:0] phase_s7;
  reg [TIME_W-1:0] work_s7;
  reg [      23:0] offset_s7;

  always @(posedge clk) begin
    bank_s7      <= bank_s6;
    first_s7     <= first_s6;
    last_s7      <= last_s6;
    en_s7        <= en_s6;
    bad_phase_s7 <= bad_phase_s6;
    phase_s7     <= phase_s6;
    work_s7      <= beats_s6 * rate_s6;
    offset_s7    <= phase_s6 * bf_cycles;
  end

  // STAGE 8, end of the container's packets
  wire [  TIME_W:0] end_s7 = {1'b0, work_s7} + {9'd0, offset_s7};
  reg               bank_s8;
  reg               first_s8;
  reg               last_s8;
  reg               en_s8;
  reg               bad_phase_s8;
  reg  [       7:0] phase_s8;
  reg  [TIME_W-1:0] end_s8;

  always @(posedge clk) begin
    bank_s8      <= bank_s7;
    first_s8     <= first_s7;
    last_s8      <= last_s7;
    en_s8        <= en_s7;
    bad_phase_s8 <= bad_phase_s7;
    phase_s8     <= phase_s7;
    end_s8       <= (end_s7 > TIME_MAX) ? {TIME_W{1'b1}} : end_s7[TIME_W-1:0];
  end

  // RUN START AND END OVER THE PASS
  reg acc_any;
  reg acc_bad_phase;
  reg [7:0] acc_start;
  reg [TIME_W-1:0] acc_end;
  wire take_any = first_s8 ? en_s8 : (acc_any || en_s8);
  wire take_bad = first_s8 ? bad_phase_s8 : (acc_bad_phase || bad_phase_s8);
  wire [       7:0] take_start = (en_s8 && (first_s8 || phase_s8 < acc_start)) ? phase_s8 :
      (first_s8 ? 8'hFF : acc_start);
  wire [TIME_W-1:0] take_end = (en_s8 && (first_s8 || end_s8 > acc_end)) ? end_s8 :
      (first_s8 ? {TIME_W{1'b0}} : acc_end);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_any       <= 1'b0;
      acc_bad_phase <= 1'b0;
      acc_start     <= 8'hFF;
      acc_end       <= {TIME_W{1'b0}};
    end else begin
      acc_any       <= take_any;
      acc_bad_phase <= take_bad;
      acc_start     <= take_start;
      acc_end       <= take_end;
    end
  end

  // RESULTS
  // The last container of a pass closes the result of its bank.
  reg [7:0] res_start[0:1];
  reg [TIME_W-1:0] res_end[0:1];
  reg [TIME_W-1:0] res_start_abs[0:1];
  reg [TIME_W-1:0] res_len[0:1];

  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_result
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          run_any[gb]       <= 1'b0;
          run_bad_phase[gb] <= 1'b0;
          res_start[gb]     <= 8'd0;
          res_end[gb]       <= {TIME_W{1'b0}};
        end else if (stage_valid[STAGES-1] && !restart && last_s8 && bank_s8 == gb) begin
          run_any[gb]       <= take_any;
          run_bad_phase[gb] <= take_bad;
          res_start[gb]     <= take_start;
          res_end[gb]       <= take_end;
        end
      end

      always @(posedge clk) begin
        res_start_abs[gb] <= {16'd0, res_start[gb]} * {16'd0, bf_cycles};
        res_len[gb]       <= res_end[gb] - res_start_abs[gb];
      end
    end
  endgenerate

  assign run_len = {res_len[1], res_len[0]};

endmodule
