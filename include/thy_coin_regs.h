/* Coincidence processor register map */

#ifndef THY_COIN_REGS_H
#define THY_COIN_REGS_H

/* Register offsets on the APB port */
#define THY_COIN_REG_ID                    0x000u
#define THY_COIN_REG_PARAM                 0x004u
#define THY_COIN_REG_CTRL                  0x008u
#define THY_COIN_REG_STATUS                0x00Cu
#define THY_COIN_REG_WINDOW                0x010u
#define THY_COIN_REG_DELAY                 0x014u
#define THY_COIN_REG_POLICY                0x018u
#define THY_COIN_REG_LATE_LIMIT            0x01Cu
#define THY_COIN_REG_LEAD                  0x020u
#define THY_COIN_REG_TICK                  0x024u
#define THY_COIN_REG_E_LOW                 0x028u
#define THY_COIN_REG_E_HIGH                0x02Cu
#define THY_COIN_REG_SYNC_LO               0x030u
#define THY_COIN_REG_SYNC_HI               0x034u
#define THY_COIN_REG_CNT_TAKEN             0x040u
#define THY_COIN_REG_CNT_DROP_BUFFER       0x044u
#define THY_COIN_REG_CNT_DROP_REGION       0x048u
#define THY_COIN_REG_CNT_DROP_DISABLED     0x04Cu
#define THY_COIN_REG_CNT_LATE              0x050u
#define THY_COIN_REG_CNT_EARLY             0x054u
#define THY_COIN_REG_CNT_ORDER             0x058u
#define THY_COIN_REG_CNT_NO_TIME           0x05Cu
#define THY_COIN_REG_CNT_ENERGY            0x060u
#define THY_COIN_REG_CNT_MERGED            0x064u
#define THY_COIN_REG_CNT_MEMBERS           0x068u
#define THY_COIN_REG_CNT_LONE              0x06Cu
#define THY_COIN_REG_CNT_PAIRS             0x070u
#define THY_COIN_REG_CNT_MULTIPLES         0x074u
#define THY_COIN_REG_CNT_OVERFLOW          0x078u
#define THY_COIN_REG_CNT_REFUSED           0x07Cu
#define THY_COIN_REG_CNT_PROMPT_RECORDS    0x080u
#define THY_COIN_REG_CNT_DELAYED_LONE      0x084u
#define THY_COIN_REG_CNT_DELAYED_PAIRS     0x088u
#define THY_COIN_REG_CNT_DELAYED_MULTIPLES 0x08Cu
#define THY_COIN_REG_CNT_DELAYED_OVERFLOW  0x090u
#define THY_COIN_REG_CNT_DELAYED_REFUSED   0x094u
#define THY_COIN_REG_CNT_DELAYED_RECORDS   0x098u
#define THY_COIN_REG_SNAP_HELD             0x09Cu
#define THY_COIN_REG_SNAP_OPEN_MEMBERS     0x0A0u
#define THY_COIN_REG_SNAP_NOW_LO           0x0A4u
#define THY_COIN_REG_SNAP_NOW_HI           0x0A8u
#define THY_COIN_REG_CNT_STORED_BASE       0x400u
#define THY_COIN_REG_CNT_DROPPED_BASE      0x500u
#define THY_COIN_REG_ACCEPT_BASE           0x800u

#define THY_COIN_ID_VALUE 0x54484331u

/* Per-stream counters and acceptance table rows */
#define THY_COIN_CNT_STORED_ADDR(stream)  (THY_COIN_REG_CNT_STORED_BASE + 4u * (stream))
#define THY_COIN_CNT_DROPPED_ADDR(stream) (THY_COIN_REG_CNT_DROPPED_BASE + 4u * (stream))
#define THY_COIN_ACCEPT_LO_ADDR(row)      (THY_COIN_REG_ACCEPT_BASE + 8u * (row))
#define THY_COIN_ACCEPT_HI_ADDR(row)      (THY_COIN_REG_ACCEPT_BASE + 8u * (row) + 4u)

/* PARAM fields */
#define THY_COIN_PARAM_N_STREAMS_SHIFT    0u
#define THY_COIN_PARAM_N_STREAMS_MASK     (0x7Fu << THY_COIN_PARAM_N_STREAMS_SHIFT)
#define THY_COIN_PARAM_STREAM_DEPTH_SHIFT 8u
#define THY_COIN_PARAM_STREAM_DEPTH_MASK  (0x7Fu << THY_COIN_PARAM_STREAM_DEPTH_SHIFT)
#define THY_COIN_PARAM_MAX_GROUP_SHIFT    16u
#define THY_COIN_PARAM_MAX_GROUP_MASK     (0x1Fu << THY_COIN_PARAM_MAX_GROUP_SHIFT)
#define THY_COIN_PARAM_OPENER_DEPTH_SHIFT 24u
#define THY_COIN_PARAM_OPENER_DEPTH_MASK  (0x7Fu << THY_COIN_PARAM_OPENER_DEPTH_SHIFT)

/* CTRL fields, SNAPSHOT reads 0 */
#define THY_COIN_CTRL_ENABLE_SHIFT   0u
#define THY_COIN_CTRL_ENABLE_MASK    (1u << THY_COIN_CTRL_ENABLE_SHIFT)
#define THY_COIN_CTRL_SNAPSHOT_SHIFT 1u
#define THY_COIN_CTRL_SNAPSHOT_MASK  (1u << THY_COIN_CTRL_SNAPSHOT_SHIFT)

/* STATUS fields, SYNC_IGNORED is cleared by writing 1 */
#define THY_COIN_STATUS_IDLE_SHIFT           0u
#define THY_COIN_STATUS_IDLE_MASK            (1u << THY_COIN_STATUS_IDLE_SHIFT)
#define THY_COIN_STATUS_ENABLED_SHIFT        1u
#define THY_COIN_STATUS_ENABLED_MASK         (1u << THY_COIN_STATUS_ENABLED_SHIFT)
#define THY_COIN_STATUS_SYNC_IGNORED_SHIFT   2u
#define THY_COIN_STATUS_SYNC_IGNORED_MASK    (1u << THY_COIN_STATUS_SYNC_IGNORED_SHIFT)
#define THY_COIN_STATUS_REFUSED_DELAY_SHIFT  8u
#define THY_COIN_STATUS_REFUSED_DELAY_MASK   (1u << THY_COIN_STATUS_REFUSED_DELAY_SHIFT)
#define THY_COIN_STATUS_REFUSED_OPENER_SHIFT 9u
#define THY_COIN_STATUS_REFUSED_OPENER_MASK  (1u << THY_COIN_STATUS_REFUSED_OPENER_SHIFT)
#define THY_COIN_STATUS_REFUSED_LIMITS_SHIFT 10u
#define THY_COIN_STATUS_REFUSED_LIMITS_MASK  (1u << THY_COIN_STATUS_REFUSED_LIMITS_SHIFT)
#define THY_COIN_STATUS_REFUSED_TICK_SHIFT   11u
#define THY_COIN_STATUS_REFUSED_TICK_MASK    (1u << THY_COIN_STATUS_REFUSED_TICK_SHIFT)
#define THY_COIN_STATUS_REFUSED_POLICY_SHIFT 12u
#define THY_COIN_STATUS_REFUSED_POLICY_MASK  (1u << THY_COIN_STATUS_REFUSED_POLICY_SHIFT)

/* Configuration fields, all at bit 0, and their reset values */
#define THY_COIN_WINDOW_MASK       0xFFFFu
#define THY_COIN_WINDOW_RESET      256u
#define THY_COIN_DELAY_MASK        0xFFFFFu
#define THY_COIN_DELAY_RESET       2048u
#define THY_COIN_POLICY_MASK       0x3u
#define THY_COIN_POLICY_RESET      0u
#define THY_COIN_LATE_LIMIT_MASK   0xFFFFFu
#define THY_COIN_LATE_LIMIT_RESET  262144u
#define THY_COIN_LEAD_MASK         0xFFFFFu
#define THY_COIN_LEAD_RESET        4096u
#define THY_COIN_TICK_MASK         0xFFu
#define THY_COIN_TICK_RESET        128u
#define THY_COIN_E_LOW_MASK        0xFFFFFu
#define THY_COIN_E_LOW_RESET       0u
#define THY_COIN_E_HIGH_MASK       0xFFFFFu
#define THY_COIN_E_HIGH_RESET      0xFFFFFu
#define THY_COIN_SYNC_LO_MASK      0xFFFFFFFFu
#define THY_COIN_SYNC_LO_RESET     0u
#define THY_COIN_SYNC_HI_MASK      0xFFu
#define THY_COIN_SYNC_HI_RESET     0u

/* POLICY values */
#define THY_COIN_POLICY_KILL      0u
#define THY_COIN_POLICY_ALL_PAIRS 1u
#define THY_COIN_POLICY_HIGHEST   2u

/* Single fields at the input ports, bit positions in the 128-bit beat and unshifted masks */
#define THY_COIN_IN_POS_X_SHIFT      0u
#define THY_COIN_IN_POS_X_MASK       0xFFFFull
#define THY_COIN_IN_POS_Y_SHIFT      16u
#define THY_COIN_IN_POS_Y_MASK       0xFFFFull
#define THY_COIN_IN_TIME_SHIFT       32u
#define THY_COIN_IN_TIME_MASK        0xFFFFFull
#define THY_COIN_IN_TIME_VALID_SHIFT 52u
#define THY_COIN_IN_TIME_VALID_MASK  0x1ull
#define THY_COIN_IN_DOI_SHIFT        54u
#define THY_COIN_IN_DOI_MASK         0x3Full
#define THY_COIN_IN_ENERGY_SHIFT     68u
#define THY_COIN_IN_ENERGY_MASK      0xFFFFFull

/* Coincidence record, bit positions in the 256-bit beat and unshifted masks */
#define THY_COIN_REC_TIME_SHIFT     0u
#define THY_COIN_REC_TIME_MASK      0xFFFFFFFFull
#define THY_COIN_REC_MODULE_A_SHIFT 32u
#define THY_COIN_REC_MODULE_A_MASK  0x3Full
#define THY_COIN_REC_MODULE_B_SHIFT 38u
#define THY_COIN_REC_MODULE_B_MASK  0x3Full
#define THY_COIN_REC_DT_SHIFT       44u
#define THY_COIN_REC_DT_MASK        0xFFFFFull
#define THY_COIN_REC_KIND_SHIFT     64u
#define THY_COIN_REC_KIND_MASK      0x1ull
#define THY_COIN_REC_SIZE_SHIFT     65u
#define THY_COIN_REC_SIZE_MASK      0xFFull
#define THY_COIN_REC_SIDE_A_SHIFT   80u
#define THY_COIN_REC_SIDE_B_SHIFT   144u
#define THY_COIN_REC_SIDE_BITS      64u

/* Fields of one record side, relative to the side's first bit */
#define THY_COIN_SIDE_POS_X_SHIFT  0u
#define THY_COIN_SIDE_POS_X_MASK   0xFFFFull
#define THY_COIN_SIDE_POS_Y_SHIFT  16u
#define THY_COIN_SIDE_POS_Y_MASK   0xFFFFull
#define THY_COIN_SIDE_DOI_SHIFT    32u
#define THY_COIN_SIDE_DOI_MASK     0x3Full
#define THY_COIN_SIDE_ENERGY_SHIFT 38u
#define THY_COIN_SIDE_ENERGY_MASK  0xFFFFFull

#define THY_COIN_KIND_PROMPT  0u
#define THY_COIN_KIND_DELAYED 1u

#endif
