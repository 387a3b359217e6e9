// ============================================================================
// fr_fec_regs_pkg.sv
// FEC register map, fields, reset values and counter slots
// ============================================================================

package fr_fec_regs_pkg;
  import fr_fec_pkg::*;

  localparam int APB_ADDR_W = fr_pkg::APB_ADDR_W;
  localparam int APB_DATA_W = fr_pkg::APB_DATA_W;
  localparam int STROBE_W = APB_DATA_W / 8;

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [APB_ADDR_W-1:0] address_t;
  typedef logic [STROBE_W-1:0] strobe_t;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam address_t CTRL_OFFSET = 13'h000;
  localparam address_t AM_PERIOD_OFFSET = 13'h004;
  localparam address_t MARKER_OFFSET = 13'h008;
  localparam address_t ALIGN_OFFSET = 13'h00C;
  localparam address_t STATUS_OFFSET = 13'h010;
  localparam address_t CNT_CTRL_OFFSET = 13'h014;
  localparam address_t LANE_STATUS_BASE = 13'h020;
  localparam address_t CNT_PAIRS_OFFSET = 13'h100;
  localparam address_t CNT_CW_CORRECTED_OFFSET = 13'h104;
  localparam address_t CNT_CW_UNCORRECTABLE_OFFSET = 13'h108;
  localparam address_t CNT_SYMBOLS_OFFSET = 13'h10C;
  localparam address_t CNT_BITS_LO_OFFSET = 13'h110;
  localparam address_t CNT_BITS_HI_OFFSET = 13'h114;
  localparam address_t CNT_ALIGN_LOSS_OFFSET = 13'h118;
  localparam address_t CNT_SKEW_ERR_OFFSET = 13'h11C;
  localparam address_t CNT_LANE_SYMBOLS_BASE = 13'h120;
  localparam address_t CNT_MISMATCH_BASE = 13'h140;
  localparam address_t CNT_LOCK_LOSS_BASE = 13'h160;
  localparam address_t HIST_BASE = 13'h180;

  // Each per-lane group and the histogram occupy a block of slots that is a
  // power of two, so a slot index is a plain bit field of the address.
  localparam int LANE_SLOTS_W = 3;
  localparam int HIST_SLOTS_W = 5;
  localparam int HIST_BINS = T + 2;

  // --------------------------------------------------------------------------
  // Field positions
  // --------------------------------------------------------------------------
  localparam int CTRL_DP_RESET_BIT = 0;
  localparam int CTRL_RESTART_BIT = 1;
  localparam int CTRL_CORRECT_BIT = 2;
  localparam int CTRL_INDICATE_BIT = 3;

  localparam int AM_PERIOD_LSB = 0;

  localparam int MARKER_TOLERANCE_LSB = 0;
  localparam int MARKER_CONFIRM_LSB = 8;
  localparam int MARKER_LOSS_LSB = 16;

  localparam int ALIGN_RUN_LSB = 0;

  localparam int STATUS_ALIGNED_BIT = 0;
  localparam int STATUS_ALL_LOCKED_BIT = 1;
  localparam int STATUS_MAP_OK_BIT = 2;

  localparam int CNT_SNAPSHOT_BIT = 0;
  localparam int CNT_CLEAR_BIT = 1;

  localparam int LANE_STATE_LSB = 0;
  localparam int LANE_STATE_W = 2;
  localparam int LANE_NUMBER_LSB = 8;
  localparam int LANE_SKEW_LSB = 16;

  // --------------------------------------------------------------------------
  // Counter slots
  // --------------------------------------------------------------------------
  // Every counter but CNT_BITS shares one bank at the common width
  localparam int SLOT_PAIRS = 0;
  localparam int SLOT_CW_CORRECTED = 1;
  localparam int SLOT_CW_UNCORRECTABLE = 2;
  localparam int SLOT_SYMBOLS = 3;
  localparam int SLOT_ALIGN_LOSS = 4;
  localparam int SLOT_SKEW_ERR = 5;
  localparam int SLOT_LANE_SYMBOLS = 6;
  localparam int SLOT_MISMATCH = SLOT_LANE_SYMBOLS + LANES;
  localparam int SLOT_LOCK_LOSS = SLOT_MISMATCH + LANES;
  localparam int SLOT_HIST = SLOT_LOCK_LOSS + LANES;
  localparam int COUNTERS = SLOT_HIST + HIST_BINS;

  // Largest single increment: the symbols of both codewords of a pair
  localparam int INCREMENT_W = COUNT_SYMBOLS_W + 1;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic word_t merge_bytes(input word_t current, input word_t written,
                                        input strobe_t strobe);
    word_t merged;
    for (int byte_index = 0; byte_index < STROBE_W; byte_index++) begin
      merged[8*byte_index+:8] = strobe[byte_index] ? written[8*byte_index+:8]
                                                   : current[8*byte_index+:8];
    end
    return merged;
  endfunction

endpackage
