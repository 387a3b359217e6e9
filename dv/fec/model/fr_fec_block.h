/* ============================================================================
 * fr_fec_block.h
 * Transmit side and block state of the FEC model
 * ============================================================================
 */
#ifndef FR_FEC_BLOCK_H
#define FR_FEC_BLOCK_H

#include <stdint.h>

#include "fr_fec_core.h"

/* ----------------------------------------------------------------------------
 * Guards
 * ------------------------------------------------------------------------- */
/* Clocks that the block may take, beyond the model's own timing, for a lane
 * event to act (a tag, a status change, the end of alignment) and for a lane
 * word to reach the gearbox. The specification leaves these free, so every
 * outcome that depends on them is accepted either way inside the guard, or
 * the run is marked undecidable. */
#define LANE_GUARD      24
#define RESTART_GUARD   8
#define DP_RESET_GUARD  4
#define RUN_GUARD       16

/* ----------------------------------------------------------------------------
 * Scenario
 * ------------------------------------------------------------------------- */
enum {
  ITEM_SYMBOLS,
  ITEM_BURST_UNITS,
  ITEM_BURST_BITS,
  ITEM_CORRUPT,
  ITEM_MARKER_BITS,
  ITEM_PLANT,
  ITEM_SLIP,
  ITEM_STALL,
  ITEM_SYNDROME,
  ITEM_LABEL,
  ITEM_KINDS
};

typedef struct {
  int kind;
  long a, b, c, d;
} fec_item_t;

#define MAX_ITEMS 4096

typedef struct {
  int am_period;
  int marker_phase;
  int count0;
  int perm[FEC_MAX_LANES];
  long skew_bits[FEC_MAX_LANES];
  int gap_period[FEC_MAX_LANES];
  int gap_phase[FEC_MAX_LANES];
  int errors_min, errors_max;
  long errors_from, errors_to;
  int items;
  fec_item_t item[MAX_ITEMS];
} fec_scenario_t;

/* ----------------------------------------------------------------------------
 * Transmit side
 * ------------------------------------------------------------------------- */
typedef struct {
  long index;
  int marker;
  long instance;
  gf_t sent[2][FEC_N];
  gf_t received[2][FEC_N];
  int errors[2];
} fec_tx_pair_t;

#define TX_CACHE 64

#define STREAM_BITS   (1L << 16)
#define STREAM_LIMBS  (STREAM_BITS / 64)
#define MARKS         256

/* Start of a marker or of a planted sync field in a physical stream */
typedef struct {
  long position;
  long pair;
  int planted;
} fec_mark_t;

typedef struct {
  uint64_t buffer[STREAM_LIMBS];
  long produced;
  long consumed;
  long next_pair;
  long prefix_left;
  fec_mark_t mark[MARKS];
  long marks_head, marks_tail;
  long next_gap;
  long words;
} fec_stream_t;

/* ----------------------------------------------------------------------------
 * Lane side
 * ------------------------------------------------------------------------- */
enum { LOCK_SEARCH = 0, LOCK_CONFIRM = 1, LOCK_LOCKED = 2 };

typedef struct {
  uint64_t bits[FEC_WORD_LIMBS];
  long edge;
  long stream_position;
  int marked;
} fec_word_t;

typedef struct {
  fec_word_t word[FEC_HISTORY];
  long accepted;
  int state;
  long search_from;
  int resume_next;
  long expected;
  int lane_number;
  int count;
  int good;
  int bad;
  int tag_valid;
  long tag_word;
  int tag_offset;
  int tag_count;
  long marked_edge;
  int near_overflow;
  uint32_t offsets_seen[8];
} fec_lane_t;

enum { ALIGN_WAIT, ALIGN_IDLE, ALIGN_ATTEMPT, ALIGN_ALIGNED };

/* Settings as the lane side took them */
typedef struct {
  int am_period;
  int tolerance;
  int confirm;
  int loss;
  int run;
} fec_taken_t;

/* ----------------------------------------------------------------------------
 * Pairs
 * ------------------------------------------------------------------------- */
enum { PAIR_REQUIRED = 0, PAIR_OPTIONAL = 1 };

typedef struct {
  long id;
  long tx_index;
  long complete_edge;
  int alignment;
  long index;
  int marker;
  int status;
  int group;
  gf_t received[2][FEC_N];
  fec_decode_t result[2];
  int lane_symbols[FEC_MAX_LANES];
} fec_pair_t;

#define PAIR_QUEUE 256

/* ----------------------------------------------------------------------------
 * Counters
 * ------------------------------------------------------------------------- */
enum {
  CNT_PAIRS,
  CNT_CW_CORRECTED,
  CNT_CW_UNCORRECTABLE,
  CNT_SYMBOLS,
  CNT_BITS,
  CNT_ALIGN_LOSS,
  CNT_SKEW_ERR,
  CNT_LANE_SYMBOLS,
  CNT_MISMATCH = CNT_LANE_SYMBOLS + FEC_MAX_LANES,
  CNT_LOCK_LOSS = CNT_MISMATCH + FEC_MAX_LANES,
  CNT_HIST = CNT_LOCK_LOSS + FEC_MAX_LANES,
  COUNTERS = CNT_HIST + FEC_HIST_BINS
};

typedef struct {
  uint64_t low, high;
} fec_range_t;

/* A count that lands somewhere in [first, last], or perhaps never */
typedef struct {
  int counter;
  uint64_t amount;
  long first, last;
  int maybe;
} fec_event_t;

#define MAX_EVENTS 8192

/* ----------------------------------------------------------------------------
 * Register history
 * ------------------------------------------------------------------------- */
#define HISTORY_STEPS 64

typedef struct {
  long edge[HISTORY_STEPS];
  uint32_t value[HISTORY_STEPS];
  uint32_t unknown[HISTORY_STEPS];
  int head, size;
} fec_history_t;

/* ----------------------------------------------------------------------------
 * Model
 * ------------------------------------------------------------------------- */
#define MESSAGES 64
#define MESSAGE_SIZE 512
#define MODE_STEPS 256

typedef struct {
  /* Build */
  int lanes;
  int skew_words;
  int units;
  int pair_words;
  int lane_pair_bits;
  int am_period_min;
  int count_width;
  int bits_width;
  int decode_latency;
  uint64_t seed;

  /* Transmit side */
  fec_scenario_t scenario;
  fec_tx_pair_t cache[TX_CACHE];
  fec_stream_t stream[FEC_MAX_LANES];
  int lanes_started;
  long start_edge;
  int next_valid[FEC_MAX_LANES];
  uint64_t next_data[FEC_MAX_LANES][FEC_WORD_LIMBS];
  fec_random_t idle_random;

  /* Edge and resets */
  long edge;
  int rst_n;
  int release_edges;
  int dp_reset;
  long lane_release_edge;
  long dp_reset_edge;

  /* Registers */
  int correct, indicate;
  int am_period, tolerance, confirm, loss, run;
  fec_taken_t taken;
  int write_pending;
  unsigned write_address;
  uint32_t write_data;
  unsigned write_strb;
  long last_restart_edge;
  long mode_edge[MODE_STEPS];
  int mode_value[MODE_STEPS];
  int modes;

  /* Lane side */
  fec_lane_t lane[FEC_MAX_LANES];
  int align_state;
  long complete_edge;
  long last_wait_tag_edge;
  long attempt_start;
  int attempt_count;
  unsigned attempt_lanes;
  long attempt_tag_edge[FEC_MAX_LANES];
  long last_fail_edge;
  int skew[FEC_MAX_LANES];
  long aligned_pair[FEC_MAX_LANES];
  int skew_known;
  int alignment;
  long aligned_edge;

  /* Read side and gearbox */
  int reading;
  long read_base[FEC_MAX_LANES];
  int read_offset[FEC_MAX_LANES];
  int read_logical[FEC_MAX_LANES];
  long reads;
  long reads_before[2];
  long speculate_until;
  int speculate_group;
  uint64_t gather[FEC_MAX_LANES][FEC_PAIR_BITS / 64 + 8];
  int gathered;
  long pair_index;
  long tx_base;
  int run_length;
  int read_slack;

  /* Resume guards */
  long guard_first, guard_last;
  long loss_event_edge;

  /* Pairs */
  fec_pair_t *queue;
  int queue_head, queue_size;
  long next_pair_id;
  int groups;
  long pairs_made;
  long pairs_checked;
  int closed_group;

  /* Counters */
  fec_range_t live[COUNTERS];
  fec_range_t snapshot[COUNTERS];
  fec_event_t event[MAX_EVENTS];
  int events;

  /* Status history */
  fec_history_t status;
  fec_history_t lane_status[FEC_MAX_LANES];

  /* Findings */
  char message[MESSAGES][MESSAGE_SIZE];
  int message_head, message_count;
  int failures;
  int undecidable;
  long skew_errors;
  long align_losses;
  long attempts;
  long attempt_drops;
  long drop_clock;
} fec_model_t;

/* ----------------------------------------------------------------------------
 * Functions between the model's files
 * ------------------------------------------------------------------------- */
void model_note(fec_model_t *m, int failure, const char *format, ...)
    __attribute__((format(printf, 3, 4)));

void tx_init(fec_model_t *m);
const fec_tx_pair_t *tx_pair(fec_model_t *m, long n);
void tx_step(fec_model_t *m);
int tx_quiet(fec_model_t *m, int edges);
int tx_next_marked(fec_model_t *m, int p);
long tx_next_position(const fec_model_t *m, int p);
long tx_mark_pair(fec_model_t *m, int lane, long position, int *planted);
int tx_item_kind(const char *name);

void block_init(fec_model_t *m);
void block_edge(fec_model_t *m, int rst_n);
int block_apb(fec_model_t *m, int write, unsigned address, uint32_t wdata, unsigned strb,
              uint32_t prdata, int pslverr);
int block_pready(const fec_model_t *m);
int block_mode(const fec_model_t *m, long first_edge);
void block_accept(fec_model_t *m, int index, long first_edge);
void block_release(fec_model_t *m);

#endif
