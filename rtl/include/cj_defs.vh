// Block-wide constants of Cheongju-RoE

// SIZES
localparam CJ_LINKS = 4;
localparam CJ_PORTS = 2;
localparam CJ_LINK_W = 2;
localparam CJ_FLOWS = 36;  // flows per link
localparam CJ_FLOW_W = 6;  // local flow index
localparam CJ_GFLOWS = 144;  // flows of the block
localparam CJ_GFLOW_W = 8;  // global flow index, link*36 + flow
localparam CJ_AXC_N = 32;  // containers per link
localparam CJ_AXC_W = 5;
localparam CJ_M1_BLK_W = 15;  // method 1 basic frame index in a block of up to 2^15
localparam CJ_M1_DIST_W = 29;  // method 1 stuffing distance, signed, down to -(4095 << 15)

// LOCAL FLOW INDICES
localparam CJ_FLOW_VSD = 6'd32;
localparam CJ_FLOW_CTRL = 6'd33;
localparam CJ_FLOW_SCM = 6'd34;
localparam CJ_FLOW_FCM = 6'd35;

// FRAMER STREAM
localparam CJ_BEAT_W = 64;
localparam CJ_BEAT_BYTES = 8;
localparam CJ_LANE_W = 3;
localparam CJ_BCNT_W = 4;  // byte count 0..8
localparam CJ_OFF_W = 9;  // byte offset in a basic frame, 0..319
localparam CJ_CWB_W = 5;  // control word byte index Y, 0..19
localparam CJ_CWB_MAX = 20;  // T/8 at T = 160
localparam CJ_IQBIT_W = 12;  // bit index in the IQ area, 0..2399
localparam CJ_IQBITS_MAX = 2400;

// POSITIONS
localparam CJ_BFN_W = 12;
localparam CJ_HFN_W = 8;
localparam CJ_X_W = 8;
localparam CJ_HFN_MOD = 150;
localparam CJ_BFN_MOD = 4096;
localparam CJ_POS_W = 28;  // linear position p
localparam [27:0] CJ_POS_MOD = 28'd157286400;  // 4096 * 150 * 256
localparam [27:0] CJ_POS_HALF = 28'd78643200;
localparam CJ_HF_W = 20;  // linear hyperframe BFN*150 + HFN
localparam [19:0] CJ_HF_MOD = 20'd614400;
localparam [19:0] CJ_HF_HALF = 20'd307200;

// SUBCHANNEL MAP ENTRY
localparam CJ_MAP_W = 14;
localparam CJ_MAP_CLASS_LSB = 0;  // [3:0]
localparam CJ_MAP_YFIRST_LSB = 4;  // [8:4]
localparam CJ_MAP_YLAST_LSB = 9;  // [13:9]
localparam CJ_CLASS_W = 4;
localparam [3:0] CJ_CLS_NONE = 4'd0;
localparam [3:0] CJ_CLS_SYNC = 4'd1;
localparam [3:0] CJ_CLS_HFN = 4'd2;
localparam [3:0] CJ_CLS_BFN_LO = 4'd3;
localparam [3:0] CJ_CLS_BFN_HI = 4'd4;
localparam [3:0] CJ_CLS_SCM = 4'd5;
localparam [3:0] CJ_CLS_FCM = 4'd6;
localparam [3:0] CJ_CLS_VSD = 4'd7;
localparam [3:0] CJ_CLS_CTRL = 4'd8;

// ETHERNET AND ROE FRAME
localparam CJ_ETH_HDR_BYTES = 14;
localparam CJ_ROE_HDR_BYTES = 10;  // common header with extended space
localparam CJ_AXC_PAY_OFF = 24;  // first AxC payload byte in the frame
localparam CJ_CTL_PAY_OFF = 25;  // first control payload byte, after subtype
localparam CJ_MIN_FRAME = 60;  // without FCS
localparam CJ_FCS_BYTES = 4;
localparam CJ_LEN_W = 11;  // frame length in bytes without FCS
localparam CJ_MAX_FRAME = 1526;  // 25 + 1500 rounded up to keep the pad rule
localparam CJ_SEQ_W = 31;
localparam [5:0] CJ_PT_CTRL = 6'h00;
localparam [7:0] CJ_SUB_SCM = 8'h10;
localparam [7:0] CJ_SUB_VSD = 8'h11;
localparam [7:0] CJ_SUB_CTRL = 8'h12;

// Extended header word (RoE bytes 6..9), bit 31 is the MSB of byte 6
localparam CJ_EXT_HFN_LSB = 24;  // [31:24] HFN of the first basic frame or hyperframe
localparam CJ_EXT_OFF_LSB = 16;  // [23:16] X of the first basic frame, or segment index
localparam CJ_EXT_FSEG_BIT = 16;  // slow C&M first segment of a frame
localparam CJ_EXT_ABORT_BIT = 15;
localparam CJ_EXT_LBITS_LSB = 12;  // [14:12] valid bits of the last byte, 0 means 8
localparam CJ_EXT_PAD_LSB = 0;  // [5:0] pad bytes

// TX PACKET BUFFER
localparam CJ_PAGE_W = 8;  // 256 pages of 256 bytes
localparam CJ_PAGES = 256;
localparam CJ_PWORD_W = 4;  // 16 words of 128 bits in a page
localparam CJ_TXB_AW = 12;
localparam CJ_TXB_DW = 128;
localparam CJ_FRAME_PAGES = 6;

// PLAYOUT BUFFER
localparam CJ_POB_AW = 13;  // 8192 words of 64 bits, two banks by word address
localparam CJ_POB_BIT_W = 19;  // bit address in 64 KB
localparam CJ_WIN_W = 11;  // window D, 1..1024 basic frames

// FRAME BUILDER
localparam CJ_BLD_SLOT_W = 2;  // four frame slots

// CONFIGURATION BUS
localparam CJ_CFG_AW = 16;  // byte address bits [15:0] inside a window
localparam CJ_CFG_RD_LAT = 3;  // table read data valid this many cycles after the strobe
localparam CJ_LCFG_W = 1024;  // per-link scalar configuration vector

// LINK EVENTS, one counter each
localparam CJ_LEV_N = 24;
localparam CJ_LEV_TRK_RESYNC = 0;
localparam CJ_LEV_TRK_HFN_ERR = 1;
localparam CJ_LEV_TRK_BFN_ERR = 2;
localparam CJ_LEV_HDI_FRAMES = 3;
localparam CJ_LEV_HDI_CRC = 4;
localparam CJ_LEV_HDI_ABORT = 5;
localparam CJ_LEV_HDI_LONG = 6;
localparam CJ_LEV_FCI_FRAMES = 7;
localparam CJ_LEV_FCI_ERROR = 8;
localparam CJ_LEV_FCI_POLICE = 9;
localparam CJ_LEV_PKT_NOPAGE = 10;
localparam CJ_LEV_PKT_CAP = 11;
localparam CJ_LEV_PKT_SHED = 12;
localparam CJ_LEV_FCO_FRAMES = 13;
localparam CJ_LEV_FCO_CRC = 14;
localparam CJ_LEV_FCO_POLICE = 15;
localparam CJ_LEV_FCO_OVERFLOW = 16;
localparam CJ_LEV_HDO_FRAMES = 17;
localparam CJ_LEV_HDO_REASM = 18;
localparam CJ_LEV_HDO_DUP = 19;
localparam CJ_LEV_BLD_UNDERRUN = 20;
localparam CJ_LEV_BLD_HF = 21;
localparam CJ_LEV_TRK_HF = 22;
localparam CJ_LEV_CMT_REFUSED = 23;

// PER-FLOW EVENTS, one counter each in the flow counter RAM
localparam CJ_FEV_W = 4;
localparam CJ_FEV_N = 16;
localparam [3:0] CJ_FEV_TX_PKTS = 4'd0;
localparam [3:0] CJ_FEV_TX_DROP = 4'd1;
localparam [3:0] CJ_FEV_RX_PKTS = 4'd2;
localparam [3:0] CJ_FEV_SEQ_GAP = 4'd3;
localparam [3:0] CJ_FEV_OOO = 4'd4;
localparam [3:0] CJ_FEV_DUP = 4'd5;
localparam [3:0] CJ_FEV_LATE = 4'd6;
localparam [3:0] CJ_FEV_EARLY = 4'd7;
localparam [3:0] CJ_FEV_LOST = 4'd8;
localparam [3:0] CJ_FEV_ALIGN = 4'd9;
localparam CJ_FEV_AMOUNT_W = 8;  // merged LOST count of one playout event

// PORT EVENTS, one counter each; byte counters take the frame length
localparam CJ_PEV_N = 12;
localparam CJ_PEV_RX_FRAMES = 0;
localparam CJ_PEV_RX_BYTES = 1;
localparam CJ_PEV_RX_CRC = 2;
localparam CJ_PEV_RX_MAC_ERR = 3;
localparam CJ_PEV_RX_UNKNOWN = 4;
localparam CJ_PEV_RX_OVERFLOW = 5;
localparam CJ_PEV_RX_BAD_HDR = 6;
localparam CJ_PEV_TX_FRAMES = 7;
localparam CJ_PEV_TX_BYTES = 8;
localparam CJ_PEV_TX_ABORT = 9;
localparam CJ_PEV_FAILOVER = 10;
localparam CJ_PEV_TX_HELD = 11;
