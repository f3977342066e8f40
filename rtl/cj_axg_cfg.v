// Container table, stuffing masks and their table-bus port for the gather

module cj_axg_cfg #(
    parameter LINK  = 0,
    parameter AXC_N = 32  // containers per link, a power of two
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                reg_tbl_we,
    input  wire                reg_tbl_re,
    input  wire [         1:0] reg_tbl_link,
    input  wire [        11:0] reg_tbl_addr,
    input  wire [        31:0] reg_tbl_wdata,
    input  wire                reg_tbl_bank,
    output wire [        31:0] axg_tbl_rdata,
    input  wire                axg_mask_re,
    input  wire [         8:0] axg_mask_raddr,
    output wire [        31:0] axg_mask_rdata,
    output wire                axg_mask_busy,
    output wire [ 2*AXC_N-1:0] axg_cfg_en,
    output wire [ 2*AXC_N-1:0] axg_cfg_m3,
    output wire [24*AXC_N-1:0] axg_cfg_first,
    output wire [24*AXC_N-1:0] axg_cfg_nc,
    output wire [26*AXC_N-1:0] axg_cfg_end,
    output wire [16*AXC_N-1:0] axg_cfg_phase,
    output wire [30*AXC_N-1:0] axg_cfg_kmask,
    output wire [58*AXC_N-1:0] axg_cfg_dinit,
    output wire [12*AXC_N-1:0] axg_cfg_sample,
    output wire [   AXC_N-1:0] axg_cfg_same
);

  // The shared include files define constants this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRIES = 2 * AXC_N;
  localparam AXC_W = $clog2(AXC_N);
  localparam [11:0] AXC_WBASE = {CJ_L_AXC[13:2]};
  localparam [11:0] MASK_WBASE = {CJ_L_MASK[13:2]};
  localparam DINIT_W = CJ_M1_DIST_W;
  localparam BLK_W = CJ_M1_BLK_W;

  // TABLE BUS INPUT STAGE
  wire        tbl_we_q;
  wire        tbl_re_q;
  wire [11:0] tbl_addr_q;
  wire [31:0] tbl_wdata_q;
  wire        tbl_bank_q;

  cj_tbl_in #(
      .LINK(LINK)
  ) u_tbl_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_tbl_we   (reg_tbl_we),
      .reg_tbl_re   (reg_tbl_re),
      .reg_tbl_link (reg_tbl_link),
      .reg_tbl_addr (reg_tbl_addr),
      .reg_tbl_wdata(reg_tbl_wdata),
      .reg_tbl_bank (reg_tbl_bank),
      .tbl_we_q     (tbl_we_q),
      .tbl_re_q     (tbl_re_q),
      /* verilator lint_off PINCONNECTEMPTY */
      .tbl_link_q   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .tbl_addr_q   (tbl_addr_q),
      .tbl_wdata_q  (tbl_wdata_q),
      .tbl_bank_q   (tbl_bank_q)
  );

  // ADDRESS DECODE
  wire axg_cont_ok = ({1'b0, tbl_addr_q[6:2]} < AXC_N[5:0]);
  wire axg_axc_hit = (tbl_addr_q[11:7] == AXC_WBASE[11:7]) && axg_cont_ok;
  wire axg_mask_hit = (tbl_addr_q[11:8] == MASK_WBASE[11:8]);
  wire [AXC_W:0] axg_wentry = {tbl_bank_q, tbl_addr_q[AXC_W+1:2]};
  wire [1:0] axg_wword = tbl_addr_q[1:0];

  // CONTAINER FIELDS
  // Kept in flops because the gather reads the fields of every container at once
  reg [ENTRIES-1:0] axg_en;
  reg [ENTRIES-1:0] axg_m3;
  reg [11:0] axg_first[0:ENTRIES-1];
  reg [11:0] axg_nc[0:ENTRIES-1];
  reg [7:0] axg_phase[0:ENTRIES-1];
  reg [3:0] axg_klog2[0:ENTRIES-1];
  reg [11:0] axg_nst[0:ENTRIES-1];
  reg [5:0] axg_sample[0:ENTRIES-1];
  reg [12:0] axg_end[0:ENTRIES-1];
  reg [DINIT_W-1:0] axg_dinit[0:ENTRIES-1];

  reg axg_recalc_s1;
  reg [AXC_W:0] axg_recalc_e_s1;

  integer i;
  integer ir;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_en <= {ENTRIES{1'b0}};
      axg_m3 <= {ENTRIES{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        axg_first[i]  <= 12'd0;
        axg_nc[i]     <= 12'd0;
        axg_phase[i]  <= 8'd0;
        axg_klog2[i]  <= 4'd0;
        axg_nst[i]    <= 12'd0;
        axg_sample[i] <= 6'd0;
      end
    end else if (tbl_we_q && axg_axc_hit) begin
      case (axg_wword)
        2'd0: begin
          axg_en[axg_wentry]    <= tbl_wdata_q[CJ_AX_EN];
          axg_m3[axg_wentry]    <= tbl_wdata_q[CJ_AX_METHOD3];
          axg_first[axg_wentry] <= tbl_wdata_q[CJ_AX_FIRST_LSB+:12];
        end
        2'd1: begin
          axg_nc[axg_wentry]    <= tbl_wdata_q[CJ_AX_NC_LSB+:12];
          axg_phase[axg_wentry] <= tbl_wdata_q[CJ_AX_PHASE_LSB+:8];
        end
        2'd2: begin
          axg_klog2[axg_wentry] <= tbl_wdata_q[CJ_AX_KLOG2_LSB+:4];
          axg_nst[axg_wentry]   <= tbl_wdata_q[CJ_AX_NST_LSB+:12];
        end
        default: begin
          axg_sample[axg_wentry] <= tbl_wdata_q[CJ_AX_SAMPLE_LSB+:6];
        end
      endcase
    end
  end

  // DERIVED FIELDS
  // End bit and the method 1 stuffing start are refreshed the cycle after a
  // write, so they lag the table by one cycle. Lookups use the active bank
  // only and writes go to the pending one, so no lookup sees the lag.
  wire [AXC_W:0] axg_re_entry = axg_recalc_e_s1;
  wire [3:0] axg_re_k = axg_klog2[axg_re_entry];
  wire [DINIT_W-1:0] axg_re_ncw = {{(DINIT_W - 12) {1'b0}}, axg_nc[axg_re_entry]};
  wire [DINIT_W-1:0] axg_re_nstw = {{(DINIT_W - 12) {1'b0}}, axg_nst[axg_re_entry]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_recalc_s1   <= 1'b0;
      axg_recalc_e_s1 <= {(AXC_W + 1) {1'b0}};
    end else begin
      axg_recalc_s1   <= tbl_we_q && axg_axc_hit;
      axg_recalc_e_s1 <= axg_wentry;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ir = 0; ir < ENTRIES; ir = ir + 1) begin
        axg_end[ir]   <= 13'd0;
        axg_dinit[ir] <= {DINIT_W{1'b0}};
      end
    end else if (axg_recalc_s1) begin
      axg_end[axg_re_entry]   <= {1'b0, axg_first[axg_re_entry]} + {1'b0, axg_nc[axg_re_entry]};
      axg_dinit[axg_re_entry] <= axg_re_nstw + axg_re_ncw - (axg_re_ncw << axg_re_k);
    end
  end

  // FLAT VIEWS
  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_flat
      assign axg_cfg_first[12*g+:12]           = axg_first[g];
      assign axg_cfg_nc[12*g+:12]              = axg_nc[g];
      assign axg_cfg_end[13*g+:13]             = axg_end[g];
      assign axg_cfg_phase[8*g+:8]             = axg_phase[g];
      assign axg_cfg_kmask[BLK_W*g+:BLK_W]     = ~({BLK_W{1'b1}} << axg_klog2[g]);
      assign axg_cfg_dinit[DINIT_W*g+:DINIT_W] = axg_dinit[g];
      assign axg_cfg_sample[6*g+:6]            = axg_sample[g];
    end
  endgenerate

  assign axg_cfg_en = axg_en;
  assign axg_cfg_m3 = axg_m3;

  // KEPT CONTAINERS
  // A container whose enable, method, N_c, phase and method 1 block are equal
  // in both banks keeps its grid and block state at a bank change. First bit,
  // sample bits and mask are left out, because each basic frame takes them
  // from its own bank. The compare is registered so that the restart only
  // reads a flop, and it lags a table write by one cycle.
  reg [AXC_N-1:0] axg_same;
  reg [AXC_N-1:0] axg_same_now;

  integer is;

  always @(*) begin
    for (is = 0; is < AXC_N; is = is + 1) begin
      axg_same_now[is] = (axg_en[is] == axg_en[is+AXC_N]) && (axg_m3[is] == axg_m3[is+AXC_N]) &&
          (axg_nc[is] == axg_nc[is+AXC_N]) && (axg_phase[is] == axg_phase[is+AXC_N]) &&
          (axg_klog2[is] == axg_klog2[is+AXC_N]) && (axg_nst[is] == axg_nst[is+AXC_N]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_same <= {AXC_N{1'b0}};
    end else begin
      axg_same <= axg_same_now;
    end
  end

  assign axg_cfg_same = axg_same;

  // MASK CLEARING SWEEP
  // Zeroes both mask banks after reset. The register unit refuses table
  // accesses for longer than the sweep, and the cutter is held through the
  // busy flag until it ends, so no mask is read before it is cleared.
  reg  [9:0] axg_clr_cnt;
  wire       axg_clr_busy = !axg_clr_cnt[9];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_clr_cnt <= 10'd0;
    end else if (axg_clr_busy) begin
      axg_clr_cnt <= axg_clr_cnt + 10'd1;
    end
  end

  // STUFFING MASKS
  // A table read takes the RAM read port, and the cutter holds its lookup
  // for that cycle.
  wire        axg_mask_tbl_re = tbl_re_q && axg_mask_hit;
  wire        axg_mask_we = axg_clr_busy || (tbl_we_q && axg_mask_hit);
  wire [ 8:0] axg_mask_waddr = axg_clr_busy ? axg_clr_cnt[8:0] : {tbl_bank_q, tbl_addr_q[7:0]};
  wire [31:0] axg_mask_wdata = axg_clr_busy ? 32'd0 : tbl_wdata_q;
  wire [ 8:0] axg_mask_ra = axg_mask_tbl_re ? {tbl_bank_q, tbl_addr_q[7:0]} : axg_mask_raddr;

  cj_ram_dp #(
      .DW(32),
      .AW(9)
  ) u_mask (
      .clk  (clk),
      .wen  (axg_mask_we),
      .waddr(axg_mask_waddr),
      .wdata(axg_mask_wdata),
      .ren  (axg_mask_tbl_re || axg_mask_re),
      .raddr(axg_mask_ra),
      .rdata(axg_mask_rdata)
  );

  assign axg_mask_busy = axg_mask_tbl_re || axg_clr_busy;

  // READBACK
  wire [AXC_W:0] axg_rentry = {tbl_bank_q, tbl_addr_q[AXC_W+1:2]};
  reg [31:0] axg_rword;

  always @(*) begin
    axg_rword = 32'd0;
    case (tbl_addr_q[1:0])
      2'd0: begin
        axg_rword[CJ_AX_EN]            = axg_en[axg_rentry];
        axg_rword[CJ_AX_METHOD3]       = axg_m3[axg_rentry];
        axg_rword[CJ_AX_FIRST_LSB+:12] = axg_first[axg_rentry];
      end
      2'd1: begin
        axg_rword[CJ_AX_NC_LSB+:12]   = axg_nc[axg_rentry];
        axg_rword[CJ_AX_PHASE_LSB+:8] = axg_phase[axg_rentry];
      end
      2'd2: begin
        axg_rword[CJ_AX_KLOG2_LSB+:4] = axg_klog2[axg_rentry];
        axg_rword[CJ_AX_NST_LSB+:12]  = axg_nst[axg_rentry];
      end
      default: begin
        axg_rword[CJ_AX_SAMPLE_LSB+:6] = axg_sample[axg_rentry];
      end
    endcase
  end

  reg        axg_rd_mask_s2;
  reg [31:0] axg_rd_word_s2;
  reg [31:0] axg_rd_data_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axg_rd_mask_s2 <= 1'b0;
      axg_rd_word_s2 <= 32'd0;
      axg_rd_data_s3 <= 32'd0;
    end else begin
      axg_rd_mask_s2 <= axg_mask_tbl_re;
      axg_rd_word_s2 <= (tbl_re_q && axg_axc_hit) ? axg_rword : 32'd0;
      axg_rd_data_s3 <= axg_rd_mask_s2 ? axg_mask_rdata : axg_rd_word_s2;
    end
  end

  assign axg_tbl_rdata = axg_rd_data_s3;

endmodule
