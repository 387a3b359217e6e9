/* ============================================================================
 * fr_cal_model.c
 * Calibration engine transaction-level model, edge by edge
 * ============================================================================
 */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fr_cal_model.h"
#include "fr_cal_regs.h"

#define MAX_SYMBOLS    128
#define MAX_GROUPS     8
#define ADC_BITS       6
#define COUNTER_MAX    0xFFFFFFFFu
#define UPDATES_MAX    255
#define SYNC_STAGES    2
#define COUNT_DELAY    (FR_CAL_COUNT_LATENCY - 1)

#define CTRL_MASK      0x00000007u
#define SETTLE_MASK    0x000000FFu
#define ACQ_MASK       0x00FF0F0Fu
#define TRACK_MASK     0x00000F0Fu
#define DEADBAND_MASK  0xFFFFFFFFu
#define GUARD_MASK     0x0000FFFFu

/* ----------------------------------------------------------------------------
 * State
 * ------------------------------------------------------------------------- */
typedef struct {
  int     in_block;
  int32_t count[MAX_GROUPS];
} pair_counts;

typedef struct {
  int      order[MAX_GROUPS];
  int      tracking;
  int      block_log2;
  int      step;
  int      deadband;
  int      guard_low;
  int      guard_high;
} block_settings;

typedef struct {
  int            thresh[MAX_GROUPS];

  int            word_valid;
  int            word_in_block;
  int            word[MAX_SYMBOLS];

  int            sign[MAX_SYMBOLS];
  int            carry_in;
  int            carry;

  pair_counts    delay[COUNT_DELAY];
  int32_t        acc[MAX_GROUPS];

  int            phase;
  int            count;
  int            updates;
  int            tracking;
  block_settings held;
} datapath;

typedef struct {
  int      valid;
  uint32_t addr;
  uint32_t data;
} pending_write;

struct fr_cal_model {
  int           symbols;
  int           groups;
  int           per_group;
  int           count_w;

  int           reg_sync;
  int           dp_sync;

  uint32_t      ctrl;
  uint32_t      order;
  uint32_t      settle;
  uint32_t      acq;
  uint32_t      track;
  uint32_t      deadband;
  uint32_t      guard;
  int           code[MAX_GROUPS];

  uint32_t      counter[FR_CAL_COUNTERS];
  uint32_t      snap_counter[FR_CAL_COUNTERS];
  int32_t       last_c[MAX_GROUPS];
  int32_t       last_d[MAX_GROUPS];
  int32_t       snap_c[MAX_GROUPS];
  int32_t       snap_d[MAX_GROUPS];

  datapath      dp;
  fr_cal_event  event;
  pending_write pending;
};

/* Settings as the register file holds them after an edge */
typedef struct {
  int      enable;
  int      freeze;
  int      settle;
  uint32_t order;
  uint32_t acq;
  uint32_t track;
  uint32_t deadband;
  uint32_t guard;
} reg_view;

/* ----------------------------------------------------------------------------
 * Helpers
 * ------------------------------------------------------------------------- */
static int floor_div(int64_t a, int b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return (int)q;
}

static int clamp(int value, int low, int high) {
  if (value < low) return low;
  if (value > high) return high;
  return value;
}

static uint32_t add_saturate(uint32_t counter, uint32_t amount) {
  uint64_t sum = (uint64_t)counter + amount;
  return sum > COUNTER_MAX ? COUNTER_MAX : (uint32_t)sum;
}

static int order_field(uint32_t order, int group) {
  return (int)((order >> FR_CAL_ORDER_SHIFT(group)) & FR_CAL_ORDER_MASK);
}

static uint32_t identity_order(int groups) {
  uint32_t order = 0;
  for (int g = 0; g < groups; g++) order |= (uint32_t)g << FR_CAL_ORDER_SHIFT(g);
  return order;
}

static uint32_t order_mask(int groups) {
  uint32_t mask = 0;
  for (int g = 0; g < groups; g++) mask |= FR_CAL_ORDER_MASK << FR_CAL_ORDER_SHIFT(g);
  return mask;
}

static int is_permutation(uint32_t order, int groups) {
  int seen = 0;
  for (int g = 0; g < groups; g++) {
    int position = order_field(order, g);
    if (position >= groups || (seen & (1 << position))) return 0;
    seen |= 1 << position;
  }
  return 1;
}

static uint32_t strobe_mask(uint32_t pstrb) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; byte++) {
    if (pstrb & (1u << byte)) mask |= 0xFFu << (8 * byte);
  }
  return mask;
}

static uint32_t merge(uint32_t old, uint32_t data, uint32_t pstrb, uint32_t field_mask) {
  uint32_t mask = strobe_mask(pstrb) & field_mask;
  return (old & ~mask) | (data & mask);
}

static int dp_request(const fr_cal_model *m) {
  return m->reg_sync < SYNC_STAGES || (m->ctrl & FR_CAL_CTRL_DP_RESET) != 0;
}

static int dp_in_reset(const fr_cal_model *m) {
  return m->dp_sync < SYNC_STAGES;
}

static reg_view view_registers(const fr_cal_model *m) {
  reg_view view;
  view.enable = (m->ctrl & FR_CAL_CTRL_ENABLE) != 0;
  view.freeze = (m->ctrl & FR_CAL_CTRL_FREEZE) != 0;
  view.settle = (int)(m->settle & FR_CAL_SETTLE_MASK);
  view.order = m->order;
  view.acq = m->acq;
  view.track = m->track;
  view.deadband = m->deadband;
  view.guard = m->guard;
  return view;
}

/* ----------------------------------------------------------------------------
 * Reset
 * ------------------------------------------------------------------------- */
static void datapath_reset(fr_cal_model *m) {
  datapath *dp = &m->dp;
  memset(dp, 0, sizeof *dp);
  dp->phase = FR_CAL_PHASE_IDLE;
  for (int g = 0; g < m->groups; g++) dp->held.order[g] = g;
}

void fr_cal_model_reset(fr_cal_model *m) {
  m->reg_sync = 0;
  m->dp_sync = 0;

  m->ctrl = FR_CAL_CTRL_RESET;
  m->order = identity_order(m->groups);
  m->settle = FR_CAL_SETTLE_RESET;
  m->acq = FR_CAL_ACQ_RESET;
  m->track = FR_CAL_TRACK_RESET;
  m->deadband = FR_CAL_DEADBAND_RESET;
  m->guard = FR_CAL_GUARD_RESET;
  memset(m->code, 0, sizeof m->code);

  memset(m->counter, 0, sizeof m->counter);
  memset(m->snap_counter, 0, sizeof m->snap_counter);
  memset(m->last_c, 0, sizeof m->last_c);
  memset(m->last_d, 0, sizeof m->last_d);
  memset(m->snap_c, 0, sizeof m->snap_c);
  memset(m->snap_d, 0, sizeof m->snap_d);

  datapath_reset(m);
  memset(&m->event, 0, sizeof m->event);
  m->pending.valid = 0;
}

fr_cal_model *fr_cal_model_new(int symbols, int groups) {
  fr_cal_model *m;
  int per_group;

  if (groups < 2 || groups > MAX_GROUPS || (groups & (groups - 1)) || symbols < groups ||
      symbols > MAX_SYMBOLS || symbols % groups) {
    fprintf(stderr, "fr_cal_model: unsupported size of %d symbols in %d groups\n", symbols, groups);
    return NULL;
  }
  per_group = symbols / groups;
  if (per_group & (per_group - 1)) {
    fprintf(stderr, "fr_cal_model: %d samples a sub-ADC is not a power of 2\n", per_group);
    return NULL;
  }

  m = (fr_cal_model *)calloc(1, sizeof *m);
  if (!m) return NULL;
  m->symbols = symbols;
  m->groups = groups;
  m->per_group = per_group;
  m->count_w = (int)FR_CAL_COUNT_W(symbols, groups);
  fr_cal_model_reset(m);
  return m;
}

void fr_cal_model_free(fr_cal_model *m) {
  free(m);
}

/* ----------------------------------------------------------------------------
 * Controller
 * ------------------------------------------------------------------------- */
static void take_settings(fr_cal_model *m, const reg_view *regs) {
  datapath *dp = &m->dp;
  block_settings *held = &dp->held;
  int updates_acq = (int)((regs->acq >> FR_CAL_ACQ_UPDATES_SHIFT) & FR_CAL_ACQ_UPDATES_MASK);
  uint32_t mode;

  for (int g = 0; g < m->groups; g++) held->order[g] = order_field(regs->order, g);
  held->tracking = dp->updates >= updates_acq;
  mode = held->tracking ? regs->track : regs->acq;
  held->block_log2 = (int)((mode >> FR_CAL_MODE_BLOCK_LOG2_SHIFT) & FR_CAL_MODE_BLOCK_LOG2_MASK);
  held->step = (int)((mode >> FR_CAL_MODE_STEP_SHIFT) & FR_CAL_MODE_STEP_MASK);
  held->deadband = (int)((regs->deadband >> (held->tracking ? FR_CAL_DEADBAND_TRACK_SHIFT
                                                            : FR_CAL_DEADBAND_ACQ_SHIFT)) &
                         FR_CAL_DEADBAND_MASK);
  held->guard_low = (int)((regs->guard >> FR_CAL_GUARD_LOW_SHIFT) & FR_CAL_GUARD_MASK);
  held->guard_high = (int)((regs->guard >> FR_CAL_GUARD_HIGH_SHIFT) & FR_CAL_GUARD_MASK);
}

static void drop_block(fr_cal_model *m) {
  datapath *dp = &m->dp;
  dp->word_in_block = 0;
  for (int i = 0; i < COUNT_DELAY; i++) dp->delay[i].in_block = 0;
}

/* Returns 1 at the decide edge */
static int controller_step(fr_cal_model *m, const reg_view *regs) {
  datapath *dp = &m->dp;

  /* The update count is cleared on leaving idle, not on entering it, so it
   * reads its last value while ENABLE is 0 */
  if (!regs->enable) {
    if (dp->phase != FR_CAL_PHASE_IDLE) drop_block(m);
    dp->phase = FR_CAL_PHASE_IDLE;
    dp->count = 0;
    dp->tracking = 0;
    return 0;
  }

  switch (dp->phase) {
  case FR_CAL_PHASE_IDLE:
    dp->phase = FR_CAL_PHASE_SETTLE;
    dp->count = regs->settle;
    dp->updates = 0;
    return 0;

  case FR_CAL_PHASE_SETTLE:
    if (dp->count > 0) {
      dp->count--;
      return 0;
    }
    take_settings(m, regs);
    memset(dp->acc, 0, sizeof dp->acc);
    dp->phase = FR_CAL_PHASE_GATHER;
    dp->count = (1 << dp->held.block_log2) - 1;
    dp->tracking = dp->held.tracking;
    m->event.block_start = 1;
    return 0;

  case FR_CAL_PHASE_GATHER:
    if (dp->count > 0) {
      dp->count--;
      return 0;
    }
    dp->phase = FR_CAL_PHASE_DECIDE;
    dp->count = FR_CAL_DECIDE_LATENCY - 2;
    return 0;

  default:
    if (dp->count > 0) {
      dp->count--;
      return 0;
    }
    dp->phase = FR_CAL_PHASE_SETTLE;
    dp->count = regs->settle;
    return 1;
  }
}

/* ----------------------------------------------------------------------------
 * Decide
 * ------------------------------------------------------------------------- */
typedef struct {
  int     decided;
  int     skipped;
  int     updated;
  int     tracking;
  int     saturations;
  int     code[MAX_GROUPS];
  int32_t c[MAX_GROUPS];
  int32_t d[MAX_GROUPS];
} decide_outcome;

static void decide(const fr_cal_model *m, const reg_view *regs, decide_outcome *out) {
  const datapath *dp = &m->dp;
  const block_settings *held = &dp->held;
  int groups = m->groups;
  int64_t pairs = ((int64_t)1 << held->block_log2) * m->per_group;
  int guard_met = 1;
  int stepped[MAX_GROUPS];
  int64_t sum = 0;
  int hold;

  memset(out, 0, sizeof *out);
  out->decided = 1;
  out->tracking = held->tracking;

  for (int k = 0; k < groups; k++) {
    out->c[k] = dp->acc[k];
    out->d[k] = dp->acc[k] - dp->acc[(k + groups - 1) % groups];
  }

  for (int k = 0; k < groups; k++) {
    int64_t scaled = 256 * (int64_t)out->c[k];
    if (held->guard_low * pairs > scaled || scaled > held->guard_high * pairs) guard_met = 0;
  }

  for (int g = 0; g < groups; g++) {
    int32_t error = out->d[held->order[g]];
    int delta = 0;
    if (error > held->deadband) delta = -held->step;
    if (error < -held->deadband) delta = held->step;
    stepped[g] = m->code[g] + delta;
    sum += stepped[g];
  }

  hold = clamp(floor_div(sum + groups / 2, groups), -held->step, held->step);

  for (int g = 0; g < groups; g++) {
    int next = stepped[g] - hold;
    if (next < FR_CAL_CODE_MIN || next > FR_CAL_CODE_MAX) out->saturations++;
    out->code[g] = clamp(next, FR_CAL_CODE_MIN, FR_CAL_CODE_MAX);
  }

  /* A frozen block outside the guard window counts as skipped */
  out->skipped = !guard_met;
  out->updated = guard_met && !regs->freeze;
  if (!out->updated) out->saturations = 0;
}

/* ----------------------------------------------------------------------------
 * Detector
 * ------------------------------------------------------------------------- */
/* Signs of the registered word against the thresholds after the last edge,
 * and the threshold steps they give */
static void sign_stage(fr_cal_model *m, int raw[MAX_SYMBOLS]) {
  datapath *dp = &m->dp;

  if (!dp->word_valid) {
    memset(raw, 0, sizeof(int) * MAX_SYMBOLS);
    return;
  }

  for (int g = 0; g < m->groups; g++) {
    int above = 0;
    for (int j = 0; j < m->per_group; j++) {
      int index = g * m->per_group + j;
      raw[index] = 64 * dp->word[index] > dp->thresh[g];
      above += raw[index];
    }
    if (2 * above > m->per_group) dp->thresh[g] = clamp(dp->thresh[g] + 1, FR_CAL_THRESH_MIN, FR_CAL_THRESH_MAX);
    if (2 * above < m->per_group) dp->thresh[g] = clamp(dp->thresh[g] - 1, FR_CAL_THRESH_MIN, FR_CAL_THRESH_MAX);
  }
}

/* Time order by the held ORDER after this edge, which a block start at this
 * edge has already replaced, and the pairs by position */
static void correlate_stage(fr_cal_model *m, const int raw[MAX_SYMBOLS], pair_counts *counts) {
  datapath *dp = &m->dp;
  int groups = m->groups;

  for (int g = 0; g < groups; g++) {
    for (int j = 0; j < m->per_group; j++) {
      dp->sign[groups * j + dp->held.order[g]] = raw[g * m->per_group + j];
    }
  }

  memset(counts, 0, sizeof *counts);
  counts->in_block = dp->word_in_block;
  dp->carry_in = dp->carry;
  for (int s = 0; s < m->symbols; s++) {
    int earlier = s == 0 ? dp->carry : dp->sign[s - 1];
    counts->count[(s + groups - 1) % groups] += earlier == dp->sign[s];
  }
  dp->carry = dp->sign[m->symbols - 1];
}

/* Counts placed at edge c+1 reach the accumulators at edge c+4 */
static void accumulate_stage(fr_cal_model *m, const pair_counts *counts) {
  datapath *dp = &m->dp;
  const pair_counts *oldest = &dp->delay[COUNT_DELAY - 1];

  if (oldest->in_block) {
    for (int k = 0; k < m->groups; k++) dp->acc[k] += oldest->count[k];
  }
  for (int i = COUNT_DELAY - 1; i > 0; i--) dp->delay[i] = dp->delay[i - 1];
  dp->delay[0] = *counts;
}

/* ----------------------------------------------------------------------------
 * Datapath edge
 * ------------------------------------------------------------------------- */
static void datapath_edge(fr_cal_model *m, const reg_view *regs, const int *word,
                          decide_outcome *outcome) {
  datapath *dp = &m->dp;
  int raw[MAX_SYMBOLS];
  pair_counts counts;

  if (controller_step(m, regs)) {
    decide(m, regs, outcome);
    if (outcome->updated && dp->updates < UPDATES_MAX) dp->updates++;
  }

  sign_stage(m, raw);
  correlate_stage(m, raw, &counts);
  accumulate_stage(m, &counts);

  dp->word_valid = 1;
  dp->word_in_block = dp->phase == FR_CAL_PHASE_GATHER;
  for (int i = 0; i < m->symbols; i++) {
    dp->word[i] = word ? fr_cal_sign_extend((unsigned)word[i], ADC_BITS) : 0;
  }
}

/* ----------------------------------------------------------------------------
 * Register file
 * ------------------------------------------------------------------------- */
typedef enum {
  REG_NONE,
  REG_CTRL,
  REG_STATUS,
  REG_ORDER,
  REG_SETTLE,
  REG_ACQ,
  REG_TRACK,
  REG_DEADBAND,
  REG_GUARD,
  REG_CNT_CTRL,
  REG_PARAM,
  REG_CODE,
  REG_THRESH,
  REG_SNAP_C,
  REG_SNAP_D,
  REG_COUNTER
} reg_kind;

static reg_kind decode(const fr_cal_model *m, uint32_t addr, int *index) {
  uint32_t offset = addr & 0x1FFCu;
  int groups = m->groups;

  *index = 0;
  switch (offset) {
  case FR_CAL_CTRL: return REG_CTRL;
  case FR_CAL_STATUS: return REG_STATUS;
  case FR_CAL_ORDER: return REG_ORDER;
  case FR_CAL_SETTLE: return REG_SETTLE;
  case FR_CAL_ACQ: return REG_ACQ;
  case FR_CAL_TRACK: return REG_TRACK;
  case FR_CAL_DEADBAND: return REG_DEADBAND;
  case FR_CAL_GUARD: return REG_GUARD;
  case FR_CAL_CNT_CTRL: return REG_CNT_CTRL;
  case FR_CAL_PARAM: return REG_PARAM;
  default: break;
  }

  if (offset >= FR_CAL_CODE(0) && offset < FR_CAL_CODE(groups)) {
    *index = (int)(offset - FR_CAL_CODE(0)) / 4;
    return REG_CODE;
  }
  if (offset >= FR_CAL_THRESH(0) && offset < FR_CAL_THRESH(groups)) {
    *index = (int)(offset - FR_CAL_THRESH(0)) / 4;
    return REG_THRESH;
  }
  if (offset >= FR_CAL_SNAP_C(0) && offset < FR_CAL_SNAP_C(groups)) {
    *index = (int)(offset - FR_CAL_SNAP_C(0)) / 4;
    return REG_SNAP_C;
  }
  if (offset >= FR_CAL_SNAP_D(0) && offset < FR_CAL_SNAP_D(groups)) {
    *index = (int)(offset - FR_CAL_SNAP_D(0)) / 4;
    return REG_SNAP_D;
  }
  if (offset >= FR_CAL_CNT_BLOCKS && offset <= FR_CAL_CNT_SATURATIONS) {
    *index = (int)(offset - FR_CAL_CNT_BLOCKS) / 4;
    return REG_COUNTER;
  }
  return REG_NONE;
}

static uint32_t status_value(const fr_cal_model *m) {
  const datapath *dp = &m->dp;
  uint32_t rail = 0;
  uint32_t value;

  for (int g = 0; g < m->groups; g++) {
    if (m->code[g] == FR_CAL_CODE_MIN || m->code[g] == FR_CAL_CODE_MAX) rail |= 1u << g;
  }
  value = dp_in_reset(m) ? FR_CAL_STATUS_DP_IN_RESET : 0;
  value |= ((uint32_t)dp->phase & FR_CAL_STATUS_PHASE_MASK) << FR_CAL_STATUS_PHASE_SHIFT;
  value |= dp->tracking ? FR_CAL_STATUS_TRACKING : 0;
  value |= rail << FR_CAL_STATUS_RAIL_SHIFT;
  value |= ((uint32_t)dp->updates & FR_CAL_STATUS_UPDATES_MASK) << FR_CAL_STATUS_UPDATES_SHIFT;
  return value;
}

static uint32_t read_value(const fr_cal_model *m, reg_kind kind, int index) {
  uint32_t diff_mask = (uint32_t)((((uint64_t)1) << (m->count_w + 1)) - 1);
  uint32_t count_mask = (uint32_t)((((uint64_t)1) << m->count_w) - 1);

  switch (kind) {
  case REG_CTRL: return m->ctrl;
  case REG_STATUS: return status_value(m);
  case REG_ORDER: return m->order;
  case REG_SETTLE: return m->settle;
  case REG_ACQ: return m->acq;
  case REG_TRACK: return m->track;
  case REG_DEADBAND: return m->deadband;
  case REG_GUARD: return m->guard;
  case REG_CNT_CTRL: return 0;
  case REG_PARAM:
    return ((uint32_t)m->symbols << FR_CAL_PARAM_SYMBOLS_SHIFT) |
           ((uint32_t)m->groups << FR_CAL_PARAM_GROUPS_SHIFT) |
           ((uint32_t)FR_CAL_DECIDE_LATENCY << FR_CAL_PARAM_DECIDE_SHIFT);
  case REG_CODE: return (uint32_t)m->code[index] & FR_CAL_CODE_MASK;
  case REG_THRESH: return (uint32_t)m->dp.thresh[index] & FR_CAL_THRESH_MASK;
  case REG_SNAP_C: return (uint32_t)m->snap_c[index] & count_mask;
  case REG_SNAP_D: return (uint32_t)m->snap_d[index] & diff_mask;
  case REG_COUNTER: return m->snap_counter[index];
  default: return 0;
  }
}

static int write_refused(const fr_cal_model *m, reg_kind kind, uint32_t data, uint32_t pstrb) {
  switch (kind) {
  case REG_CTRL:
  case REG_SETTLE:
  case REG_ACQ:
  case REG_TRACK:
  case REG_DEADBAND:
  case REG_GUARD:
  case REG_CNT_CTRL:
    return 0;
  case REG_ORDER:
    return !is_permutation(merge(m->order, data, pstrb, order_mask(m->groups)), m->groups);
  /* Refused while enabled even with no byte strobed */
  case REG_CODE:
    return (m->ctrl & FR_CAL_CTRL_ENABLE) != 0;
  default:
    return 1;
  }
}

/* ----------------------------------------------------------------------------
 * Edge
 * ------------------------------------------------------------------------- */
void fr_cal_model_edge(fr_cal_model *m, int rst_n, const int *word, const fr_cal_apb_in *apb) {
  reg_view regs = view_registers(m);
  int was_requested = dp_request(m);
  int dp_running = !dp_in_reset(m);
  decide_outcome outcome;
  fr_cal_apb_in bus;
  int lands = 0;
  uint32_t increment[FR_CAL_COUNTERS];
  int snapshot = 0;
  int clear = 0;

  if (!rst_n) {
    fr_cal_model_reset(m);
    return;
  }

  memset(&m->event, 0, sizeof m->event);
  memset(&outcome, 0, sizeof outcome);

  /* Transfer landing at this edge */
  if (m->pending.valid) {
    bus.psel = 1;
    bus.penable = 1;
    bus.pwrite = 1;
    bus.paddr = m->pending.addr;
    bus.pwdata = m->pending.data;
    bus.pstrb = 0xFu;
    m->pending.valid = 0;
    lands = fr_cal_model_ready(m);
  } else if (apb) {
    bus = *apb;
    lands = fr_cal_model_ready(m) && apb->psel && apb->penable;
  }

  /* Datapath, from the registers after the last edge */
  if (dp_running) datapath_edge(m, &regs, word, &outcome);

  if (outcome.decided) {
    m->event.decided = 1;
    m->event.skipped = outcome.skipped;
    m->event.frozen = !outcome.skipped && !outcome.updated;
    m->event.updated = outcome.updated;
    m->event.tracking = outcome.tracking;
    m->event.saturations = outcome.saturations;
    if (outcome.updated) memcpy(m->code, outcome.code, sizeof m->code);
  }

  memset(increment, 0, sizeof increment);
  if (outcome.decided) {
    increment[FR_CAL_COUNTER_BLOCKS] = 1;
    increment[FR_CAL_COUNTER_SKIPPED] = (uint32_t)outcome.skipped;
    increment[FR_CAL_COUNTER_UPDATES_ACQ] = (uint32_t)(outcome.updated && !outcome.tracking);
    increment[FR_CAL_COUNTER_UPDATES_TRACK] = (uint32_t)(outcome.updated && outcome.tracking);
    increment[FR_CAL_COUNTER_SATURATIONS] = (uint32_t)outcome.saturations;
  }

  /* Register writes */
  if (lands && bus.pwrite) {
    int index;
    reg_kind kind = decode(m, bus.paddr, &index);

    if (kind != REG_NONE && !write_refused(m, kind, bus.pwdata, bus.pstrb)) {
      switch (kind) {
      case REG_CTRL: m->ctrl = merge(m->ctrl, bus.pwdata, bus.pstrb, CTRL_MASK); break;
      case REG_ORDER: m->order = merge(m->order, bus.pwdata, bus.pstrb, order_mask(m->groups)); break;
      case REG_SETTLE: m->settle = merge(m->settle, bus.pwdata, bus.pstrb, SETTLE_MASK); break;
      case REG_ACQ: m->acq = merge(m->acq, bus.pwdata, bus.pstrb, ACQ_MASK); break;
      case REG_TRACK: m->track = merge(m->track, bus.pwdata, bus.pstrb, TRACK_MASK); break;
      case REG_DEADBAND: m->deadband = merge(m->deadband, bus.pwdata, bus.pstrb, DEADBAND_MASK); break;
      case REG_GUARD: m->guard = merge(m->guard, bus.pwdata, bus.pstrb, GUARD_MASK); break;
      case REG_CODE: {
        uint32_t bits = merge((uint32_t)m->code[index] & FR_CAL_CODE_MASK, bus.pwdata, bus.pstrb,
                              FR_CAL_CODE_MASK);
        m->code[index] = fr_cal_sign_extend(bits, 9);
        break;
      }
      case REG_CNT_CTRL:
        if (bus.pstrb & 1u) {
          snapshot = (bus.pwdata & FR_CAL_CNT_CTRL_SNAPSHOT) != 0;
          clear = (bus.pwdata & FR_CAL_CNT_CTRL_CLEAR) != 0;
        }
        break;
      default: break;
      }
    }
  }

  /* Snapshot of the values after the last edge, then the counts of this edge */
  if (snapshot) {
    memcpy(m->snap_counter, m->counter, sizeof m->counter);
    memcpy(m->snap_c, m->last_c, sizeof m->last_c);
    memcpy(m->snap_d, m->last_d, sizeof m->last_d);
  }
  for (int i = 0; i < FR_CAL_COUNTERS; i++) {
    m->counter[i] = add_saturate(clear ? 0 : m->counter[i], increment[i]);
  }
  if (outcome.decided) {
    memcpy(m->last_c, outcome.c, sizeof m->last_c);
    memcpy(m->last_d, outcome.d, sizeof m->last_d);
  }

  /* Reset synchronizers */
  if (m->reg_sync < SYNC_STAGES) m->reg_sync++;
  if (was_requested || dp_request(m)) {
    m->dp_sync = 0;
  } else if (m->dp_sync < SYNC_STAGES) {
    m->dp_sync++;
  }
  if (dp_in_reset(m)) datapath_reset(m);
}

/* ----------------------------------------------------------------------------
 * Bus response
 * ------------------------------------------------------------------------- */
int fr_cal_model_ready(const fr_cal_model *m) {
  return m->reg_sync >= SYNC_STAGES;
}

int fr_cal_model_respond(const fr_cal_model *m, const fr_cal_apb_in *apb, uint32_t *prdata,
                         int *pslverr) {
  int ready = fr_cal_model_ready(m);
  uint32_t data = 0;
  int error = 0;

  /* The setup phase is answered with zeros */
  if (ready && apb && apb->psel && apb->penable) {
    int index;
    reg_kind kind = decode(m, apb->paddr, &index);
    if (apb->pwrite) {
      error = kind == REG_NONE || write_refused(m, kind, apb->pwdata, apb->pstrb);
    } else if (kind == REG_NONE) {
      error = 1;
    } else {
      data = read_value(m, kind, index);
    }
  }
  if (prdata) *prdata = data;
  if (pslverr) *pslverr = error;
  return ready;
}

uint32_t fr_cal_model_peek(const fr_cal_model *m, uint32_t addr, int *pslverr) {
  int index;
  reg_kind kind = decode(m, addr, &index);
  if (pslverr) *pslverr = kind == REG_NONE;
  return kind == REG_NONE ? 0 : read_value(m, kind, index);
}

int fr_cal_model_write(fr_cal_model *m, uint32_t addr, uint32_t data) {
  int index;
  reg_kind kind = decode(m, addr, &index);

  if (!fr_cal_model_ready(m)) return 1;
  m->pending.valid = 1;
  m->pending.addr = addr;
  m->pending.data = data;
  return kind == REG_NONE || write_refused(m, kind, data, 0xFu);
}

/* ----------------------------------------------------------------------------
 * Accessors
 * ------------------------------------------------------------------------- */
static int group_ok(const fr_cal_model *m, int group) {
  return group >= 0 && group < m->groups;
}

int fr_cal_model_code(const fr_cal_model *m, int group) {
  return group_ok(m, group) ? m->code[group] : 0;
}

int fr_cal_model_dp_in_reset(const fr_cal_model *m) {
  return dp_in_reset(m);
}

int fr_cal_model_thresh(const fr_cal_model *m, int group) {
  return group_ok(m, group) ? m->dp.thresh[group] : 0;
}

int fr_cal_model_phase(const fr_cal_model *m) {
  return m->dp.phase;
}

int fr_cal_model_phase_count(const fr_cal_model *m) {
  return m->dp.count;
}

int fr_cal_model_updates(const fr_cal_model *m) {
  return m->dp.updates;
}

int fr_cal_model_tracking(const fr_cal_model *m) {
  return m->dp.tracking;
}

uint32_t fr_cal_model_counter(const fr_cal_model *m, int which) {
  return which >= 0 && which < FR_CAL_COUNTERS ? m->counter[which] : 0;
}

int32_t fr_cal_model_last_count(const fr_cal_model *m, int position) {
  return group_ok(m, position) ? m->last_c[position] : 0;
}

int32_t fr_cal_model_last_diff(const fr_cal_model *m, int position) {
  return group_ok(m, position) ? m->last_d[position] : 0;
}

int32_t fr_cal_model_block_count(const fr_cal_model *m, int position) {
  return group_ok(m, position) ? m->dp.acc[position] : 0;
}

int fr_cal_model_sign(const fr_cal_model *m, int slot) {
  return slot >= 0 && slot < m->symbols ? m->dp.sign[slot] : 0;
}

int fr_cal_model_carry(const fr_cal_model *m) {
  return m->dp.carry_in;
}

const fr_cal_event *fr_cal_model_event(const fr_cal_model *m) {
  return &m->event;
}

int fr_cal_model_symbols(const fr_cal_model *m) {
  return m->symbols;
}

int fr_cal_model_groups(const fr_cal_model *m) {
  return m->groups;
}
