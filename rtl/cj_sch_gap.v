// Port gap check of one commit, evaluated link after link on request.

module cj_sch_gap (
    input wire clk,
    input wire rst_n,

    // TABLE BUS, registered at the scheduler input
    input wire        tbl_we,
    input wire [ 1:0] tbl_link,
    input wire [11:0] tbl_addr,
    input wire [31:0] tbl_wdata,
    input wire        tbl_bank,

    // CONFIGURATION
    // Only the enable, port, T, B, N_bf, P_cm, BEAT and fast C&M burst fields
    // of the scalar vectors are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [4095:0] reg_lcfg_b0,
    input wire [4095:0] reg_lcfg_b1,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [   3:0] trk_bank,
    input wire [  15:0] port_rate0,
    input wire [  15:0] port_rate1,
    input wire [  15:0] bf_cycles,
    input wire [   7:0] guard_allow,
    input wire [ 511:0] wait_table,

    // REQUEST AND RESULT
    input  wire       gap_start,
    input  wire [1:0] gap_link,
    output wire       gap_done,
    output wire [1:0] done_link,
    output wire       gap_bad
);

  // The shared constant files define more names than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CONT_W = 5;
  localparam GEOM_AW = 8;  // {link, bank, container}
  localparam GEOM_W = 32;  // {first bit, phase, N_c}
  localparam NC_W = 12;
  localparam CLOSE_W = 25;  // close time, 1/256 cycle
  localparam PORT_W = 24;  // port time of one packet, 1/256 cycle
  localparam SUM_W = 29;  // port times of 32 packets
  localparam END_W = 30;
  localparam PERIOD_W = 25;
  localparam TOTAL_W = 32;  // run lengths of four links
  localparam FREE_W = 34;
  localparam FRAME_W = 12;  // frame bytes with FCS, up to 29 + 2047
  localparam WAIT_TBL_W = 16;  // wait table index is {bank, link, control flow}

  // Allowed wait less D (51) and W (16) gives the guard slack S.
  localparam [7:0] SLACK_OFFSET = 8'd67;
  localparam [FREE_W-1:0] GAP_MARGIN = 34'd2560;  // 2J + 2 cycles at J = 4
  localparam [FREE_W-1:0] SHORT_GAP = 34'd4352;  // D - d_q + 4 = 17 cycles
  localparam [20:0] PAD_BITS = 21'd280;
  localparam [7:0] PAD_BEATS = 8'd11;
  localparam [14:0] HEADER_BEATS = 15'd7;
  localparam [7:0] BEATS_MAX = 8'hFF;
  localparam [FRAME_W-1:0] CTRL_HEADER_FCS = 12'd29;  // RoE control header, subtype and FCS
  localparam [FRAME_W-1:0] FRAME_MIN = 12'd64;
  localparam [FRAME_W-1:0] FCM_LONGEST = 12'd1518;
  localparam [20:0] CTRL_PAYLOAD_MAX = 21'd1500;
  localparam [12:0] CTRL_WHOLE_MAX = 13'd1500;
  localparam [5:0] FLOW_CTL_FIRST = 6'd32;
  localparam [2:0] FLOW_WORD_SIZE = 3'd5;
  localparam [2:0] FLOW_WORD_BYTES = 3'd6;

  // STATES
  localparam [2:0] G_IDLE = 3'd0;
  localparam [2:0] G_LINK = 3'd1;
  localparam [2:0] G_DERIVE = 3'd2;
  localparam [2:0] G_RUN = 3'd3;
  localparam [2:0] G_END = 3'd4;
  localparam [2:0] G_ADD = 3'd5;
  localparam [2:0] G_VERDICT = 3'd6;

  // floor(y / nb) for y below 2048 as (y * ceil(2^14 / nb)) >> 14, exact
  // for every nb of 1 to 8.
  function [14:0] beat_recip;
    input [2:0] nb_m1;
    begin
      case (nb_m1)
        3'd0: beat_recip = 15'd16384;
        3'd1: beat_recip = 15'd8192;
        3'd2: beat_recip = 15'd5462;
        3'd3: beat_recip = 15'd4096;
        3'd4: beat_recip = 15'd3277;
        3'd5: beat_recip = 15'd2731;
        3'd6: beat_recip = 15'd2341;
        default: beat_recip = 15'd2048;
      endcase
    end
  endfunction

  // B divides 16T, with T/8 of 1 to 20 and B/8 of 1 to 8
  function beat_even;
    input [2:0] nb_m1;
    input [4:0] cwb;
    begin
      case (nb_m1)
        3'd2, 3'd5:
        beat_even = (cwb == 5'd3) || (cwb == 5'd6) || (cwb == 5'd9) ||
            (cwb == 5'd12) || (cwb == 5'd15) || (cwb == 5'd18);
        3'd4: beat_even = (cwb == 5'd5) || (cwb == 5'd10) || (cwb == 5'd15) || (cwb == 5'd20);
        3'd6: beat_even = (cwb == 5'd7) || (cwb == 5'd14);
        default: beat_even = 1'b1;
      endcase
    end
  endfunction

  genvar gl;
  genvar gk;

  // TABLE DECODE
  wire axc_we = tbl_we && (tbl_addr[11:7] == CJ_L_AXC[13:9]);
  wire axc_w0 = axc_we && (tbl_addr[1:0] == 2'd0);
  wire axc_w1 = axc_we && (tbl_addr[1:0] == 2'd1);
  wire [GEOM_AW-1:0] axc_entry = {tbl_link, tbl_bank, tbl_addr[6:2]};
  wire              ctl_table = tbl_we && (tbl_addr[11:9] == CJ_L_FLOW[13:11]) &&
      (tbl_addr[8:5] == FLOW_CTL_FIRST[5:2]);
  wire ctl_we = ctl_table && (tbl_addr[2:0] == 3'd0);
  wire size_we = ctl_table && !tbl_addr[4] && (tbl_addr[2:0] == FLOW_WORD_SIZE);
  wire bytes_we = ctl_table && !tbl_addr[4] && (tbl_addr[2:0] == FLOW_WORD_BYTES);
  wire [3:0] ctl_entry = {tbl_link, tbl_bank, tbl_addr[3]};  // VSD or Ctrl_AxC
  wire [2:0] ctl_bank_entry = {tbl_link, tbl_bank};

  // CONTROL FLOW WORDS, index {link, bank} or {link, bank, flow}
  reg [3:0] fl_en[0:7];
  reg [7:0] fl_khf[0:15];
  reg [10:0] fl_seg[0:15];
  reg [12:0] fl_vbytes[0:15];

  generate
    for (gk = 0; gk < 8; gk = gk + 1) begin : g_fl_en
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fl_en[gk] <= 4'd0;
        end else if (ctl_we && ctl_bank_entry == gk) begin
          fl_en[gk][tbl_addr[4:3]] <= tbl_wdata[CJ_FL_EN];
        end
      end
    end

    for (gk = 0; gk < 16; gk = gk + 1) begin : g_fl_size
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fl_khf[gk]    <= 8'd0;
          fl_seg[gk]    <= 11'd0;
          fl_vbytes[gk] <= 13'd0;
        end else begin
          if (size_we && ctl_entry == gk) begin
            fl_khf[gk] <= tbl_wdata[CJ_FL_KHF_LSB+:8];
            fl_seg[gk] <= tbl_wdata[CJ_FL_SEG_LSB+:11];
          end
          if (bytes_we && ctl_entry == gk) begin
            fl_vbytes[gk] <= tbl_wdata[CJ_FL_VBYTES_LSB+:13];
          end
        end
      end
    end
  endgenerate

  // CONTAINER COPIES
  // Enables stay in flops so that they read as zero after reset. The other
  // fields of a container sit in one RAM word, merged by a read-modify-write
  // over two cycles; table strobes come at least four cycles apart.
  reg [255:0] cont_en;
  reg geom_rmw_s1;
  reg geom_w1_s1;
  reg [GEOM_AW-1:0] geom_entry_s1;
  reg [19:0] geom_data_s1;
  wire [GEOM_W-1:0] geom_rdata;
  wire [    GEOM_W-1:0] geom_merged = geom_w1_s1 ? {geom_rdata[31:20], geom_data_s1} :
      {geom_data_s1[11:0], geom_rdata[19:0]};
  wire geom_rmw = axc_w0 || axc_w1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cont_en     <= 256'd0;
      geom_rmw_s1 <= 1'b0;
    end else begin
      if (axc_w0) begin
        cont_en[axc_entry] <= tbl_wdata[CJ_AX_EN];
      end
      geom_rmw_s1 <= geom_rmw;
    end
  end

  always @(posedge clk) begin
    geom_w1_s1 <= axc_w1;
    geom_entry_s1 <= axc_entry;
    geom_data_s1  <= axc_w1 ? {tbl_wdata[CJ_AX_PHASE_LSB+:8], tbl_wdata[CJ_AX_NC_LSB+:NC_W]} :
        {8'd0, tbl_wdata[CJ_AX_FIRST_LSB+:12]};
  end

  // SEQUENCE
  reg  [        2:0] state;
  reg  [        1:0] chk_link;
  reg  [        3:0] chk_bank;
  reg  [        3:0] chk_counted;
  reg  [       15:0] chk_rate;
  reg  [        7:0] chk_slack;
  reg  [        1:0] cur;
  reg  [        7:0] step;
  reg                start_q;
  reg  [        1:0] start_link_q;
  wire               derive_issue = (state == G_DERIVE) && !step[CONT_W];
  wire               run_issue = (state == G_RUN);
  wire [GEOM_AW-1:0] derive_entry = {cur, chk_bank[cur], step[CONT_W-1:0]};

  cj_ram_dp #(
      .DW(GEOM_W),
      .AW(GEOM_AW)
  ) u_geom (
      .clk  (clk),
      .wen  (geom_rmw_s1),
      .waddr(geom_entry_s1),
      .wdata(geom_merged),
      .ren  (geom_rmw || derive_issue),
      .raddr(geom_rmw ? axc_entry : derive_entry),
      .rdata(geom_rdata)
  );

  // COMMITTING LINK AND ITS PORT
  wire pend_bank = !trk_bank[start_link_q];
  wire [CJ_LCFG_W-1:0] start_lcfg = pend_bank ?
      reg_lcfg_b1[CJ_LCFG_W*start_link_q+:CJ_LCFG_W] :
      reg_lcfg_b0[CJ_LCFG_W*start_link_q+:CJ_LCFG_W];
  wire start_port = start_lcfg[CJ_LC_PORT_PRI];
  wire [3:0] start_bank;
  wire [3:0] start_counted;

  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_count
      localparam [1:0] LINK_ID = gl;
      wire bank = (start_link_q == LINK_ID) ? !trk_bank[gl] : trk_bank[gl];
      wire ing = bank ? reg_lcfg_b1[CJ_LCFG_W*gl+CJ_LC_ING_EN] :
          reg_lcfg_b0[CJ_LCFG_W*gl+CJ_LC_ING_EN];
      wire port = bank ? reg_lcfg_b1[CJ_LCFG_W*gl+CJ_LC_PORT_PRI] :
          reg_lcfg_b0[CJ_LCFG_W*gl+CJ_LC_PORT_PRI];
      assign start_bank[gl] = bank;
      assign start_counted[gl] = (start_link_q == LINK_ID) || (ing && (port == start_port));
    end
  endgenerate

  // LINK SCALARS, loaded when the link's turn comes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CJ_LCFG_W-1:0] cur_lcfg = chk_bank[cur] ? reg_lcfg_b1[CJ_LCFG_W*cur+:CJ_LCFG_W] :
      reg_lcfg_b0[CJ_LCFG_W*cur+:CJ_LCFG_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] cur_wait_base = {chk_bank[cur], cur, 2'd0};
  reg [8:0] lk_nbf;
  reg [7:0] lk_tbits_m1;  // T - 1
  reg [14:0] lk_recip;
  reg lk_even;
  reg [23:0] lk_beat;
  reg [10:0] lk_pcm;
  reg [15:0] lk_burst;
  reg [3:0] lk_ctl_en;
  reg [7:0] lk_khf[0:1];
  reg [10:0] lk_seg[0:1];
  reg [12:0] lk_vbytes[0:1];
  reg [WAIT_TBL_W-1:0] lk_wait[0:3];
  reg [PERIOD_W-1:0] lk_period;

  always @(posedge clk) begin
    if (state == G_LINK) begin
      lk_nbf       <= {1'b0, cur_lcfg[CJ_LC_NBF_M1_LSB+:8]} + 9'd1;
      lk_tbits_m1  <= {cur_lcfg[CJ_LC_CWB_LSB+:5], 3'd0} - 8'd1;
      lk_recip     <= beat_recip(cur_lcfg[CJ_LC_BEAT_M1_LSB+:3]);
      lk_even      <= beat_even(cur_lcfg[CJ_LC_BEAT_M1_LSB+:3], cur_lcfg[CJ_LC_CWB_LSB+:5]);
      lk_beat      <= cur_lcfg[CJ_LC_BEAT_LSB+:24];
      lk_pcm       <= cur_lcfg[CJ_LC_PCM_LSB+:11];
      lk_burst     <= cur_lcfg[CJ_LC_FPI_BURST_LSB+:16];
      lk_ctl_en    <= fl_en[{cur, chk_bank[cur]}];
      lk_khf[0]    <= fl_khf[{cur, chk_bank[cur], 1'b0}];
      lk_khf[1]    <= fl_khf[{cur, chk_bank[cur], 1'b1}];
      lk_seg[0]    <= fl_seg[{cur, chk_bank[cur], 1'b0}];
      lk_seg[1]    <= fl_seg[{cur, chk_bank[cur], 1'b1}];
      lk_vbytes[0] <= fl_vbytes[{cur, chk_bank[cur], 1'b0}];
      lk_vbytes[1] <= fl_vbytes[{cur, chk_bank[cur], 1'b1}];
      lk_wait[0]   <= wait_table[WAIT_TBL_W*(cur_wait_base+5'd0)+:WAIT_TBL_W];
      lk_wait[1]   <= wait_table[WAIT_TBL_W*(cur_wait_base+5'd1)+:WAIT_TBL_W];
      lk_wait[2]   <= wait_table[WAIT_TBL_W*(cur_wait_base+5'd2)+:WAIT_TBL_W];
      lk_wait[3]   <= wait_table[WAIT_TBL_W*(cur_wait_base+5'd3)+:WAIT_TBL_W];
    end
    lk_period <= {16'd0, lk_nbf} * {9'd0, bf_cycles};
  end

  // DERIVE PASS
  // Close time t = phase * BF + j * I and port time p of one container per
  // cycle, into the container table.
  reg                d1_valid;
  reg  [ CONT_W-1:0] d1_cont;
  reg                d1_en;
  reg                d2_valid;
  reg  [ CONT_W-1:0] d2_cont;
  reg                d2_en;
  reg                d2_bad;
  reg  [       10:0] d2_bytes;  // T + f + N_c - 1 over 8
  reg  [       20:0] d2_bits;  // N_bf * N_c
  reg  [       23:0] d2_offset;
  reg                d3_valid;
  reg  [ CONT_W-1:0] d3_cont;
  reg                d3_en;
  reg                d3_bad;
  reg  [        7:0] d3_beat;
  reg  [        7:0] d3_beats;
  reg  [       23:0] d3_offset;
  reg                d4_valid;
  reg  [ CONT_W-1:0] d4_cont;
  reg                d4_en;
  reg                d4_bad;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [       31:0] d4_beat_time;  // cycles in 16.16, truncated to 1/256
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [ PORT_W-1:0] d4_port;
  reg  [       23:0] d4_offset;

  wire [       11:0] rd_first = geom_rdata[31:20];
  wire [   NC_W-1:0] rd_nc = geom_rdata[11:0];
  wire [        7:0] rd_phase = geom_rdata[19:12];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       13:0] last_bit = {6'd0, lk_tbits_m1} + {2'd0, rd_first} + {2'd0, rd_nc};
  wire [       25:0] beat_full = {15'd0, d2_bytes} * {11'd0, lk_recip};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       14:0] bits_beats = d2_bits[20:6] + HEADER_BEATS;
  wire [CLOSE_W-1:0] close_d4 = {1'b0, d4_offset} + {1'b0, d4_beat_time[31:8]};

  // The geometry RAM answers a derive read in the cycle after it, and table
  // writes never meet a check, so the snoop never takes these cycles.
  always @(posedge clk) begin
    d1_cont   <= step[CONT_W-1:0];
    d1_en     <= cont_en[derive_entry];

    d2_cont   <= d1_cont;
    d2_en     <= d1_en;
    d2_bad    <= d1_en && ({1'b0, rd_phase} >= lk_nbf);
    d2_bytes  <= last_bit[13:3];
    d2_bits   <= {12'd0, lk_nbf} * {9'd0, rd_nc};
    d2_offset <= {16'd0, rd_phase} * {8'd0, bf_cycles};

    d3_cont   <= d2_cont;
    d3_en     <= d2_en;
    d3_bad    <= d2_bad;
    d3_beat   <= (beat_full[25:22] != 4'd0) ? BEATS_MAX : beat_full[21:14];
    if (d2_bits <= PAD_BITS) begin
      d3_beats <= PAD_BEATS;
    end else begin
      d3_beats <= (bits_beats[14:8] != 7'd0) ? BEATS_MAX : bits_beats[7:0];
    end
    d3_offset    <= d2_offset;

    d4_cont      <= d3_cont;
    d4_en        <= d3_en;
    d4_bad       <= d3_bad;
    d4_beat_time <= {24'd0, d3_beat} * {8'd0, lk_beat};
    d4_port      <= {16'd0, d3_beats} * {8'd0, chk_rate};
    d4_offset    <= d3_offset;
  end

  // CONTAINER TABLE
  reg [CLOSE_W-1:0] tab_close                   [0:31];
  reg [ PORT_W-1:0] tab_port                    [0:31];
  reg [       31:0] tab_en;
  reg               lk_any;
  reg               lk_bad;
  reg [CLOSE_W-1:0] lk_start;  // earliest close

  always @(posedge clk) begin
    if (d4_valid) begin
      tab_close[d4_cont] <= close_d4;
      tab_port[d4_cont]  <= d4_port;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_en   <= 32'd0;
      lk_any   <= 1'b0;
      lk_bad   <= 1'b0;
      lk_start <= {CLOSE_W{1'b1}};
    end else if (state == G_LINK) begin
      lk_any   <= 1'b0;
      lk_bad   <= 1'b0;
      lk_start <= {CLOSE_W{1'b1}};
    end else if (d4_valid) begin
      tab_en[d4_cont] <= d4_en;
      lk_any          <= lk_any || d4_en;
      lk_bad          <= lk_bad || d4_bad;
      if (d4_en && close_d4 < lk_start) begin
        lk_start <= close_d4;
      end
    end
  end

  // RUN PASS
  // Container i against containers 4g to 4g + 3 in each cycle, for g of 0 to
  // 7, adding the port times of those that close at or after it.
  wire [CONT_W-1:0] run_i = step[7:3];
  wire [2:0] run_g = step[2:0];
  reg r1_valid;
  reg r1_first;
  reg r1_last;
  reg [2:0] r1_g;
  reg r1_en;
  reg [CLOSE_W-1:0] r1_close;
  reg r2_valid;
  reg r2_first;
  reg r2_last;
  reg r2_en;
  reg [CLOSE_W-1:0] r2_close;
  reg [PORT_W-1:0] r2_port[0:3];
  reg r3_valid;
  reg r3_first;
  reg r3_last;
  reg r3_en;
  reg [CLOSE_W-1:0] r3_close;
  reg [PORT_W:0] r3_pair[0:1];
  reg r4_valid;
  reg r4_first;
  reg r4_last;
  reg r4_en;
  reg [CLOSE_W-1:0] r4_close;
  reg [PORT_W+1:0] r4_quad;
  reg r5_valid;
  reg r5_en;
  reg [CLOSE_W-1:0] r5_close;
  reg [SUM_W-1:0] r5_sum;
  reg r6_valid;
  reg [END_W-1:0] r6_end;
  reg [END_W-1:0] lk_end;  // latest close plus the port times behind it
  reg [SUM_W-1:0] run_acc;
  wire [ SUM_W-1:0] run_acc_next = (r4_first ? {SUM_W{1'b0}} : run_acc) +
      {{(SUM_W - PORT_W - 2) {1'b0}}, r4_quad};

  always @(posedge clk) begin
    r1_first   <= (run_g == 3'd0);
    r1_last    <= (run_g == 3'd7);
    r1_g       <= run_g;
    r1_en      <= tab_en[run_i];
    r1_close   <= tab_close[run_i];

    r2_first   <= r1_first;
    r2_last    <= r1_last;
    r2_en      <= r1_en;
    r2_close   <= r1_close;

    r3_first   <= r2_first;
    r3_last    <= r2_last;
    r3_en      <= r2_en;
    r3_close   <= r2_close;
    r3_pair[0] <= {1'b0, r2_port[0]} + {1'b0, r2_port[1]};
    r3_pair[1] <= {1'b0, r2_port[2]} + {1'b0, r2_port[3]};

    r4_first   <= r3_first;
    r4_last    <= r3_last;
    r4_en      <= r3_en;
    r4_close   <= r3_close;
    r4_quad    <= {1'b0, r3_pair[0]} + {1'b0, r3_pair[1]};

    run_acc    <= run_acc_next;
    r5_en      <= r4_en;
    r5_close   <= r4_close;
    r5_sum     <= run_acc_next;

    r6_end     <= {{(END_W - CLOSE_W) {1'b0}}, r5_close} + {{(END_W - SUM_W) {1'b0}}, r5_sum};
  end

  generate
    for (gk = 0; gk < 4; gk = gk + 1) begin : g_lane
      localparam [1:0] LANE = gk;
      wire [CONT_W-1:0] cont = {r1_g, LANE};
      wire later = tab_en[cont] && (tab_close[cont] >= r1_close);

      always @(posedge clk) begin
        r2_port[gk] <= later ? tab_port[cont] : {PORT_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_end <= {END_W{1'b0}};
    end else if (state == G_LINK) begin
      lk_end <= {END_W{1'b0}};
    end else if (r6_valid && r6_end > lk_end) begin
      lk_end <= r6_end;
    end
  end

  // CONTROL FLOWS OF THE LINK, one per cycle in the first cycles of its
  // derive pass
  reg f1_valid;
  reg [1:0] f1_flow;
  reg f2_valid;
  reg [1:0] f2_flow;
  reg f2_en;
  reg [20:0] f2_product;
  reg f2_split;
  reg [10:0] f2_seg_bytes;
  reg [WAIT_TBL_W-1:0] f2_wait;
  reg f3_valid;
  reg f3_en;
  reg [FRAME_W-1:0] f3_frame;
  reg [WAIT_TBL_W-1:0] f3_wait;
  reg f4_valid;
  reg f4_en;
  reg [8:0] f4_beats;
  reg [WAIT_TBL_W-1:0] f4_wait;
  reg f5_valid;
  reg f5_en;
  reg [24:0] f5_time;
  reg [WAIT_TBL_W-1:0] f5_wait;

  wire [12:0] f1_vbytes = lk_vbytes[f1_flow[0]];
  wire [10:0] f2_whole = (f2_product > CTRL_PAYLOAD_MAX) ? CTRL_WHOLE_MAX[10:0] : f2_product[10:0];
  wire [10:0] f2_payload = f2_split ? f2_seg_bytes : f2_whole;
  wire [FRAME_W-1:0] f2_ctl_frame = {1'b0, f2_payload} + CTRL_HEADER_FCS;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FRAME_W:0] f3_round = {1'b0, f3_frame} + 13'd27;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    f1_flow <= step[1:0];

    f2_flow <= f1_flow;
    f2_en <= lk_ctl_en[f1_flow];
    f2_product <= {13'd0, lk_khf[f1_flow[0]]} * {8'd0, f1_vbytes};
    f2_split <= f1_vbytes > CTRL_WHOLE_MAX;
    f2_seg_bytes <= ({2'd0, lk_seg[f1_flow[0]]} < f1_vbytes) ? lk_seg[f1_flow[0]] : f1_vbytes[10:0];
    f2_wait <= lk_wait[f1_flow];

    f3_en <= f2_en;
    f3_wait <= f2_wait;
    if (!f2_en) begin
      f3_frame <= {FRAME_W{1'b0}};
    end else if (f2_flow == 2'd2) begin
      f3_frame <= {1'b0, lk_pcm} + CTRL_HEADER_FCS;
    end else if (f2_flow == 2'd3) begin
      if (lk_burst < {4'd0, FRAME_MIN}) f3_frame <= {FRAME_W{1'b0}};
      else if (lk_burst > {4'd0, FCM_LONGEST}) f3_frame <= FCM_LONGEST;
      else f3_frame <= lk_burst[FRAME_W-1:0];
    end else if (f2_payload == 11'd0) begin
      f3_frame <= {FRAME_W{1'b0}};
    end else begin
      f3_frame <= (f2_ctl_frame < FRAME_MIN) ? FRAME_MIN : f2_ctl_frame;
    end

    f4_en    <= f3_en;
    f4_wait  <= f3_wait;
    f4_beats <= (f3_frame == {FRAME_W{1'b0}}) ? 9'd0 : f3_round[11:3];

    f5_en    <= f4_en;
    f5_wait  <= f4_wait;
    f5_time  <= {16'd0, f4_beats} * {9'd0, chk_rate};
  end

  // PIPELINE VALIDS, cleared by a start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
      d2_valid <= 1'b0;
      d3_valid <= 1'b0;
      d4_valid <= 1'b0;
      r1_valid <= 1'b0;
      r2_valid <= 1'b0;
      r3_valid <= 1'b0;
      r4_valid <= 1'b0;
      r5_valid <= 1'b0;
      r6_valid <= 1'b0;
      f1_valid <= 1'b0;
      f2_valid <= 1'b0;
      f3_valid <= 1'b0;
      f4_valid <= 1'b0;
      f5_valid <= 1'b0;
    end else if (start_q) begin
      d1_valid <= 1'b0;
      d2_valid <= 1'b0;
      d3_valid <= 1'b0;
      d4_valid <= 1'b0;
      r1_valid <= 1'b0;
      r2_valid <= 1'b0;
      r3_valid <= 1'b0;
      r4_valid <= 1'b0;
      r5_valid <= 1'b0;
      r6_valid <= 1'b0;
      f1_valid <= 1'b0;
      f2_valid <= 1'b0;
      f3_valid <= 1'b0;
      f4_valid <= 1'b0;
      f5_valid <= 1'b0;
    end else begin
      d1_valid <= derive_issue;
      d2_valid <= d1_valid;
      d3_valid <= d2_valid;
      d4_valid <= d3_valid;
      r1_valid <= run_issue;
      r2_valid <= r1_valid;
      r3_valid <= r2_valid;
      r4_valid <= r3_valid;
      r5_valid <= r4_valid && r4_last;
      r6_valid <= r5_valid && r5_en;
      f1_valid <= derive_issue && (step[7:2] == 6'd0);
      f2_valid <= f1_valid;
      f3_valid <= f2_valid;
      f4_valid <= f3_valid;
      f5_valid <= f4_valid;
    end
  end

  wire derive_busy = d1_valid || d2_valid || d3_valid || d4_valid || f1_valid || f2_valid ||
      f3_valid || f4_valid || f5_valid;
  wire run_busy = r1_valid || r2_valid || r3_valid || r4_valid || r5_valid || r6_valid;

  // PORT TOTALS
  reg [2:0] pt_runs;  // counted links with an enabled container
  reg pt_mixed;
  reg [8:0] pt_nbf;
  reg [PERIOD_W-1:0] pt_period;  // P_0
  reg [TOTAL_W-1:0] pt_len;
  reg pt_bad;
  reg [15:0] pt_beat_extra;
  reg [24:0] pt_cmax;
  reg [4:0] pt_long;
  reg pt_ctl;
  reg [WAIT_TBL_W-1:0] pt_wait;
  reg [END_W-1:0] lk_len;
  wire [24:0] slack_time = {9'd0, chk_slack, 8'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pt_runs       <= 3'd0;
      pt_mixed      <= 1'b0;
      pt_nbf        <= 9'd0;
      pt_period     <= {PERIOD_W{1'b1}};
      pt_len        <= {TOTAL_W{1'b0}};
      pt_bad        <= 1'b0;
      pt_beat_extra <= 16'd0;
      pt_cmax       <= 25'd0;
      pt_long       <= 5'd0;
      pt_ctl        <= 1'b0;
      pt_wait       <= {WAIT_TBL_W{1'b1}};
      lk_len        <= {END_W{1'b0}};
    end else if (start_q) begin
      pt_runs       <= 3'd0;
      pt_mixed      <= 1'b0;
      pt_nbf        <= 9'd0;
      pt_period     <= {PERIOD_W{1'b1}};
      pt_len        <= {TOTAL_W{1'b0}};
      pt_bad        <= 1'b0;
      pt_beat_extra <= 16'd0;
      pt_cmax       <= 25'd0;
      pt_long       <= 5'd0;
      pt_ctl        <= 1'b0;
      pt_wait       <= {WAIT_TBL_W{1'b1}};
    end else begin
      if (f5_valid) begin
        if (f5_time > pt_cmax) pt_cmax <= f5_time;
        if (f5_time > slack_time) pt_long <= pt_long + 5'd1;
        if (f5_en) begin
          pt_ctl <= 1'b1;
          if (f5_wait < pt_wait) pt_wait <= f5_wait;
        end
      end

      if (state == G_END) begin
        lk_len <= lk_end - {{(END_W - CLOSE_W) {1'b0}}, lk_start};
      end

      if (state == G_ADD) begin
        if (!lk_even && lk_beat[23:8] > pt_beat_extra) begin
          pt_beat_extra <= lk_beat[23:8];
        end
        if (lk_any) begin
          pt_runs <= pt_runs + 3'd1;
          pt_nbf  <= lk_nbf;
          if (pt_runs != 3'd0 && lk_nbf != pt_nbf) pt_mixed <= 1'b1;
          if (lk_period < pt_period) pt_period <= lk_period;
          pt_len <= pt_len + {{(TOTAL_W - END_W) {1'b0}}, lk_len};
          if (lk_bad || lk_len > {{(END_W - PERIOD_W) {1'b0}}, lk_period}) pt_bad <= 1'b1;
        end
      end
    end
  end

  // VERDICT
  reg [3:0] v1_gaps;
  reg [FREE_W-1:0] v1_free;
  reg [FREE_W-1:0] v1_gap;
  reg [FREE_W-1:0] v1_short;
  reg [4:0] v1_periods;
  reg [FREE_W-1:0] v2_gap;
  reg [FREE_W+3:0] v3_gap_need;
  reg [29:0] v3_wait_need;
  wire [    FREE_W-1:0] gap_need = {9'd0, pt_cmax} + GAP_MARGIN +
      {{(FREE_W - 16) {1'b0}}, pt_beat_extra} - {9'd0, slack_time};
  wire free_short = v1_free[FREE_W-1] || ({4'd0, v1_free} < v3_gap_need);
  wire wait_short = pt_ctl && ({6'd0, pt_wait, 8'd0} < v3_wait_need);
  wire verdict = (pt_runs != 3'd0) && (pt_bad || free_short || wait_short);

  always @(posedge clk) begin
    v1_gaps <= pt_mixed ? {pt_runs, 1'b1} : {1'b0, pt_runs};
    v1_free <= {{(FREE_W - PERIOD_W) {1'b0}}, pt_period} - {{(FREE_W - TOTAL_W) {1'b0}}, pt_len};
    v1_gap <= gap_need[FREE_W-1] ? {FREE_W{1'b0}} : gap_need;
    v1_short <= pt_ctl ? SHORT_GAP : {FREE_W{1'b0}};
    v1_periods <= (pt_long == 5'd0) ? 5'd1 : pt_long;

    v2_gap <= (v1_short > v1_gap) ? v1_short : v1_gap;

    v3_gap_need <= {{FREE_W{1'b0}}, v1_gaps} * {4'd0, v2_gap};
    v3_wait_need <= {25'd0, v1_periods} * {5'd0, pt_period};
  end

  // SEQUENCER
  // Every link takes 1 + 32 + 256 cycles and the pipeline drains, 4 and 6
  // cycles, and 2 to add its run; the verdict takes 4.
  reg       done_q;
  reg [1:0] done_link_q;
  reg       bad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q      <= 1'b0;
      start_link_q <= 2'd0;
    end else begin
      start_q      <= gap_start;
      start_link_q <= gap_link;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= G_IDLE;
      chk_link    <= 2'd0;
      chk_bank    <= 4'd0;
      chk_counted <= 4'd0;
      chk_rate    <= 16'd0;
      chk_slack   <= 8'd0;
      cur         <= 2'd0;
      step        <= 8'd0;
      done_q      <= 1'b0;
      done_link_q <= 2'd0;
      bad_q       <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_q) begin
        state       <= G_LINK;
        chk_link    <= start_link_q;
        chk_bank    <= start_bank;
        chk_counted <= start_counted;
        chk_rate    <= start_port ? port_rate1 : port_rate0;
        chk_slack   <= (guard_allow > SLACK_OFFSET) ? guard_allow - SLACK_OFFSET : 8'd0;
        cur         <= 2'd0;
        step        <= 8'd0;
      end else begin
        case (state)
          G_LINK: begin
            step <= 8'd0;
            if (chk_counted[cur]) begin
              state <= G_DERIVE;
            end else if (cur == 2'd3) begin
              state <= G_VERDICT;
            end else begin
              cur <= cur + 2'd1;
            end
          end

          G_DERIVE: begin
            if (step[CONT_W]) begin
              if (!derive_busy) begin
                state <= G_RUN;
                step  <= 8'd0;
              end
            end else begin
              step <= step + 8'd1;
            end
          end

          G_RUN: begin
            step <= step + 8'd1;
            if (step == 8'd255) begin
              state <= G_END;
            end
          end

          G_END: begin
            if (!run_busy) begin
              state <= G_ADD;
            end
          end

          G_ADD: begin
            step <= 8'd0;
            if (cur == 2'd3) begin
              state <= G_VERDICT;
            end else begin
              cur   <= cur + 2'd1;
              state <= G_LINK;
            end
          end

          G_VERDICT: begin
            step <= step + 8'd1;
            if (step == 8'd3) begin
              state       <= G_IDLE;
              done_q      <= !gap_start;
              done_link_q <= chk_link;
              bad_q       <= verdict;
            end
          end

          default: state <= G_IDLE;
        endcase
      end
    end
  end

  assign gap_done  = done_q;
  assign done_link = done_link_q;
  assign gap_bad   = bad_q;

endmodule
