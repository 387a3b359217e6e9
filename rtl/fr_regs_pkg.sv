// ============================================================================
// fr_regs_pkg.sv
// Register map, fields and reset values
// ============================================================================

package fr_regs_pkg;
  import fr_pkg::*;

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [APB_ADDR_W-1:0] address_t;
  typedef logic [APB_DATA_W/8-1:0] strobe_t;
  typedef logic [LEVELS-1:0][SAMPLE_W-1:0] level_set_t;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam address_t ID_OFFSET = 13'h000;
  localparam address_t PARAM_OFFSET = 13'h004;
  localparam address_t CTRL_OFFSET = 13'h008;
  localparam address_t STATUS_OFFSET = 13'h00C;
  localparam address_t MODE_OFFSET = 13'h010;
  localparam address_t ALIGN_OFFSET = 13'h014;
  localparam address_t ORDER_OFFSET = 13'h018;
  localparam address_t AGC_OFFSET = 13'h01C;
  localparam address_t TRIM_OFFSET = 13'h020;
  localparam address_t FFE_TAP_LO_OFFSET = 13'h040;
  localparam address_t FFE_TAP_HI_OFFSET = 13'h044;
  localparam address_t FFE_CTRL_OFFSET = 13'h048;
  localparam address_t DFE_OFFSET = 13'h04C;
  localparam address_t THRESH_OFFSET = 13'h050;
  localparam address_t MLSE_OFFSET = 13'h054;
  localparam address_t LEVEL_OFFSET = 13'h058;
  localparam address_t CDR_MANUAL_OFFSET = 13'h060;
  localparam address_t CDR_CTRL_OFFSET = 13'h064;
  localparam address_t CDR_FD_OFFSET = 13'h068;
  localparam address_t CDR_LOCK_OFFSET = 13'h06C;
  localparam address_t PRBS_CTRL_OFFSET = 13'h070;
  localparam address_t CNT_CTRL_OFFSET = 13'h080;
  localparam address_t CNT_WORDS_OFFSET = 13'h084;
  localparam address_t CNT_FFE_SAT_OFFSET = 13'h088;
  localparam address_t CNT_PRBS_ERR_OFFSET = 13'h08C;
  localparam address_t CNT_PRBS_BITS_LO_OFFSET = 13'h090;
  localparam address_t CNT_PRBS_BITS_HI_OFFSET = 13'h094;
  localparam address_t CNT_PRBS_RESEED_OFFSET = 13'h098;
  localparam address_t CNT_SLIP_FWD_OFFSET = 13'h09C;
  localparam address_t CNT_SLIP_BWD_OFFSET = 13'h0A0;
  localparam address_t CNT_DROPPED_OFFSET = 13'h0A4;
  localparam address_t AFE_LATENCY_OFFSET = 13'h0B4;
  localparam address_t CDR_PHASE_OFFSET = 13'h0C0;
  localparam address_t CDR_FREQ_OFFSET = 13'h0C4;
  localparam address_t DETECT_OFFSET = 13'h0C8;
  localparam address_t ADAPT_CTRL_OFFSET = 13'h100;
  localparam address_t ADAPT_STEP_OFFSET = 13'h104;
  localparam address_t LIVE_TAP_LO_OFFSET = 13'h110;
  localparam address_t LIVE_TAP_HI_OFFSET = 13'h114;
  localparam address_t LIVE_DFE_OFFSET = 13'h118;
  localparam address_t LIVE_MLSE_OFFSET = 13'h11C;
  localparam address_t LIVE_THRESH_OFFSET = 13'h120;
  localparam address_t LIVE_LEVEL_OFFSET = 13'h124;
  localparam address_t LIVE_AGC_OFFSET = 13'h128;
  localparam address_t HIST_CTRL_OFFSET = 13'h140;
  localparam address_t HIST_STATUS_OFFSET = 13'h144;
  localparam address_t HIST_BASE = 13'h1000;

  localparam word_t ID_VALUE = 32'h4652_0001;

  localparam word_t ORDER_RESET = 32'h7654_3210;
  localparam word_t AGC_RESET = 32'h0000_0080;
  localparam word_t TRIM_RESET = 32'h0000_8000;
  localparam word_t FFE_TAP_LO_RESET = 32'h0000_0040;
  localparam word_t FFE_TAP_HI_RESET = 32'h0000_0000;
  localparam word_t FFE_CTRL_RESET = 32'h0000_0006;
  localparam word_t DFE_RESET = 32'h0000_0000;
  localparam word_t THRESH_RESET = 32'h0030_00D0;
  localparam word_t MLSE_RESET = 32'h0000_0000;
  localparam word_t LEVEL_RESET = 32'h4818_E8B8;
  localparam word_t ADAPT_CTRL_RESET = 32'h0000_0000;
  localparam word_t ADAPT_STEP_RESET = 32'h0006_6666;
  localparam word_t HIST_CTRL_RESET = 32'h0000_0000;
  localparam word_t PRBS_CTRL_RESET = 32'h0004_0000 | word_t'(SYMBOLS / 2);

  // --------------------------------------------------------------------------
  // Field positions
  // --------------------------------------------------------------------------
  localparam int CTRL_DP_RESET_BIT = 0;
  localparam int CTRL_APPLY_BIT = 1;
  localparam int STATUS_DP_IN_RESET_BIT = 0;
  localparam int STATUS_PRBS_LOCKED_BIT = 1;
  localparam int MODE_NRZ_BIT = 0;
  localparam int MODE_GRAY_BIT = 2;
  localparam int MODE_PRECODE_BIT = 3;
  localparam int ORDER_FIELD_W = 3;
  localparam int ORDER_NIBBLE_W = 4;
  localparam int TRIM_INDEX_W = 3;
  localparam int TRIM_OFFSET_LSB = 0;
  localparam int TRIM_GAIN_LSB = 8;
  localparam int FFE_TAPS_PER_WORD = 4;
  localparam int FFE_SHIFT_LSB = 0;
  localparam int FFE_CURSOR_LSB = 8;
  localparam int WORD_ERRORS_LSB = 0;
  localparam int WORD_ERRORS_W = 9;
  localparam int BAD_WORDS_LSB = 16;
  localparam int BAD_WORDS_W = 8;
  localparam int PRBS_RESEED_BIT = 31;
  localparam int CNT_SNAPSHOT_BIT = 0;
  localparam int CNT_CLEAR_BIT = 1;
  localparam int STATUS_CDR_LOCKED_BIT = 2;
  localparam int CDR_LOOP_BIT = 0;
  localparam int CDR_KP_LSB = 4;
  localparam int CDR_KI_LSB = 8;
  localparam int FD_STEP_LSB = 0;
  localparam int OPEN_MIN_LSB = 16;
  localparam int CLOSE_WORDS_LSB = 24;
  localparam int KI_OPEN_BIT = 28;
  localparam int PAM4_ONLY_BIT = 29;
  localparam int LOCK_WORDS_LSB = 0;
  localparam int VOTE_WORDS_LSB = 16;
  localparam int MODE_MLSE_BIT = 1;
  localparam int ADAPT_TAP_EN_LSB = 0;
  localparam int ADAPT_H1_EN_BIT = 8;
  localparam int ADAPT_A_EN_BIT = 9;
  localparam int ADAPT_LEVEL_EN_BIT = 10;
  localparam int ADAPT_AGC_EN_BIT = 11;
  localparam int ADAPT_TAP_STEP_LSB = 0;
  localparam int ADAPT_H1_STEP_LSB = 4;
  localparam int ADAPT_A_STEP_LSB = 8;
  localparam int ADAPT_LEVEL_STEP_LSB = 12;
  localparam int ADAPT_AGC_STEP_LSB = 16;
  localparam int HIST_RUN_BIT = 0;
  localparam int HIST_CLEAR_BIT = 1;
  localparam int HIST_BUSY_BIT = 0;

  localparam int COUNT_W = 32;
  localparam int BITS_COUNT_W = 48;

  // --------------------------------------------------------------------------
  // Loop reset values
  // --------------------------------------------------------------------------
  // The gains and the open-eye count scale with the word size. Each is held
  // to its field, so the smallest builds start with shifts of 0.
  function automatic int clamp_to_field(input int value, input int width);
    if (value < 0) return 0;
    if (value > (1 << width) - 1) return (1 << width) - 1;
    return value;
  endfunction

  localparam int SYMBOLS_LOG2 = $clog2(SYMBOLS);
  localparam int KP_RESET = clamp_to_field(SYMBOLS_LOG2 - 3, SHIFT_W);
  localparam int KI_RESET = clamp_to_field(SYMBOLS_LOG2 - 2, SHIFT_W);
  // Wide words take a lower open-eye count and longer runs to hold the vote
  // and the lock indication steady in noise, narrow words a longer exit run.
  // Narrow words also take a finer vote step and vote only from longer
  // passages. Wide words keep both guards off NRZ, whose eye is open for only
  // a few words of each passage at the specified ppm offset.
  localparam bit WIDE_WORDS = SYMBOLS >= 32;
  localparam int FD_STEP_RESET = WIDE_WORDS ? 'h8000 : 'h1000;
  localparam bit KI_OPEN_RESET = 1'b1;
  localparam bit PAM4_ONLY_RESET = WIDE_WORDS;
  localparam int VOTE_WORDS_RESET = WIDE_WORDS ? 8 : 24;
  localparam int OPEN_MIN_RESET = clamp_to_field(
      WIDE_WORDS ? 11 * SYMBOLS / 16 : 3 * SYMBOLS / 4, OPEN_MIN_W
  );
  localparam int CLOSE_WORDS_RESET = WIDE_WORDS ? 6 : 11;
  localparam int LOCK_WORDS_RESET = WIDE_WORDS ? 512 : 256;
  localparam int AFE_LATENCY_RESET = 2;
  localparam int AFE_LATENCY_MIN = 1;

  // --------------------------------------------------------------------------
  // Write enables
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic              ctrl;
    logic              mode;
    logic              align;
    logic              order;
    logic              agc;
    logic [GROUPS-1:0] trim;
    logic              ffe_tap_lo;
    logic              ffe_tap_hi;
    logic              ffe_ctrl;
    logic              dfe;
    logic              thresh;
    logic              mlse;
    logic              cdr_manual;
    logic              prbs_ctrl;
    logic              cdr_ctrl;
    logic              cdr_fd;
    logic              cdr_lock;
    logic              afe_latency;
    logic              level;
    logic              adapt_ctrl;
    logic              adapt_step;
    logic              hist_ctrl;
  } fr_regs_write_t;

  // One flag for each shadowed register, set by a write with any byte strobe
  // and cleared by APPLY
  typedef struct packed {
    logic              mode;
    logic              order;
    logic              agc;
    logic [GROUPS-1:0] trim;
    logic              ffe_tap_lo;
    logic              ffe_tap_hi;
    logic              ffe_ctrl;
    logic              dfe;
    logic              thresh;
    logic              mlse;
    logic              level;
  } fr_regs_written_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic word_t merge_bytes(input word_t current, input word_t written,
                                        input strobe_t strobe);
    word_t merged;
    for (int lane = 0; lane < APB_DATA_W / 8; lane++) begin
      merged[8*lane+:8] = strobe[lane] ? written[8*lane+:8] : current[8*lane+:8];
    end
    return merged;
  endfunction

  // Every slot must be taken once, so the fields form a permutation exactly
  // when their decoded slots cover all groups.
  function automatic logic is_permutation(input word_t value);
    logic [GROUPS-1:0] taken;
    logic [ORDER_FIELD_W-1:0] field;
    taken = '0;
    for (int g = 0; g < GROUPS; g++) begin
      field = value[ORDER_NIBBLE_W*g+:ORDER_FIELD_W];
      for (int slot = 0; slot < GROUPS; slot++) begin
        if (field == ORDER_FIELD_W'(slot)) taken[slot] = 1'b1;
      end
    end
    return &taken;
  endfunction

  function automatic word_t order_word(input logic [GROUPS-1:0][GROUP_IDX_W-1:0] order);
    word_t value;
    value = '0;
    for (int g = 0; g < GROUPS; g++) begin
      value[ORDER_NIBBLE_W*g+:ORDER_FIELD_W] = ORDER_FIELD_W'(order[g]);
    end
    return value;
  endfunction

  // Each helper reads only the fields that it maps
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fr_regs_written_t shadow_writes(input fr_regs_write_t write_enable);
    fr_regs_written_t marks;
    marks.mode       = write_enable.mode;
    marks.order      = write_enable.order;
    marks.agc        = write_enable.agc;
    marks.trim       = write_enable.trim;
    marks.ffe_tap_lo = write_enable.ffe_tap_lo;
    marks.ffe_tap_hi = write_enable.ffe_tap_hi;
    marks.ffe_ctrl   = write_enable.ffe_ctrl;
    marks.dfe        = write_enable.dfe;
    marks.thresh     = write_enable.thresh;
    marks.mlse       = write_enable.mlse;
    marks.level      = write_enable.level;
    return marks;
  endfunction

  // ADAPT_CTRL and ADAPT_STEP fields to and from the register words
  function automatic fr_adapt_en_t adapt_en_of(input word_t value);
    fr_adapt_en_t enable;
    enable.tap   = value[ADAPT_TAP_EN_LSB+:FFE_TAPS];
    enable.h1    = value[ADAPT_H1_EN_BIT];
    enable.a     = value[ADAPT_A_EN_BIT];
    enable.level = value[ADAPT_LEVEL_EN_BIT];
    enable.agc   = value[ADAPT_AGC_EN_BIT];
    return enable;
  endfunction

  function automatic word_t adapt_ctrl_word(input fr_adapt_en_t enable);
    word_t value;
    value                             = '0;
    value[ADAPT_TAP_EN_LSB+:FFE_TAPS] = enable.tap;
    value[ADAPT_H1_EN_BIT]            = enable.h1;
    value[ADAPT_A_EN_BIT]             = enable.a;
    value[ADAPT_LEVEL_EN_BIT]         = enable.level;
    value[ADAPT_AGC_EN_BIT]           = enable.agc;
    return value;
  endfunction

  function automatic fr_adapt_step_t adapt_step_of(input word_t value);
    fr_adapt_step_t step;
    step.tap   = value[ADAPT_TAP_STEP_LSB+:STEP_W];
    step.h1    = value[ADAPT_H1_STEP_LSB+:STEP_W];
    step.a     = value[ADAPT_A_STEP_LSB+:STEP_W];
    step.level = value[ADAPT_LEVEL_STEP_LSB+:STEP_W];
    step.agc   = value[ADAPT_AGC_STEP_LSB+:STEP_W];
    return step;
  endfunction

  function automatic word_t adapt_step_word(input fr_adapt_step_t step);
    word_t value;
    value                               = '0;
    value[ADAPT_TAP_STEP_LSB+:STEP_W]   = step.tap;
    value[ADAPT_H1_STEP_LSB+:STEP_W]    = step.h1;
    value[ADAPT_A_STEP_LSB+:STEP_W]     = step.a;
    value[ADAPT_LEVEL_STEP_LSB+:STEP_W] = step.level;
    value[ADAPT_AGC_STEP_LSB+:STEP_W]   = step.agc;
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic fr_dp_cfg_t dp_reset_value();
    fr_dp_cfg_t value;
    value = '0;
    for (int g = 0; g < GROUPS; g++) begin
      value.order[g]       = ORDER_RESET[ORDER_NIBBLE_W*g+:GROUP_IDX_W];
      value.trim_offset[g] = TRIM_RESET[TRIM_OFFSET_LSB+:SAMPLE_W];
      value.trim_gain[g]   = TRIM_RESET[TRIM_GAIN_LSB+:GAIN_W];
    end
    value.agc_gain = AGC_RESET[GAIN_W-1:0];
    for (int k = 0; k < FFE_TAPS_PER_WORD; k++) begin
      value.ffe_tap[k]                   = FFE_TAP_LO_RESET[COEF_W*k+:COEF_W];
      value.ffe_tap[k+FFE_TAPS_PER_WORD] = FFE_TAP_HI_RESET[COEF_W*k+:COEF_W];
    end
    value.ffe_shift  = FFE_CTRL_RESET[FFE_SHIFT_LSB+:FFE_SHIFT_W];
    value.ffe_cursor = FFE_CTRL_RESET[FFE_CURSOR_LSB+:CURSOR_W];
    value.dfe_h1     = DFE_RESET[COEF_W-1:0];
    for (int j = 0; j < THRESHOLDS; j++) begin
      value.thresh[j] = THRESH_RESET[SAMPLE_W*j+:SAMPLE_W];
    end
    value.mlse_a = MLSE_RESET[COEF_W-1:0];
    return value;
  endfunction

  localparam fr_dp_cfg_t DP_CFG_RESET = dp_reset_value();

endpackage
