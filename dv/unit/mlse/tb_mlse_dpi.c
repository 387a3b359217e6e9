/* ============================================================================
 * tb_mlse_dpi.c
 * Model calls of the MLSE unit testbench
 * ============================================================================
 */
#include "fr_mlse.h"

static fr_mlse_obs window[FR_MLSE_STEPS];
static int decision[FR_MLSE_BLOCK];

/* ----------------------------------------------------------------------------
 * Window of one block
 * ------------------------------------------------------------------------- */
void fr_mlse_tb_observe(int step, int y, int a, int nrz) {
  if (step < 0 || step >= FR_MLSE_STEPS) return;
  window[step].y = y;
  window[step].a = a;
  window[step].nrz = nrz;
}

/* Runs the block over the window and returns its largest spread */
int fr_mlse_tb_block(int previous_nrz) {
  return fr_mlse_block(window, previous_nrz, decision);
}

int fr_mlse_tb_decision(int index) {
  if (index < 0 || index >= FR_MLSE_BLOCK) return -1;
  return decision[index];
}
