/* ============================================================================
 * fr_fec_regs.h
 * Finfoot-RX FEC decoder register offsets and fields
 * ============================================================================
 */
#ifndef FR_FEC_REGS_H
#define FR_FEC_REGS_H

/* ----------------------------------------------------------------------------
 * Offsets from the block base
 * ------------------------------------------------------------------------- */
#define FR_FEC_CTRL                  0x000u
#define FR_FEC_AM_PERIOD             0x004u
#define FR_FEC_MARKER                0x008u
#define FR_FEC_ALIGN                 0x00Cu
#define FR_FEC_STATUS                0x010u
#define FR_FEC_CNT_CTRL              0x014u
#define FR_FEC_LANE_STATUS(p)        (0x020u + 4u * (unsigned)(p))
#define FR_FEC_CNT_PAIRS             0x100u
#define FR_FEC_CNT_CW_CORRECTED      0x104u
#define FR_FEC_CNT_CW_UNCORRECTABLE  0x108u
#define FR_FEC_CNT_SYMBOLS           0x10Cu
#define FR_FEC_CNT_BITS_LO           0x110u
#define FR_FEC_CNT_BITS_HI           0x114u
#define FR_FEC_CNT_ALIGN_LOSS        0x118u
#define FR_FEC_CNT_SKEW_ERR          0x11Cu
#define FR_FEC_CNT_LANE_SYMBOLS(l)   (0x120u + 4u * (unsigned)(l))
#define FR_FEC_CNT_MISMATCH(p)       (0x140u + 4u * (unsigned)(p))
#define FR_FEC_CNT_LOCK_LOSS(p)      (0x160u + 4u * (unsigned)(p))
#define FR_FEC_HIST(b)               (0x180u + 4u * (unsigned)(b))

/* ----------------------------------------------------------------------------
 * Constants
 * ------------------------------------------------------------------------- */
/* HIST(0) to HIST(15) count codewords by symbols corrected, and
 * HIST(16) counts uncorrectable codewords. */
#define FR_FEC_HIST_BINS             17u
#define FR_FEC_HIST_UNCORRECTABLE    16u

/* Smallest AM_PERIOD a write may leave, 19 at four lanes and 10 at two */
#define FR_FEC_AM_PERIOD_MIN(lanes)  ((2u * 96u * 256u) / (10880u / (unsigned)(lanes)) + 1u)
#define FR_FEC_AM_PERIOD_MAX         4095u

/* ----------------------------------------------------------------------------
 * Fields
 * ------------------------------------------------------------------------- */
#define FR_FEC_CTRL_DP_RESET         (1u << 0)
#define FR_FEC_CTRL_RESTART          (1u << 1)
#define FR_FEC_CTRL_CORRECT          (1u << 2)
#define FR_FEC_CTRL_INDICATE         (1u << 3)

#define FR_FEC_AM_PERIOD_MASK        0xFFFu

#define FR_FEC_MARKER_TOLERANCE_SHIFT 0
#define FR_FEC_MARKER_CONFIRM_SHIFT   8
#define FR_FEC_MARKER_LOSS_SHIFT      16
#define FR_FEC_MARKER_FIELD_MASK      0xFu

#define FR_FEC_ALIGN_UNCORRECTABLE_RUN_MASK 0xFFu

#define FR_FEC_STATUS_ALIGNED        (1u << 0)
#define FR_FEC_STATUS_ALL_LOCKED     (1u << 1)
#define FR_FEC_STATUS_MAP_OK         (1u << 2)

#define FR_FEC_CNT_CTRL_SNAPSHOT     (1u << 0)
#define FR_FEC_CNT_CTRL_CLEAR        (1u << 1)

#define FR_FEC_LANE_STATUS_STATE_SHIFT  0
#define FR_FEC_LANE_STATUS_STATE_MASK   0x3u
#define FR_FEC_LANE_STATUS_LANE_SHIFT   8
#define FR_FEC_LANE_STATUS_LANE_MASK    0xFFu
#define FR_FEC_LANE_STATUS_SKEW_SHIFT   16
#define FR_FEC_LANE_STATUS_SKEW_MASK    0x7Fu

#define FR_FEC_LOCK_SEARCH           0u
#define FR_FEC_LOCK_CONFIRM          1u
#define FR_FEC_LOCK_LOCKED           2u

#define FR_FEC_CNT_BITS_HI_MASK      0xFFFFu

/* ----------------------------------------------------------------------------
 * Reset values
 * ------------------------------------------------------------------------- */
#define FR_FEC_CTRL_RESET            0x0000000Cu
#define FR_FEC_AM_PERIOD_RESET       0x00000400u
#define FR_FEC_MARKER_RESET          0x00030203u
#define FR_FEC_ALIGN_RESET           0x00000008u
#define FR_FEC_CNT_CTRL_RESET        0x00000000u

#endif
