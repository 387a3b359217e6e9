// ============================================================================
// fr_fec_pkg.sv
// FEC decoder sizes, GF(2^10) arithmetic and unit interfaces
// ============================================================================

`ifndef FR_FEC_LANES
`define FR_FEC_LANES 4
`endif

`ifndef FR_FEC_SKEW_WORDS
`define FR_FEC_SKEW_WORDS 96
`endif

`ifndef FR_FEC_COUNT_W
`define FR_FEC_COUNT_W 32
`endif

package fr_fec_pkg;

  // --------------------------------------------------------------------------
  // Size
  // --------------------------------------------------------------------------
  localparam int LANES = `FR_FEC_LANES;
  localparam int LANE_BITS = 256;
  localparam int SLICE_UNITS = 17;
  localparam int UNITS = SLICE_UNITS * LANES;
  localparam int SKEW_WORDS = `FR_FEC_SKEW_WORDS;
  localparam int FIFO_DEPTH = 128;

  // Counter widths. A narrower build lets a test reach saturation.
  localparam int COUNTER_W = `FR_FEC_COUNT_W;
  localparam int BITS_COUNTER_W = COUNTER_W == 32 ? 48 : COUNTER_W + 8;

  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int FIFO_ADDR_W = $clog2(FIFO_DEPTH);
  localparam int OFFSET_W = $clog2(LANE_BITS);
  localparam int SKEW_W = $clog2(FIFO_DEPTH);

  // --------------------------------------------------------------------------
  // Code
  // --------------------------------------------------------------------------
  // RS(544,514) over GF(2^10), primitive polynomial x^10 + x^3 + 1, generator
  // roots alpha^0 to alpha^29. Symbol 0 is the coefficient of x^543.
  localparam int SYMBOL_W = 10;
  localparam int FIELD_ORDER = (1 << SYMBOL_W) - 1;
  localparam logic [SYMBOL_W:0] FIELD_POLYNOMIAL = 11'h409;
  localparam int CODE_N = 544;
  localparam int CODE_K = 514;
  localparam int PARITY = CODE_N - CODE_K;
  localparam int T = PARITY / 2;
  localparam int LENGTH_W = $clog2(PARITY + 1);
  localparam int COUNT_SYMBOLS_W = $clog2(T + 1);

  // A unit is symbol k of codeword A followed by symbol k of codeword B
  localparam int UNIT_BITS = 2 * SYMBOL_W;
  localparam int PAIR_UNITS = CODE_N;
  localparam int PAIR_BITS = PAIR_UNITS * UNIT_BITS;
  localparam int PAIR_WORDS = PAIR_UNITS / UNITS;
  localparam int WORD_INDEX_W = (PAIR_WORDS > 1) ? $clog2(PAIR_WORDS) : 1;
  localparam int LANE_PAIR_BITS = PAIR_BITS / LANES;
  localparam int DECODER_BITS = UNITS * UNIT_BITS;

  // --------------------------------------------------------------------------
  // Alignment marker
  // --------------------------------------------------------------------------
  // The first six units of each logical lane of a marker pair, 120 bits in
  // the order of time: sync field [39:0], lane number [47:40] and its
  // complement [55:48], marker count [59:56] and its complement [63:60], and
  // the complement of bits [55:0] as fill in [119:64].
  localparam int MARKER_UNITS = 6;
  localparam int MARKER_BITS = MARKER_UNITS * UNIT_BITS;
  localparam int SYNC_BITS = 40;
  localparam logic [SYNC_BITS-1:0] SYNC = 40'hf2_52e6_b438;
  localparam int LANE_NUMBER_W = 8;
  localparam int MARKER_COUNT_W = 4;
  localparam int FILL_BITS = MARKER_BITS - 64;
  localparam int SLIP_BITS = 4;
  localparam int CHECK_BITS = LANE_BITS + MARKER_BITS - 1;

  typedef logic [MARKER_BITS-1:0] marker_t;

  function automatic marker_t marker_bits(input logic [LANE_NUMBER_W-1:0] lane,
                                          input logic [MARKER_COUNT_W-1:0] count);
    logic [63:0] head;
    head = {~count, count, ~lane, lane, SYNC};
    return {~head[FILL_BITS-1:0], head};
  endfunction

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  // The smallest marker period keeps the period above twice SKEW_WORDS words
  localparam int AM_PERIOD_W = 12;
  localparam int AM_PERIOD_MIN = (2 * SKEW_WORDS * LANE_BITS) / LANE_PAIR_BITS + 1;
  localparam int AM_PERIOD_MAX = (1 << AM_PERIOD_W) - 1;
  localparam int AM_PERIOD_RESET = 1024;
  localparam int TOLERANCE_W = 4;
  localparam int TOLERANCE_RESET = 3;
  localparam int CONFIRM_W = 4;
  localparam int CONFIRM_RESET = 2;
  localparam int LOSS_W = 4;
  localparam int LOSS_RESET = 3;
  localparam int RUN_W = 8;
  localparam int RUN_RESET = 8;
  localparam int PERIOD_BITS_W = $clog2(AM_PERIOD_MAX * LANE_PAIR_BITS + 1);

  typedef struct packed {
    logic                   correct;
    logic                   indicate;
    logic [AM_PERIOD_W-1:0] am_period;
    logic [TOLERANCE_W-1:0] tolerance;
    logic [  CONFIRM_W-1:0] confirm;
    logic [     LOSS_W-1:0] loss;
    logic [      RUN_W-1:0] uncorrectable_run;
  } fr_fec_cfg_t;

  localparam fr_fec_cfg_t CFG_RESET = '{
      correct: 1'b1,
      indicate: 1'b1,
      am_period: AM_PERIOD_W'(AM_PERIOD_RESET),
      tolerance: TOLERANCE_W'(TOLERANCE_RESET),
      confirm: CONFIRM_W'(CONFIRM_RESET),
      loss: LOSS_W'(LOSS_RESET),
      uncorrectable_run: RUN_W'(RUN_RESET)
  };

  // --------------------------------------------------------------------------
  // GF(2^10) arithmetic
  // --------------------------------------------------------------------------
  typedef logic [SYMBOL_W-1:0] gf_t;

`include "fr_fec_alpha.svh"

  function automatic gf_t gf_mul(input gf_t a, input gf_t b);
    logic [2*SYMBOL_W-2:0] product;
    product = '0;
    for (int i = 0; i < SYMBOL_W; i++) begin
      if (b[i]) product ^= (2 * SYMBOL_W - 1)'(a) << i;
    end
    for (int i = 2 * SYMBOL_W - 2; i >= SYMBOL_W; i--) begin
      if (product[i]) product ^= (2 * SYMBOL_W - 1)'(FIELD_POLYNOMIAL) << (i - SYMBOL_W);
    end
    return product[SYMBOL_W-1:0];
  endfunction

  // alpha^n for any n, negative included
  function automatic gf_t gf_alpha(input int n);
    int reduced;
    reduced = n % FIELD_ORDER;
    if (reduced < 0) reduced += FIELD_ORDER;
    return ALPHA_POWER[reduced];
  endfunction

  // Square, a linear map over GF(2)
  function automatic gf_t gf_square(input gf_t a);
    return gf_mul(a, a);
  endfunction

  // a^(2^10 - 2), zero for zero. Four multiplies in the chain
  // a^3, a^15, a^255, a^511, then one squaring.
  function automatic gf_t gf_inverse(input gf_t a);
    gf_t a2;
    gf_t a3;
    gf_t a15;
    gf_t a255;
    gf_t a511;
    a2   = gf_square(a);
    a3   = gf_mul(a2, a);
    a15  = gf_mul(gf_square(gf_square(a3)), a3);
    a255 = gf_mul(gf_square(gf_square(gf_square(gf_square(a15)))), a15);
    a511 = gf_mul(gf_square(a255), a);
    return gf_square(a511);
  endfunction

  // --------------------------------------------------------------------------
  // Unit interfaces
  // --------------------------------------------------------------------------
  typedef logic [LANES-1:0][LANE_BITS-1:0] lane_words_t;
  typedef logic [UNITS-1:0][UNIT_BITS-1:0] decoder_data_t;
  typedef logic [UNITS-1:0][SYMBOL_W-1:0] symbols_t;

  // Marker lock state of a lane
  typedef enum logic [1:0] {
    LOCK_SEARCH  = 2'd0,
    LOCK_CONFIRM = 2'd1,
    LOCK_LOCKED  = 2'd2
  } fr_fec_lock_state_e;

  // A good marker of a locked lane, with the FIFO address of the word that
  // holds its first bit
  typedef struct packed {
    logic                      valid;
    logic [   FIFO_ADDR_W-1:0] address;
    logic [      OFFSET_W-1:0] offset;
    logic [MARKER_COUNT_W-1:0] count;
  } fr_fec_tag_t;

  // Lock status and events of a lane
  typedef struct packed {
    fr_fec_lock_state_e       state;
    logic [LANE_NUMBER_W-1:0] lane_number;
    logic                     mismatch;
    logic                     lock_loss;
    logic                     slip;
  } fr_fec_lock_status_t;

  // Aligned lane words in logical lane order, the first one of an alignment
  // starting with that lane's marker at bit 0
  typedef struct packed {
    logic        valid;
    logic        first;
    lane_words_t data;
  } fr_fec_aligned_t;

  // One decoder word, unit u in data[u] with A in the low half
  typedef struct packed {
    logic                    valid;
    logic                    start;
    logic                    last;
    logic                    marker;
    logic [WORD_INDEX_W-1:0] index;
    decoder_data_t           data;
  } fr_fec_word_t;

  // Final syndromes of one codeword, S_j in syndrome[j]
  typedef struct packed {
    logic                 valid;
    logic [PARITY-1:0][SYMBOL_W-1:0] syndrome;
  } fr_fec_syndromes_t;

  // Key equation result of one codeword
  typedef struct packed {
    logic                     valid;
    logic [T:0][SYMBOL_W-1:0] lambda;
    logic [T-1:0][SYMBOL_W-1:0] omega;
    logic [LENGTH_W-1:0]      length;
    logic                     nonzero;
  } fr_fec_key_t;

  // Decision of one codeword, known before its first error values
  typedef struct packed {
    logic                       valid;
    logic                       correctable;
    logic                       nonzero;
    logic [COUNT_SYMBOLS_W-1:0] symbols;
  } fr_fec_decision_t;

  // Error values of one codeword for one decoder word, position u of word
  // index w being symbol w * UNITS + u
  typedef struct packed {
    logic                    valid;
    logic [WORD_INDEX_W-1:0] index;
    symbols_t                value;
  } fr_fec_errors_t;

  // --------------------------------------------------------------------------
  // Latencies in clock edges
  // --------------------------------------------------------------------------
  // A pair's last decoder word is presented to the decoder at edge t. Its
  // syndromes are presented at t + SYNDROME_LATENCY, the key equation result at
  // that edge + KES_LATENCY, and from there the decision at DECISION_LATENCY
  // and the error values of decoder word w at ERROR_LATENCY + w. Output word w
  // is presented one edge after its error values.
  localparam int SYNDROME_LATENCY = 2;
  localparam int KES_LATENCY = 16;
  // The decision waits for the root count over every word of the pair, and
  // the error values of word 0 leave with it. Both are 10 at four lanes.
  localparam int DECISION_LATENCY = PAIR_WORDS + 2;
  localparam int ERROR_LATENCY = DECISION_LATENCY;
  localparam int DECODE_LATENCY = SYNDROME_LATENCY + KES_LATENCY + ERROR_LATENCY + PAIR_WORDS;
  localparam int COUNT_LATENCY = 2;
  // Edges from the lane word that completes a marker's window to its tag
  localparam int LOCK_TAG_LATENCY = 4;
  localparam int CFG_LEAD = 2;
  localparam int KES_ENGINES = (KES_LATENCY - 1 + PAIR_WORDS) / PAIR_WORDS;
  localparam int DELAY_DEPTH = 64;

  // Outcome of one pair for the statistics
  localparam int BITS_PAIR_W = $clog2(2 * T * SYMBOL_W + 1);

  typedef struct packed {
    logic                                  valid;
    logic [1:0]                            uncorrectable;
    logic [1:0]                            corrected;
    logic [1:0][COUNT_SYMBOLS_W-1:0]       symbols;
    logic [BITS_PAIR_W-1:0]                bits;
    logic [LANES-1:0][COUNT_SYMBOLS_W:0]   lane_symbols;
  } fr_fec_pair_event_t;

endpackage
