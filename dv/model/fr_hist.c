/* ============================================================================
 * fr_hist.c
 * Eye histogram bins and their clear
 * ============================================================================
 */
#include <string.h>

#include "fr_core.h"

#define BIN_MAX    0xFFFFFFFFu
#define NO_EDGE    (-1)
#define LEVEL_BINS 256

int fr_hist_bin_of(int decision, int z) {
  return LEVEL_BINS * decision + fr_sat8(z, NULL) + LEVEL_BINS / 2;
}

/* The RAM holds no reset value, so a reset leaves a clear pending that starts
 * at the first edge after the reset synchronizer. */
void fr_hist_reset(fr_hist *hist) {
  memset(hist, 0, sizeof *hist);
  for (int i = 0; i < FR_HIST_RING; i++) {
    hist->offer_edge[i] = NO_EDGE;
    hist->count_edge[i] = NO_EDGE;
  }
  hist->pending = 1;
  hist->clear_edge = INT64_MIN / 2;
}

/* The sample of a word, to enter at the edge given if sampling is open then */
void fr_hist_offer(fr_hist *hist, int64_t edge, int bin) {
  hist->offer_edge[edge % FR_HIST_RING] = edge;
  hist->offer_bin[edge % FR_HIST_RING] = bin;
}

static int in_flight(const fr_hist *hist) {
  for (int i = 0; i < FR_HIST_RING; i++)
    if (hist->count_edge[i] != NO_EDGE) return 1;
  return 0;
}

int fr_hist_busy(const fr_hist *hist) {
  return in_flight(hist) || hist->pending || hist->running;
}

/* Bins 2w and 2w + 1 of every level share RAM word w */
static void zero_word(fr_hist *hist, int word) {
  for (int d = 0; d < FR_LEVELS; d++) {
    hist->bin[LEVEL_BINS * d + 2 * word] = 0;
    hist->bin[LEVEL_BINS * d + 2 * word + 1] = 0;
  }
}

/* One rising edge. run is HIST_CTRL.RUN as it stood before the edge, clear a
 * CLEAR landing at it, dp_reset a datapath reset landing at it. */
void fr_hist_edge(fr_hist *hist, int64_t edge, int run, int clear, int dp_reset) {
  int flying = in_flight(hist);
  int closed = hist->pending || hist->running;
  int slot = (int)(edge % FR_HIST_RING);

  /* clear start once the samples before it are counted */
  if (hist->pending && edge > hist->clear_edge && !flying) {
    hist->pending = 0;
    hist->running = 1;
    hist->start_edge = edge;
  }

  /* count */
  if (hist->count_edge[slot] == edge) {
    uint32_t *bin = &hist->bin[hist->count_bin[slot]];
    if (*bin != BIN_MAX) (*bin)++;
    hist->count_edge[slot] = NO_EDGE;
  }

  /* zero one RAM word a clock */
  if (hist->running) {
    int word = (int)(edge - hist->start_edge);
    zero_word(hist, word);
    if (word == FR_HIST_RAM_WORDS - 1) hist->running = 0;
  }

  /* entry */
  if (hist->offer_edge[slot] == edge) {
    if (run && !closed && !clear) {
      int64_t counted = edge + (FR_HIST_COUNT - FR_HIST_ENTRY);
      hist->count_edge[counted % FR_HIST_RING] = counted;
      hist->count_bin[counted % FR_HIST_RING] = hist->offer_bin[slot];
    }
    hist->offer_edge[slot] = NO_EDGE;
  }

  /* A datapath reset drops the words still in the datapath, and the samples
   * that have entered are counted. */
  if (dp_reset)
    for (int i = 0; i < FR_HIST_RING; i++) hist->offer_edge[i] = NO_EDGE;

  /* A CLEAR during a clear starts it again from word 0 */
  if (clear) {
    hist->pending = 1;
    hist->running = 0;
    hist->clear_edge = edge;
  }
}
