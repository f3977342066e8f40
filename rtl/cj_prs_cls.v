// Parser header classifier: link match, position and bank recovery, received flow map lookup

module cj_prs_cls (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         rxq_hdr_valid,
    input  wire [255:0] rxq_hdr_data,
    input  wire [ 10:0] rxq_hdr_len,
    input  wire [  3:0] cfg_egr_en,
    input  wire [ 63:0] cfg_etype,
    input  wire [191:0] cfg_lmac,
    input  wire [ 23:0] cfg_axc_pt,
    input  wire [191:0] cfg_fsa,
    input  wire [191:0] cfg_fmask,
    input  wire [ 31:0] cfg_nbf_m1_b0,
    input  wire [ 31:0] cfg_nbf_m1_b1,
    input  wire [  3:0] reg_act_bank,
    input  wire [  3:0] reg_cmt_busy,
    input  wire [ 79:0] reg_cmt_hf,
    input  wire [111:0] rdb_pos,
    input  wire [111:0] rdb_base,
    input  wire         reg_tbl_we,
    input  wire [  1:0] reg_tbl_link,
    input  wire [ 11:0] reg_tbl_addr,
    input  wire [ 31:0] reg_tbl_wdata,
    input  wire         reg_tbl_bank,
    input  wire         prs_clr_busy,
    input  wire [  8:0] prs_clr_addr,
    output wire         cls_valid,
    output wire [  1:0] cls_action,
    output wire [  1:0] cls_link,
    output wire [  5:0] cls_flow,
    output wire [ 27:0] cls_pos,
    output wire [  7:0] cls_seg,
    output wire [ 30:0] cls_seq,
    output wire         cls_ts,
    output wire         cls_end,
    output wire         cls_abort,
    output wire [  2:0] cls_last_bits,
    output wire [ 10:0] cls_pay_len,
    output wire         cls_shift,
    output wire         cls_align,
    output wire         cls_ev_unknown,
    output wire         cls_ev_bad_hdr
);

  // Shared constant files, most of their names are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] ACT_DROP = 2'd0;
  localparam [1:0] ACT_FC = 2'd1;
  localparam [1:0] ACT_PB = 2'd2;
  localparam [1:0] ACT_CM = 2'd3;

  localparam [1:0] TY_AXC = 2'd0;
  localparam [1:0] TY_VSD = 2'd1;
  localparam [1:0] TY_CTRL = 2'd2;
  localparam [1:0] TY_SCM = 2'd3;

  localparam [29:0] BF_SPAN = 30'd38400;  // positions in one BFN
  localparam [29:0] BF_HALF = 30'd19200;
  localparam [29:0] POS_MOD = {2'b00, CJ_POS_MOD};
  localparam [20:0] HF_HALF = {1'b0, CJ_HF_HALF};
  localparam [20:0] HF_HALF_NEG = 21'h1FFFFF - {1'b0, CJ_HF_HALF} + 21'd1;
  localparam [5:0] RXMAP_PAGE = CJ_L_RXMAP[13:8];  // word address bits [11:6]
  localparam [11:0] MIN_FRAME_FCS = CJ_ETH_HDR_BYTES + CJ_FCS_BYTES;

  // Fields carried unchanged from stage 2 to the verdict
  localparam CW = 2 + 1 + 1 + 2 + 1 + 11 + 1 + 28 + 1 + 1 + 6 + 31 + 8 + 1 + 3;

  function [7:0] hbyte;
    input [255:0] data;
    input integer index;
    begin
      hbyte = data[8*index+:8];
    end
  endfunction

  // HEADER FIELDS
  wire [47:0] hdr_da = {
    hbyte(rxq_hdr_data, 0),
    hbyte(rxq_hdr_data, 1),
    hbyte(rxq_hdr_data, 2),
    hbyte(rxq_hdr_data, 3),
    hbyte(rxq_hdr_data, 4),
    hbyte(rxq_hdr_data, 5)
  };
  wire [47:0] hdr_sa = {
    hbyte(rxq_hdr_data, 6),
    hbyte(rxq_hdr_data, 7),
    hbyte(rxq_hdr_data, 8),
    hbyte(rxq_hdr_data, 9),
    hbyte(rxq_hdr_data, 10),
    hbyte(rxq_hdr_data, 11)
  };
  wire [15:0] hdr_etype = {hbyte(rxq_hdr_data, 12), hbyte(rxq_hdr_data, 13)};
  wire [7:0] hdr_type = hbyte(rxq_hdr_data, 14);
  wire [7:0] hdr_flow = hbyte(rxq_hdr_data, 15);
  wire [31:0] hdr_seq = {
    hbyte(rxq_hdr_data, 16),
    hbyte(rxq_hdr_data, 17),
    hbyte(rxq_hdr_data, 18),
    hbyte(rxq_hdr_data, 19)
  };
  wire [31:0] hdr_ext = {
    hbyte(rxq_hdr_data, 20),
    hbyte(rxq_hdr_data, 21),
    hbyte(rxq_hdr_data, 22),
    hbyte(rxq_hdr_data, 23)
  };
  wire [7:0] hdr_sub = hbyte(rxq_hdr_data, 24);
  wire hdr_long = ({1'b0, rxq_hdr_len} >= MIN_FRAME_FCS);

  // STAGE 1: link match on the active bank
  reg [3:0] roe_hit_s1;
  reg [3:0] fc_hit_s1;
  reg [3:0] pt_ok_s1;
  reg [3:0] roe_hit_c;
  reg [3:0] fc_hit_c;
  reg [3:0] pt_ok_c;
  integer l;

  // A link is reached by address and EtherType alone, so a wrong ver or pkt_type is a bad header
  always @(*) begin
    for (l = 0; l < CJ_LINKS; l = l + 1) begin
      roe_hit_c[l] = cfg_egr_en[l] && hdr_long &&
                     (hdr_etype == cfg_etype[16*l+:16]) &&
                     (hdr_da == cfg_lmac[48*l+:48]);
      pt_ok_c[l] = (hdr_type[7:6] == 2'b00) &&
                   ((hdr_type[5:0] == CJ_PT_CTRL) || (hdr_type[5:0] == cfg_axc_pt[6*l+:6]));
      fc_hit_c[l] = cfg_egr_en[l] && hdr_long &&
                    (((hdr_sa ^ cfg_fsa[48*l+:48]) & cfg_fmask[48*l+:48]) == 48'd0);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      roe_hit_s1 <= 4'd0;
      fc_hit_s1  <= 4'd0;
      pt_ok_s1   <= 4'd0;
    end else begin
      roe_hit_s1 <= roe_hit_c;
      fc_hit_s1  <= fc_hit_c;
      pt_ok_s1   <= pt_ok_c;
    end
  end

  reg        valid_s1;
  reg        ctrl_s1;
  reg [ 7:0] sub_s1;
  reg        sbit_s1;
  reg        ebit_s1;
  reg [ 5:0] fid_s1;
  reg        tbit_s1;
  reg [30:0] seq_s1;
  reg [ 7:0] hfn_s1;
  reg [ 7:0] x_s1;
  reg        abort_s1;
  reg [ 2:0] lbits_s1;
  reg [11:0] pay_raw_s1;  // frame bytes without FCS and pad, signed

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= rxq_hdr_valid;
    end
  end

  always @(posedge clk) begin
    if (rxq_hdr_valid) begin
      ctrl_s1    <= (hdr_type[5:0] == CJ_PT_CTRL);
      sub_s1     <= hdr_sub;
      sbit_s1    <= hdr_flow[7];
      ebit_s1    <= hdr_flow[6];
      fid_s1     <= hdr_flow[5:0];
      tbit_s1    <= hdr_seq[31];
      seq_s1     <= hdr_seq[30:0];
      hfn_s1     <= hdr_ext[CJ_EXT_HFN_LSB+:8];
      x_s1       <= hdr_ext[CJ_EXT_OFF_LSB+:8];
      abort_s1   <= hdr_ext[CJ_EXT_ABORT_BIT];
      lbits_s1   <= hdr_ext[CJ_EXT_LBITS_LSB+:3];
      pay_raw_s1 <= {1'b0, rxq_hdr_len} - CJ_FCS_BYTES - {6'd0, hdr_ext[CJ_EXT_PAD_LSB+:6]};
    end
  end

  // STAGE 2: packet kind, payload length, reader reference of the link
  reg [1:0] roe_link_c;
  reg [1:0] fc_link_c;
  integer k;
  always @(*) begin
    roe_link_c = 2'd0;
    fc_link_c  = 2'd0;
    for (k = CJ_LINKS - 1; k >= 0; k = k - 1) begin
      if (roe_hit_s1[k]) begin
        roe_link_c = k[1:0];
      end
      if (fc_hit_s1[k]) begin
        fc_link_c = k[1:0];
      end
    end
  end

  wire       roe_any_c = (roe_hit_s1 != 4'd0);
  wire [1:0] link_c = roe_any_c ? roe_link_c : fc_link_c;
  reg  [1:0] type_c;
  reg        bad_sub_c;
  always @(*) begin
    type_c    = TY_AXC;
    bad_sub_c = 1'b0;
    if (ctrl_s1) begin
      if (sub_s1 == CJ_SUB_SCM) begin
        type_c = TY_SCM;
      end else if (sub_s1 == CJ_SUB_VSD) begin
        type_c = TY_VSD;
      end else if (sub_s1 == CJ_SUB_CTRL) begin
        type_c = TY_CTRL;
      end else begin
        bad_sub_c = 1'b1;
      end
    end
  end

  wire [  11:0] pay_len_c = pay_raw_s1 - (ctrl_s1 ? CJ_CTL_PAY_OFF[11:0] : CJ_AXC_PAY_OFF[11:0]);
  wire          pay_bad_c = pay_len_c[11] || (pay_len_c == 12'd0);
  wire          uses_pos_c = (type_c != TY_SCM);
  wire          hfn_bad_c = uses_pos_c && (hfn_s1 >= CJ_HFN_MOD[7:0]);
  wire          ts_bad_c = uses_pos_c && tbit_s1 && ({3'd0, CJ_POS_MOD} <= seq_s1);
  wire          pt_bad_c = !pt_ok_s1[roe_link_c];
  wire          bad_c = pt_bad_c || bad_sub_c || pay_bad_c || hfn_bad_c || ts_bad_c;

  reg           valid_s2;
  reg  [CW-1:0] carry_s2;
  reg  [  15:0] offset_s2;  // HFN and X part of the position
  reg  [  27:0] base_s2;
  reg  [  27:0] ref_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      carry_s2 <= {
        link_c,
        roe_any_c,
        (fc_hit_s1 != 4'd0),
        type_c,
        bad_c,
        pay_len_c[10:0],
        tbit_s1,
        seq_s1[27:0],
        sbit_s1,
        ebit_s1,
        fid_s1,
        seq_s1,
        x_s1,
        abort_s1,
        lbits_s1
      };
      offset_s2 <= {hfn_s1, (ctrl_s1 ? 8'd0 : x_s1)};
      base_s2 <= rdb_base[28*roe_link_c+:28];
      ref_s2 <= rdb_pos[28*roe_link_c+:28];
    end
  end

  // STAGE 3: position of the candidate in the reader's BFN
  reg valid_s3;
  reg [CW-1:0] carry_s3;
  reg [29:0] cand_s3;
  reg [27:0] ref_s3;

  // STAGE 4: signed distance to the reader
  reg valid_s4;
  reg [CW-1:0] carry_s4;
  reg [29:0] cand_s4;
  reg [29:0] dist_s4;

  // STAGE 5: nearest of BFN - 1, BFN, BFN + 1
  reg valid_s5;
  reg [CW-1:0] carry_s5;
  reg [29:0] near_s5;

  // STAGE 6: modulo P
  reg valid_s6;
  reg [CW-1:0] carry_s6;
  reg [27:0] pos_s6;

  wire [29:0] near_c = (!dist_s4[29] && (dist_s4 > BF_HALF)) ? cand_s4 - BF_SPAN :
                       (dist_s4[29] && (dist_s4 <= (~BF_HALF + 30'd1))) ? cand_s4 + BF_SPAN :
                       cand_s4;
  // The reduced value is below P, so its upper bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [29:0] wrap_c = near_s5[29] ? near_s5 + POS_MOD :
                       (near_s5 >= POS_MOD) ? near_s5 - POS_MOD : near_s5;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
    end
  end

  always @(posedge clk) begin
    carry_s3 <= carry_s2;
    cand_s3  <= {2'b00, base_s2} + {14'd0, offset_s2};
    ref_s3   <= ref_s2;
    carry_s4 <= carry_s3;
    cand_s4  <= cand_s3;
    dist_s4  <= cand_s3 - {2'b00, ref_s3};
    carry_s5 <= carry_s4;
    near_s5  <= near_c;
    carry_s6 <= carry_s5;
    pos_s6   <= wrap_c[27:0];
  end

  // Carried field views
  wire [   1:0] type_s6 = carry_s6[CW-5-:2];
  wire          tbit_s6 = carry_s6[CW-19];
  wire [  27:0] ts_s6 = carry_s6[CW-20-:28];

  // STAGE 7: timestamp check and final position
  reg           valid_s7;
  reg  [CW-1:0] carry_s7;
  reg  [  27:0] pos_s7;
  reg           align_ts_s7;

  // STAGE 8: hyperframe against the activation label
  reg           valid_s8;
  reg  [CW-1:0] carry_s8;
  reg  [  27:0] pos_s8;
  reg           align_ts_s8;
  reg  [  20:0] hf_diff_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
    end else begin
      valid_s7 <= valid_s6;
      valid_s8 <= valid_s7;
    end
  end

  wire [1:0] link_s7 = carry_s7[CW-1-:2];

  always @(posedge clk) begin
    carry_s7    <= carry_s6;
    pos_s7      <= tbit_s6 ? ts_s6 : pos_s6;
    align_ts_s7 <= tbit_s6 && (type_s6 != TY_SCM) && (ts_s6 != pos_s6);
    carry_s8    <= carry_s7;
    pos_s8      <= pos_s7;
    align_ts_s8 <= align_ts_s7;
    hf_diff_s8  <= {1'b0, pos_s7[27:8]} - {1'b0, reg_cmt_hf[20*link_s7+:20]};
  end

  // STAGE 9: bank and received flow map read
  wire [1:0] link_s8 = carry_s8[CW-1-:2];
  wire roe_s8 = carry_s8[CW-3];
  wire [1:0] type_s8 = carry_s8[CW-5-:2];
  wire [5:0] fid_s8 = carry_s8[CW-50-:6];
  wire at_after_c = hf_diff_s8[20] ? (hf_diff_s8 < HF_HALF_NEG) : (hf_diff_s8 < HF_HALF);
  wire       bank_c = (reg_cmt_busy[link_s8] && at_after_c && (type_s8 != TY_SCM)) ?
                      !reg_act_bank[link_s8] : reg_act_bank[link_s8];

  reg valid_s9;
  reg [CW-1:0] carry_s9;
  reg [27:0] pos_s9;
  reg align_ts_s9;
  reg bank_s9;
  reg clr_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s9 <= 1'b0;
      clr_s9   <= 1'b1;
    end else begin
      valid_s9 <= valid_s8;
      clr_s9   <= prs_clr_busy;
    end
  end

  always @(posedge clk) begin
    carry_s9    <= carry_s8;
    pos_s9      <= pos_s8;
    align_ts_s9 <= align_ts_s8;
    bank_s9     <= bank_c;
  end

  // TABLE BUS INPUT STAGE
  wire        map_we;
  wire [ 1:0] map_link;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] map_addr;  // map entry in bits 5:0
  /* verilator lint_on UNUSEDSIGNAL */
  wire        map_bank;
  wire [ 8:0] map_waddr = {map_link, map_bank, map_addr[5:0]};
  wire [ 8:0] map_wdata;

  cj_tbl_in #(
      .ALL_LINKS(1),
      .DW       (9),
      .HIT_MASK (12'hfc0),
      .HIT_BASE ({RXMAP_PAGE, 6'd0})
  ) u_tbl_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_tbl_we   (reg_tbl_we),
      .reg_tbl_re   (1'b0),
      .reg_tbl_link (reg_tbl_link),
      .reg_tbl_addr (reg_tbl_addr),
      .reg_tbl_wdata(reg_tbl_wdata[8:0]),
      .reg_tbl_bank (reg_tbl_bank),
      .tbl_we_q     (map_we),
      /* verilator lint_off PINCONNECTEMPTY */
      .tbl_re_q     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .tbl_link_q   (map_link),
      .tbl_addr_q   (map_addr),
      .tbl_wdata_q  (map_wdata),
      .tbl_bank_q   (map_bank)
  );

  // RECEIVED FLOW MAP, one copy per parser
  wire [8:0] map_rdata;

  cj_ram_dp #(
      .DW(9),
      .AW(9)
  ) u_rxmap (
      .clk  (clk),
      .wen  (prs_clr_busy || map_we),
      .waddr(prs_clr_busy ? prs_clr_addr : map_waddr),
      .wdata(prs_clr_busy ? 9'd0 : map_wdata),
      .ren  (valid_s8 && roe_s8),
      .raddr({link_s8, bank_c, fid_s8}),
      .rdata(map_rdata)
  );

  // STAGE 10: flow check and S check
  wire [ 1:0] link_s9 = carry_s9[CW-1-:2];
  wire        roe_s9 = carry_s9[CW-3];
  wire        fc_s9 = carry_s9[CW-4];
  wire [ 1:0] type_s9 = carry_s9[CW-5-:2];
  wire        bad_s9 = carry_s9[CW-7];
  wire [10:0] pay_len_s9 = carry_s9[CW-8-:11];
  wire        tbit_s9 = carry_s9[CW-19];
  wire        sbit_s9 = carry_s9[CW-48];
  wire        ebit_s9 = carry_s9[CW-49];
  wire [30:0] seq_s9 = carry_s9[CW-56-:31];
  wire [ 7:0] x_s9 = carry_s9[CW-87-:8];
  wire        abort_s9 = carry_s9[3];
  wire [ 2:0] lbits_s9 = carry_s9[2:0];

  // An entry read during the sweep counts as not valid
  wire        map_valid = map_rdata[CJ_RX_VALID] && !clr_s9;
  wire [ 5:0] map_flow = map_rdata[CJ_RX_FLOW_LSB+:6];
  reg         type_ok_c;
  always @(*) begin
    case (type_s9)
      TY_AXC:  type_ok_c = (map_flow < CJ_AXC_N[5:0]);
      TY_VSD:  type_ok_c = (map_flow == CJ_FLOW_VSD);
      TY_CTRL: type_ok_c = (map_flow == CJ_FLOW_CTRL);
      default: type_ok_c = (map_flow == CJ_FLOW_SCM);
    endcase
  end

  wire [7:0] nbf_m1_c = bank_s9 ? cfg_nbf_m1_b1[8*link_s9+:8] : cfg_nbf_m1_b0[8*link_s9+:8];
  wire       s_exp_c = (x_s9 == 8'd0) || ((type_s9 == TY_AXC) && (x_s9 > ~nbf_m1_c));
  wire       align_c = ((type_s9 != TY_SCM) && (sbit_s9 != s_exp_c)) || align_ts_s9;

  reg  [1:0] action_c;
  reg        unknown_c;
  reg        bad_hdr_c;
  always @(*) begin
    action_c  = ACT_DROP;
    unknown_c = 1'b0;
    bad_hdr_c = 1'b0;
    if (roe_s9) begin
      if (bad_s9 || !map_valid) begin
        bad_hdr_c = 1'b1;
      end else if (!type_ok_c) begin
        bad_hdr_c = 1'b1;
      end else begin
        action_c = (type_s9 == TY_SCM) ? ACT_CM : ACT_PB;
      end
    end else if (fc_s9) begin
      action_c = ACT_FC;
    end else begin
      unknown_c = 1'b1;
    end
  end

  // STAGE 11 AND 12: payload length of AxC, VSD and Ctrl_AxC packets
  localparam OW = 6 + 28 + 8 + 31 + 1 + 1 + 1 + 3 + 11 + 1 + 1;

  reg          valid_s10;
  reg [   1:0] action_s10;
  reg          unknown_s10;
  reg          bad_hdr_s10;
  reg          len_chk_s10;
  reg [   1:0] link_s10;
  reg          bank_s10;
  reg [   7:0] nbf_m1_s10;
  reg [OW-1:0] out_s10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s10   <= 1'b0;
      action_s10  <= ACT_DROP;
      unknown_s10 <= 1'b0;
      bad_hdr_s10 <= 1'b0;
      len_chk_s10 <= 1'b0;
    end else begin
      valid_s10   <= valid_s9;
      action_s10  <= action_c;
      unknown_s10 <= valid_s9 && unknown_c;
      bad_hdr_s10 <= valid_s9 && bad_hdr_c;
      len_chk_s10 <= valid_s9 && (action_c == ACT_PB);
    end
  end

  always @(posedge clk) begin
    if (valid_s9) begin
      link_s10 <= link_s9;
      bank_s10 <= bank_s9;
      nbf_m1_s10 <= nbf_m1_c;
      out_s10 <= {
        map_flow,
        pos_s9,
        (type_s9 == TY_AXC) ? 8'd0 : x_s9,
        seq_s9,
        tbit_s9,
        ebit_s9,
        abort_s9,
        lbits_s9,
        pay_len_s9,
        (type_s9 != TY_AXC),
        align_c && (type_s9 != TY_SCM)
      };
    end
  end

  // Verdict fields wait for the length check
  reg          valid_s11;
  reg [   1:0] action_s11;
  reg          unknown_s11;
  reg          bad_hdr_s11;
  reg [   1:0] link_s11;
  reg [OW-1:0] out_s11;
  reg          valid_s12;
  reg [   1:0] action_s12;
  reg          unknown_s12;
  reg          bad_hdr_s12;
  reg [   1:0] link_s12;
  reg [OW-1:0] out_s12;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s11   <= 1'b0;
      action_s11  <= ACT_DROP;
      unknown_s11 <= 1'b0;
      bad_hdr_s11 <= 1'b0;
      valid_s12   <= 1'b0;
      action_s12  <= ACT_DROP;
      unknown_s12 <= 1'b0;
      bad_hdr_s12 <= 1'b0;
    end else begin
      valid_s11   <= valid_s10;
      action_s11  <= action_s10;
      unknown_s11 <= unknown_s10;
      bad_hdr_s11 <= bad_hdr_s10;
      valid_s12   <= valid_s11;
      action_s12  <= action_s11;
      unknown_s12 <= unknown_s11;
      bad_hdr_s12 <= bad_hdr_s11;
    end
  end

  always @(posedge clk) begin
    link_s11 <= link_s10;
    out_s11  <= out_s10;
    link_s12 <= link_s11;
    out_s12  <= out_s11;
  end

  wire len_bad;

  cj_prs_len u_len (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_tbl_we    (reg_tbl_we),
      .reg_tbl_link  (reg_tbl_link),
      .reg_tbl_addr  (reg_tbl_addr),
      .reg_tbl_wdata (reg_tbl_wdata),
      .reg_tbl_bank  (reg_tbl_bank),
      .prs_clr_busy  (prs_clr_busy),
      .prs_clr_addr  (prs_clr_addr[7:0]),
      .chk_valid     (len_chk_s10),
      .chk_link      (link_s10),
      .chk_bank      (bank_s10),
      .chk_flow      (out_s10[OW-1-:6]),
      .chk_seg       (out_s10[OW-35-:8]),
      .chk_nbf_m1    (nbf_m1_s10),
      .chk_pay_len_s2(out_s12[12:2]),
      .len_bad       (len_bad)
  );

  // STAGE 13: verdict
  reg          valid_q;
  reg [   1:0] action_q;
  reg          unknown_q;
  reg          bad_hdr_q;
  reg [   1:0] link_q;
  reg [OW-1:0] out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= 1'b0;
      action_q  <= ACT_DROP;
      unknown_q <= 1'b0;
      bad_hdr_q <= 1'b0;
    end else begin
      valid_q   <= valid_s12;
      action_q  <= len_bad ? ACT_DROP : action_s12;
      unknown_q <= unknown_s12;
      bad_hdr_q <= bad_hdr_s12 || len_bad;
    end
  end

  always @(posedge clk) begin
    if (valid_s12) begin
      link_q <= link_s12;
      out_q  <= out_s12;
    end
  end

  assign cls_valid      = valid_q;
  assign cls_action     = action_q;
  assign cls_link       = link_q;
  assign cls_flow       = out_q[OW-1-:6];
  assign cls_pos        = out_q[OW-7-:28];
  assign cls_seg        = out_q[OW-35-:8];
  assign cls_seq        = out_q[OW-43-:31];
  assign cls_ts         = out_q[OW-74];
  assign cls_end        = out_q[OW-75];
  assign cls_abort      = out_q[OW-76];
  assign cls_last_bits  = out_q[OW-77-:3];
  assign cls_pay_len    = out_q[12:2];
  assign cls_shift      = out_q[1];
  assign cls_align      = out_q[0];
  assign cls_ev_unknown = unknown_q;
  assign cls_ev_bad_hdr = bad_hdr_q;

endmodule
