#ifndef SBM_REGS_H
#define SBM_REGS_H

/* Byte offsets on the APB port. Every register is 32 bits wide. */

/* CONTROL AND STATUS */
#define SBM_ID                      0x000u
#define SBM_ID_VALUE                0x53420100u

#define SBM_CTRL                    0x004u
#define SBM_CTRL_INIT_START         (1u << 0) /* W1 */
#define SBM_CTRL_SR_REQ             (1u << 1)
#define SBM_CTRL_CNT_CLEAR          (1u << 2) /* W1 */
#define SBM_CTRL_CNT_FREEZE         (1u << 3)

#define SBM_STATUS                  0x008u
#define SBM_STATUS_INIT_STARTED     (1u << 0)
#define SBM_STATUS_INIT_DONE        (1u << 1)
#define SBM_STATUS_PD_ACTIVE        (1u << 2)
#define SBM_STATUS_SR_ACTIVE        (1u << 3)

/* POLICY AND QUEUES */
#define SBM_POLICY                  0x010u
#define SBM_POLICY_MODE_SHIFT       0
#define SBM_POLICY_MODE_MASK        (0x3u << SBM_POLICY_MODE_SHIFT)
#define SBM_POLICY_MODE_CLOSED      0u
#define SBM_POLICY_MODE_ADAPTIVE    1u
#define SBM_POLICY_MODE_OPEN        2u
#define SBM_POLICY_BYPASS_LIMIT_SHIFT 4
#define SBM_POLICY_BYPASS_LIMIT_MASK (0xFu << SBM_POLICY_BYPASS_LIMIT_SHIFT)
#define SBM_POLICY_HOLD_SHIFT       8
#define SBM_POLICY_HOLD_MASK        (0x3Fu << SBM_POLICY_HOLD_SHIFT)

#define SBM_WATERMARK               0x014u
#define SBM_WATERMARK_WQ_LOW_SHIFT  0
#define SBM_WATERMARK_WQ_LOW_MASK   (0x7Fu << SBM_WATERMARK_WQ_LOW_SHIFT)
#define SBM_WATERMARK_WQ_HIGH_SHIFT 8
#define SBM_WATERMARK_WQ_HIGH_MASK  (0x7Fu << SBM_WATERMARK_WQ_HIGH_SHIFT)

#define SBM_BATCH                   0x018u
#define SBM_BATCH_MIN_READ_SHIFT    0
#define SBM_BATCH_MIN_READ_MASK     (0x7Fu << SBM_BATCH_MIN_READ_SHIFT)
#define SBM_BATCH_MAX_WRITE_SHIFT   8
#define SBM_BATCH_MAX_WRITE_MASK    (0x7Fu << SBM_BATCH_MAX_WRITE_SHIFT)

#define SBM_PORT_WEIGHT             0x01Cu
#define SBM_PORT_WEIGHT_SHIFT(p)    (4 * (p))
#define SBM_PORT_WEIGHT_MASK(p)     (0xFu << SBM_PORT_WEIGHT_SHIFT(p))

#define SBM_PORT_QOS                0x020u
#define SBM_PORT_QOS_HIGH_SHIFT     0
#define SBM_PORT_QOS_HIGH_MASK      (0xFu << SBM_PORT_QOS_HIGH_SHIFT)

/* REFRESH AND POWER */
#define SBM_REFRESH                 0x024u
#define SBM_REFRESH_ALL_BANK        (1u << 0)
#define SBM_REFRESH_POSTPONE_SHIFT  8
#define SBM_REFRESH_POSTPONE_MASK   (0x1Fu << SBM_REFRESH_POSTPONE_SHIFT)
#define SBM_REFRESH_PULLIN_SHIFT    16
#define SBM_REFRESH_PULLIN_MASK     (0x1Fu << SBM_REFRESH_PULLIN_SHIFT)

#define SBM_POWER                   0x028u
#define SBM_POWER_PD_ENABLE         (1u << 0)
#define SBM_POWER_PD_IDLE_SHIFT     16
#define SBM_POWER_PD_IDLE_MASK      (0xFFFFu << SBM_POWER_PD_IDLE_SHIFT)

/* TIMING SET, locked once initialization starts */
#define SBM_TIMING(i)               (0x040u + 4u * (i))
#define SBM_T_RCD                   0
#define SBM_T_RP                    1
#define SBM_T_RAS                   2
#define SBM_T_RC                    3
#define SBM_T_RRD_S                 4
#define SBM_T_RRD_L                 5
#define SBM_T_FAW                   6
#define SBM_T_CCD_S                 7
#define SBM_T_CCD_L                 8
#define SBM_T_WTR_S                 9
#define SBM_T_WTR_L                 10
#define SBM_T_RTP                   11
#define SBM_T_WR                    12
#define SBM_T_RL                    13
#define SBM_T_WL                    14
#define SBM_T_RTW                   15
#define SBM_T_REFI                  16
#define SBM_T_RFCAB                 17
#define SBM_T_RFCPB                 18
#define SBM_T_XP                    19
#define SBM_T_XS                    20
#define SBM_T_CKE                   21
#define SBM_T_MRD                   22
#define SBM_T_RFM                   23
#define SBM_NUM_TIMING              24

/* ADDRESS MAP, locked once initialization starts */
#define SBM_MAP_SEL(k)              (0x0C0u + 4u * (k))
#define SBM_MAP_SEL_WORDS           7
#define SBM_MAP_SEL_SHIFT(j)        (8 * (j))
#define SBM_MAP_SEL_MASK(j)         (0x1Fu << SBM_MAP_SEL_SHIFT(j))
#define SBM_MAP_FIELD_PC            0
#define SBM_MAP_FIELD_BG(i)         (1 + (i))
#define SBM_MAP_FIELD_BA(i)         (3 + (i))
#define SBM_MAP_FIELD_COL(i)        (5 + (i))
#define SBM_MAP_FIELD_ROW(i)        (10 + (i))
#define SBM_MAP_FIELDS              25
#define SBM_MAP_SEL_MAX             24

#define SBM_MAP_HASH(i)             (0x0E0u + 4u * (i))
#define SBM_MAP_HASH_BA0            0
#define SBM_MAP_HASH_BA1            1
#define SBM_MAP_HASH_BG0            2
#define SBM_MAP_HASH_BG1            3
#define SBM_MAP_HASH_MASK           0x7FFFu

#define SBM_MAP_CTRL                0x0F0u
#define SBM_MAP_CTRL_HASH_EN        (1u << 0)

/* INIT TABLE, locked once initialization starts */
#define SBM_INIT_ENTRIES            16
#define SBM_INIT_WORD0(e)           (0x100u + 8u * (e))
#define SBM_INIT_WORD1(e)           (0x104u + 8u * (e))
#define SBM_INIT_CMD_SHIFT          0
#define SBM_INIT_CMD_MASK           (0xFu << SBM_INIT_CMD_SHIFT)
#define SBM_INIT_CMD_NOP            0u
#define SBM_INIT_CMD_PREA           3u
#define SBM_INIT_CMD_REFAB          5u
#define SBM_INIT_CMD_MRS            6u
#define SBM_INIT_PC_MASK_SHIFT      4
#define SBM_INIT_PC_MASK_MASK       (0x3u << SBM_INIT_PC_MASK_SHIFT)
#define SBM_INIT_BANK_SHIFT         8
#define SBM_INIT_BANK_MASK          (0xFu << SBM_INIT_BANK_SHIFT)
#define SBM_INIT_LAST               (1u << 12)
#define SBM_INIT_ADDR_SHIFT         16
#define SBM_INIT_ADDR_MASK          (0x7FFFu << SBM_INIT_ADDR_SHIFT)
#define SBM_INIT_WAIT_CK_SHIFT      0
#define SBM_INIT_WAIT_CK_MASK       (0xFFFFu << SBM_INIT_WAIT_CK_SHIFT)

/* COUNTERS, read-only; reading CNT_CYCLE_LO captures the upper half for CNT_CYCLE_HI */
#define SBM_CNT_CYCLE_LO            0x200u
#define SBM_CNT_CYCLE_HI            0x204u
#define SBM_CNT_BYPASS(c)           (0x210u + 16u * (c))
#define SBM_CNT_DISABLE(c)          (0x214u + 16u * (c))
#define SBM_CNT_BUSY(c)             (0x218u + 16u * (c))
#define SBM_CNT_HOLD_PRE(c)         (0x21Cu + 16u * (c))
#define SBM_CNT_ACT(c, b)           (0x400u + 64u * (c) + 4u * (b))
#define SBM_CNT_HIT(c, b)           (0x500u + 64u * (c) + 4u * (b))

/* ECC, EN locked once initialization starts */
#define SBM_ECC_CTRL                0x240u
#define SBM_ECC_CTRL_EN             (1u << 0)
#define SBM_ECC_CTRL_CE_IRQ_EN      (1u << 4)
#define SBM_ECC_CTRL_UE_IRQ_EN      (1u << 5)

#define SBM_ECC_STATUS              0x244u
#define SBM_ECC_STATUS_CE           (1u << 0) /* W1C */
#define SBM_ECC_STATUS_UE           (1u << 1) /* W1C */
#define SBM_ECC_STATUS_LOG_VALID    (1u << 2) /* W1C, rearms the log */

#define SBM_ECC_LOG_ADDR            0x248u
#define SBM_ECC_LOG_COL_SHIFT       0
#define SBM_ECC_LOG_COL_MASK        (0x1Fu << SBM_ECC_LOG_COL_SHIFT)
#define SBM_ECC_LOG_BANK_SHIFT      8
#define SBM_ECC_LOG_BANK_MASK       (0xFu << SBM_ECC_LOG_BANK_SHIFT)
#define SBM_ECC_LOG_ROW_SHIFT       16
#define SBM_ECC_LOG_ROW_MASK        (0x7FFFu << SBM_ECC_LOG_ROW_SHIFT)
#define SBM_ECC_LOG_PC              (1u << 31)

#define SBM_ECC_LOG_INFO            0x24Cu
#define SBM_ECC_LOG_SYNDROME_SHIFT  0
#define SBM_ECC_LOG_SYNDROME_MASK   (0xFFu << SBM_ECC_LOG_SYNDROME_SHIFT)
#define SBM_ECC_LOG_WORD_SHIFT      8
#define SBM_ECC_LOG_WORD_MASK       (0x3u << SBM_ECC_LOG_WORD_SHIFT)
#define SBM_ECC_LOG_UE              (1u << 12)
#define SBM_ECC_LOG_SOURCE_SHIFT    16
#define SBM_ECC_LOG_SOURCE_MASK     (0x3u << SBM_ECC_LOG_SOURCE_SHIFT)
#define SBM_ECC_SOURCE_HOST         0u
#define SBM_ECC_SOURCE_RMW          1u
#define SBM_ECC_SOURCE_SCRUB        2u

#define SBM_ECC_INJECT              0x250u
#define SBM_ECC_INJECT_FLIP_SHIFT   0
#define SBM_ECC_INJECT_FLIP_MASK    (0xFFu << SBM_ECC_INJECT_FLIP_SHIFT)
#define SBM_ECC_INJECT_WORD_SHIFT   8
#define SBM_ECC_INJECT_WORD_MASK    (0x3u << SBM_ECC_INJECT_WORD_SHIFT)
#define SBM_ECC_INJECT_PC           (1u << 12)
#define SBM_ECC_INJECT_ARM          (1u << 16)

#define SBM_SCRUB_INTERVAL          0x254u
#define SBM_SCRUB_INTERVAL_MASK     0xFFFFFFu

/* ECC COUNTERS, read-only */
#define SBM_CNT_ECC_CE(c)           (0x260u + 16u * (c))
#define SBM_CNT_ECC_UE(c)           (0x264u + 16u * (c))
#define SBM_CNT_SCRUB(c)            (0x268u + 16u * (c))
#define SBM_CNT_SCRUB_WB(c)         (0x26Cu + 16u * (c))

/* ROW-HAMMER PROTECTION, EN, threshold and window locked once initialization starts */
#define SBM_RH_CTRL                 0x280u
#define SBM_RH_CTRL_EN              (1u << 0)
#define SBM_RH_CTRL_OVF_IRQ_EN      (1u << 4)

#define SBM_RH_THRESHOLD            0x284u
#define SBM_RH_THRESHOLD_MASK       0x3FFFu
#define SBM_RH_THRESHOLD_MIN        2u
#define SBM_RH_THRESHOLD_DEFAULT    10500u

#define SBM_RH_WINDOW               0x288u
#define SBM_RH_WINDOW_MASK          0xFFFFu
#define SBM_RH_WINDOW_DEFAULT       8192u /* tREFI */

#define SBM_RH_STATUS               0x28Cu
#define SBM_RH_STATUS_OVERFLOW(c)   (1u << (c)) /* W1C */

#define SBM_RH_ENTRIES              64

/* ROW-HAMMER COUNTERS, read-only */
#define SBM_CNT_RFM(c)              (0x290u + 8u * (c))
#define SBM_CNT_RH_OVERFLOW(c)      (0x294u + 8u * (c))

/* Mode register bit that the default init table sets when ECC_CTRL.EN is set */
#define SBM_MR_ECC_MODE_MR          3
#define SBM_MR_ECC_MODE_BIT         (1u << 0)

#define SBM_NUM_PC                  2
#define SBM_NUM_BANKS               16
#define SBM_NUM_PORTS               4

#endif
