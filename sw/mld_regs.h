/* Malindang-NPU registers, descriptor and status record */

#ifndef MLD_REGS_H
#define MLD_REGS_H

#include <stdint.h>

/* Register offsets */
#define MLD_REG_ID             0x000u
#define MLD_REG_VERSION        0x004u
#define MLD_REG_BUILD          0x008u
#define MLD_REG_BUILD2         0x00Cu
#define MLD_REG_CTRL           0x010u
#define MLD_REG_STATUS         0x014u
#define MLD_REG_RING_BASE_LO   0x020u
#define MLD_REG_RING_BASE_HI   0x024u
#define MLD_REG_RING_SIZE      0x028u
#define MLD_REG_RING_HEAD      0x02Cu
#define MLD_REG_RING_TAIL      0x030u
#define MLD_REG_DOORBELL       0x034u
#define MLD_REG_IRQ_STATUS     0x040u
#define MLD_REG_IRQ_ENABLE     0x044u
#define MLD_REG_ERR_CODE       0x050u
#define MLD_REG_ERR_ADDR_LO    0x054u
#define MLD_REG_ERR_ADDR_HI    0x058u
#define MLD_REG_ERR_INDEX      0x05Cu
#define MLD_REG_FAULT_MAP_LO   0x060u
#define MLD_REG_FAULT_MAP_HI   0x064u
#define MLD_REG_KAPPA          0x070u
#define MLD_REG_NTERM          0x074u
#define MLD_REG_CNT_TILES      0x080u
#define MLD_REG_CNT_RETRIES    0x084u
#define MLD_REG_CNT_TRANSIENT  0x088u
#define MLD_REG_CNT_REPAIRS    0x08Cu
#define MLD_REG_CNT_DATAEXC    0x090u
#define MLD_REG_CNT_ECC        0x094u
#define MLD_REG_FAIL_LANE      0x098u
#define MLD_REG_SCRUB_ADDR     0x09Cu
#define MLD_REG_WDOG_DEFAULT   0x0A0u
#define MLD_REG_SAF_CAUSE      0x0B0u
#define MLD_REG_SAF_CAUSE_HI   0x0B4u

/* Reset and fixed values */
#define MLD_ID_VALUE           0x4D4C4430u
#define MLD_VERSION_VALUE      0x00010000u
#define MLD_WDOG_DEFAULT_RESET 0x00100000u

/* BUILD and BUILD2 */
#define MLD_BUILD_ROWS_SHIFT    0
#define MLD_BUILD_ROWS_MASK     0x000000FFu
#define MLD_BUILD_DCOLS_SHIFT   8
#define MLD_BUILD_DCOLS_MASK    0x0000FF00u
#define MLD_BUILD_SPM_KIB_SHIFT 16
#define MLD_BUILD_SPM_KIB_MASK  0xFFFF0000u
#define MLD_BUILD2_AW_SHIFT     0
#define MLD_BUILD2_AW_MASK      0x000000FFu
#define MLD_BUILD2_IDW_SHIFT    8
#define MLD_BUILD2_IDW_MASK     0x0000FF00u

/* CTRL */
#define MLD_CTRL_ENABLE         0x00000001u

/* STATUS */
#define MLD_STATUS_BUSY         0x00000001u
#define MLD_STATUS_FATAL        0x00000002u
#define MLD_STATUS_JOBS_SHIFT   2
#define MLD_STATUS_JOBS_MASK    0x0000000Cu

/* Ring */
#define MLD_RING_BASE_LO_MASK   0xFFFFFF80u
#define MLD_RING_BASE_HI_MASK   0x000000FFu
#define MLD_RING_SIZE_MIN       2u
#define MLD_RING_SIZE_MAX       32768u
#define MLD_RING_INDEX_MASK     0x0000FFFFu
#define MLD_DOORBELL_HEAD_MASK  0x0000FFFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define MLD_IRQ_DONE            0x00000001u
#define MLD_IRQ_ERROR           0x00000002u
#define MLD_IRQ_FATAL           0x00000004u
#define MLD_IRQ_NONFATAL        0x00000008u

/* ERR_CODE, ERR_ADDR_HI, ERR_INDEX */
#define MLD_ERR_CODE_MASK       0x000000FFu
#define MLD_ERR_ADDR_HI_MASK    0x000000FFu
#define MLD_ERR_INDEX_MASK      0x0000FFFFu

/* SAF_CAUSE and SAF_CAUSE_HI: event i is SAF_CAUSE bit 8+i below 24, SAF_CAUSE_HI bit i-24 above */
#define MLD_SAF_CAUSE_CODE_SHIFT 0
#define MLD_SAF_CAUSE_CODE_MASK  0x000000FFu
#define MLD_SAF_CAUSE_EV_SHIFT   8
#define MLD_SAF_CAUSE_EV_MASK    0xFFFFFF00u
#define MLD_SAF_CAUSE_HI_EV_MASK 0x3FFFFFFFu
#define MLD_SAF_EVENTS           54u
#define MLD_SAF_EVENTS_LO        24u
#define MLD_SAF_EV_FATAL_LAST    50u

/* Alarm cause codes, first code of each group */
#define MLD_SAF_CODE_NONE        0x00u
#define MLD_SAF_CODE_RCV_FATAL   0x01u
#define MLD_SAF_CODE_ROW_DUP     0x02u
#define MLD_SAF_CODE_DRAIN_DMA   0x03u
#define MLD_SAF_CODE_DRAIN_FEED  0x04u
#define MLD_SAF_CODE_DRAIN_VPU   0x05u
#define MLD_SAF_CODE_DRAIN_RCV   0x06u
#define MLD_SAF_CODE_DRAIN_PLAN  0x07u
#define MLD_SAF_CODE_STCOUNT     0x10u
#define MLD_SAF_CODE_STORPHAN    0x11u
#define MLD_SAF_CODE_SCRUB       0x12u
#define MLD_SAF_CODE_SHADOW      0x20u
#define MLD_SAF_CODE_DUP_VALID   0x30u

/* FAULT_MAP_HI holds physical columns 34:32 */
#define MLD_FAULT_MAP_HI_MASK   0x00000007u

/* FAIL_LANE */
#define MLD_FAIL_LANE_SHIFT     0
#define MLD_FAIL_LANE_MASK      0x0000003Fu
#define MLD_FAIL_LANE_VALID     0x80000000u

/* SCRUB_ADDR */
#define MLD_SCRUB_ADDR_MASK     0x000FFFFFu
#define MLD_SCRUB_ADDR_VALID    0x80000000u

/* Descriptor: 32 little-endian words */
#define MLD_DESC_BYTES          128u
#define MLD_DESC_WORDS          32u
#define MLD_DESC_CRC_BYTES      124u

#define MLD_DW_CTRL             0
#define MLD_DW_DIMS             1
#define MLD_DW_K                2
#define MLD_DW_WDOG             3
#define MLD_DW_A_LO             4
#define MLD_DW_A_HI             5
#define MLD_DW_B_LO             6
#define MLD_DW_B_HI             7
#define MLD_DW_C_LO             8
#define MLD_DW_C_HI             9
#define MLD_DW_PARAM_LO         10
#define MLD_DW_PARAM_HI         11
#define MLD_DW_STATUS_LO        12
#define MLD_DW_STATUS_HI        13
#define MLD_DW_DUMP_LO          14
#define MLD_DW_DUMP_HI          15
#define MLD_DW_WIN_BASE_LO      16
#define MLD_DW_WIN_BASE_HI      17
#define MLD_DW_WIN_LIMIT_LO     18
#define MLD_DW_WIN_LIMIT_HI     19
#define MLD_DW_QUANT            20
#define MLD_DW_COOKIE           21
#define MLD_DW_IMAP             22
#define MLD_DW_CHAN             23
#define MLD_DW_KERNEL           24
#define MLD_DW_PAD              25
#define MLD_DW_RES_LO           26
#define MLD_DW_RES_HI           27
#define MLD_DW_RSV_FIRST        28
#define MLD_DW_RSV_LAST         30
#define MLD_DW_CRC              31

/* Word 0 */
#define MLD_D0_OPCODE_SHIFT     0
#define MLD_D0_OPCODE_MASK      0x000000FFu
#define MLD_D0_FMTA_SHIFT       8
#define MLD_D0_FMTA_MASK        0x00000300u
#define MLD_D0_FMTB_SHIFT       10
#define MLD_D0_FMTB_MASK        0x00000C00u
#define MLD_D0_OFMT_SHIFT       12
#define MLD_D0_OFMT_MASK        0x00007000u
#define MLD_D0_IRQ              0x00010000u
#define MLD_D0_BARRIER          0x00020000u
#define MLD_D0_NOCHECK          0x00040000u
#define MLD_D0_DUMP             0x00080000u
#define MLD_D0_RELU             0x00100000u
#define MLD_D0_CLIP             0x00200000u
#define MLD_D0_RES              0x00400000u
#define MLD_D0_RSV_MASK         0xFF808000u

#define MLD_OP_GEMM             0x01u
#define MLD_OP_CONV             0x02u
#define MLD_OP_DWCONV           0x03u
#define MLD_OP_MAXPOOL          0x04u
#define MLD_OP_AVGPOOL          0x05u

#define MLD_FMT_INT8            0u
#define MLD_FMT_E4M3            1u
#define MLD_FMT_E5M2            2u
#define MLD_FMT_BF16            3u

#define MLD_OFMT_INT8           0u
#define MLD_OFMT_E4M3           1u
#define MLD_OFMT_E5M2           2u
#define MLD_OFMT_BF16           3u
#define MLD_OFMT_INT32          4u
#define MLD_OFMT_FP32           5u

/* Word 1 and word 2 */
#define MLD_D1_M_SHIFT          0
#define MLD_D1_M_MASK           0x0000FFFFu
#define MLD_D1_N_SHIFT          16
#define MLD_D1_N_MASK           0xFFFF0000u
#define MLD_D2_K_MASK           0x0000FFFFu

/* Window geometry, words 22 to 25 */
#define MLD_D22_H_SHIFT         0
#define MLD_D22_H_MASK          0x0000FFFFu
#define MLD_D22_W_SHIFT         16
#define MLD_D22_W_MASK          0xFFFF0000u
#define MLD_D23_C_SHIFT         0
#define MLD_D23_C_MASK          0x0000FFFFu
#define MLD_D23_CO_SHIFT        16
#define MLD_D23_CO_MASK         0xFFFF0000u
#define MLD_D24_KH_SHIFT        0
#define MLD_D24_KH_MASK         0x0000000Fu
#define MLD_D24_KW_SHIFT        4
#define MLD_D24_KW_MASK         0x000000F0u
#define MLD_D24_SH_SHIFT        8
#define MLD_D24_SH_MASK         0x00000F00u
#define MLD_D24_SW_SHIFT        12
#define MLD_D24_SW_MASK         0x0000F000u
#define MLD_D24_DH_SHIFT        16
#define MLD_D24_DH_MASK         0x000F0000u
#define MLD_D24_DW_SHIFT        20
#define MLD_D24_DW_MASK         0x00F00000u
#define MLD_D25_PT_SHIFT        0
#define MLD_D25_PT_MASK         0x000000FFu
#define MLD_D25_PB_SHIFT        8
#define MLD_D25_PB_MASK         0x0000FF00u
#define MLD_D25_PL_SHIFT        16
#define MLD_D25_PL_MASK         0x00FF0000u
#define MLD_D25_PR_SHIFT        24
#define MLD_D25_PR_MASK         0xFF000000u

/* Address high words hold bits 39:32 */
#define MLD_DADDR_HI_MASK       0x000000FFu

/* Word 20 */
#define MLD_D20_ZP_SHIFT        0
#define MLD_D20_ZP_MASK         0x000000FFu
#define MLD_D20_CLIP_LO_SHIFT   8
#define MLD_D20_CLIP_LO_MASK    0x0000FF00u
#define MLD_D20_CLIP_HI_SHIFT   16
#define MLD_D20_CLIP_HI_MASK    0x00FF0000u

/* Status record: 8 words at the status address */
#define MLD_STATUS_BYTES        32u
#define MLD_SW_CODE             0
#define MLD_SW_COOKIE           1
#define MLD_SW_ERR_ADDR_LO      2
#define MLD_SW_ERR_ADDR_HI      3
#define MLD_SW_TILES            4
#define MLD_SW_RETRIES          5
#define MLD_SW_DATAEXC          6
#define MLD_SW_ECC              7
#define MLD_S0_CODE_MASK        0x000000FFu
#define MLD_S0_DONE             0x00000100u
#define MLD_S0_INDEX_SHIFT      16
#define MLD_S0_INDEX_MASK       0xFFFF0000u
#define MLD_S3_ERR_ADDR_SHIFT   0
#define MLD_S3_ERR_ADDR_MASK    0x000000FFu
#define MLD_S3_TRANSIENT_SHIFT  8
#define MLD_S3_TRANSIENT_MASK   0x0000FF00u
#define MLD_S3_REPAIRS_SHIFT    16
#define MLD_S3_REPAIRS_MASK     0x00FF0000u
#define MLD_S3_LANE_SHIFT       24
#define MLD_S3_LANE_MASK        0x3F000000u
#define MLD_S3_LANE_VALID       0x80000000u

/* Parameter block: per group of 32 output channels */
#define MLD_PARAM_GROUP_BYTES   384u
#define MLD_PARAM_VECTOR_BYTES  128u

/* Error codes */
#define MLD_ERR_NONE            0x00u
#define MLD_ERR_CRC             0x01u
#define MLD_ERR_OPCODE          0x02u
#define MLD_ERR_FORMAT          0x03u
#define MLD_ERR_FLAGS           0x04u
#define MLD_ERR_ZERO            0x05u
#define MLD_ERR_LIMIT           0x06u
#define MLD_ERR_ALIGN           0x07u
#define MLD_ERR_WINDOW          0x08u
#define MLD_ERR_RESERVED        0x09u
#define MLD_ERR_FETCH           0x0Au
#define MLD_ERR_KERNEL          0x0Bu
#define MLD_ERR_STRIDE          0x0Cu
#define MLD_ERR_DILATION        0x0Du
#define MLD_ERR_PADDING         0x0Eu
#define MLD_ERR_FOOTPRINT       0x0Fu
#define MLD_ERR_RD_SLVERR       0x10u
#define MLD_ERR_RD_DECERR       0x11u
#define MLD_ERR_WR_SLVERR       0x12u
#define MLD_ERR_WR_DECERR       0x13u
#define MLD_ERR_XF_WINDOW       0x14u
#define MLD_ERR_POISON          0x20u
#define MLD_ERR_STCOUNT         0x21u
#define MLD_ERR_WATCHDOG        0x30u
#define MLD_ERR_FATAL           0x40u

#endif /* MLD_REGS_H */
