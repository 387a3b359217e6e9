/* ============================================================================
 * fr_core.h
 * Channel, receivers and register model of the C model
 * ============================================================================
 */
#ifndef FR_CORE_H
#define FR_CORE_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Sizes
 * ------------------------------------------------------------------------- */
#define FR_MAX_SYMBOLS   128
#define FR_MAX_GROUPS    8
#define FR_FFE_TAPS      8
#define FR_FFE_HISTORY   14
#define FR_PULSE_TAPS    32
#define FR_WORD_CHUNKS   (2 * FR_MAX_SYMBOLS / 32)
#define FR_LEVEL_UNIT    24

#define FR_RX_LATENCY      6
#define FR_APPLY_LATENCY   3
#define FR_RELEASE_LATENCY 3
#define FR_COUNT_LATENCY   4
#define FR_LOOP_LATENCY    9
#define FR_SWITCH_HOLD     23
#define FR_SYNC_EDGES      2
#define FR_ADAPT_LATENCY   9
#define FR_HIST_ENTRY      6
#define FR_HIST_COUNT      8
#define FR_LEVELS          4

/* slip of an ADC word */
#define FR_SLIP_NONE       0
#define FR_SLIP_FORWARD    1
#define FR_SLIP_BACKWARD   2

/* ----------------------------------------------------------------------------
 * Number formats
 * ------------------------------------------------------------------------- */
int64_t fr_round(int64_t value, int shift);
int     fr_sat8(int64_t value, int *saturated);
int     fr_level(int decision);
int     fr_sign_extend(uint32_t value, int bits);
void    fr_solve_taps(double matrix[FR_FFE_TAPS][FR_FFE_TAPS + 1], double *result);

/* ----------------------------------------------------------------------------
 * Random numbers
 * ------------------------------------------------------------------------- */
typedef struct {
  uint64_t state[4];
  int      spare_valid;
  double   spare;
} fr_random;

void     fr_random_seed(fr_random *random, uint64_t seed);
uint64_t fr_random_next(fr_random *random);
double   fr_random_uniform(fr_random *random);
double   fr_random_gauss(fr_random *random);

/* ----------------------------------------------------------------------------
 * Transmitter, channel and AFE
 * ------------------------------------------------------------------------- */
/* power of two */
#define FR_TX_RING 8192

/* pulse taps and the interpolation kernel's reach on both sides */
#define FR_RESPONSE_TAPS (FR_PULSE_TAPS + 16)

/* pulse response at one fraction of a UI past a whole-UI instant */
typedef struct {
  int    formed;
  double fraction;
  double response[FR_RESPONSE_TAPS];
} fr_response;

typedef struct {
  /* settings */
  int    symbols;
  int    groups;
  int    tx_random;
  int    tx_nrz;
  int    tx_gray;
  int    tx_precode;
  double pulse[FR_PULSE_TAPS];
  int    pulse_main;
  int    noise_on;
  double snr_db;
  double sj_amp;
  double sj_freq;
  double ppm;
  double delay;
  int    afe_order[FR_MAX_GROUPS];
  double adc_gain[FR_MAX_GROUPS];
  double adc_offset[FR_MAX_GROUPS];
  double adc_skew[FR_MAX_GROUPS];
  double adc_drift[FR_MAX_GROUPS];
  int    afe_latency;
  int    quantize;
  double noise_rms;
  double phase_step;
  int64_t phase_step_word;

  /* transmitter */
  fr_random data_random;
  fr_random noise_random;
  uint32_t  prbs;
  int       last_level;
  int64_t   next_symbol;
  int8_t    level[FR_TX_RING];

  /* AFE phase */
  int     code_queue[16];
  int     restarted;
  int     last_code;
  int     unwrapped;
  int64_t forward_slips;
  int64_t backward_slips;
  int64_t word;

  /* AFE skew trim, by sub-ADC */
  int    skew_pending[FR_MAX_GROUPS];
  int    skew_queue[16][FR_MAX_GROUPS];
  int    skew_applied[FR_MAX_GROUPS];
  double skew_instant[FR_MAX_GROUPS];

  /* response of each sub-ADC at its last fraction, and the pulse behind it */
  fr_response table[FR_MAX_GROUPS];
  double      table_pulse[FR_PULSE_TAPS];
  int         table_main;

  /* word captured at the next edge, [group][sample] */
  int     sample[FR_MAX_SYMBOLS];
  double  analog[FR_MAX_SYMBOLS];
  int64_t sample_symbol[FR_MAX_SYMBOLS];

  /* the same word in time order */
  int64_t slot_symbol[FR_MAX_SYMBOLS];
  double  slot_phase[FR_MAX_SYMBOLS];
} fr_channel;

void   fr_channel_init(fr_channel *channel, int symbols, int groups, uint32_t seed);
void   fr_channel_reseed(fr_channel *channel, uint32_t seed);
int    fr_channel_key(fr_channel *channel, const char *name, int index, double value);
int    fr_channel_array_key(const char *name);
void   fr_channel_restart(fr_channel *channel);
void   fr_channel_step(fr_channel *channel, int code);
void   fr_channel_skew_code(fr_channel *channel, const int *codes);
int    fr_channel_skew_applied(const fr_channel *channel, int group);
double fr_channel_instant(const fr_channel *channel, int group);
int    fr_channel_tx_level(const fr_channel *channel, int64_t symbol);
double fr_channel_sigma(const fr_channel *channel);

/* ----------------------------------------------------------------------------
 * Datapath settings
 * ------------------------------------------------------------------------- */
typedef struct {
  uint32_t mode;
  uint32_t order;
  uint32_t agc;
  uint32_t trim[FR_MAX_GROUPS];
  uint32_t tap_lo;
  uint32_t tap_hi;
  uint32_t ffe_ctrl;
  uint32_t dfe;
  uint32_t thresh;
  uint32_t mlse;
  uint32_t level;
} fr_dp_regs;

/* shadow registers written since the last APPLY */
#define FR_WRITTEN_MODE     (1u << 0)
#define FR_WRITTEN_ORDER    (1u << 1)
#define FR_WRITTEN_AGC      (1u << 2)
#define FR_WRITTEN_TAP_LO   (1u << 3)
#define FR_WRITTEN_TAP_HI   (1u << 4)
#define FR_WRITTEN_FFE_CTRL (1u << 5)
#define FR_WRITTEN_DFE      (1u << 6)
#define FR_WRITTEN_THRESH   (1u << 7)
#define FR_WRITTEN_MLSE     (1u << 8)
#define FR_WRITTEN_LEVEL    (1u << 9)
#define FR_WRITTEN_TRIM(g)  (1u << (10 + (g)))

typedef struct {
  int nrz;
  int mlse;
  int gray;
  int precode;
  int order[FR_MAX_GROUPS];
  int agc;
  int trim_gain[FR_MAX_GROUPS];
  int trim_offset[FR_MAX_GROUPS];
  int tap[FR_FFE_TAPS];
  int shift;
  int cursor;
  int h1;
  int thresh[3];
  int a;
} fr_fix_set;

typedef struct {
  int    nrz;
  int    gray;
  int    precode;
  int    order[FR_MAX_GROUPS];
  double agc;
  double trim_gain[FR_MAX_GROUPS];
  double trim_offset[FR_MAX_GROUPS];
  double tap[FR_FFE_TAPS];
  int    cursor;
  double h1;
  double thresh[3];
} fr_dbl_set;

void fr_dp_regs_reset(fr_dp_regs *regs, int groups);
void fr_dp_regs_apply(fr_dp_regs *active, const fr_dp_regs *shadow, uint32_t written, uint32_t adapt_ctrl,
                      int groups);
void fr_fix_set_decode(fr_fix_set *set, const fr_dp_regs *regs, int groups);
void fr_dbl_set_from_fix(fr_dbl_set *dbl, const fr_fix_set *fix);

/* ----------------------------------------------------------------------------
 * Receivers
 * ------------------------------------------------------------------------- */
typedef struct {
  int     y[FR_MAX_SYMBOLS];
  double  y_double[FR_MAX_SYMBOLS];
  int     decision[FR_MAX_SYMBOLS];
  int     symbol_bits[FR_MAX_SYMBOLS];
  int     z[FR_MAX_SYMBOLS];
  int     error[FR_MAX_SYMBOLS];
  int64_t symbol[FR_MAX_SYMBOLS];
  int     input[FR_FFE_HISTORY + FR_MAX_SYMBOLS];
  int     carried;
  int     saturated;
  int     detector;
  int     open;
} fr_rx_out;

typedef struct {
  int     symbols;
  int     groups;
  int     fill;
  int     held[FR_MAX_SYMBOLS];
  int64_t held_symbol[FR_MAX_SYMBOLS];
  int     history[FR_FFE_HISTORY];
  int64_t history_symbol[FR_FFE_HISTORY];
  int     last_decision;
  int     last_z;
} fr_fix_rx;

typedef struct {
  int    symbols;
  int    groups;
  int    align;
  double held[FR_MAX_SYMBOLS];
  double history[FR_FFE_HISTORY];
  int    last_decision;
} fr_dbl_rx;

void fr_fix_rx_start(fr_fix_rx *rx, int symbols, int groups, int align);
void fr_fix_rx_word(fr_fix_rx *rx, const fr_fix_set *set, const int *adc, fr_rx_out *out);
int  fr_fix_rx_slip_word(fr_fix_rx *rx, const fr_fix_set *set, const int *adc, const int64_t *adc_symbol,
                         int slip, fr_rx_out *out);
void fr_dbl_rx_start(fr_dbl_rx *rx, int symbols, int groups, int align);
void fr_dbl_rx_word(fr_dbl_rx *rx, const fr_dbl_set *set, const double *adc, fr_rx_out *out);
int  fr_decode(int decision, int previous, int nrz, int gray, int precode);

/* ----------------------------------------------------------------------------
 * PRBS31 checker
 * ------------------------------------------------------------------------- */
typedef struct {
  int      locked;
  int      taken;
  int      bad_run;
  uint32_t history;
} fr_prbs;

typedef struct {
  int errors;
  int bits;
  int reseed;
} fr_prbs_result;

void fr_prbs_seed(fr_prbs *prbs);
void fr_prbs_word(fr_prbs *prbs, const uint32_t *data, int symbols, int nrz, int word_errors,
                  int bad_words, fr_prbs_result *result);

/* ----------------------------------------------------------------------------
 * Adaptation
 * ------------------------------------------------------------------------- */
/* What one sampled slot contributes, fixed by its own word */
typedef struct {
  int error_sign;
  int input_sign[FR_FFE_TAPS];
  int previous_sign;
  int mlse_sign;
  int decision;
  int z;
  int cursor;
  int nrz;
} fr_adapt_sample;

/* 16-bit accumulators over 8 fraction bits, AGC unsigned */
typedef struct {
  int tap[FR_FFE_TAPS];
  int h1;
  int a;
  int level[FR_LEVELS];
  int agc;
} fr_adapt_acc;

void fr_adapt_take(fr_adapt_sample *sample, const fr_fix_set *set, const fr_rx_out *out, int slot);
void fr_adapt_load(fr_adapt_acc *acc, const fr_dp_regs *active);
void fr_adapt_land(fr_adapt_acc *acc, fr_dp_regs *active, const fr_adapt_sample *sample, uint32_t ctrl,
                   uint32_t step, int loop);
void fr_adapt_follow(fr_adapt_acc *acc, const fr_dp_regs *active, uint32_t ctrl);

/* ----------------------------------------------------------------------------
 * Eye histogram
 * ------------------------------------------------------------------------- */
#define FR_HIST_BIN_COUNT 1024
#define FR_HIST_RAM_WORDS 128
#define FR_HIST_RING      16

typedef struct {
  uint32_t bin[FR_HIST_BIN_COUNT];

  /* samples offered for entry and samples in flight, by edge */
  int64_t offer_edge[FR_HIST_RING];
  int     offer_bin[FR_HIST_RING];
  int64_t count_edge[FR_HIST_RING];
  int     count_bin[FR_HIST_RING];

  /* clear */
  int     pending;
  int64_t clear_edge;
  int     running;
  int64_t start_edge;
} fr_hist;

int  fr_hist_bin_of(int decision, int z);
void fr_hist_reset(fr_hist *hist);
void fr_hist_offer(fr_hist *hist, int64_t edge, int bin);
void fr_hist_edge(fr_hist *hist, int64_t edge, int run, int clear, int dp_reset);
int  fr_hist_busy(const fr_hist *hist);

/* ----------------------------------------------------------------------------
 * Register and latency model
 * ------------------------------------------------------------------------- */
#define FR_QUEUE 16

typedef struct {
  int64_t  edge;
  int      valid;
  int      dropped;
  int      slip;
  uint32_t data[FR_WORD_CHUNKS];
  int64_t  symbol[FR_MAX_SYMBOLS];
  int      nrz;
  int      saturated;
} fr_out_word;

typedef struct {
  int64_t  edge;
  uint64_t words;
  uint64_t ffe_sat;
  uint64_t prbs_err;
  uint64_t prbs_bits;
  uint64_t prbs_reseed;
  uint64_t slip_forward;
  uint64_t slip_backward;
  uint64_t dropped;
  int      locked;
} fr_count_entry;

typedef struct {
  uint64_t words;
  uint64_t ffe_sat;
  uint64_t prbs_err;
  uint64_t prbs_bits;
  uint64_t prbs_reseed;
  uint64_t slip_forward;
  uint64_t slip_backward;
  uint64_t dropped;
} fr_counters;

/* aligned word in the detector delay, with its own settings */
#define FR_DETECT_RING 128

typedef struct {
  fr_fix_set set;
  int        y[FR_MAX_SYMBOLS];
  int        decision[FR_MAX_SYMBOLS];
  int64_t    symbol[FR_MAX_SYMBOLS];
  int        saturated;
} fr_aligned_word;

/* detector output of one accepted ADC word on its way to the loop, with the
 * line code of its own set */
typedef struct {
  int64_t edge;
  int     valid;
  int     detector;
  int     open;
  int     nrz;
} fr_loop_entry;

/* registers that act when written, as the datapath sees them */
typedef struct {
  uint32_t manual;
  uint32_t ctrl;
  uint32_t fd;
  uint32_t lock;
  uint32_t afe_latency;
} fr_cdr_regs;

typedef struct {
  uint32_t phase;
  int32_t  freq;
  int      inside;
  int      entry_neg;
  int      exit_neg;
  int      open_run;
  int      closed_run;
  int      locked;
  int      held;
  int      vote;
} fr_loop_state;

/* the last update, as the testbench reads it */
typedef struct {
  int update;
  int valid;
  int nrz;
  int open;
  int held;
  int ended;
  int run;
  int sign;
  int vote;
  int switching;
} fr_loop_trace;

typedef struct {
  int symbols;
  int groups;

  /* reset synchronizer */
  int sync_edges;

  /* register file */
  int         dp_reset;
  fr_dp_regs  shadow;
  fr_dp_regs  active;
  uint32_t    align;
  uint32_t    prbs_ctrl;
  fr_cdr_regs cdr;
  fr_cdr_regs cdr_before;
  uint32_t    written;
  uint32_t    adapt_ctrl;
  uint32_t    adapt_step;
  uint32_t    adapt_ctrl_before;
  uint32_t    adapt_step_before;
  uint32_t    hist_run;
  uint32_t    hist_run_before;

  /* commands of the current edge */
  int reseed;
  int clear;
  int hist_clear;
  int dp_set;
  int dp_clear;

  /* datapath state */
  int64_t    edge;
  int64_t    clear_edge;
  int        in_reset;
  fr_dp_regs active_history[FR_APPLY_LATENCY + 1];
  fr_fix_rx  rx;
  fr_prbs    prbs;

  /* clock recovery */
  fr_loop_state loop;
  fr_loop_trace loop_trace;
  int           unwrapped;
  int           last_code;
  int           first_word;
  int           switch_nrz;
  int           switch_hold;
  int64_t       slip_edge[FR_QUEUE];
  int           slip_kind[FR_QUEUE];

  /* adaptation and histogram */
  fr_adapt_acc    acc;
  int64_t         adapt_edge[FR_QUEUE];
  fr_adapt_sample adapt_queue[FR_QUEUE];
  fr_hist         hist;

  /* detector delay, in aligned words since release */
  fr_aligned_word aligned[FR_DETECT_RING];
  int64_t         aligned_count;
  int             last_output;
  int             mlse_spread;

  /* words in flight and counts not yet landed */
  fr_out_word    out_queue[FR_QUEUE];
  int            out_head;
  int            out_count;
  fr_count_entry count_queue[FR_QUEUE];
  int            count_head;
  int            count_count;
  fr_loop_entry  loop_queue[FR_QUEUE];
  int            loop_head;
  int            loop_count;

  /* counters and status */
  fr_counters live;
  fr_counters snapshot;
  int         status_locked;

  /* outputs after the edge */
  int      rx_valid;
  uint32_t rx_data[FR_WORD_CHUNKS];
  int64_t  rx_symbol[FR_MAX_SYMBOLS];
  int      pi_code;
} fr_rx_model;

void fr_rxm_init(fr_rx_model *rxm, int symbols, int groups);
void fr_rxm_reset(fr_rx_model *rxm);
int  fr_rxm_apb(fr_rx_model *rxm, int write, uint32_t addr, uint32_t wdata, uint32_t strb,
                uint32_t *rdata);
void fr_rxm_edge(fr_rx_model *rxm, const int *adc, const int64_t *adc_symbol);
int  fr_rxm_pready(const fr_rx_model *rxm);
int  fr_rxm_apb_wait(const fr_rx_model *rxm, int write, uint32_t addr);
int  fr_loop_vote(fr_loop_state *loop, int detector, int open_count, int open_min, int lock_words,
                  int close_words, int vote_words);
void fr_loop_step(fr_loop_state *loop, const fr_cdr_regs *regs, const fr_loop_entry *word);
fr_cdr_regs fr_loop_guard(const fr_cdr_regs *regs, uint32_t mode);

/* ----------------------------------------------------------------------------
 * True phase and the model instance
 * ------------------------------------------------------------------------- */
double fr_true_phase(const fr_channel *channel, const fr_dp_regs *active);

typedef struct {
  fr_channel  channel;
  fr_rx_model rx;
  double      true_phase;
  int         true_phase_known;
} fr_model;

/* ----------------------------------------------------------------------------
 * Scenario files
 * ------------------------------------------------------------------------- */
int fr_scenario_set(fr_channel *channel, const char *key, double value);
int fr_scenario_load(fr_channel *channel, const char *path);

#endif
