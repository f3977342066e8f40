// Copy of the VSD and Ctrl_AxC flow table words used by the playout buffer

module cj_pob_ctab (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        tbl_we,     // registered bus of this link
    input  wire [11:0] tbl_addr,
    input  wire [31:0] tbl_wdata,
    input  wire        tbl_bank,
    output reg  [ 3:0] ct_en,      // entry {bank, flow - 32}
    output reg  [63:0] ct_ring,
    output reg  [31:0] ct_khf,
    output reg  [43:0] ct_seg,
    output reg  [51:0] ct_vbytes,
    output reg  [31:0] ct_ring_hf
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [11:0] TBL_CTL_W = CJ_L_FLOW[13:2] + {3'd0, CJ_FLOW_VSD, 3'd0};
  localparam [2:0] WORD_EN = 3'd0;
  localparam [2:0] WORD_RING = 3'd4;
  localparam [2:0] WORD_KHF = 3'd5;
  localparam [2:0] WORD_V = 3'd6;

  // DECODE
  wire [11:0] tbl_off = tbl_addr - TBL_CTL_W;
  wire        tbl_hit = tbl_we && tbl_addr >= TBL_CTL_W && tbl_off < 12'd16;
  wire [ 1:0] tbl_ent = {tbl_bank, tbl_off[3]};
  wire [ 2:0] tbl_word = tbl_off[2:0];

  // ENTRIES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_en      <= 4'd0;
      ct_ring    <= 64'd0;
      ct_khf     <= 32'd0;
      ct_seg     <= 44'd0;
      ct_vbytes  <= 52'd0;
      ct_ring_hf <= 32'd0;
    end else if (tbl_hit) begin
      case (tbl_word)
        WORD_EN: begin
          ct_en[tbl_ent] <= tbl_wdata[CJ_FL_EN];
        end
        WORD_RING: begin
          ct_ring[16*tbl_ent+:16] <= tbl_wdata[CJ_FL_RING_LSB+:16];
        end
        WORD_KHF: begin
          ct_khf[8*tbl_ent+:8]   <= tbl_wdata[CJ_FL_KHF_LSB+:8];
          ct_seg[11*tbl_ent+:11] <= tbl_wdata[CJ_FL_SEG_LSB+:11];
        end
        WORD_V: begin
          ct_vbytes[13*tbl_ent+:13] <= tbl_wdata[CJ_FL_VBYTES_LSB+:13];
          ct_ring_hf[8*tbl_ent+:8]  <= tbl_wdata[CJ_FL_RING_HF_LSB+:8];
        end
        default: begin
        end
      endcase
    end
  end

endmodule
