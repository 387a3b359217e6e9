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
 * Instance
 * ------------------------------------------------------------------------- */
fr_cal_model *fr_cal_model_new(int symbols, int groups);
void          fr_cal_model_free(fr_cal_model *m);

/* rst_n low: every register to its reset value at once, codes 0 */
void fr_cal_model_reset(fr_cal_model *m);

/* One rising edge of clk. word holds the ADC word captured at this edge,
 * sample j of sub-ADC g at word[g * (symbols / groups) + j]. apb holds the
 * APB inputs at this edge (NULL for an idle bus), and rst_n the reset input
 * at this edge. */
void fr_cal_model_edge(fr_cal_model *m, int rst_n, const int *word, const fr_cal_apb_in *apb);

/* The APB response driven before the next edge for these inputs, from the
 * state after the last edge. Returns pready. */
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
 * drive no bus: it takes effect with that edge. Returns 1 for PSLVERR. */
int fr_cal_model_write(fr_cal_model *m, uint32_t addr, uint32_t data);

#endif
