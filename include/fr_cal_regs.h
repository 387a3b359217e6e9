/* ============================================================================
 * fr_cal_regs.h
 * Finfoot-RX calibration engine register offsets and fields
 * ============================================================================
 */
#ifndef FR_CAL_REGS_H
#define FR_CAL_REGS_H

/* ----------------------------------------------------------------------------
 * Offsets from the block base
 * ------------------------------------------------------------------------- */
#define FR_CAL_CTRL               0x000u
#define FR_CAL_STATUS             0x004u
#define FR_CAL_ORDER              0x008u
#define FR_CAL_SETTLE             0x00Cu
#define FR_CAL_ACQ                0x010u
#define FR_CAL_TRACK              0x014u
#define FR_CAL_DEADBAND           0x018u
#define FR_CAL_GUARD              0x01Cu
#define FR_CAL_CNT_CTRL           0x020u
#define FR_CAL_PARAM              0x024u
#define FR_CAL_CODE(g)            (0x040u + 4u * (unsigned)(g))
#define FR_CAL_THRESH(g)          (0x060u + 4u * (unsigned)(g))
#define FR_CAL_SNAP_C(k)          (0x080u + 4u * (unsigned)(k))
#define FR_CAL_SNAP_D(k)          (0x0A0u + 4u * (unsigned)(k))
#define FR_CAL_CNT_BLOCKS         0x0C0u
#define FR_CAL_CNT_SKIPPED        0x0C4u
#define FR_CAL_CNT_UPDATES_ACQ    0x0C8u
#define FR_CAL_CNT_UPDATES_TRACK  0x0CCu
#define FR_CAL_CNT_SATURATIONS    0x0D0u

/* ----------------------------------------------------------------------------
 * Constants
 * ------------------------------------------------------------------------- */
#define FR_CAL_MAX_GROUPS         8u
#define FR_CAL_CODE_MIN           (-256)
#define FR_CAL_CODE_MAX           255
#define FR_CAL_CODE_PER_UI        1024
#define FR_CAL_THRESH_FRAC        6
#define FR_CAL_THRESH_MIN         (-2048)
#define FR_CAL_THRESH_MAX         2047
#define FR_CAL_BLOCK_LOG2_MAX     15u
#define FR_CAL_COUNT_LATENCY      4
#define FR_CAL_DECIDE_LATENCY     8
#define FR_CAL_RELEASE_LATENCY    3

/* Bits of an agreement count, 16 + log2(SYMBOLS / GROUPS) */
#define FR_CAL_COUNT_W(symbols, groups) \
  (FR_CAL_BLOCK_LOG2_MAX + 1u + (unsigned)__builtin_ctz((unsigned)(symbols) / (unsigned)(groups)))

/* ----------------------------------------------------------------------------
 * Fields
 * ------------------------------------------------------------------------- */
#define FR_CAL_CTRL_ENABLE        (1u << 0)
#define FR_CAL_CTRL_FREEZE        (1u << 1)
#define FR_CAL_CTRL_DP_RESET      (1u << 2)

#define FR_CAL_STATUS_DP_IN_RESET (1u << 0)
#define FR_CAL_STATUS_PHASE_SHIFT 1
#define FR_CAL_STATUS_PHASE_MASK  0x3u
#define FR_CAL_STATUS_TRACKING    (1u << 3)
#define FR_CAL_STATUS_RAIL_SHIFT  8
#define FR_CAL_STATUS_RAIL_MASK   0xFFu
#define FR_CAL_STATUS_UPDATES_SHIFT 16
#define FR_CAL_STATUS_UPDATES_MASK  0xFFu

#define FR_CAL_PHASE_IDLE         0u
#define FR_CAL_PHASE_SETTLE       1u
#define FR_CAL_PHASE_GATHER       2u
#define FR_CAL_PHASE_DECIDE       3u

#define FR_CAL_ORDER_SHIFT(g)     (4u * (unsigned)(g))
#define FR_CAL_ORDER_MASK         0x7u

#define FR_CAL_SETTLE_MASK        0xFFu

#define FR_CAL_MODE_BLOCK_LOG2_SHIFT 0
#define FR_CAL_MODE_BLOCK_LOG2_MASK  0xFu
#define FR_CAL_MODE_STEP_SHIFT       8
#define FR_CAL_MODE_STEP_MASK        0xFu
#define FR_CAL_ACQ_UPDATES_SHIFT     16
#define FR_CAL_ACQ_UPDATES_MASK      0xFFu

#define FR_CAL_DEADBAND_ACQ_SHIFT    0
#define FR_CAL_DEADBAND_TRACK_SHIFT  16
#define FR_CAL_DEADBAND_MASK         0xFFFFu

#define FR_CAL_GUARD_LOW_SHIFT       0
#define FR_CAL_GUARD_HIGH_SHIFT      8
#define FR_CAL_GUARD_MASK            0xFFu

#define FR_CAL_CNT_CTRL_SNAPSHOT  (1u << 0)
#define FR_CAL_CNT_CTRL_CLEAR     (1u << 1)

#define FR_CAL_PARAM_SYMBOLS_SHIFT 0
#define FR_CAL_PARAM_GROUPS_SHIFT  8
#define FR_CAL_PARAM_DECIDE_SHIFT  16

#define FR_CAL_CODE_MASK          0x1FFu
#define FR_CAL_THRESH_MASK        0xFFFu

/* ----------------------------------------------------------------------------
 * Reset values
 * ------------------------------------------------------------------------- */
#define FR_CAL_CTRL_RESET         0x00000000u
#define FR_CAL_SETTLE_RESET       0x00000010u
#define FR_CAL_ACQ_RESET          0x0040040Au
#define FR_CAL_TRACK_RESET        0x0000010Eu
#define FR_CAL_DEADBAND_RESET     0x00000000u
#define FR_CAL_GUARD_RESET        0x0000F090u

/* ----------------------------------------------------------------------------
 * Signed fields
 * ------------------------------------------------------------------------- */
static inline int fr_cal_sign_extend(unsigned value, unsigned width) {
  unsigned sign = 1u << (width - 1u);
  value &= (sign << 1) - 1u;
  return (int)(value ^ sign) - (int)sign;
}

#endif
