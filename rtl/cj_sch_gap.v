// Port gap check that tells the commit logic when a pending bank leaves its port too short a gap.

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
    // Only the enable, port, N_bf, P_cm and fast C&M burst fields of the
    // scalar vectors are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [4095:0] reg_lcfg_b0,
    input wire [4095:0] reg_lcfg_b1,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [   3:0] trk_bank,
    input wire [  15:0] port_rate0,
    input wire [  15:0] port_rate1,
    input wire [  15:0] bf_cycles,
    input wire [   7:0] guard_slack,
    input wire [ 511:0] wait_table,

    output wire [3:0] gap_bad
);

  // The shared constant files define more names than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CONT_W = 5;
  localparam TIME_W = 32;  // cycles in 8.8 fixed point
  localparam FREE_W = 34;
  localparam WAIT_TBL_W = 16;
  localparam CTL_N = 4;
  localparam WAIT_BANK = CJ_LINKS * CTL_N;  // wait table index is {bank, link, control flow}
  localparam [5:0] FLOW_CTL_FIRST = 6'd32;
  localparam FRAME_W = 12;  // frame bytes with FCS, up to 29 + 2047
  localparam [FRAME_W-1:0] CTRL_HEADER_FCS = 12'd29;  // RoE control header, subtype and FCS
  localparam [FRAME_W-1:0] FRAME_MIN = 12'd64;
  localparam [FRAME_W-1:0] FCM_LONGEST = 12'd1518;
  localparam [FRAME_W:0] WIRE_ROUND = 13'd27;  // 20 bytes of preamble and gap, plus 7 to round up to a beat
  localparam [12:0] CTRL_PAYLOAD_MAX = 13'd1500;
  localparam [2:0] FLOW_WORD_SIZE = 3'd5;
  localparam [2:0] FLOW_WORD_BYTES = 3'd6;

  // Largest N_c whose packet of N_bf * N_c bits is padded to the shortest
  // frame (280 bits, 35 payload bytes), floor(280 / N_bf) by ranges of N_bf.
  function [8:0] small_limit;
    input [8:0] nbf;
    begin
      if (nbf <= 9'd1) small_limit = 9'd280;
      else if (nbf <= 9'd2) small_limit = 9'd140;
      else if (nbf <= 9'd3) small_limit = 9'd93;
      else if (nbf <= 9'd4) small_limit = 9'd70;
      else if (nbf <= 9'd5) small_limit = 9'd56;
      else if (nbf <= 9'd6) small_limit = 9'd46;
      else if (nbf <= 9'd7) small_limit = 9'd40;
      else if (nbf <= 9'd8) small_limit = 9'd35;
      else if (nbf <= 9'd9) small_limit = 9'd31;
      else if (nbf <= 9'd10) small_limit = 9'd28;
      else if (nbf <= 9'd11) small_limit = 9'd25;
      else if (nbf <= 9'd12) small_limit = 9'd23;
      else if (nbf <= 9'd13) small_limit = 9'd21;
      else if (nbf <= 9'd14) small_limit = 9'd20;
      else if (nbf <= 9'd15) small_limit = 9'd18;
      else if (nbf <= 9'd16) small_limit = 9'd17;
      else if (nbf <= 9'd17) small_limit = 9'd16;
      else if (nbf <= 9'd18) small_limit = 9'd15;
      else if (nbf <= 9'd20) small_limit = 9'd14;
      else if (nbf <= 9'd21) small_limit = 9'd13;
      else if (nbf <= 9'd23) small_limit = 9'd12;
      else if (nbf <= 9'd25) small_limit = 9'd11;
      else if (nbf <= 9'd28) small_limit = 9'd10;
      else if (nbf <= 9'd31) small_limit = 9'd9;
      else if (nbf <= 9'd35) small_limit = 9'd8;
      else if (nbf <= 9'd40) small_limit = 9'd7;
      else if (nbf <= 9'd46) small_limit = 9'd6;
      else if (nbf <= 9'd56) small_limit = 9'd5;
      else if (nbf <= 9'd70) small_limit = 9'd4;
      else if (nbf <= 9'd93) small_limit = 9'd3;
      else if (nbf <= 9'd140) small_limit = 9'd2;
      else small_limit = 9'd1;
    end
  endfunction

  genvar gl;
  genvar gb;
  genvar gk;

  // TABLE DECODE
  wire axc_we = tbl_we && (tbl_addr[11:7] == CJ_L_AXC[13:9]);
  wire axc_w0 = axc_we && (tbl_addr[1:0] == 2'd0);
  wire axc_w1 = axc_we && (tbl_addr[1:0] == 2'd1);
  wire [CONT_W-1:0] axc_cont = tbl_addr[6:2];
  wire       ctl_table = tbl_we && (tbl_addr[11:9] == CJ_L_FLOW[13:11]) &&
      (tbl_addr[8:5] == FLOW_CTL_FIRST[5:2]);
  wire ctl_we = ctl_table && (tbl_addr[2:0] == 3'd0);
  wire size_we = ctl_table && !tbl_addr[4] && (tbl_addr[2:0] == FLOW_WORD_SIZE);
  wire bytes_we = ctl_table && !tbl_addr[4] && (tbl_addr[2:0] == FLOW_WORD_BYTES);
  wire [1:0] ctl_flow = tbl_addr[4:3];

  // LINK AND BANK RESULTS, index {link, bank}
  wire [CJ_LINKS*2-1:0] res_any;
  wire [CJ_LINKS*2-1:0] res_bad_phase;
  wire [CJ_LINKS*2*TIME_W-1:0] res_len;

  // SCALARS PER LINK AND BANK
  reg [CJ_LINKS*2-1:0] cfg_ing;
  reg [CJ_LINKS*2-1:0] cfg_port;
  reg [8:0] cfg_nbf[0:CJ_LINKS*2-1];
  reg [15:0] cfg_rate[0:CJ_LINKS*2-1];
  reg [10:0] cfg_pcm[0:CJ_LINKS*2-1];
  reg [15:0] cfg_burst[0:CJ_LINKS*2-1];  // fast C&M ingress burst
  reg [3:0] cfg_ctl_en[0:CJ_LINKS*2-1];
  reg [TIME_W-1:0] cfg_period[0:CJ_LINKS*2-1];
  reg [TIME_W-1:0] cfg_cmax[0:CJ_LINKS*2-1];
  reg [8:0] cfg_small_nc[0:CJ_LINKS*2-1];
  reg [3:0] cfg_long_flow[0:CJ_LINKS*2-1];  // port time above S, per control flow

  // FLOW SCAN for the per-flow slack compare, one control flow per cycle
  reg [1:0] flow_scan;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_scan <= 2'd0;
    end else begin
      flow_scan <= flow_scan + 2'd1;
    end
  end

  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_cfg
      for (gb = 0; gb < 2; gb = gb + 1) begin : g_bank
        localparam INDEX = 2 * gl + gb;
        wire [CJ_LCFG_W-1:0] lcfg = gb ? reg_lcfg_b1[CJ_LCFG_W*gl+:CJ_LCFG_W] :
            reg_lcfg_b0[CJ_LCFG_W*gl+:CJ_LCFG_W];
        wire size_hit = (tbl_link == gl) && (tbl_bank == gb);

        // Scalars are copied into flops before any arithmetic, because the
        // scalar vectors come straight from the register block.
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cfg_ing[INDEX]   <= 1'b0;
            cfg_port[INDEX]  <= 1'b0;
            cfg_nbf[INDEX]   <= 9'd1;
            cfg_pcm[INDEX]   <= 11'd0;
            cfg_burst[INDEX] <= 16'd0;
            cfg_rate[INDEX]  <= 16'd0;
          end else begin
            cfg_ing[INDEX]   <= lcfg[CJ_LC_ING_EN];
            cfg_port[INDEX]  <= lcfg[CJ_LC_PORT_PRI];
            cfg_nbf[INDEX]   <= {1'b0, lcfg[CJ_LC_NBF_M1_LSB+:8]} + 9'd1;
            cfg_pcm[INDEX]   <= lcfg[CJ_LC_PCM_LSB+:11];
            cfg_burst[INDEX] <= lcfg[CJ_LC_FPI_BURST_LSB+:16];
            cfg_rate[INDEX]  <= lcfg[CJ_LC_PORT_PRI] ? port_rate1 : port_rate0;
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cfg_ctl_en[INDEX] <= 4'd0;
          end else if (ctl_we && size_hit) begin
            cfg_ctl_en[INDEX][ctl_flow] <= tbl_wdata[CJ_FL_EN];
          end
        end

        // VSD AND CTRL_AXC FRAMES
        reg [FRAME_W-1:0] ctl_frame[0:1];

        for (gk = 0; gk < 2; gk = gk + 1) begin : g_ctl
          reg [7:0] khf;
          reg [10:0] seg;
          reg [12:0] vbytes;
          reg [20:0] product;
          reg split;
          reg [10:0] seg_payload;
          wire [        10:0] whole_payload = (product > {8'd0, CTRL_PAYLOAD_MAX}) ?
              CTRL_PAYLOAD_MAX[10:0] : product[10:0];
          wire [10:0] payload = split ? seg_payload : whole_payload;
          wire [FRAME_W-1:0] frame = {1'b0, payload} + CTRL_HEADER_FCS;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              khf    <= 8'd0;
              seg    <= 11'd0;
              vbytes <= 13'd0;
            end else begin
              if (size_we && size_hit && ctl_flow[0] == gk) begin
                khf <= tbl_wdata[CJ_FL_KHF_LSB+:8];
                seg <= tbl_wdata[CJ_FL_SEG_LSB+:11];
              end
              if (bytes_we && size_hit && ctl_flow[0] == gk) begin
                vbytes <= tbl_wdata[CJ_FL_VBYTES_LSB+:13];
              end
            end
          end

          always @(posedge clk) begin
            product     <= {13'd0, khf} * {8'd0, vbytes};
            split       <= vbytes > CTRL_PAYLOAD_MAX;
            seg_payload <= ({2'd0, seg} < vbytes) ? seg : vbytes[10:0];
          end

          // A payload below 35 bytes is padded to the shortest frame.
          always @(posedge clk) begin
            if (!cfg_ctl_en[INDEX][gk] || payload == 11'd0) begin
              ctl_frame[gk] <= {FRAME_W{1'b0}};
            end else begin
              ctl_frame[gk] <= (frame < FRAME_MIN) ? FRAME_MIN : frame;
            end
          end
        end

        // LONGEST FRAME AND ITS PORT TIME
        reg  [FRAME_W-1:0] scm_frame;
        reg  [FRAME_W-1:0] fcm_frame;
        reg  [FRAME_W-1:0] long_bytes;
        reg  [        8:0] long_beats;
        wire [FRAME_W-1:0] ctl_long = (ctl_frame[0] > ctl_frame[1]) ? ctl_frame[0] : ctl_frame[1];
        wire [FRAME_W-1:0] own_long = (scm_frame > fcm_frame) ? scm_frame : fcm_frame;
        // Only the beat count of the rounded-up length is used.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [  FRAME_W:0] long_round = {1'b0, long_bytes} + WIRE_ROUND;
        /* verilator lint_on UNUSEDSIGNAL */

        always @(posedge clk) begin
          scm_frame <= cfg_ctl_en[INDEX][2] ? ({1'b0, cfg_pcm[INDEX]} + CTRL_HEADER_FCS) :
              {FRAME_W{1'b0}};
          if (!cfg_ctl_en[INDEX][3] || cfg_burst[INDEX] < {4'd0, FRAME_MIN}) begin
            fcm_frame <= {FRAME_W{1'b0}};
          end else begin
            fcm_frame <= (cfg_burst[INDEX] > {4'd0, FCM_LONGEST}) ? FCM_LONGEST :
                cfg_burst[INDEX][FRAME_W-1:0];
          end
          long_bytes <= (ctl_long > own_long) ? ctl_long : own_long;
          long_beats <= (long_bytes == {FRAME_W{1'b0}}) ? 9'd0 : long_round[11:3];
        end

        // The period is multiplied in two byte halves over two cycles,
        // because the whole 9 x 16 product missed the clock. The gap result
        // settles one cycle later, well inside its 64 cycles.
        reg [16:0] period_lo;
        reg [16:0] period_hi;

        always @(posedge clk) begin
          period_lo           <= {8'd0, cfg_nbf[INDEX]} * {9'd0, bf_cycles[7:0]};
          period_hi           <= {8'd0, cfg_nbf[INDEX]} * {9'd0, bf_cycles[15:8]};
          cfg_period[INDEX]   <= {15'd0, period_lo} + {7'd0, period_hi, 8'd0};
          cfg_cmax[INDEX]     <= {23'd0, long_beats} * {16'd0, cfg_rate[INDEX]};
          cfg_small_nc[INDEX] <= small_limit(cfg_nbf[INDEX]);
        end

        // ONE FLOW AGAINST THE SLACK
        reg  [FRAME_W-1:0] scan_frame;
        reg  [        1:0] scan_flow_s1;
        reg  [        8:0] scan_beats;
        reg  [        1:0] scan_flow_s2;
        reg  [ TIME_W-1:0] scan_time;
        reg  [        1:0] scan_flow_s3;
        /* verilator lint_off UNUSEDSIGNAL */
        wire [  FRAME_W:0] scan_round = {1'b0, scan_frame} + WIRE_ROUND;
        /* verilator lint_on UNUSEDSIGNAL */

        always @(posedge clk) begin
          case (flow_scan)
            2'd0: scan_frame <= ctl_frame[0];
            2'd1: scan_frame <= ctl_frame[1];
            2'd2: scan_frame <= scm_frame;
            default: scan_frame <= fcm_frame;
          endcase
          scan_flow_s1 <= flow_scan;
          scan_beats   <= (scan_frame == {FRAME_W{1'b0}}) ? 9'd0 : scan_round[11:3];
          scan_flow_s2 <= scan_flow_s1;
          scan_time    <= {23'd0, scan_beats} * {16'd0, cfg_rate[INDEX]};
          scan_flow_s3 <= scan_flow_s2;
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cfg_long_flow[INDEX] <= 4'd0;
          end else begin
            cfg_long_flow[INDEX][scan_flow_s3] <= scan_time > {16'd0, guard_slack, 8'd0};
          end
        end
      end
    end
  endgenerate

  // RUN OF EACH LINK AND BANK
  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_run
      cj_sch_gap_run #(
          .LINK(gl)
      ) u_run (
          .clk          (clk),
          .rst_n        (rst_n),
          .tbl_link     (tbl_link),
          .tbl_bank     (tbl_bank),
          .tbl_wdata    (tbl_wdata),
          .axc_we       (axc_we),
          .axc_w0       (axc_w0),
          .axc_w1       (axc_w1),
          .axc_cont     (axc_cont),
          .ctl_we       (ctl_we),
          .trk_bank     (trk_bank[gl]),
          .nbf_b0       (cfg_nbf[2*gl]),
          .nbf_b1       (cfg_nbf[2*gl+1]),
          .rate_b0      (cfg_rate[2*gl]),
          .rate_b1      (cfg_rate[2*gl+1]),
          .small_nc_b0  (cfg_small_nc[2*gl]),
          .small_nc_b1  (cfg_small_nc[2*gl+1]),
          .bf_cycles    (bf_cycles),
          .run_any      (res_any[2*gl+:2]),
          .run_bad_phase(res_bad_phase[2*gl+:2]),
          .run_len      (res_len[2*TIME_W*gl+:2*TIME_W])
      );
    end
  endgenerate

  // PORT CHECK PER LINK
  // One link is checked per cycle: its pending bank against the ingress
  // banks of the other links with the same primary port.
  reg [1:0] check_link;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_link <= 2'd0;
    end else begin
      check_link <= check_link + 2'd1;
    end
  end

  // STAGE C0, members
  wire       check_port = cfg_port[2*check_link+!trk_bank[check_link]];
  reg  [1:0] check_link_c0;
  reg  [3:0] member_c0;
  reg  [3:0] bank_c0;

  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_member
      localparam [1:0] LINK_ID = gl;
      wire bank = (check_link == LINK_ID) ? !trk_bank[gl] : trk_bank[gl];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          member_c0[gl] <= 1'b0;
          bank_c0[gl]   <= 1'b0;
        end else begin
          member_c0[gl] <= cfg_ing[2*gl+bank] && (cfg_port[2*gl+bank] == check_port);
          bank_c0[gl]   <= bank;
        end
      end
    end
  endgenerate

  // STAGE C1, member data
  reg [       1:0] check_link_c1;
  reg [       3:0] has_c1;
  reg [       3:0] member_c1;
  reg [       3:0] bad_phase_c1;
  reg [       3:0] overrun_c1;
  reg [       8:0] nbf_c1        [0:CJ_LINKS-1];
  reg [TIME_W-1:0] len_c1        [0:CJ_LINKS-1];
  reg [TIME_W-1:0] period_c1     [0:CJ_LINKS-1];
  reg [TIME_W-1:0] wait_c1       [0:CJ_LINKS-1];
  reg [TIME_W-1:0] cmax_c1       [0:CJ_LINKS-1];
  reg [       2:0] long_c1       [0:CJ_LINKS-1];  // control flows whose frames exceed S

  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_c1
      localparam INDEX0 = 2 * gl;
      wire bank = bank_c0[gl];
      wire [3:0] ctl_en = cfg_ctl_en[INDEX0+bank];
      wire [3:0] long_flow = cfg_long_flow[INDEX0+bank];
      wire [15:0] wait0 = wait_table[WAIT_TBL_W*(WAIT_BANK*bank+CTL_N*gl+0)+:WAIT_TBL_W];
      wire [15:0] wait1 = wait_table[WAIT_TBL_W*(WAIT_BANK*bank+CTL_N*gl+1)+:WAIT_TBL_W];
      wire [15:0] wait2 = wait_table[WAIT_TBL_W*(WAIT_BANK*bank+CTL_N*gl+2)+:WAIT_TBL_W];
      wire [15:0] wait3 = wait_table[WAIT_TBL_W*(WAIT_BANK*bank+CTL_N*gl+3)+:WAIT_TBL_W];
      wire [15:0] wait01 = (!ctl_en[1] || (ctl_en[0] && wait0 < wait1)) ?
          (ctl_en[0] ? wait0 : 16'hFFFF) : wait1;
      wire [15:0] wait23 = (!ctl_en[3] || (ctl_en[2] && wait2 < wait3)) ?
          (ctl_en[2] ? wait2 : 16'hFFFF) : wait3;
      wire [15:0] wait_min = (wait01 < wait23) ? wait01 : wait23;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          has_c1[gl]       <= 1'b0;
          member_c1[gl]    <= 1'b0;
          bad_phase_c1[gl] <= 1'b0;
          overrun_c1[gl]   <= 1'b0;
        end else begin
          has_c1[gl] <= member_c0[gl] && res_any[INDEX0+bank];
          member_c1[gl] <= member_c0[gl];
          bad_phase_c1[gl] <= member_c0[gl] && res_bad_phase[INDEX0+bank];
          overrun_c1[gl]   <= member_c0[gl] && res_any[INDEX0+bank] &&
              (res_len[TIME_W*(INDEX0+bank)+:TIME_W] > cfg_period[INDEX0+bank]);
        end
      end

      always @(posedge clk) begin
        nbf_c1[gl] <= cfg_nbf[INDEX0+bank];
        len_c1[gl] <= res_len[TIME_W*(INDEX0+bank)+:TIME_W];
        period_c1[gl] <= cfg_period[INDEX0+bank];
        wait_c1[gl] <= {8'd0, wait_min, 8'd0};
        cmax_c1[gl] <= member_c0[gl] ? cfg_cmax[INDEX0+bank] : {TIME_W{1'b0}};
        long_c1[gl]   <= member_c0[gl] ? ({2'd0, long_flow[0]} + {2'd0, long_flow[1]} +
            {2'd0, long_flow[2]} + {2'd0, long_flow[3]}) : 3'd0;
      end
    end
  endgenerate

  // STAGE C2, pairs of links
  reg              any_c2;
  reg              bad_c2;
  reg [       2:0] runs_c2;
  reg              mixed_c2;
  reg [TIME_W-1:0] period_c2[0:1];
  reg [  TIME_W:0] len_c2   [0:1];
  reg [TIME_W-1:0] wait_c2  [0:1];
  reg [TIME_W-1:0] cmax_c2  [0:1];
  reg [       3:0] long_c2  [0:1];
  reg              mixed;

  always @(*) begin : b_mixed
    integer m;
    mixed = 1'b0;
    for (m = 0; m < CJ_LINKS; m = m + 1) begin
      if (has_c1[m] && has_c1[0] && nbf_c1[m] != nbf_c1[0]) mixed = 1'b1;
      if (has_c1[m] && has_c1[1] && nbf_c1[m] != nbf_c1[1]) mixed = 1'b1;
      if (has_c1[m] && has_c1[2] && nbf_c1[m] != nbf_c1[2]) mixed = 1'b1;
    end
  end

  generate
    for (gk = 0; gk < 2; gk = gk + 1) begin : g_pair
      localparam FIRST = 2 * gk;
      localparam SECOND = 2 * gk + 1;
      wire [TIME_W-1:0] period_first = has_c1[FIRST] ? period_c1[FIRST] : {TIME_W{1'b1}};
      wire [TIME_W-1:0] period_second = has_c1[SECOND] ? period_c1[SECOND] : {TIME_W{1'b1}};
      wire [TIME_W-1:0] wait_first = member_c1[FIRST] ? wait_c1[FIRST] : {TIME_W{1'b1}};
      wire [TIME_W-1:0] wait_second = member_c1[SECOND] ? wait_c1[SECOND] : {TIME_W{1'b1}};

      always @(posedge clk) begin
        period_c2[gk] <= (period_second < period_first) ? period_second : period_first;
        len_c2[gk] <= (has_c1[FIRST] ? {1'b0, len_c1[FIRST]} : {(TIME_W + 1) {1'b0}}) +
            (has_c1[SECOND] ? {1'b0, len_c1[SECOND]} : {(TIME_W + 1) {1'b0}});
        wait_c2[gk] <= (wait_second < wait_first) ? wait_second : wait_first;
        cmax_c2[gk] <= (cmax_c1[SECOND] > cmax_c1[FIRST]) ? cmax_c1[SECOND] : cmax_c1[FIRST];
        long_c2[gk] <= {1'b0, long_c1[FIRST]} + {1'b0, long_c1[SECOND]};
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_link_c0 <= 2'd0;
      check_link_c1 <= 2'd0;
      any_c2        <= 1'b0;
      bad_c2        <= 1'b0;
      runs_c2       <= 3'd0;
      mixed_c2      <= 1'b0;
    end else begin
      check_link_c0 <= check_link;
      check_link_c1 <= check_link_c0;
      any_c2 <= |has_c1;
      bad_c2 <= |bad_phase_c1 || |overrun_c1;
      runs_c2 <= {2'd0, has_c1[0]} + {2'd0, has_c1[1]} + {2'd0, has_c1[2]} + {2'd0, has_c1[3]};
      mixed_c2 <= mixed;
    end
  end

  // STAGE C3, shortest period, total run length and the longest frame
  wire [TIME_W-1:0] cmax_port = (cmax_c2[1] > cmax_c2[0]) ? cmax_c2[1] : cmax_c2[0];
  wire signed [FREE_W-1:0] gap_need = $signed(
      {2'b00, cmax_port}
  ) - $signed(
      {{(FREE_W - 16) {1'b0}}, guard_slack, 8'd0}
  );
  wire [4:0] long_port = {1'b0, long_c2[0]} + {1'b0, long_c2[1]};
  reg [1:0] check_link_c2;
  reg any_c3;
  reg bad_c3;
  reg [3:0] gaps_c3;
  reg [TIME_W-1:0] period_c3;
  reg [TIME_W+1:0] len_c3;
  reg [TIME_W-1:0] wait_c3;
  reg [FREE_W-1:0] gap_c3;
  reg [4:0] periods_c3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_link_c2 <= 2'd0;
      any_c3        <= 1'b0;
      bad_c3        <= 1'b0;
      gaps_c3       <= 4'd0;
      period_c3     <= {TIME_W{1'b0}};
      len_c3        <= {(TIME_W + 2) {1'b0}};
      wait_c3       <= {TIME_W{1'b0}};
      gap_c3        <= {FREE_W{1'b0}};
      periods_c3    <= 5'd1;
    end else begin
      check_link_c2 <= check_link_c1;
      any_c3        <= any_c2;
      bad_c3        <= bad_c2;
      gaps_c3       <= mixed_c2 ? {runs_c2, 1'b1} : {1'b0, runs_c2};
      period_c3     <= (period_c2[1] < period_c2[0]) ? period_c2[1] : period_c2[0];
      len_c3        <= {1'b0, len_c2[0]} + {1'b0, len_c2[1]};
      wait_c3       <= (wait_c2[1] < wait_c2[0]) ? wait_c2[1] : wait_c2[0];
      gap_c3        <= gap_need[FREE_W-1] ? {FREE_W{1'b0}} : gap_need;
      periods_c3    <= (long_port == 5'd0) ? 5'd1 : long_port;
    end
  end

  // STAGE C4, free time, gaps needed and the wait needed
  reg [       1:0] check_link_c3;
  reg [       1:0] check_link_c4;
  reg              any_c4;
  reg              bad_c4;
  reg [FREE_W-1:0] free_c4;
  reg [FREE_W+3:0] need_c4;
  reg [TIME_W-1:0] wait_c4;
  reg [TIME_W+4:0] wait_need_c4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_link_c3 <= 2'd0;
      check_link_c4 <= 2'd0;
      any_c4        <= 1'b0;
      bad_c4        <= 1'b0;
      free_c4       <= {FREE_W{1'b0}};
      need_c4       <= {(FREE_W + 4) {1'b0}};
      wait_c4       <= {TIME_W{1'b0}};
      wait_need_c4  <= {(TIME_W + 5) {1'b0}};
    end else begin
      check_link_c3 <= check_link_c2;
      check_link_c4 <= check_link_c3;
      any_c4        <= any_c3;
      bad_c4        <= bad_c3;
      free_c4       <= {2'b00, period_c3} - len_c3;
      need_c4       <= gaps_c3 * gap_c3;
      wait_c4       <= wait_c3;
      wait_need_c4  <= {32'd0, periods_c3} * {5'd0, period_c3};
    end
  end

  // STAGE C5, verdict
  wire free_short = free_c4[FREE_W-1] || ({4'd0, free_c4} < need_c4);
  wire verdict_bad = any_c4 && (bad_c4 || free_short || ({5'd0, wait_c4} < wait_need_c4));
  reg [3:0] bad_q;

  generate
    for (gl = 0; gl < CJ_LINKS; gl = gl + 1) begin : g_bad
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bad_q[gl] <= 1'b0;
        end else if (check_link_c4 == gl) begin
          bad_q[gl] <= verdict_bad;
        end
      end
    end
  endgenerate

  assign gap_bad = bad_q;

endmodule
