// ============================================================================
// fr_cal_regs_pkg.sv
// Calibration engine register map, fields and reset values
// ============================================================================

package fr_cal_regs_pkg;
  import fr_cal_pkg::*;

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
  localparam address_t STATUS_OFFSET = 13'h004;
  localparam address_t ORDER_OFFSET = 13'h008;
  localparam address_t SETTLE_OFFSET = 13'h00C;
  localparam address_t ACQ_OFFSET = 13'h010;
  localparam address_t TRACK_OFFSET = 13'h014;
  localparam address_t DEADBAND_OFFSET = 13'h018;
  localparam address_t GUARD_OFFSET = 13'h01C;
  localparam address_t CNT_CTRL_OFFSET = 13'h020;
  localparam address_t PARAM_OFFSET = 13'h024;
  localparam address_t CODE_BASE = 13'h040;
  localparam address_t THRESH_BASE = 13'h060;
  localparam address_t SNAP_C_BASE = 13'h080;
  localparam address_t SNAP_D_BASE = 13'h0A0;
  localparam address_t CNT_BLOCKS_OFFSET = 13'h0C0;
  localparam address_t CNT_SKIPPED_OFFSET = 13'h0C4;
  localparam address_t CNT_UPDATES_ACQ_OFFSET = 13'h0C8;
  localparam address_t CNT_UPDATES_TRACK_OFFSET = 13'h0CC;
  localparam address_t CNT_SATURATIONS_OFFSET = 13'h0D0;

  // Every per-sub-ADC array has room for eight entries, so the entry is a
  // plain address field and its base fills the bits above it.
  localparam int ENTRY_W = 3;
  localparam int ENTRY_LSB = 2;
  localparam int ARRAY_LSB = ENTRY_LSB + ENTRY_W;

  // --------------------------------------------------------------------------
  // Field positions
  // --------------------------------------------------------------------------
  localparam int CTRL_ENABLE_BIT = 0;
  localparam int CTRL_FREEZE_BIT = 1;
  localparam int CTRL_DP_RESET_BIT = 2;

  localparam int STATUS_DP_IN_RESET_BIT = 0;
  localparam int STATUS_PHASE_LSB = 1;
  localparam int STATUS_TRACKING_BIT = 3;
  localparam int STATUS_RAIL_LSB = 8;
  localparam int STATUS_UPDATES_LSB = 16;

  localparam int ORDER_FIELD_W = 3;
  localparam int ORDER_NIBBLE_W = 4;

  localparam int SETTLE_LSB = 0;

  localparam int MODE_BLOCK_LOG2_LSB = 0;
  localparam int MODE_STEP_LSB = 8;
  localparam int ACQ_UPDATES_LSB = 16;

  localparam int DEADBAND_ACQ_LSB = 0;
  localparam int DEADBAND_TRACK_LSB = 16;

  localparam int GUARD_LOW_LSB = 0;
  localparam int GUARD_HIGH_LSB = 8;

  localparam int CNT_SNAPSHOT_BIT = 0;
  localparam int CNT_CLEAR_BIT = 1;

  localparam int PARAM_SYMBOLS_LSB = 0;
  localparam int PARAM_GROUPS_LSB = 8;
  localparam int PARAM_DECIDE_LSB = 16;
  localparam int PARAM_FIELD_W = 8;

  // --------------------------------------------------------------------------
  // Monitor counters
  // --------------------------------------------------------------------------
  localparam int COUNTERS = 5;
  localparam int COUNT_BLOCKS = 0;
  localparam int COUNT_SKIPPED = 1;
  localparam int COUNT_UPDATES_ACQ = 2;
  localparam int COUNT_UPDATES_TRACK = 3;
  localparam int COUNT_SATURATIONS = 4;

  typedef logic [COUNTER_W-1:0] counter_t;
  typedef logic [SAT_COUNT_W-1:0] increment_t;
  typedef counter_t [COUNTERS-1:0] counter_set_t;
  typedef increment_t [COUNTERS-1:0] increment_set_t;

  // --------------------------------------------------------------------------
  // Reset values
  // --------------------------------------------------------------------------
  function automatic fr_cal_cfg_t cfg_reset_value();
    fr_cal_cfg_t value;
    value                  = '0;
    value.order            = identity_order();
    value.settle           = SETTLE_RESET;
    value.acq.block_log2   = ACQ_BLOCK_LOG2_RESET;
    value.acq.step         = ACQ_STEP_RESET;
    value.acq.deadband     = ACQ_DEADBAND_RESET;
    value.acq_updates      = ACQ_UPDATES_RESET;
    value.track.block_log2 = TRACK_BLOCK_LOG2_RESET;
    value.track.step       = TRACK_STEP_RESET;
    value.track.deadband   = TRACK_DEADBAND_RESET;
    value.guard_low        = GUARD_LOW_RESET;
    value.guard_high       = GUARD_HIGH_RESET;
    return value;
  endfunction

  localparam fr_cal_cfg_t CFG_RESET = cfg_reset_value();

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic word_t merge_bytes(input word_t current, input word_t written,
                                        input strobe_t strobe);
    word_t merged;
    for (int lane = 0; lane < STROBE_W; lane++) begin
      merged[8*lane+:8] = strobe[lane] ? written[8*lane+:8] : current[8*lane+:8];
    end
    return merged;
  endfunction

  // The fields of the groups form a permutation exactly when every time
  // position is named by one of them, because there are as many fields as
  // positions. A field of GROUPS or more names none.
  function automatic logic is_permutation(input word_t value);
    logic [GROUPS-1:0] named;
    logic [ORDER_FIELD_W-1:0] field;
    named = '0;
    for (int g = 0; g < GROUPS; g++) begin
      field = value[ORDER_NIBBLE_W*g+:ORDER_FIELD_W];
      for (int position = 0; position < GROUPS; position++) begin
        if (field == ORDER_FIELD_W'(position)) named[position] = 1'b1;
      end
    end
    return &named;
  endfunction

  function automatic word_t order_word(input order_t order);
    word_t value;
    value = '0;
    for (int g = 0; g < GROUPS; g++) begin
      value[ORDER_NIBBLE_W*g+:ORDER_FIELD_W] = ORDER_FIELD_W'(order[g]);
    end
    return value;
  endfunction

  function automatic order_t order_of(input word_t value);
    order_t order;
    for (int g = 0; g < GROUPS; g++) begin
      order[g] = value[ORDER_NIBBLE_W*g+:GROUP_IDX_W];
    end
    return order;
  endfunction

endpackage
