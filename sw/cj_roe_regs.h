#ifndef CJ_ROE_REGS_H
#define CJ_ROE_REGS_H

#include <stdint.h>

/* ADDRESS WINDOWS */
#define CJ_A_GLOBAL            0x00000u
#define CJ_A_PORT_CNT          0x00100u
#define CJ_A_PORT_CNT_STRIDE   0x00040u
#define CJ_A_LINK0             0x10000u
#define CJ_A_LINK_STRIDE       0x04000u
#define CJ_A_LINK(l)           (CJ_A_LINK0 + (uint32_t)(l) * CJ_A_LINK_STRIDE)

#define CJ_LINKS               4u
#define CJ_PORTS               2u
#define CJ_FLOWS               36u

/* GLOBAL REGISTERS */
#define CJ_R_ID                0x000u
#define CJ_R_VERSION           0x004u
#define CJ_R_SCRATCH           0x008u
#define CJ_R_GSTATUS           0x00Cu
#define CJ_R_IRQ_STATUS        0x010u
#define CJ_R_IRQ_ENABLE        0x014u
#define CJ_R_PORT_CTRL         0x040u
#define CJ_R_PORT_STALL        0x044u
#define CJ_R_PORT0_RATE        0x048u
#define CJ_R_PORT1_RATE        0x04Cu
#define CJ_R_SHED              0x050u
#define CJ_R_BF_CYCLES         0x054u
#define CJ_R_REORDER           0x058u
#define CJ_R_GUARD             0x05Cu
#define CJ_R_PORT_STATUS       0x060u

#define CJ_ID_VALUE            0x434A5245u
#define CJ_VERSION_VALUE       0x00010000u

/* VERSION */
#define CJ_VERSION_MAJOR_SHIFT 16
#define CJ_VERSION_MAJOR_MASK  0xFFFF0000u
#define CJ_VERSION_MINOR_SHIFT 0
#define CJ_VERSION_MINOR_MASK  0x0000FFFFu

/* GSTATUS */
#define CJ_GS_RUN_SHIFT        0
#define CJ_GS_RUN_MASK         0x0000000Fu
#define CJ_GS_FAILED_SHIFT     4
#define CJ_GS_FAILED_MASK      0x00000030u

/* PORT_STATUS */
#define CJ_PS_FAILED_SHIFT     0
#define CJ_PS_FAILED_MASK      0x00000003u
#define CJ_PS_LINK_PORT_SHIFT  4
#define CJ_PS_LINK_PORT_MASK   0x000000F0u

/* IRQ_STATUS and IRQ_ENABLE, one bit per link or port */
#define CJ_IRQ_LINK_ERR_SHIFT    0
#define CJ_IRQ_LINK_ERR_MASK     0x0000000Fu
#define CJ_IRQ_COMMIT_REF_SHIFT  4
#define CJ_IRQ_COMMIT_REF_MASK   0x000000F0u
#define CJ_IRQ_COMMIT_DONE_SHIFT 8
#define CJ_IRQ_COMMIT_DONE_MASK  0x00000F00u
#define CJ_IRQ_PORT_ERR_SHIFT    12
#define CJ_IRQ_PORT_ERR_MASK     0x00003000u
#define CJ_IRQ_FAILOVER_SHIFT    14
#define CJ_IRQ_FAILOVER_MASK     0x0000C000u
#define CJ_IRQ_FLOW_ERR_SHIFT    16
#define CJ_IRQ_FLOW_ERR_MASK     0x000F0000u

/* PORT_CTRL */
#define CJ_G_PORT_EN_SHIFT       0
#define CJ_G_PORT_EN_MASK        0x00000003u
#define CJ_G_PORT_RESTORE_SHIFT  2
#define CJ_G_PORT_RESTORE_MASK   0x0000000Cu
/* PORT_STALL */
#define CJ_G_STALL_MASK          0x00FFFFFFu
/* PORT0_RATE, PORT1_RATE */
#define CJ_G_PORT_RATE_MASK      0x0000FFFFu
/* SHED */
#define CJ_G_SHED0_SHIFT         0
#define CJ_G_SHED0_MASK          0x0000000Fu
#define CJ_G_SHED1_SHIFT         4
#define CJ_G_SHED1_MASK          0x000000F0u
/* BF_CYCLES */
#define CJ_G_BF_CYCLES_MASK      0x0000FFFFu
/* REORDER */
#define CJ_G_REORDER_MASK        0x00FFFFFFu
/* GUARD */
#define CJ_G_GUARD_MASK          0x000000FFu

/* PORT COUNTERS, counter i of port p at CJ_A_PORT_CNT + p * 0x40 + 4 * i */
#define CJ_PEV_RX_FRAMES       0u
#define CJ_PEV_RX_BYTES        1u
#define CJ_PEV_RX_CRC          2u
#define CJ_PEV_RX_MAC_ERR      3u
#define CJ_PEV_RX_UNKNOWN      4u
#define CJ_PEV_RX_OVERFLOW     5u
#define CJ_PEV_RX_BAD_HDR      6u
#define CJ_PEV_TX_FRAMES       7u
#define CJ_PEV_TX_BYTES        8u
#define CJ_PEV_TX_ABORT        9u
#define CJ_PEV_FAILOVER        10u
#define CJ_PEV_TX_HELD         11u
#define CJ_PEV_N               12u
#define CJ_PORT_CNT(p, i)      (CJ_A_PORT_CNT + (uint32_t)(p) * CJ_A_PORT_CNT_STRIDE + 4u * (uint32_t)(i))

/* LINK WINDOW OFFSETS */
#define CJ_L_SCALAR            0x0000u
#define CJ_L_COMMIT            0x0080u
#define CJ_L_STATUS            0x0084u
#define CJ_L_TOD_NS            0x0088u
#define CJ_L_TOD_S             0x008Cu
#define CJ_L_TOD_HF            0x0090u
#define CJ_L_ING_HF            0x0094u
#define CJ_L_EGR_HF            0x0098u
#define CJ_L_MAP               0x0400u
#define CJ_L_AXC               0x0800u
#define CJ_L_MASK              0x0C00u
#define CJ_L_FLOW              0x1000u
#define CJ_L_RXMAP             0x1800u
#define CJ_L_FLOW_CNT          0x2000u
#define CJ_L_LINK_CNT          0x3000u

#define CJ_L_WORD(w)           (CJ_L_SCALAR + 4u * (uint32_t)(w))
#define CJ_L_MAP_ENTRY(x)      (CJ_L_MAP + 4u * (uint32_t)(x))
#define CJ_L_AXC_WORD(c, w)    (CJ_L_AXC + 16u * (uint32_t)(c) + 4u * (uint32_t)(w))
#define CJ_L_MASK_WORD(c, w)   (CJ_L_MASK + 32u * (uint32_t)(c) + 4u * (uint32_t)(w))
#define CJ_L_FLOW_WORD(f, w)   (CJ_L_FLOW + 32u * (uint32_t)(f) + 4u * (uint32_t)(w))
#define CJ_L_RXMAP_ENTRY(i)    (CJ_L_RXMAP + 4u * (uint32_t)(i))
#define CJ_L_FLOW_CNT_WORD(f, code) (CJ_L_FLOW_CNT + 64u * (uint32_t)(f) + 4u * (uint32_t)(code))
#define CJ_L_LINK_CNT_WORD(i)  (CJ_L_LINK_CNT + 4u * (uint32_t)(i))

/* LINK SCALAR WORDS */
#define CJ_LW_CTRL             0u
#define CJ_LW_FMT              1u
#define CJ_LW_NBF              2u
#define CJ_LW_LAG              3u
#define CJ_LW_SCM              4u
#define CJ_LW_ETH              5u
#define CJ_LW_LMAC_LO          6u
#define CJ_LW_LMAC_HI          7u
#define CJ_LW_PMAC_LO          8u
#define CJ_LW_PMAC_HI          9u
#define CJ_LW_FSA_LO           10u
#define CJ_LW_FSA_HI           11u
#define CJ_LW_FMASK_LO         12u
#define CJ_LW_FMASK_HI         13u
#define CJ_LW_DELAY            14u
#define CJ_LW_START_NS         15u
#define CJ_LW_START_S          16u
#define CJ_LW_START_LABEL      17u
#define CJ_LW_FCM_POL_ING      18u
#define CJ_LW_FCM_POL_EGR      19u
#define CJ_LW_SYNC0            20u
#define CJ_LW_BFN_INIT         25u

/* CTRL word */
#define CJ_LC_ING_EN           0x00000001u
#define CJ_LC_EGR_EN           0x00000002u
#define CJ_LC_TIMED            0x00000004u
#define CJ_LC_CM_MSB_FIRST     0x00000008u
#define CJ_LC_PORT_PRI         0x00000010u
#define CJ_LC_PORT_BAK         0x00000020u
/* FMT word */
#define CJ_LC_BEAT_M1_SHIFT    0
#define CJ_LC_BEAT_M1_MASK     0x00000007u
#define CJ_LC_CWB_SHIFT        8
#define CJ_LC_CWB_MASK         0x00001F00u
/* NBF word */
#define CJ_LC_NBF_M1_SHIFT     0
#define CJ_LC_NBF_M1_MASK      0x000000FFu
#define CJ_LC_WIN_M1_SHIFT     16
#define CJ_LC_WIN_M1_MASK      0x03FF0000u
/* LAG word */
#define CJ_LC_LAG_SHIFT        0
#define CJ_LC_LAG_MASK         0x000000FFu
/* SCM word */
#define CJ_LC_PCM_SHIFT        0
#define CJ_LC_PCM_MASK         0x000007FFu
#define CJ_LC_SCM_MAX_SHIFT    16
#define CJ_LC_SCM_MAX_MASK     0xFFFF0000u
/* ETH word */
#define CJ_LC_ETYPE_SHIFT      0
#define CJ_LC_ETYPE_MASK       0x0000FFFFu
#define CJ_LC_AXC_PT_SHIFT     16
#define CJ_LC_AXC_PT_MASK      0x003F0000u
/* MAC words: bits [31:0] in the LO word, [47:32] in bits [15:0] of the HI word */
#define CJ_LC_MAC_HI_MASK      0x0000FFFFu
/* START_LABEL word */
#define CJ_LC_START_BFN_SHIFT  0
#define CJ_LC_START_BFN_MASK   0x00000FFFu
#define CJ_LC_START_HFN_SHIFT  16
#define CJ_LC_START_HFN_MASK   0x00FF0000u
/* FCM_POL_ING and FCM_POL_EGR words */
#define CJ_LC_FP_RATE_SHIFT    0
#define CJ_LC_FP_RATE_MASK     0x0000FFFFu
#define CJ_LC_FP_BURST_SHIFT   16
#define CJ_LC_FP_BURST_MASK    0xFFFF0000u
/* BFN_INIT word */
#define CJ_LC_BFN_INIT_MASK    0x00000FFFu

/* COMMIT */
#define CJ_CMT_BFN_SHIFT       0
#define CJ_CMT_BFN_MASK        0x00000FFFu
#define CJ_CMT_HFN_SHIFT       16
#define CJ_CMT_HFN_MASK        0x00FF0000u
#define CJ_CMT_GO              0x80000000u

/* STATUS */
#define CJ_ST_BUSY             0x00000001u
#define CJ_ST_ACT_BANK         0x00000002u
#define CJ_ST_REFUSED          0x00000004u
#define CJ_ST_REASON_SHIFT     4
#define CJ_ST_REASON_MASK      0x000000F0u
#define CJ_ST_EGR_RUN          0x00000100u
#define CJ_ST_ING_BANK         0x00000200u
#define CJ_ST_EGR_BANK         0x00000400u

/* Refusal reasons in STATUS.REASON */
#define CJ_REF_BUSY            1u
#define CJ_REF_LABEL           2u
#define CJ_REF_BEATS           3u
#define CJ_REF_AXC             4u
#define CJ_REF_RING            5u
#define CJ_REF_PAYLOAD         6u
#define CJ_REF_SCM_TS          7u
#define CJ_REF_WINDOW          8u
#define CJ_REF_FORMAT          9u
#define CJ_REF_SCM_SEGS        10u
#define CJ_REF_PORT_GAP        11u
#define CJ_REF_SCM_RATE        13u

/* Linear hyperframe label BFN * 150 + HFN */
#define CJ_HF_MOD              614400u
#define CJ_HF_LABEL(bfn, hfn)  ((uint32_t)(bfn) * 150u + (uint32_t)(hfn))
#define CJ_HF_MASK             0x000FFFFFu

/* SUBCHANNEL MAP entry */
#define CJ_MAP_CLASS_SHIFT     0
#define CJ_MAP_CLASS_MASK      0x0000000Fu
#define CJ_MAP_YFIRST_SHIFT    4
#define CJ_MAP_YFIRST_MASK     0x000001F0u
#define CJ_MAP_YLAST_SHIFT     9
#define CJ_MAP_YLAST_MASK      0x00003E00u
#define CJ_CLS_NONE            0u
#define CJ_CLS_SYNC            1u
#define CJ_CLS_HFN             2u
#define CJ_CLS_BFN_LO          3u
#define CJ_CLS_BFN_HI          4u
#define CJ_CLS_SCM             5u
#define CJ_CLS_FCM             6u
#define CJ_CLS_VSD             7u
#define CJ_CLS_CTRL            8u

/* CONTAINER words */
#define CJ_AX_EN               0x00000001u               /* word 0 */
#define CJ_AX_METHOD3          0x00000002u               /* word 0 */
#define CJ_AX_FIRST_SHIFT      16                        /* word 0 */
#define CJ_AX_FIRST_MASK       0x0FFF0000u
#define CJ_AX_NC_SHIFT         0                         /* word 1 */
#define CJ_AX_NC_MASK          0x00000FFFu
#define CJ_AX_PHASE_SHIFT      16                        /* word 1 */
#define CJ_AX_PHASE_MASK       0x00FF0000u
#define CJ_AX_KLOG2_SHIFT      0                         /* word 2 */
#define CJ_AX_KLOG2_MASK       0x0000000Fu
#define CJ_AX_NST_SHIFT        16                        /* word 2 */
#define CJ_AX_NST_MASK         0x0FFF0000u
#define CJ_AX_SAMPLE_SHIFT     0                         /* word 3 */
#define CJ_AX_SAMPLE_MASK      0x0000003Fu

/* FLOW TABLE words */
#define CJ_FLOW_VSD            32u
#define CJ_FLOW_CTRL           33u
#define CJ_FLOW_SCM            34u
#define CJ_FLOW_FCM            35u
#define CJ_FL_EN               0x00000001u               /* word 0 */
#define CJ_FL_TS               0x00000002u               /* word 0 */
#define CJ_FL_ID_SHIFT         2                         /* word 0 */
#define CJ_FL_ID_MASK          0x000000FCu
#define CJ_FL_CAP_SHIFT        8                         /* word 0 */
#define CJ_FL_CAP_MASK         0x0001FF00u
#define CJ_FL_SEQ_MASK         0x7FFFFFFFu               /* word 1 */
#define CJ_FL_RATE_SHIFT       0                         /* word 2 */
#define CJ_FL_RATE_MASK        0x0000FFFFu
#define CJ_FL_BURST_SHIFT      16                        /* word 2 */
#define CJ_FL_BURST_MASK       0xFFFF0000u
#define CJ_FL_WAIT_MASK        0x0000FFFFu               /* word 3 */
#define CJ_FL_RING_MASK        0x0000FFFFu               /* word 4 */
#define CJ_FL_KHF_SHIFT        0                         /* word 5 */
#define CJ_FL_KHF_MASK         0x000000FFu
#define CJ_FL_SEG_SHIFT        16                        /* word 5 */
#define CJ_FL_SEG_MASK         0x07FF0000u
#define CJ_FL_VBYTES_SHIFT     0                         /* word 6 */
#define CJ_FL_VBYTES_MASK      0x00001FFFu
#define CJ_FL_RING_HF_SHIFT    16                        /* word 6 */
#define CJ_FL_RING_HF_MASK     0x00FF0000u

/* RECEIVED FLOW MAP entry */
#define CJ_RX_FLOW_SHIFT       0
#define CJ_RX_FLOW_MASK        0x0000003Fu
#define CJ_RX_VALID            0x00000100u

/* PER-FLOW COUNTER codes */
#define CJ_FEV_TX_PKTS         0u
#define CJ_FEV_TX_DROP         1u
#define CJ_FEV_RX_PKTS         2u
#define CJ_FEV_SEQ_GAP         3u
#define CJ_FEV_OOO             4u
#define CJ_FEV_DUP             5u
#define CJ_FEV_LATE            6u
#define CJ_FEV_EARLY           7u
#define CJ_FEV_LOST            8u
#define CJ_FEV_ALIGN           9u
#define CJ_FEV_N               16u

/* LINK COUNTER indices */
#define CJ_LEV_TRK_RESYNC      0u
#define CJ_LEV_TRK_HFN_ERR     1u
#define CJ_LEV_TRK_BFN_ERR     2u
#define CJ_LEV_HDI_FRAMES      3u
#define CJ_LEV_HDI_CRC         4u
#define CJ_LEV_HDI_ABORT       5u
#define CJ_LEV_HDI_LONG        6u
#define CJ_LEV_FCI_FRAMES      7u
#define CJ_LEV_FCI_ERROR       8u
#define CJ_LEV_FCI_POLICE      9u
#define CJ_LEV_PKT_NOPAGE      10u
#define CJ_LEV_PKT_CAP         11u
#define CJ_LEV_PKT_SHED        12u
#define CJ_LEV_FCO_FRAMES      13u
#define CJ_LEV_FCO_CRC         14u
#define CJ_LEV_FCO_POLICE      15u
#define CJ_LEV_FCO_OVERFLOW    16u
#define CJ_LEV_HDO_FRAMES      17u
#define CJ_LEV_HDO_REASM       18u
#define CJ_LEV_HDO_DUP         19u
#define CJ_LEV_BLD_UNDERRUN    20u
#define CJ_LEV_BLD_HF          21u
#define CJ_LEV_TRK_HF          22u
#define CJ_LEV_CMT_REFUSED     23u
#define CJ_LEV_N               24u

#endif /* CJ_ROE_REGS_H */
