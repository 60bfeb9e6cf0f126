/* Thyone-PET register map */

#ifndef THY_REGS_H
#define THY_REGS_H

/* Register offsets on the APB port */
#define THY_REG_ID                0x000u
#define THY_REG_PARAM             0x004u
#define THY_REG_CTRL              0x008u
#define THY_REG_STATUS            0x00Cu
#define THY_REG_CFG_K             0x010u
#define THY_REG_CFG_E_LOW         0x014u
#define THY_REG_CFG_E_HIGH        0x018u
#define THY_REG_ACTIVE            0x01Cu
#define THY_REG_CNT_ACCEPTED      0x040u
#define THY_REG_CNT_OUTPUT        0x044u
#define THY_REG_CNT_DROP_FULL     0x048u
#define THY_REG_CNT_DROP_LOAD     0x04Cu
#define THY_REG_CNT_DROP_DISABLED 0x050u
#define THY_REG_CNT_ENERGY_REJECT 0x054u
#define THY_REG_CNT_ERR_LENGTH    0x058u
#define THY_REG_CNT_ERR_TRUNC     0x05Cu
#define THY_REG_CNT_ERR_ORDER     0x060u
#define THY_REG_CNT_RECENTERED    0x064u
#define THY_REG_SNAP_IN_FLIGHT    0x068u

#define THY_ID_VALUE 0x54485931u

/* PARAM fields */
#define THY_PARAM_CH_SIDE_SHIFT  0u
#define THY_PARAM_CH_SIDE_MASK   (0xFu << THY_PARAM_CH_SIDE_SHIFT)
#define THY_PARAM_GRID_SHIFT     4u
#define THY_PARAM_GRID_MASK      (0x3Fu << THY_PARAM_GRID_SHIFT)
#define THY_PARAM_WIN_SHIFT      10u
#define THY_PARAM_WIN_MASK       (0xFu << THY_PARAM_WIN_SHIFT)
#define THY_PARAM_DOI_BINS_SHIFT 14u
#define THY_PARAM_DOI_BINS_MASK  (0x7u << THY_PARAM_DOI_BINS_SHIFT)

/* CTRL fields, APPLY and SNAPSHOT read 0 */
#define THY_CTRL_ENABLE_SHIFT   0u
#define THY_CTRL_ENABLE_MASK    (1u << THY_CTRL_ENABLE_SHIFT)
#define THY_CTRL_APPLY_SHIFT    1u
#define THY_CTRL_APPLY_MASK     (1u << THY_CTRL_APPLY_SHIFT)
#define THY_CTRL_LOAD_REQ_SHIFT 2u
#define THY_CTRL_LOAD_REQ_MASK  (1u << THY_CTRL_LOAD_REQ_SHIFT)
#define THY_CTRL_SNAPSHOT_SHIFT 3u
#define THY_CTRL_SNAPSHOT_MASK  (1u << THY_CTRL_SNAPSHOT_SHIFT)

/* STATUS fields */
#define THY_STATUS_LOAD_READY_SHIFT 0u
#define THY_STATUS_LOAD_READY_MASK  (1u << THY_STATUS_LOAD_READY_SHIFT)
#define THY_STATUS_IDLE_SHIFT       1u
#define THY_STATUS_IDLE_MASK        (1u << THY_STATUS_IDLE_SHIFT)
#define THY_STATUS_ENABLED_SHIFT    2u
#define THY_STATUS_ENABLED_MASK     (1u << THY_STATUS_ENABLED_SHIFT)
#define THY_STATUS_LOAD_GATE_SHIFT  3u
#define THY_STATUS_LOAD_GATE_MASK   (1u << THY_STATUS_LOAD_GATE_SHIFT)
#define THY_STATUS_LEVEL_SHIFT      8u
#define THY_STATUS_LEVEL_MASK       (0x1Fu << THY_STATUS_LEVEL_SHIFT)
#define THY_STATUS_CREDITS_SHIFT    16u
#define THY_STATUS_CREDITS_MASK     (0x7u << THY_STATUS_CREDITS_SHIFT)

/* Configuration fields */
#define THY_CFG_K_KCODE_SHIFT 0u
#define THY_CFG_K_KCODE_MASK  (0x7u << THY_CFG_K_KCODE_SHIFT)
#define THY_CFG_E_SHIFT       0u
#define THY_CFG_E_MASK        (0xFFFFFu << THY_CFG_E_SHIFT)
#define THY_CFG_E_HIGH_RESET  0xFFFFFu

/* ACTIVE fields */
#define THY_ACTIVE_ENABLE_SHIFT 0u
#define THY_ACTIVE_ENABLE_MASK  (1u << THY_ACTIVE_ENABLE_SHIFT)
#define THY_ACTIVE_KCODE_SHIFT  4u
#define THY_ACTIVE_KCODE_MASK   (0x7u << THY_ACTIVE_KCODE_SHIFT)

/* Output record, bit positions in the 128-bit beat and unshifted field masks */
#define THY_REC_POS_X_SHIFT      0u
#define THY_REC_POS_X_MASK       0xFFFFull
#define THY_REC_POS_Y_SHIFT      16u
#define THY_REC_POS_Y_MASK       0xFFFFull
#define THY_REC_TIME_SHIFT       32u
#define THY_REC_TIME_MASK        0xFFFFFull
#define THY_REC_TIME_VALID_SHIFT 52u
#define THY_REC_TIME_VALID_MASK  0x1ull
#define THY_REC_RECENTERED_SHIFT 53u
#define THY_REC_RECENTERED_MASK  0x1ull
#define THY_REC_DOI_SHIFT        54u
#define THY_REC_DOI_MASK         0x3Full
#define THY_REC_SAT_COUNT_SHIFT  60u
#define THY_REC_SAT_COUNT_MASK   0xFFull
#define THY_REC_ENERGY_SHIFT     68u
#define THY_REC_ENERGY_MASK      0xFFFFFull
#define THY_REC_NEAREST_SHIFT    88u
#define THY_REC_NEAREST_MASK     0x3FFFull
#define THY_REC_QUALITY_SHIFT    102u
#define THY_REC_QUALITY_MASK     0x1FFFFFFull

/* Table base addresses on the AXI4 load port */
#define THY_TBL_LIB_BASE    0x000000u
#define THY_TBL_CORR_BASE   0x400000u
#define THY_TBL_OFFSET_BASE 0x500000u
#define THY_TBL_CHAN_BASE   0x600000u
#define THY_TBL_WORD_BYTES  8u
#define THY_TBL_CORR_ENTRIES 4096u

/* Table word fields */
#define THY_CORR_COL_SHIFT  0u
#define THY_CORR_COL_MASK   (0x3Full << THY_CORR_COL_SHIFT)
#define THY_CORR_ROW_SHIFT  8u
#define THY_CORR_ROW_MASK   (0x3Full << THY_CORR_ROW_SHIFT)
#define THY_OFFSET_SHIFT    0u
#define THY_OFFSET_MASK     (0xFFFFull << THY_OFFSET_SHIFT)
#define THY_CHAN_PED_SHIFT  0u
#define THY_CHAN_PED_MASK   (0xFFFull << THY_CHAN_PED_SHIFT)
#define THY_CHAN_GAIN_SHIFT 16u
#define THY_CHAN_GAIN_MASK  (0xFFFFull << THY_CHAN_GAIN_SHIFT)
#define THY_CHAN_MASK_SHIFT 32u
#define THY_CHAN_MASK_MASK  (0x1ull << THY_CHAN_MASK_SHIFT)
#define THY_CHAN_SKEW_SHIFT 48u
#define THY_CHAN_SKEW_MASK  (0xFFFFull << THY_CHAN_SKEW_SHIFT)

/* Entry addresses, with the pattern stride given by the build */
#define THY_LIB_ADDR(pattern, stride, byte) \
  (THY_TBL_LIB_BASE + (pattern) * (stride) + (byte))
#define THY_CORR_ADDR(cell_x, cell_y) \
  (THY_TBL_CORR_BASE + THY_TBL_WORD_BYTES * ((cell_y) * 64u + (cell_x)))
#define THY_OFFSET_ADDR(pattern) (THY_TBL_OFFSET_BASE + THY_TBL_WORD_BYTES * (pattern))
#define THY_CHAN_ADDR(channel)   (THY_TBL_CHAN_BASE + THY_TBL_WORD_BYTES * (channel))

#endif
