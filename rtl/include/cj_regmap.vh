// APB register map of Cheongju-RoE, byte addresses

// ADDRESS WINDOWS
localparam [17:0] CJ_A_GLOBAL      = 18'h00000;   // global registers
localparam [17:0] CJ_A_PORT_CNT    = 18'h00100;   // port counters, 0x40 per port
localparam [17:0] CJ_A_LINK0       = 18'h10000;   // link L at CJ_A_LINK0 + L * CJ_A_LINK_STRIDE
localparam [17:0] CJ_A_LINK_STRIDE = 18'h04000;

// GLOBAL REGISTERS
localparam [11:0] CJ_R_ID          = 12'h000;     // RO
localparam [11:0] CJ_R_VERSION     = 12'h004;     // RO
localparam [11:0] CJ_R_SCRATCH     = 12'h008;     // RW
localparam [11:0] CJ_R_GSTATUS     = 12'h00C;     // RO
localparam [11:0] CJ_R_IRQ_STATUS  = 12'h010;     // W1C
localparam [11:0] CJ_R_IRQ_ENABLE  = 12'h014;     // RW
localparam [11:0] CJ_R_PORT_CTRL   = 12'h040;     // RW, first word of the global configuration vector
localparam [11:0] CJ_R_PORT_STALL  = 12'h044;
localparam [11:0] CJ_R_PORT0_RATE  = 12'h048;
localparam [11:0] CJ_R_PORT1_RATE  = 12'h04C;
localparam [11:0] CJ_R_SHED        = 12'h050;
localparam [11:0] CJ_R_BF_CYCLES   = 12'h054;
localparam [11:0] CJ_R_REORDER     = 12'h058;
localparam [11:0] CJ_R_GUARD       = 12'h05C;
localparam [11:0] CJ_R_PORT_STATUS = 12'h060;     // RO

localparam [31:0] CJ_ID_VALUE      = 32'h434A_5245;
localparam [31:0] CJ_VERSION_VALUE = 32'h0001_0000;

// Global configuration vector, word i is register CJ_R_PORT_CTRL + 4 * i
localparam CJ_GCFG_W               = 256;
localparam CJ_G_PORT_EN_LSB        = 0;           // [1:0] port enable
localparam CJ_G_PORT_RESTORE_LSB   = 2;           // [3:2] write 1 to restore a failed port, self-clearing
localparam CJ_G_STALL_LSB          = 32;          // [23:0] tready stall limit inside a frame, cycles
localparam CJ_G_PORT0_RATE_LSB     = 64;          // [15:0] wire cycles per 8 bytes, 8.8 fixed point
localparam CJ_G_PORT1_RATE_LSB     = 96;
localparam CJ_G_SHED0_LSB          = 128;         // [3:0] links shed when port 0 fails
localparam CJ_G_SHED1_LSB          = 132;         // [7:4] links shed when port 1 fails
localparam CJ_G_BF_CYCLES_LSB      = 160;         // [15:0] core cycles per basic frame, 8.8 fixed point
localparam CJ_G_REORDER_LSB        = 192;         // [23:0] slow C&M reorder wait, cycles
localparam CJ_G_GUARD_LSB          = 224;         // [7:0] allowed AxC wait of the guard band, cycles

// IRQ_STATUS bits
localparam CJ_IRQ_LINK_ERR_LSB     = 0;           // [3:0] a link error counter moved
localparam CJ_IRQ_COMMIT_REF_LSB   = 4;           // [7:4] a commit was refused
localparam CJ_IRQ_COMMIT_DONE_LSB  = 8;           // [11:8] a commit completed
localparam CJ_IRQ_PORT_ERR_LSB     = 12;          // [13:12] a port error counter moved
localparam CJ_IRQ_FAILOVER_LSB     = 14;          // [15:14] a port failed
localparam CJ_IRQ_FLOW_ERR_LSB     = 16;          // [19:16] a flow error counter of the link moved
localparam CJ_IRQ_W                = 20;

// GSTATUS and PORT_STATUS fields
localparam CJ_GS_RUN_LSB           = 0;           // [3:0] link egress running
localparam CJ_GS_FAILED_LSB        = 4;           // [5:4] port failed
localparam CJ_PS_FAILED_LSB        = 0;           // [1:0] port failed
localparam CJ_PS_LINK_PORT_LSB     = 4;           // [7:4] port carrying each link

// LINK WINDOW, offsets
localparam [13:0] CJ_L_SCALAR      = 14'h0000;    // 32 configuration words, pending bank
localparam [13:0] CJ_L_COMMIT      = 14'h0080;    // WO, activation label and go
localparam [13:0] CJ_L_STATUS      = 14'h0084;    // RO
localparam [13:0] CJ_L_TOD_NS      = 14'h0088;    // RO, ToD captured at the last ingress hyperframe start
localparam [13:0] CJ_L_TOD_S       = 14'h008C;    // RO
localparam [13:0] CJ_L_TOD_HF      = 14'h0090;    // RO, its hyperframe label
localparam [13:0] CJ_L_ING_HF      = 14'h0094;    // RO, current ingress hyperframe label
localparam [13:0] CJ_L_EGR_HF      = 14'h0098;    // RO, current egress hyperframe label
localparam [13:0] CJ_L_MAP         = 14'h0400;    // 256 words, subchannel map
localparam [13:0] CJ_L_AXC         = 14'h0800;    // 32 x 4 words, container geometry
localparam [13:0] CJ_L_MASK        = 14'h0C00;    // 32 x 8 words, method 3 stuffing masks
localparam [13:0] CJ_L_FLOW        = 14'h1000;    // 36 x 8 words, flow table
localparam [13:0] CJ_L_RXMAP       = 14'h1800;    // 64 words, received flow_id to local flow
localparam [13:0] CJ_L_FLOW_CNT    = 14'h2000;    // 36 x 16 counters, RO
localparam [13:0] CJ_L_LINK_CNT    = 14'h3000;    // CJ_LEV_N counters, RO

// LINK SCALAR WORDS; word i is bits [32i+31:32i] of the link configuration vector
localparam CJ_LW_CTRL              = 0;
localparam CJ_LW_FMT               = 1;
localparam CJ_LW_NBF               = 2;
localparam CJ_LW_LAG               = 3;
localparam CJ_LW_SCM               = 4;
localparam CJ_LW_ETH               = 5;
localparam CJ_LW_LMAC_LO           = 6;
localparam CJ_LW_LMAC_HI           = 7;
localparam CJ_LW_PMAC_LO           = 8;
localparam CJ_LW_PMAC_HI           = 9;
localparam CJ_LW_FSA_LO            = 10;
localparam CJ_LW_FSA_HI            = 11;
localparam CJ_LW_FMASK_LO          = 12;
localparam CJ_LW_FMASK_HI          = 13;
localparam CJ_LW_DELAY             = 14;
localparam CJ_LW_START_NS          = 15;
localparam CJ_LW_START_S           = 16;
localparam CJ_LW_START_LABEL       = 17;
localparam CJ_LW_FCM_POL_ING       = 18;
localparam CJ_LW_FCM_POL_EGR       = 19;
localparam CJ_LW_SYNC0             = 20;          // 5 words, sync word bytes 0..19
localparam CJ_LW_BFN_INIT          = 25;

// Field positions in the link configuration vector
localparam CJ_LC_ING_EN            = 0;           // mapper direction enable
localparam CJ_LC_EGR_EN            = 1;           // demapper direction enable
localparam CJ_LC_TIMED             = 2;           // egress start mode, 0 local, 1 timed
localparam CJ_LC_CM_MSB_FIRST      = 3;           // slow C&M bit order in a control word byte
localparam CJ_LC_PORT_PRI          = 4;           // primary port
localparam CJ_LC_PORT_BAK          = 5;           // backup port
localparam CJ_LC_BEAT_M1_LSB       = 32;          // [2:0] B/8 - 1
localparam CJ_LC_CWB_LSB           = 40;          // [4:0] T/8, 1..20
localparam CJ_LC_NBF_M1_LSB        = 64;          // [7:0] N_bf - 1
localparam CJ_LC_WIN_M1_LSB        = 80;          // [9:0] D - 1
localparam CJ_LC_LAG_LSB           = 96;          // [7:0] L, control flow lag in hyperframes
localparam CJ_LC_PCM_LSB           = 128;         // [10:0] P_cm, slow C&M segment bytes
localparam CJ_LC_SCM_MAX_LSB       = 144;         // [15:0] longest slow C&M frame body, bytes
localparam CJ_LC_ETYPE_LSB         = 160;         // [15:0] RoE EtherType
localparam CJ_LC_AXC_PT_LSB        = 176;         // [5:0] AxC data pkt_type
localparam CJ_LC_LMAC_LSB          = 192;         // [47:0] local MAC
localparam CJ_LC_PMAC_LSB          = 256;         // [47:0] peer MAC, destination of sent frames
localparam CJ_LC_FSA_LSB           = 320;         // [47:0] fast C&M source address match
localparam CJ_LC_FMASK_LSB         = 384;         // [47:0] fast C&M source address mask
localparam CJ_LC_DELAY_LSB         = 448;         // [31:0] local start delay, cycles
localparam CJ_LC_START_TOD_LSB     = 480;         // [63:0] timed start ToD {s, ns}, ns in the low word
localparam CJ_LC_START_BFN_LSB     = 544;         // [11:0] timed start BFN
localparam CJ_LC_START_HFN_LSB     = 560;         // [7:0] timed start HFN
localparam CJ_LC_FPI_RATE_LSB      = 576;         // [15:0] fast C&M policer toward Ethernet, 2^-16 bytes per cycle
localparam CJ_LC_FPI_BURST_LSB     = 592;         // [15:0] bytes
localparam CJ_LC_FPE_RATE_LSB      = 608;         // [15:0] fast C&M policer toward the framer
localparam CJ_LC_FPE_BURST_LSB     = 624;         // [15:0]
localparam CJ_LC_SYNC_LSB          = 640;         // [159:0] sync word, byte Y at [8Y+7:8Y]
localparam CJ_LC_BFN_INIT_LSB      = 800;         // [11:0] egress BFN in local mode before the first lock

// COMMIT word
localparam CJ_CMT_BFN_LSB          = 0;           // [11:0]
localparam CJ_CMT_HFN_LSB          = 16;          // [23:16]
localparam CJ_CMT_GO               = 31;

// STATUS word
localparam CJ_ST_BUSY              = 0;
localparam CJ_ST_ACT_BANK          = 1;
localparam CJ_ST_REFUSED           = 2;           // last commit refused, cleared by the next commit
localparam CJ_ST_REASON_LSB        = 4;           // [7:4]
localparam CJ_ST_EGR_RUN           = 8;           // egress timeline started
localparam CJ_ST_ING_BANK          = 9;           // bank the ingress tracker uses now
localparam CJ_ST_EGR_BANK          = 10;          // bank the egress builder uses now
localparam [3:0] CJ_REF_BUSY       = 4'd1;        // a commit is still in progress
localparam [3:0] CJ_REF_LABEL      = 4'd2;        // activation label not ahead of both positions
localparam [3:0] CJ_REF_BEATS      = 4'd3;        // more than 149 beats per basic frame
localparam [3:0] CJ_REF_AXC        = 4'd4;        // container outside the IQ area or overlapping
localparam [3:0] CJ_REF_RING       = 4'd5;        // ring over 64 KB or rings overlapping
localparam [3:0] CJ_REF_PAYLOAD    = 4'd6;        // payload size out of range
localparam [3:0] CJ_REF_SCM_TS     = 4'd7;        // T=1 on slow C&M
localparam [3:0] CJ_REF_WINDOW     = 4'd8;        // N_bf does not fit the window
localparam [3:0] CJ_REF_FORMAT     = 4'd9;        // word width or T out of range
localparam [3:0] CJ_REF_SCM_SEGS   = 4'd10;       // longest slow C&M body does not fit the reassembly places
localparam [3:0] CJ_REF_PORT_GAP   = 4'd11;       // scheduler flags the pending bank (sch_gap_bad)
localparam [3:0] CJ_REF_SCM_RATE   = 4'd13;       // slow C&M map above the 0.25 bytes per cycle of the line

// SUBCHANNEL MAP word (entry X at CJ_L_MAP + 4X) follows CJ_MAP_* of cj_defs.vh

// CONTAINER words (container c at CJ_L_AXC + 16c)
localparam CJ_AX_EN                = 0;           // word 0
localparam CJ_AX_METHOD3           = 1;           // word 0
localparam CJ_AX_FIRST_LSB         = 16;          // word 0 [27:16], first bit in the IQ area
localparam CJ_AX_NC_LSB            = 0;           // word 1 [11:0], bits per basic frame
localparam CJ_AX_PHASE_LSB         = 16;          // word 1 [23:16], packet phase in basic frames
localparam CJ_AX_KLOG2_LSB         = 0;           // word 2 [3:0], method 1 block length 2^k basic frames
localparam CJ_AX_NST_LSB           = 16;          // word 2 [27:16], method 1 trailing stuffing bits per block
localparam CJ_AX_SAMPLE_LSB        = 0;           // word 3 [5:0], method 3 stuffing sample bits

// FLOW TABLE words (flow f at CJ_L_FLOW + 32f)
localparam CJ_FL_EN                = 0;           // word 0
localparam CJ_FL_TS                = 1;           // word 0, T bit
localparam CJ_FL_ID_LSB            = 2;           // word 0 [7:2], flow_id sent
localparam CJ_FL_CAP_LSB           = 8;           // word 0 [16:8], page cap
localparam CJ_FL_SEQ_LSB           = 0;           // word 1 [30:0], first sequence number
localparam CJ_FL_RATE_LSB          = 0;           // word 2 [15:0], guaranteed rate, bytes per 256 cycles
localparam CJ_FL_BURST_LSB         = 16;          // word 2 [31:16], bucket depth, bytes
localparam CJ_FL_WAIT_LSB          = 0;           // word 3 [15:0], maximum wait, cycles
localparam CJ_FL_RING_LSB          = 0;           // word 4 [15:0], ring base, byte address, 8-byte aligned
localparam CJ_FL_KHF_LSB           = 0;           // word 5 [7:0], hyperframes per packet, control flows
localparam CJ_FL_SEG_LSB           = 16;          // word 5 [26:16], segment bytes when one hyperframe spans packets
localparam CJ_FL_VBYTES_LSB        = 0;           // word 6 [12:0], bytes per hyperframe, control flows
localparam CJ_FL_RING_HF_LSB       = 16;          // word 6 [23:16], hyperframe slots in the ring, control flows

// RECEIVED FLOW MAP word (flow_id i at CJ_L_RXMAP + 4i)
localparam CJ_RX_FLOW_LSB          = 0;           // [5:0] local flow
localparam CJ_RX_VALID             = 8;
