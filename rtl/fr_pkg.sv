// ============================================================================
// fr_pkg.sv
// Shared parameters, number formats and configuration types
// ============================================================================

`ifndef FR_SYMBOLS
`define FR_SYMBOLS 128
`endif

`ifndef FR_GROUPS
`define FR_GROUPS 8
`endif

package fr_pkg;

  // --------------------------------------------------------------------------
  // Size
  // --------------------------------------------------------------------------
  localparam int SYMBOLS = `FR_SYMBOLS;
  localparam int GROUPS = `FR_GROUPS;
  localparam int GROUP_SAMPLES = SYMBOLS / GROUPS;
  localparam int MLSE_BLOCKS = (SYMBOLS >= 16) ? SYMBOLS / 16 : 1;

  localparam int SYMBOL_IDX_W = (SYMBOLS > 1) ? $clog2(SYMBOLS) : 1;
  localparam int GROUP_IDX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int WORD_BITS = 2 * SYMBOLS;
  localparam int BIT_COUNT_W = $clog2(WORD_BITS + 1);

  // --------------------------------------------------------------------------
  // Number formats
  // --------------------------------------------------------------------------
  localparam int ADC_W = 6;
  localparam int SAMPLE_W = 8;
  localparam int COEF_W = 8;
  localparam int GAIN_W = 8;
  localparam int GAIN_FRAC = 7;
  localparam int FFE_TAPS = 8;
  localparam int FFE_SHIFT_W = 4;
  localparam int CURSOR_W = 3;
  localparam int THRESHOLDS = 3;
  localparam int Z_W = 9;
  localparam int ERR_W = 10;
  localparam int CODE_W = 7;
  localparam int ALIGN_W = 7;

  // Clock recovery
  localparam int PHASE_W = 16;
  localparam int PHASE_FRAC = PHASE_W - CODE_W;
  localparam int FREQ_W = 20;
  localparam int FREQ_FRAC = 16;
  localparam int DETECT_W = 12 + SYMBOL_IDX_W;
  localparam int OPEN_COUNT_W = $clog2(SYMBOLS + 1);
  localparam int SHIFT_W = 4;
  localparam int FD_STEP_W = 16;
  localparam int OPEN_MIN_W = 8;
  localparam int LOCK_WORDS_W = 10;
  localparam int VOTE_WORDS_W = 6;
  localparam int AFE_LAT_W = 4;
  localparam int AFE_LAT_MAX = 8;
  localparam int CLOSE_WORDS_W = 4;

  // MLSE
  localparam int MLSE_BLOCK = 16;
  localparam int MLSE_WARMUP = 16;
  localparam int MLSE_LOOKAHEAD = 12;
  localparam int MLSE_STEPS = MLSE_WARMUP + MLSE_BLOCK + MLSE_LOOKAHEAD;
  localparam int MLSE_STATES = 4;
  localparam int METRIC_W = 16;
  localparam int BRANCH_W = 15;
  localparam int SQUARE_W = 12;
  localparam int SPREAD_BOUND = 12288;

  // Detector delay in valid words, equal for the slicer and the MLSE
  localparam int DETECT_WORDS = 52;

  // Adaptation
  localparam int LEVELS = 4;
  localparam int ADAPT_FRAC = 8;
  localparam int STEP_W = 4;

  // Histogram
  localparam int HIST_BINS = 1024;
  localparam int HIST_BIN_W = 32;
  localparam int HIST_BIN_IDX_W = $clog2(HIST_BINS);


  // Levels at the FFE output, in the order of the decision index
  localparam int LEVEL_UNIT = 24;
  localparam int LEVEL_0 = -3 * LEVEL_UNIT;
  localparam int LEVEL_1 = -LEVEL_UNIT;
  localparam int LEVEL_2 = LEVEL_UNIT;
  localparam int LEVEL_3 = 3 * LEVEL_UNIT;

  typedef logic signed [ADC_W-1:0] adc_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic [GAIN_W-1:0] gain_t;
  typedef logic [1:0] decision_t;
  typedef logic signed [Z_W-1:0] zsample_t;
  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic [CODE_W-1:0] code_t;

  // Word of sub-ADC samples as delivered: group, then sample within group
  typedef logic [GROUPS-1:0][GROUP_SAMPLES-1:0][ADC_W-1:0] adc_word_t;

  // Words in time order, slot 0 earliest
  typedef logic [SYMBOLS-1:0][SAMPLE_W-1:0] sample_word_t;
  typedef logic [SYMBOLS-1:0][1:0] decision_word_t;
  typedef logic [SYMBOLS-1:0][Z_W-1:0] z_word_t;
  typedef logic [SYMBOLS-1:0][ERR_W-1:0] err_word_t;
  typedef logic [WORD_BITS-1:0] data_word_t;

  // --------------------------------------------------------------------------
  // Mode tag and datapath settings
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic nrz;
    logic mlse;
    logic gray;
    logic precode;
  } fr_mode_t;

  // Active datapath set. Moved from the shadow by CTRL.APPLY and stamped on
  // every word by the ingress, so each later unit reads the copy that
  // travels with its word.
  typedef struct packed {
    fr_mode_t                            mode;
    logic [GROUPS-1:0][GROUP_IDX_W-1:0]  order;
    logic [GAIN_W-1:0]                   agc_gain;
    logic [GROUPS-1:0][GAIN_W-1:0]       trim_gain;
    logic [GROUPS-1:0][SAMPLE_W-1:0]     trim_offset;
    logic [FFE_TAPS-1:0][COEF_W-1:0]     ffe_tap;
    logic [FFE_SHIFT_W-1:0]              ffe_shift;
    logic [CURSOR_W-1:0]                 ffe_cursor;
    logic [COEF_W-1:0]                   dfe_h1;
    logic [THRESHOLDS-1:0][SAMPLE_W-1:0] thresh;
    logic [COEF_W-1:0]                   mlse_a;
  } fr_dp_cfg_t;

  // Values that the adaptation owns while enabled, and their enables
  typedef struct packed {
    logic [FFE_TAPS-1:0][COEF_W-1:0]     ffe_tap;
    logic [COEF_W-1:0]                   dfe_h1;
    logic [COEF_W-1:0]                   mlse_a;
    logic [THRESHOLDS-1:0][SAMPLE_W-1:0] thresh;
    logic [LEVELS-1:0][SAMPLE_W-1:0]     level;
    logic [GAIN_W-1:0]                   agc_gain;
  } fr_adapt_set_t;

  typedef struct packed {
    logic [FFE_TAPS-1:0] tap;
    logic                h1;
    logic                a;
    logic                level;
    logic                agc;
  } fr_adapt_en_t;

  typedef struct packed {
    logic [STEP_W-1:0] tap;
    logic [STEP_W-1:0] h1;
    logic [STEP_W-1:0] a;
    logic [STEP_W-1:0] level;
    logic [STEP_W-1:0] agc;
  } fr_adapt_step_t;

  // The one configuration struct: the active datapath set plus the settings
  // that act when written
  typedef struct packed {
    fr_dp_cfg_t                      dp;
    logic [ALIGN_W-1:0]              align;
    logic [CODE_W-1:0]               manual_code;
    logic [8:0]                      prbs_word_errors;
    logic [7:0]                      prbs_bad_words;
    logic                            cdr_loop;
    logic [SHIFT_W-1:0]              cdr_kp;
    logic [SHIFT_W-1:0]              cdr_ki;
    logic [FD_STEP_W-1:0]            cdr_fd_step;
    logic [OPEN_MIN_W-1:0]           cdr_open_min;
    logic                            cdr_ki_open;
    logic                            cdr_pam4_only;
    logic [LOCK_WORDS_W-1:0]         cdr_lock_words;
    logic [VOTE_WORDS_W-1:0]         cdr_vote_words;
    logic [AFE_LAT_W-1:0]            afe_latency;
    logic [CLOSE_WORDS_W-1:0]        cdr_close_words;
    logic [LEVELS-1:0][SAMPLE_W-1:0] level;
    fr_adapt_en_t                    adapt_en;
    fr_adapt_step_t                  adapt_step;
    logic                            hist_run;
  } fr_cfg_t;

  // Single-clock commands from the register file
  typedef struct packed {
    logic prbs_reseed;
    logic hist_clear;
  } fr_cmd_t;

  // Status seen by the register file
  typedef struct packed {
    logic               dp_in_reset;
    logic               prbs_locked;
    logic               cdr_locked;
    logic [PHASE_W-1:0] cdr_phase;
    logic [FREQ_W-1:0]  cdr_freq;
    logic               hist_busy;
  } fr_status_t;

  // Counter increments, each landing at the edge the specification names
  typedef struct packed {
    logic                   words;
    logic [BIT_COUNT_W-1:0] ffe_sat;
    logic [BIT_COUNT_W-1:0] prbs_err;
    logic [BIT_COUNT_W-1:0] prbs_bits;
    logic                   prbs_reseed;
    logic                   slip_forward;
    logic                   slip_backward;
    logic                   dropped;
  } fr_count_inc_t;

  // Histogram bin reads forwarded by the register file
  typedef struct packed {
    logic                      valid;
    logic [HIST_BIN_IDX_W-1:0] bin;
  } fr_hist_read_t;

  typedef struct packed {
    logic                  valid;
    logic [HIST_BIN_W-1:0] data;
  } fr_hist_data_t;

  // --------------------------------------------------------------------------
  // APB4
  // --------------------------------------------------------------------------
  localparam int APB_ADDR_W = 13;
  localparam int APB_DATA_W = 32;

  typedef struct packed {
    logic [APB_ADDR_W-1:0]   paddr;
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [APB_DATA_W-1:0]   pwdata;
    logic [APB_DATA_W/8-1:0] pstrb;
    logic [2:0]              pprot;
  } fr_apb_req_t;

  typedef struct packed {
    logic [APB_DATA_W-1:0] prdata;
    logic                  pready;
    logic                  pslverr;
  } fr_apb_rsp_t;

  // --------------------------------------------------------------------------
  // Latencies in clock edges
  // --------------------------------------------------------------------------
  localparam int RX_LATENCY = 6;
  localparam int APPLY_LATENCY = 3;
  localparam int RELEASE_LATENCY = 3;
  localparam int COUNT_LATENCY = 4;
  localparam int LOOP_LATENCY = 9;
  localparam int SWITCH_HOLD = 23;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // Parallel-prefix add, written out because synthesis otherwise builds a
  // ripple chain. The carry into a bit depends only on the bits below it, so a
  // narrower sum is the low bits of this one.
  localparam int PREFIX_W = 32;

  typedef logic [PREFIX_W-1:0] prefix_t;

  function automatic prefix_t prefix_add(input prefix_t first, input prefix_t second);
    prefix_t half_sum;
    prefix_t generate_bits;
    prefix_t propagate_bits;
    half_sum       = first ^ second;
    generate_bits  = first & second;
    propagate_bits = half_sum;
    for (int distance = 1; distance < PREFIX_W; distance *= 2) begin
      prefix_t generate_next;
      prefix_t propagate_next;
      generate_next  = generate_bits;
      propagate_next = propagate_bits;
      for (int bit_index = distance; bit_index < PREFIX_W; bit_index++) begin
        generate_next[bit_index] = generate_bits[bit_index] |
            (propagate_bits[bit_index] & generate_bits[bit_index-distance]);
        propagate_next[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-distance];
      end
      generate_bits  = generate_next;
      propagate_bits = propagate_next;
    end
    prefix_add = half_sum ^ (generate_bits << 1);
  endfunction

  // A path metric is below another when their difference modulo 2^METRIC_W
  // is negative, which holds while the spread stays under half the modulus
  function automatic logic metric_below(input logic [METRIC_W-1:0] first,
                                        input logic [METRIC_W-1:0] second);
    logic [METRIC_W-1:0] difference;
    difference = first - second;
    return difference[METRIC_W-1];
  endfunction

  function automatic logic signed [SAMPLE_W:0] level_of(input decision_t d);
    case (d)
      2'd0:    level_of = (SAMPLE_W + 1)'(LEVEL_0);
      2'd1:    level_of = (SAMPLE_W + 1)'(LEVEL_1);
      2'd2:    level_of = (SAMPLE_W + 1)'(LEVEL_2);
      default: level_of = (SAMPLE_W + 1)'(LEVEL_3);
    endcase
  endfunction

endpackage
