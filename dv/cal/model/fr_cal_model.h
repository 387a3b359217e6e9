/* ============================================================================
 * fr_cal_model.h
 * Calibration engine reference model interface
 * ============================================================================
 */
#ifndef FR_CAL_MODEL_H
#define FR_CAL_MODEL_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * APB signals at one edge
 * ------------------------------------------------------------------------- */
typedef struct {
  int      psel;
  int      penable;
  int      pwrite;
  uint32_t paddr;
  uint32_t pwdata;
  uint32_t pstrb;
} fr_cal_apb_in;

typedef struct fr_cal_model fr_cal_model;

/* ----------------------------------------------------------------------------
 * Monitor counters, in register order
 * ------------------------------------------------------------------------- */
enum {
  FR_CAL_COUNTER_BLOCKS,
  FR_CAL_COUNTER_SKIPPED,
  FR_CAL_COUNTER_UPDATES_ACQ,
  FR_CAL_COUNTER_UPDATES_TRACK,
  FR_CAL_COUNTER_SATURATIONS,
  FR_CAL_COUNTERS
};

/* What the last edge did, all 0 at an edge without a decide */
typedef struct {
  int decided;
  int skipped;
  int frozen;
  int updated;
  int tracking;
  int saturations;
  int block_start;
} fr_cal_event;

/* ----------------------------------------------------------------------------
 * Instance
 * ------------------------------------------------------------------------- */
/* NULL for a size the engine is not built at */
fr_cal_model *fr_cal_model_new(int symbols, int groups);
void          fr_cal_model_free(fr_cal_model *m);

/* rst_n low: every register to its reset value at once, codes 0 */
void fr_cal_model_reset(fr_cal_model *m);

/* One rising edge of clk. word holds the ADC word captured at this edge,
 * sample j of sub-ADC g at word[g * (symbols / groups) + j], 6-bit two's
 * complement (NULL for a word of zeros). apb holds the APB inputs at this
 * edge (NULL for an idle bus), and rst_n the reset input at this edge. The
 * first edge with rst_n high is the first edge after its release. */
void fr_cal_model_edge(fr_cal_model *m, int rst_n, const int *word, const fr_cal_apb_in *apb);

/* The APB response driven before the next edge for these inputs, from the
 * state after the last edge. Returns pready. prdata and pslverr are those of
 * an access phase (psel and penable high) and 0 outside it. */
int fr_cal_model_respond(const fr_cal_model *m, const fr_cal_apb_in *apb, uint32_t *prdata,
                         int *pslverr);

/* ----------------------------------------------------------------------------
 * State after the last edge
 * ------------------------------------------------------------------------- */
int fr_cal_model_code(const fr_cal_model *m, int group);

/* The value a read of addr landing at the next edge returns, and whether it
 * would answer PSLVERR */
uint32_t fr_cal_model_peek(const fr_cal_model *m, uint32_t addr, int *pslverr);

/* A write of a whole register that lands at the next edge, for programs that
 * drive no bus: it takes effect with that edge. Returns 1 for PSLVERR. The
 * write replaces the bus inputs of that edge. While pready is low it cannot
 * land, is dropped and returns 1. */
int fr_cal_model_write(fr_cal_model *m, uint32_t addr, uint32_t data);

/* 1 while pready is high */
int fr_cal_model_ready(const fr_cal_model *m);

/* STATUS.DP_IN_RESET */
int fr_cal_model_dp_in_reset(const fr_cal_model *m);

/* Threshold T[g] in 1/64 LSB */
int fr_cal_model_thresh(const fr_cal_model *m, int group);

/* Controller phase (FR_CAL_PHASE_IDLE .. FR_CAL_PHASE_DECIDE), the count of
 * that phase, the update count and the mode taken at the last block start */
int fr_cal_model_phase(const fr_cal_model *m);
int fr_cal_model_phase_count(const fr_cal_model *m);
int fr_cal_model_updates(const fr_cal_model *m);
int fr_cal_model_tracking(const fr_cal_model *m);

/* Live counter (FR_CAL_COUNTER_BLOCKS ..), not the snapshot */
uint32_t fr_cal_model_counter(const fr_cal_model *m, int which);

/* C(k) and D(k) of the last decided block, not the snapshot */
int32_t fr_cal_model_last_count(const fr_cal_model *m, int position);
int32_t fr_cal_model_last_diff(const fr_cal_model *m, int position);

/* The block accumulator of position k. A word captured at edge c is in it
 * after edge c + COUNT_LATENCY, and it restarts from 0 at each block start. */
int32_t fr_cal_model_block_count(const fr_cal_model *m, int position);

/* Sign bit of time slot s of the last word placed in time order (the word
 * captured one edge before the last), and the bit carried into it */
int fr_cal_model_sign(const fr_cal_model *m, int slot);
int fr_cal_model_carry(const fr_cal_model *m);

const fr_cal_event *fr_cal_model_event(const fr_cal_model *m);

int fr_cal_model_symbols(const fr_cal_model *m);
int fr_cal_model_groups(const fr_cal_model *m);

#endif
