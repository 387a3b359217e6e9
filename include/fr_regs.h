/* ============================================================================
 * fr_regs.h
 * Finfoot-RX register offsets and fields
 * ============================================================================
 */
#ifndef FR_REGS_H
#define FR_REGS_H

/* ----------------------------------------------------------------------------
 * Offsets from the block base
 * ------------------------------------------------------------------------- */
#define FR_ID                 0x000u
#define FR_PARAM              0x004u
#define FR_CTRL               0x008u
#define FR_STATUS             0x00Cu
#define FR_MODE               0x010u
#define FR_ALIGN              0x014u
#define FR_ORDER              0x018u
#define FR_AGC                0x01Cu
#define FR_TRIM(g)            (0x020u + 4u * (unsigned)(g))
#define FR_FFE_TAP_LO         0x040u
#define FR_FFE_TAP_HI         0x044u
#define FR_FFE_CTRL           0x048u
#define FR_DFE                0x04Cu
#define FR_THRESH             0x050u
#define FR_CDR_MANUAL         0x060u
#define FR_PRBS_CTRL          0x070u
#define FR_CNT_CTRL           0x080u
#define FR_CNT_WORDS          0x084u
#define FR_CNT_FFE_SAT        0x088u
#define FR_CNT_PRBS_ERR       0x08Cu
#define FR_CNT_PRBS_BITS_LO   0x090u
#define FR_CNT_PRBS_BITS_HI   0x094u
#define FR_CNT_PRBS_RESEED    0x098u

/* ----------------------------------------------------------------------------
 * Constants
 * ------------------------------------------------------------------------- */
#define FR_ID_VALUE           0x46520001u

/* ----------------------------------------------------------------------------
 * Fields
 * ------------------------------------------------------------------------- */
#define FR_PARAM_SYMBOLS_SHIFT      0
#define FR_PARAM_GROUPS_SHIFT       8
#define FR_PARAM_MLSE_BLOCKS_SHIFT  16
#define FR_PARAM_RX_LATENCY_SHIFT   24

#define FR_CTRL_DP_RESET            (1u << 0)
#define FR_CTRL_APPLY               (1u << 1)

#define FR_STATUS_DP_IN_RESET       (1u << 0)
#define FR_STATUS_PRBS_LOCKED       (1u << 1)

#define FR_MODE_NRZ                 (1u << 0)
#define FR_MODE_MLSE                (1u << 1)
#define FR_MODE_GRAY                (1u << 2)
#define FR_MODE_PRECODE             (1u << 3)

#define FR_ALIGN_MASK               0x7Fu

#define FR_ORDER_SHIFT(g)           (4u * (unsigned)(g))
#define FR_ORDER_MASK               0x7u

#define FR_AGC_MASK                 0xFFu

#define FR_TRIM_OFFSET_SHIFT        0
#define FR_TRIM_GAIN_SHIFT          8

#define FR_FFE_TAP_SHIFT(k)         (8u * ((unsigned)(k) & 3u))
#define FR_FFE_CTRL_SHIFT_SHIFT     0
#define FR_FFE_CTRL_SHIFT_MASK      0xFu
#define FR_FFE_CTRL_CURSOR_SHIFT    8
#define FR_FFE_CTRL_CURSOR_MASK     0x7u

#define FR_DFE_H1_MASK              0xFFu

#define FR_THRESH_SHIFT(j)          (8u * (unsigned)(j))

#define FR_CDR_MANUAL_CODE_MASK     0x7Fu

#define FR_PRBS_CTRL_WORD_ERRORS_SHIFT  0
#define FR_PRBS_CTRL_WORD_ERRORS_MASK   0x1FFu
#define FR_PRBS_CTRL_BAD_WORDS_SHIFT    16
#define FR_PRBS_CTRL_BAD_WORDS_MASK     0xFFu
#define FR_PRBS_CTRL_RESEED             (1u << 31)

#define FR_CNT_CTRL_SNAPSHOT        (1u << 0)
#define FR_CNT_CTRL_CLEAR           (1u << 1)

#define FR_CNT_PRBS_BITS_HI_MASK    0xFFFFu

/* ----------------------------------------------------------------------------
 * Reset values
 * ------------------------------------------------------------------------- */
#define FR_CTRL_RESET               0x00000001u
#define FR_MODE_RESET               0x00000000u
#define FR_ALIGN_RESET              0x00000000u
#define FR_ORDER_RESET              0x76543210u
#define FR_AGC_RESET                0x00000080u
#define FR_TRIM_RESET               0x00008000u
#define FR_FFE_TAP_LO_RESET         0x00000040u
#define FR_FFE_TAP_HI_RESET         0x00000000u
#define FR_FFE_CTRL_RESET           0x00000006u
#define FR_DFE_RESET                0x00000000u
#define FR_THRESH_RESET             0x003000D0u
#define FR_CDR_MANUAL_RESET         0x00000000u
#define FR_PRBS_CTRL_RESET(symbols) (0x00040000u | ((unsigned)(symbols) / 2u))

#endif
