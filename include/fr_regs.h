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
#define FR_MLSE               0x054u
#define FR_LEVEL              0x058u
#define FR_CDR_MANUAL         0x060u
#define FR_CDR_CTRL           0x064u
#define FR_CDR_FD             0x068u
#define FR_CDR_LOCK           0x06Cu
#define FR_PRBS_CTRL          0x070u
#define FR_CNT_CTRL           0x080u
#define FR_CNT_WORDS          0x084u
#define FR_CNT_FFE_SAT        0x088u
#define FR_CNT_PRBS_ERR       0x08Cu
#define FR_CNT_PRBS_BITS_LO   0x090u
#define FR_CNT_PRBS_BITS_HI   0x094u
#define FR_CNT_PRBS_RESEED    0x098u
#define FR_CNT_SLIP_FWD       0x09Cu
#define FR_CNT_SLIP_BWD       0x0A0u
#define FR_CNT_DROPPED        0x0A4u
#define FR_AFE_LATENCY        0x0B4u
#define FR_CDR_PHASE          0x0C0u
#define FR_CDR_FREQ           0x0C4u
#define FR_DETECT             0x0C8u
#define FR_ADAPT_CTRL         0x100u
#define FR_ADAPT_STEP         0x104u
#define FR_LIVE_TAP_LO        0x110u
#define FR_LIVE_TAP_HI        0x114u
#define FR_LIVE_DFE           0x118u
#define FR_LIVE_MLSE          0x11Cu
#define FR_LIVE_THRESH        0x120u
#define FR_LIVE_LEVEL         0x124u
#define FR_LIVE_AGC           0x128u
#define FR_HIST_CTRL          0x140u
#define FR_HIST_STATUS        0x144u
#define FR_HIST(bin)          (0x1000u + 4u * (unsigned)(bin))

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
#define FR_STATUS_CDR_LOCKED        (1u << 2)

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

#define FR_MLSE_A_MASK              0xFFu

#define FR_LEVEL_SHIFT(j)           (8u * (unsigned)(j))

#define FR_DETECT_WORDS_MASK        0xFFu

#define FR_ADAPT_CTRL_TAP_EN(k)     (1u << (unsigned)(k))
#define FR_ADAPT_CTRL_H1_EN         (1u << 8)
#define FR_ADAPT_CTRL_A_EN          (1u << 9)
#define FR_ADAPT_CTRL_LEVEL_EN      (1u << 10)
#define FR_ADAPT_CTRL_AGC_EN        (1u << 11)

#define FR_ADAPT_STEP_TAP_SHIFT     0
#define FR_ADAPT_STEP_H1_SHIFT      4
#define FR_ADAPT_STEP_A_SHIFT       8
#define FR_ADAPT_STEP_LEVEL_SHIFT   12
#define FR_ADAPT_STEP_AGC_SHIFT     16
#define FR_ADAPT_STEP_MASK          0xFu

#define FR_HIST_CTRL_RUN            (1u << 0)
#define FR_HIST_CTRL_CLEAR          (1u << 1)
#define FR_HIST_STATUS_BUSY         (1u << 0)
#define FR_HIST_BINS                1024u

#define FR_THRESH_SHIFT(j)          (8u * (unsigned)(j))

#define FR_CDR_MANUAL_CODE_MASK     0x7Fu

#define FR_CDR_CTRL_LOOP            (1u << 0)
#define FR_CDR_CTRL_KP_SHIFT        4
#define FR_CDR_CTRL_KI_SHIFT        8
#define FR_CDR_CTRL_GAIN_MASK       0xFu

#define FR_CDR_FD_FD_STEP_SHIFT     0
#define FR_CDR_FD_FD_STEP_MASK      0xFFFFu
#define FR_CDR_FD_OPEN_MIN_SHIFT    16
#define FR_CDR_FD_OPEN_MIN_MASK     0xFFu
#define FR_CDR_FD_CLOSE_WORDS_SHIFT 24
#define FR_CDR_FD_CLOSE_WORDS_MASK  0xFu
#define FR_CDR_FD_KI_OPEN           (1u << 28)
#define FR_CDR_FD_PAM4_ONLY         (1u << 29)

#define FR_CDR_LOCK_LOCK_WORDS_MASK  0x3FFu
#define FR_CDR_LOCK_VOTE_WORDS_SHIFT 16
#define FR_CDR_LOCK_VOTE_WORDS_MASK  0x3Fu

#define FR_AFE_LATENCY_MASK         0xFu
#define FR_AFE_LATENCY_MIN          1u
#define FR_AFE_LATENCY_MAX          8u

/* PHASE holds 7 code bits over 9 fraction bits, and FREQ reads sign-extended
 * with 16 fraction bits in codes per clock. */
#define FR_CDR_PHASE_MASK           0xFFFFu
#define FR_CDR_PHASE_FRAC_BITS      9
#define FR_CDR_FREQ_FRAC_BITS       16

#define FR_PRBS_CTRL_WORD_ERRORS_SHIFT  0
#define FR_PRBS_CTRL_WORD_ERRORS_MASK   0x1FFu
#define FR_PRBS_CTRL_BAD_WORDS_SHIFT    16
#define FR_PRBS_CTRL_BAD_WORDS_MASK     0xFFu
#define FR_PRBS_CTRL_RESEED             (1u << 31)

#define FR_CNT_CTRL_SNAPSHOT        (1u << 0)
#define FR_CNT_CTRL_CLEAR           (1u << 1)

#define FR_CNT_PRBS_BITS_HI_MASK    0xFFFFu

/* ----------------------------------------------------------------------------
 * Loop reset fields by build size
 * ------------------------------------------------------------------------- */
/* Symbol counts up to 128, rounded up to a power of two */
#define FR_LOG2_SYMBOLS(symbols)                                               \
  ((symbols) > 64 ? 7 : (symbols) > 32 ? 6 : (symbols) > 16 ? 5 :              \
   (symbols) > 8 ? 4 : (symbols) > 4 ? 3 : (symbols) > 2 ? 2 :                 \
   (symbols) > 1 ? 1 : 0)

#define FR_CDR_GAIN_CLAMP(value)                                               \
  ((value) < 0 ? 0 : (value) > 15 ? 15 : (value))

#define FR_CDR_KP_RESET(symbols)     FR_CDR_GAIN_CLAMP(FR_LOG2_SYMBOLS(symbols) - 3)
#define FR_CDR_KI_RESET(symbols)     FR_CDR_GAIN_CLAMP(FR_LOG2_SYMBOLS(symbols) - 2)
#define FR_CDR_WIDE_WORDS(symbols)   ((symbols) >= 32)
#define FR_CDR_OPEN_MIN_RESET(symbols)                                         \
  (FR_CDR_WIDE_WORDS(symbols) ? 11 * (symbols) / 16 : 3 * (symbols) / 4)
#define FR_CDR_CLOSE_WORDS_RESET(symbols) (FR_CDR_WIDE_WORDS(symbols) ? 6 : 11)
#define FR_CDR_FD_STEP_RESET(symbols)     (FR_CDR_WIDE_WORDS(symbols) ? 0x8000u : 0x1000u)
#define FR_CDR_PAM4_ONLY_RESET(symbols)   (FR_CDR_WIDE_WORDS(symbols) ? FR_CDR_FD_PAM4_ONLY : 0u)
#define FR_CDR_LOCK_WORDS_RESET(symbols)  (FR_CDR_WIDE_WORDS(symbols) ? 512u : 256u)
#define FR_CDR_VOTE_WORDS_RESET(symbols)  (FR_CDR_WIDE_WORDS(symbols) ? 8u : 24u)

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
#define FR_MLSE_RESET               0x00000000u
#define FR_LEVEL_RESET              0x4818E8B8u
#define FR_ADAPT_CTRL_RESET         0x00000000u
#define FR_ADAPT_STEP_RESET         0x00066666u
#define FR_HIST_CTRL_RESET          0x00000000u
#define FR_DETECT_WORDS             52u
#define FR_CDR_MANUAL_RESET         0x00000000u
#define FR_PRBS_CTRL_RESET(symbols) (0x00040000u | ((unsigned)(symbols) / 2u))
#define FR_CDR_CTRL_RESET(symbols)                                             \
  (((unsigned)FR_CDR_KP_RESET(symbols) << FR_CDR_CTRL_KP_SHIFT) |              \
   ((unsigned)FR_CDR_KI_RESET(symbols) << FR_CDR_CTRL_KI_SHIFT))
#define FR_CDR_FD_RESET(symbols)                                               \
  (FR_CDR_FD_STEP_RESET(symbols) | FR_CDR_FD_KI_OPEN |                        \
   FR_CDR_PAM4_ONLY_RESET(symbols) |                                           \
   ((unsigned)FR_CDR_OPEN_MIN_RESET(symbols) << FR_CDR_FD_OPEN_MIN_SHIFT) |    \
   ((unsigned)FR_CDR_CLOSE_WORDS_RESET(symbols) << FR_CDR_FD_CLOSE_WORDS_SHIFT))
#define FR_CDR_LOCK_RESET(symbols)                                             \
  (FR_CDR_LOCK_WORDS_RESET(symbols) |                                          \
   (FR_CDR_VOTE_WORDS_RESET(symbols) << FR_CDR_LOCK_VOTE_WORDS_SHIFT))
#define FR_AFE_LATENCY_RESET        0x00000002u

#endif
