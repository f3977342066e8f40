// Shared per-flow sequence state of both parsers and the flow event queue

module cj_prs_flow (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] dsp_fl_valid,
    output wire [ 1:0] flw_fl_ready,
    input  wire [15:0] dsp_fl_gflow,
    input  wire [61:0] dsp_fl_seq,
    input  wire [ 1:0] dsp_fl_ts,
    input  wire [ 1:0] dsp_fl_align,
    output wire        prs_fev_valid,
    output wire [ 7:0] prs_fev_flow,
    output wire [ 3:0] prs_fev_code,
    input  wire        reg_prs_fev_ready
);

  // Shared constant file, most of its names are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [30:0] SEQ_ONE = 31'd1;
  localparam EQ_AW = 3;  // event record queue of 8
  localparam [EQ_AW:0] EQ_DEPTH = 4'd8;
  localparam [EQ_AW:0] EQ_LIMIT = EQ_DEPTH - 4'd2;  // two requests in flight

  // REQUEST ARBITER, round robin per packet
  reg            rr_last;  // parser granted last
  reg  [EQ_AW:0] eq_count;
  wire           eq_room = (eq_count < EQ_LIMIT);
  wire           pick1 = dsp_fl_valid[1] && (!dsp_fl_valid[0] || !rr_last);
  wire           grant = eq_room && (dsp_fl_valid != 2'b00);
  wire [    1:0] grant_vec = {grant && pick1, grant && !pick1};

  assign flw_fl_ready = grant_vec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_last <= 1'b0;
    end else if (grant) begin
      rr_last <= pick1;
    end
  end

  wire [ 7:0] req_gflow = pick1 ? dsp_fl_gflow[15:8] : dsp_fl_gflow[7:0];
  wire [30:0] req_seq = pick1 ? dsp_fl_seq[61:31] : dsp_fl_seq[30:0];
  wire        req_ts = pick1 ? dsp_fl_ts[1] : dsp_fl_ts[0];
  wire        req_align = pick1 ? dsp_fl_align[1] : dsp_fl_align[0];

  // STAGE 1: highest sequence number read
  reg         valid_s1;
  reg  [ 7:0] gflow_s1;
  reg  [30:0] seq_s1;
  reg         ts_s1;
  reg         align_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= grant;
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      gflow_s1 <= req_gflow;
      seq_s1   <= req_seq;
      ts_s1    <= req_ts;
      align_s1 <= req_align;
    end
  end

  wire [         30:0] ram_high;
  reg                  wen_s2;
  reg  [          7:0] gflow_s2;
  reg  [         30:0] high_s2;
  reg                  wen_s3;
  reg  [          7:0] gflow_s3;
  reg  [         30:0] high_s3;
  reg  [CJ_GFLOWS-1:0] seen;

  cj_ram_dp #(
      .DW(31),
      .AW(8)
  ) u_high (
      .clk  (clk),
      .wen  (wen_s2),
      .waddr(gflow_s2),
      .wdata(high_s2),
      .ren  (grant),
      .raddr(req_gflow),
      .rdata(ram_high)
  );

  // Bypass the two writes the RAM read has not seen yet
  wire        fwd2 = wen_s2 && (gflow_s2 == gflow_s1);
  wire        fwd3 = wen_s3 && (gflow_s3 == gflow_s1);
  wire [30:0] high_c = fwd2 ? high_s2 : (fwd3 ? high_s3 : ram_high);
  wire        seen_c = fwd2 || seen[gflow_s1];
  wire [30:0] ahead_c = seq_s1 - high_c;
  wire        later_c = !ahead_c[30] && (ahead_c != 31'd0);
  wire        gap_c = later_c && (ahead_c != SEQ_ONE);
  wire        upd_c = valid_s1 && !ts_s1 && (!seen_c || later_c);

  // STAGE 2: write back and event record
  reg         valid_s2;
  reg         gap_s2;
  reg         ooo_s2;
  reg         align_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      wen_s2   <= 1'b0;
      wen_s3   <= 1'b0;
      gap_s2   <= 1'b0;
      ooo_s2   <= 1'b0;
      align_s2 <= 1'b0;
      seen     <= {CJ_GFLOWS{1'b0}};
    end else begin
      valid_s2 <= valid_s1;
      wen_s2   <= upd_c;
      wen_s3   <= wen_s2;
      gap_s2   <= valid_s1 && !ts_s1 && seen_c && gap_c;
      ooo_s2   <= valid_s1 && !ts_s1 && seen_c && !later_c;
      align_s2 <= valid_s1 && align_s1;
      if (wen_s2) begin
        seen[gflow_s2] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    gflow_s2 <= gflow_s1;
    high_s2  <= upd_c ? seq_s1 : high_c;
    gflow_s3 <= gflow_s2;
    high_s3  <= high_s2;
  end

  // EVENT RECORD QUEUE: flow, gap, out of order, align
  reg  [     10:0] eq_mem [0:(1<<EQ_AW)-1];
  reg  [EQ_AW-1:0] eq_wr;
  reg  [EQ_AW-1:0] eq_rd;
  wire             eq_pop;

  always @(posedge clk) begin
    if (valid_s2) begin
      eq_mem[eq_wr] <= {gflow_s2, gap_s2, ooo_s2, align_s2};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_wr    <= {EQ_AW{1'b0}};
      eq_rd    <= {EQ_AW{1'b0}};
      eq_count <= {(EQ_AW + 1) {1'b0}};
    end else begin
      eq_wr    <= eq_wr + {{(EQ_AW - 1) {1'b0}}, valid_s2};
      eq_rd    <= eq_rd + {{(EQ_AW - 1) {1'b0}}, eq_pop};
      eq_count <= eq_count + {{EQ_AW{1'b0}}, valid_s2} - {{EQ_AW{1'b0}}, eq_pop};
    end
  end

  // Serialize a record into RX_PKTS, then SEQ_GAP or OOO, then ALIGN
  wire [10:0] eq_head = eq_mem[eq_rd];
  reg  [ 1:0] ev_done;  // sent: bit 0 packet count, bit 1 sequence event
  wire        ev_valid = (eq_count != {(EQ_AW + 1) {1'b0}});
  wire        seq_ev = eq_head[2] || eq_head[1];
  reg  [ 3:0] ev_code;
  reg         ev_final;
  always @(*) begin
    if (!ev_done[0]) begin
      ev_code  = CJ_FEV_RX_PKTS;
      ev_final = !seq_ev && !eq_head[0];
    end else if (!ev_done[1] && seq_ev) begin
      ev_code  = eq_head[2] ? CJ_FEV_SEQ_GAP : CJ_FEV_OOO;
      ev_final = !eq_head[0];
    end else begin
      ev_code  = CJ_FEV_ALIGN;
      ev_final = 1'b1;
    end
  end

  wire ev_take = ev_valid && reg_prs_fev_ready;
  assign eq_pop = ev_take && ev_final;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_done <= 2'b00;
    end else if (eq_pop) begin
      ev_done <= 2'b00;
    end else if (ev_take) begin
      ev_done <= ev_done[0] ? 2'b11 : 2'b01;
    end
  end

  assign prs_fev_valid = ev_valid;
  assign prs_fev_flow  = eq_head[10:3];
  assign prs_fev_code  = ev_code;

endmodule
