/* ============================================================================
 * fr_fec_model.h
 * FEC reference model functions imported by the testbench
 * ============================================================================
 */
#ifndef FR_FEC_MODEL_H
#define FR_FEC_MODEL_H

/* ----------------------------------------------------------------------------
 * Scenario keys
 *
 *   Key             Index  Default       Meaning
 *   am_period       -      19            Transmitted marker period in pairs
 *   marker_phase    -      3             Pair of the first marker after the start
 *   count0          -      random        Marker count of the first marker
 *   perm            p      p             Logical lane carried by physical lane p
 *   skew_bits       p      0             Random bits sent on lane p ahead of the first pair
 *   gap_period      p      0             One invalid clock about every so many clocks, 0 none
 *   gap_phase       p      0             Clocks from the start to the first gap
 *   errors_min      -      0             Random symbol errors in each codeword, at least
 *   errors_max      -      0             ... and at most (0 turns them off)
 *   errors_from     -      0             First pair with random errors
 *   errors_to       -      huge          Last pair with random errors
 *   count_width     -      32            Width of the counters as built
 *   bits_width      -      48            Width of CNT_BITS as built
 *
 * Random errors leave the marker units of a marker pair alone. Items add
 * single events, each with up to four numbers:
 *
 *   Item         a          b          c            d
 *   symbols      pair       codeword   errors       -           (codeword 2 is both)
 *   burst_units  pair       lane       first unit   units       (every unit both symbols)
 *   burst_bits   pair       lane       first bit    bits        (every symbol touched in error)
 *   corrupt      lane       first pair last pair    -           (random symbols on the lane)
 *   marker_bits  pair       lane       bits         -           (distinct bits of the marker)
 *   plant        pair       lane       lane unit    fields      (lane + 256 count, or -1 invalid)
 *   slip         phys lane  pair       lane unit    bits        (-2 drops, +2 adds, before the unit)
 *   stall        phys lane  clock      clocks       -           (valid low, from the lane start)
 *   syndrome     pair       codeword   -            -           (S0 = 1, Sj = alpha^(100(j-1)))
 *   label        lane       label      until pair   -           (lane number sent in markers)
 *
 * Lanes, units and bits are those of logical lanes, counted within the pair.
 * ------------------------------------------------------------------------- */

/* ----------------------------------------------------------------------------
 * Call order at rising edge t
 *
 * The lane words of edge t are taken from fec_model_lane_valid and
 * fec_model_lane_data after the call for edge t - 1. When an APB transfer
 * lands at edge t, fec_model_apb is called first with the answer seen before
 * the edge, and returns nonzero when the specification does not allow it.
 * fec_model_edge then takes the edge with the value rst_n had at it. A pair
 * whose first word is presented at edge t is handed to fec_model_accept
 * with that edge. Findings are read with fec_model_message until it returns
 * an empty string.
 * ------------------------------------------------------------------------- */

void *fec_model_new(int lanes, int skew_words, int decode_latency, int seed);
void fec_model_free(void *model);
int fec_model_set(void *model, const char *key, int index, int value);
int fec_model_add(void *model, const char *kind, int a, int b, int c, int d);
void fec_model_start_lanes(void *model);

int fec_model_lane_valid(void *model, int lane);
int fec_model_lane_data(void *model, int lane, int chunk);
int fec_model_apb(void *model, int write, int addr, int wdata, int strb, int prdata, int pslverr);
void fec_model_edge(void *model, int rst_n);
int fec_model_pready(void *model);
int fec_model_quiet(void *model, int edges);

int fec_model_failures(void *model);
const char *fec_model_message(void *model);
int fec_model_get(void *model, const char *key, int index);

/* Expected pairs, oldest first */
int fec_model_pairs(void *model);
int fec_model_pair_info(void *model, int index, const char *field);
int fec_model_pair_chunk(void *model, int index, int word, int mode, int chunk);
int fec_model_mode(void *model, int first_edge);
void fec_model_accept(void *model, int index, int first_edge);
void fec_model_drop(void *model);
void fec_model_discard(void *model, int index);

#endif
