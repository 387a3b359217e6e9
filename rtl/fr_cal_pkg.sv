// ============================================================================
// fr_cal_pkg.sv
// Calibration engine parameters, formats and configuration types
// ============================================================================

package fr_cal_pkg;

  // --------------------------------------------------------------------------
  // Size
  // --------------------------------------------------------------------------
  localparam int SYMBOLS = fr_pkg::SYMBOLS;
  localparam int GROUPS = fr_pkg::GROUPS;
  localparam int GROUP_SAMPLES = SYMBOLS / GROUPS;
  localparam int GROUP_IDX_W = fr_pkg::GROUP_IDX_W;
  localparam int GROUPS_LOG2 = $clog2(GROUPS);
  localparam int GROUP_SAMPLES_LOG2 = $clog2(GROUP_SAMPLES);

  // --------------------------------------------------------------------------
  // Number formats
  // --------------------------------------------------------------------------
  localparam int ADC_W = fr_pkg::ADC_W;

  // Skew code, two's complement, 1/1024 UI a step
  localparam int CODE_W = 9;
  localparam int CODE_MIN = -256;
  localparam int CODE_MAX = 255;

  // Sign threshold, two's complement, THRESH_FRAC fraction bits of an ADC LSB
  localparam int THRESH_W = 12;
  localparam int THRESH_FRAC = 6;
  localparam int THRESH_MIN = -2048;
  localparam int THRESH_MAX = 2047;

  // Block and mode settings
  localparam int BLOCK_LOG2_W = 4;
  localparam int BLOCK_LOG2_MAX = 15;
  localparam int STEP_W = 4;
  localparam int SETTLE_W = 8;
  localparam int UPDATES_W = 8;
  localparam int DEADBAND_W = 16;
  localparam int GUARD_W = 8;

  // Agreement counts and their differences. A block holds up to
  // 2^BLOCK_LOG2_MAX clocks of GROUP_SAMPLES pairs at each time position.
  localparam int PAIRS_W = $clog2(GROUP_SAMPLES + 1);
  localparam int COUNT_W = BLOCK_LOG2_MAX + GROUP_SAMPLES_LOG2 + 1;
  localparam int DIFF_W = COUNT_W + 1;

  // Guard limits, a count times 2^GUARD_W against a fraction times the pairs
  localparam int GUARD_LIMIT_W = COUNT_W + GUARD_W;

  // Monitor counters
  localparam int COUNTER_W = 32;
  localparam int SAT_COUNT_W = $clog2(GROUPS + 1);

  // --------------------------------------------------------------------------
  // Latencies in clock edges
  // --------------------------------------------------------------------------
  // A word captured at edge c is in the block accumulators after edge
  // c + COUNT_LATENCY, and the decide edge of a block whose last word is
  // captured at edge c is c + DECIDE_LATENCY.
  localparam int COUNT_LATENCY = 4;
  localparam int DECIDE_LATENCY = 8;
  localparam int RELEASE_LATENCY = 3;

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------
  typedef logic signed [CODE_W-1:0] code_t;
  typedef logic signed [THRESH_W-1:0] thresh_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [PAIRS_W-1:0] pairs_t;

  typedef code_t [GROUPS-1:0] code_set_t;
  typedef thresh_t [GROUPS-1:0] thresh_set_t;
  typedef count_t [GROUPS-1:0] count_set_t;
  typedef diff_t [GROUPS-1:0] diff_set_t;
  typedef pairs_t [GROUPS-1:0] pairs_set_t;
  typedef logic [GROUPS-1:0][GROUP_IDX_W-1:0] order_t;

  // Sign bits in time order, slot 0 earliest
  typedef logic [SYMBOLS-1:0] sign_word_t;

  // Controller phases
  typedef enum logic [1:0] {
    PHASE_IDLE   = 2'd0,
    PHASE_SETTLE = 2'd1,
    PHASE_GATHER = 2'd2,
    PHASE_DECIDE = 2'd3
  } phase_t;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [BLOCK_LOG2_W-1:0] block_log2;
    logic [STEP_W-1:0]       step;
    logic [DEADBAND_W-1:0]   deadband;
  } fr_cal_mode_cfg_t;

  // The one configuration struct, as the register file holds it
  typedef struct packed {
    logic                 enable;
    logic                 freeze;
    order_t               order;
    logic [SETTLE_W-1:0]  settle;
    fr_cal_mode_cfg_t     acq;
    logic [UPDATES_W-1:0] acq_updates;
    fr_cal_mode_cfg_t     track;
    logic [GUARD_W-1:0]   guard_low;
    logic [GUARD_W-1:0]   guard_high;
  } fr_cal_cfg_t;

  // Settings held for one block from its start
  typedef struct packed {
    order_t             order;
    logic               tracking;
    fr_cal_mode_cfg_t   mode;
    logic [GUARD_W-1:0] guard_low;
    logic [GUARD_W-1:0] guard_high;
  } fr_cal_block_cfg_t;

  // Code write from the register file, taken at the edge it lands
  typedef struct packed {
    logic                   valid;
    logic [GROUP_IDX_W-1:0] group;
    code_t                  value;
  } fr_cal_code_write_t;

  // Outcome of one decide edge, valid for that edge alone
  typedef struct packed {
    logic                   decided;
    logic                   skipped;
    logic                   applied_acq;
    logic                   applied_track;
    logic [SAT_COUNT_W-1:0] saturations;
    count_set_t             count;
    diff_set_t              diff;
  } fr_cal_decide_t;

  // Controller status seen by the register file
  typedef struct packed {
    phase_t               phase;
    logic                 tracking;
    logic [UPDATES_W-1:0] updates;
    logic [GROUPS-1:0]    rail;
  } fr_cal_status_t;

  // --------------------------------------------------------------------------
  // Reset values
  // --------------------------------------------------------------------------
  localparam logic [SETTLE_W-1:0] SETTLE_RESET = 8'd16;
  localparam logic [BLOCK_LOG2_W-1:0] ACQ_BLOCK_LOG2_RESET = 4'd10;
  localparam logic [STEP_W-1:0] ACQ_STEP_RESET = 4'd4;
  localparam logic [UPDATES_W-1:0] ACQ_UPDATES_RESET = 8'd64;
  localparam logic [BLOCK_LOG2_W-1:0] TRACK_BLOCK_LOG2_RESET = 4'd14;
  localparam logic [STEP_W-1:0] TRACK_STEP_RESET = 4'd1;
  localparam logic [DEADBAND_W-1:0] ACQ_DEADBAND_RESET = 16'd0;
  localparam logic [DEADBAND_W-1:0] TRACK_DEADBAND_RESET = 16'd0;
  localparam logic [GUARD_W-1:0] GUARD_LOW_RESET = 8'd144;
  localparam logic [GUARD_W-1:0] GUARD_HIGH_RESET = 8'd240;

  // Ones of one sub-ADC's or one position's bits of a clock, as a balanced
  // tree, so the depth stays at log2 of the count whatever synthesis does
  // with a chained sum
  function automatic pairs_t count_ones(input logic [GROUP_SAMPLES-1:0] bits);
    pairs_t [GROUP_SAMPLES-1:0] node;
    for (int leaf = 0; leaf < GROUP_SAMPLES; leaf++) begin
      node[leaf] = pairs_t'(bits[leaf]);
    end
    for (int half = GROUP_SAMPLES >> 1; half >= 1; half = half >> 1) begin
      for (int pair = 0; pair < half; pair++) begin
        node[pair] = node[2*pair] + node[2*pair+1];
      end
    end
    return node[0];
  endfunction

  // Identity interleave order
  function automatic order_t identity_order();
    order_t order;
    for (int group = 0; group < GROUPS; group++) begin
      order[group] = GROUP_IDX_W'(group);
    end
    return order;
  endfunction

endpackage
