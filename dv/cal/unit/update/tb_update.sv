// ============================================================================
// tb_update.sv
// Calibration controller and decide against a reference
// ============================================================================

`timescale 1ns / 1ps

module tb_update;
  import fr_cal_pkg::*;

  localparam int DEFAULT_CLOCKS = 120000;
  localparam int LONG_BLOCK_LOG2 = BLOCK_LOG2_MAX;

  logic               clk = 1'b0;
  logic               sys_rst_n = 1'b0;
  logic               rst_n = 1'b0;
  fr_cal_cfg_t        cfg;
  fr_cal_code_write_t code_write;
  count_set_t         count;
  logic               take;
  logic               first;
  order_t             order;
  code_set_t          skew_code;
  fr_cal_decide_t     decide;
  fr_cal_status_t     status;

  always #5 clk = ~clk;

  fr_cal_update dut (
      .clk       (clk),
      .sys_rst_n (sys_rst_n),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .code_write(code_write),
      .count     (count),
      .take      (take),
      .first     (first),
      .order     (order),
      .skew_code (skew_code),
      .decide    (decide),
      .status    (status)
  );

  // --------------------------------------------------------------------------
  // Block accumulators
  // --------------------------------------------------------------------------
  // The pairs of a word captured at edge c are in pairs_q after c + 3 and
  // reach the accumulators at c + 4, as in the correlator.
  pairs_set_t word_pairs;
  pairs_set_t pairs_d1;
  pairs_set_t pairs_d2;
  pairs_set_t pairs_d3;
  pairs_set_t pairs_q;
  logic       take_d1;
  logic       take_d2;
  logic       take_d3;
  logic       first_d1;
  logic       first_d2;
  logic       first_d3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pairs_d1 <= '0;
      pairs_d2 <= '0;
      pairs_d3 <= '0;
      pairs_q  <= '0;
      take_d1  <= 1'b0;
      take_d2  <= 1'b0;
      take_d3  <= 1'b0;
      first_d1 <= 1'b0;
      first_d2 <= 1'b0;
      first_d3 <= 1'b0;
      count    <= '0;
    end else begin
      pairs_d1 <= word_pairs;
      pairs_d2 <= pairs_d1;
      pairs_d3 <= pairs_d2;
      pairs_q  <= pairs_d3;
      take_d1  <= take;
      take_d2  <= take_d1;
      take_d3  <= take_d2;
      first_d1 <= first;
      first_d2 <= first_d1;
      first_d3 <= first_d2;
      if (take_d3) begin
        for (int k = 0; k < GROUPS; k++) begin
          count[k] <= (first_d3 ? '0 : count[k]) + COUNT_W'(pairs_q[k]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  phase_t ref_phase;
  int     ref_count;
  int     ref_updates;
  order_t ref_order;
  logic   ref_tracking;
  int     ref_block_log2;
  int     ref_step;
  int     ref_deadband;
  int     ref_guard_low;
  int     ref_guard_high;
  logic   ref_first;
  int     ref_code        [GROUPS];
  longint ref_sum         [GROUPS];

  // Outcome of the coming edge
  logic   exp_decided;
  logic   exp_guard_met;
  logic   exp_applied;
  logic   exp_clamped;
  int     exp_saturations;
  int     exp_new_code    [GROUPS];
  longint exp_diff        [GROUPS];

  function automatic order_t identity();
    order_t result;
    for (int g = 0; g < GROUPS; g++) result[g] = GROUP_IDX_W'(g);
    return result;
  endfunction

  function automatic int floor_div(int value, int divisor);
    int quotient;
    quotient = value / divisor;
    if (value % divisor != 0 && value < 0) quotient--;
    return quotient;
  endfunction

  function automatic int limit(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function automatic void ref_datapath_reset();
    ref_phase      = PHASE_IDLE;
    ref_count      = 0;
    ref_updates    = 0;
    ref_order      = identity();
    ref_tracking   = 1'b0;
    ref_block_log2 = 0;
    ref_step       = 0;
    ref_deadband   = 0;
    ref_guard_low  = 0;
    ref_guard_high = 0;
    ref_first      = 1'b0;
    for (int k = 0; k < GROUPS; k++) ref_sum[k] = 0;
  endfunction

  function automatic void ref_system_reset();
    ref_datapath_reset();
    for (int g = 0; g < GROUPS; g++) ref_code[g] = 0;
  endfunction

  // Decide of section 6.3 for the coming edge, from the state and cfg now
  function automatic void predict();
    longint pairs;
    int     stepped     [GROUPS];
    int     total;
    int     hold;
    int     hold_wanted;

    exp_decided     = rst_n && cfg.enable && ref_phase == PHASE_DECIDE && ref_count == 0;
    exp_guard_met   = 1'b1;
    exp_applied     = 1'b0;
    exp_clamped     = 1'b0;
    exp_saturations = 0;
    for (int g = 0; g < GROUPS; g++) exp_new_code[g] = ref_code[g];
    for (int k = 0; k < GROUPS; k++) exp_diff[k] = ref_sum[k] - ref_sum[(k+GROUPS-1)%GROUPS];
    if (!exp_decided) return;

    pairs = longint'(1) << (ref_block_log2 + GROUP_SAMPLES_LOG2);
    for (int k = 0; k < GROUPS; k++) begin
      if (256 * ref_sum[k] < ref_guard_low * pairs || 256 * ref_sum[k] > ref_guard_high * pairs) begin
        exp_guard_met = 1'b0;
      end
    end

    total = 0;
    for (int g = 0; g < GROUPS; g++) begin
      longint error;
      error = exp_diff[int'(ref_order[g])];
      stepped[g] = ref_code[g];
      if (error > longint'(ref_deadband)) stepped[g] -= ref_step;
      else if (error < -longint'(ref_deadband)) stepped[g] += ref_step;
      total += stepped[g];
    end
    hold_wanted = floor_div(total + GROUPS / 2, GROUPS);
    hold = limit(hold_wanted, -ref_step, ref_step);

    exp_applied = exp_guard_met && !cfg.freeze;
    if (!exp_applied) return;
    exp_clamped = hold != hold_wanted;
    for (int g = 0; g < GROUPS; g++) begin
      int wanted;
      wanted = stepped[g] - hold;
      exp_new_code[g] = limit(wanted, CODE_MIN, CODE_MAX);
      if (exp_new_code[g] != wanted) exp_saturations++;
    end
  endfunction

  function automatic fr_cal_decide_t expected_decide();
    fr_cal_decide_t result;
    result = '0;
    if (!exp_decided) return result;
    result.decided       = 1'b1;
    result.skipped       = !exp_guard_met;
    result.applied_acq   = exp_applied && !ref_tracking;
    result.applied_track = exp_applied && ref_tracking;
    result.saturations   = SAT_COUNT_W'(exp_saturations);
    for (int k = 0; k < GROUPS; k++) begin
      result.count[k] = count_t'(ref_sum[k]);
      result.diff[k]  = diff_t'(exp_diff[k]);
    end
    return result;
  endfunction

  function automatic fr_cal_status_t expected_status();
    fr_cal_status_t result;
    result.phase    = ref_phase;
    result.tracking = ref_tracking;
    result.updates  = UPDATES_W'(ref_updates);
    for (int g = 0; g < GROUPS; g++) begin
      result.rail[g] = ref_code[g] == CODE_MIN || ref_code[g] == CODE_MAX;
    end
    return result;
  endfunction

  // Controller of section 6.1 at the edge just taken
  function automatic void ref_edge();
    phase_t phase_next;
    logic   entered_gather;

    if (!rst_n) begin
      ref_datapath_reset();
      if (code_write.valid) ref_code[code_write.group] = int'(code_write.value);
      return;
    end

    predict();
    if (exp_applied) begin
      for (int g = 0; g < GROUPS; g++) ref_code[g] = exp_new_code[g];
    end else if (code_write.valid) begin
      ref_code[code_write.group] = int'(code_write.value);
    end

    phase_next     = ref_phase;
    entered_gather = 1'b0;
    if (!cfg.enable) begin
      phase_next = PHASE_IDLE;
    end else begin
      case (ref_phase)
        PHASE_IDLE: begin
          phase_next  = PHASE_SETTLE;
          ref_count   = int'(cfg.settle);
          ref_updates = 0;
        end
        PHASE_SETTLE: begin
          if (ref_count > 0) begin
            ref_count--;
          end else begin
            phase_next     = PHASE_GATHER;
            entered_gather = 1'b1;
            ref_tracking   = ref_updates >= int'(cfg.acq_updates);
            ref_block_log2 = ref_tracking ? int'(cfg.track.block_log2) : int'(cfg.acq.block_log2);
            ref_step       = ref_tracking ? int'(cfg.track.step) : int'(cfg.acq.step);
            ref_deadband   = ref_tracking ? int'(cfg.track.deadband) : int'(cfg.acq.deadband);
            ref_order      = cfg.order;
            ref_guard_low  = int'(cfg.guard_low);
            ref_guard_high = int'(cfg.guard_high);
            ref_count      = (1 << ref_block_log2) - 1;
          end
        end
        PHASE_GATHER: begin
          if (ref_count > 0) begin
            ref_count--;
          end else begin
            phase_next = PHASE_DECIDE;
            ref_count  = DECIDE_LATENCY - 2;
          end
        end
        default: begin
          if (ref_count > 0) begin
            ref_count--;
          end else begin
            phase_next = PHASE_SETTLE;
            ref_count  = int'(cfg.settle);
            if (exp_applied && ref_updates < 255) ref_updates++;
          end
        end
      endcase
    end
    ref_phase = phase_next;
    ref_first = entered_gather;
    if (ref_phase == PHASE_IDLE) ref_tracking = 1'b0;

    // The word captured at this edge
    if (ref_phase == PHASE_GATHER) begin
      for (int k = 0; k < GROUPS; k++) begin
        ref_sum[k] = (entered_gather ? 0 : ref_sum[k]) + longint'(word_pairs[k]);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  int errors;
  int clock;

  task automatic report(string what, string seen, string wanted);
    if (errors < 12) begin
      $display("tb_update: clock %0d, %s: %s, expected %s (phase %0d, count %0d)", clock, what,
               seen, wanted, ref_phase, ref_count);
    end
    errors++;
  endtask

  function automatic string decide_text(fr_cal_decide_t value);
    string text;
    text = $sformatf(
        "decided %b skipped %b acq %b track %b saturations %0d count",
        value.decided,
        value.skipped,
        value.applied_acq,
        value.applied_track,
        value.saturations
    );
    for (int k = 0; k < GROUPS; k++) text = {text, $sformatf(" %0d", value.count[k])};
    text = {text, " diff"};
    for (int k = 0; k < GROUPS; k++) text = {text, $sformatf(" %0d", int'(value.diff[k]))};
    return text;
  endfunction

  task automatic check_outputs();
    fr_cal_decide_t wanted_decide;
    fr_cal_status_t wanted_status;
    predict();
    wanted_decide = expected_decide();
    wanted_status = expected_status();
    if (take !== (ref_phase == PHASE_GATHER)) begin
      report("take", $sformatf("%b", take), $sformatf("%b", ref_phase == PHASE_GATHER));
    end
    if (first !== ref_first) begin
      report("first", $sformatf("%b", first), $sformatf("%b", ref_first));
    end
    if (order !== ref_order) report("order", $sformatf("%h", order), $sformatf("%h", ref_order));
    for (int g = 0; g < GROUPS; g++) begin
      if (skew_code[g] !== code_t'(ref_code[g])) begin
        string name;
        name = $sformatf("skew_code[%0d]", g);
        report(name, $sformatf("%0d", skew_code[g]), $sformatf("%0d", ref_code[g]));
      end
    end
    if (status !== wanted_status) begin
      report("status", $sformatf("%p", status), $sformatf("%p", wanted_status));
    end
    if (decide !== wanted_decide) begin
      report("decide", decide_text(decide), decide_text(wanted_decide));
    end
  endtask

  // --------------------------------------------------------------------------
  // Events seen
  // --------------------------------------------------------------------------
  typedef enum int {
    SEEN_UPDATE_ACQ,
    SEEN_UPDATE_TRACK,
    SEEN_SKIP,
    SEEN_FROZEN,
    SEEN_RAIL_HIGH,
    SEEN_RAIL_LOW,
    SEEN_HOLD_LIMITED,
    SEEN_SUM_IN_BOUND,
    SEEN_UPDATES_LIMIT,
    SEEN_SETTINGS_BEFORE_START,
    SEEN_SETTINGS_AT_START,
    SEEN_DISABLE_BEFORE_DECIDE,
    SEEN_DISABLE_AT_DECIDE,
    SEEN_FREEZE_BEFORE_DECIDE,
    SEEN_FREEZE_AT_DECIDE,
    SEEN_THAW_BEFORE_DECIDE,
    SEEN_CODE_WRITE,
    SEEN_RESET_IDLE,
    SEEN_RESET_SETTLE,
    SEEN_RESET_GATHER,
    SEEN_RESET_DECIDE,
    SEEN_RESET_AT_DECIDE,
    SEEN_SHORTEST_CYCLE,
    SEEN_LONGEST_BLOCK,
    SEEN_COUNT
  } seen_t;

  int seen[SEEN_COUNT];

  function automatic string seen_name(int index);
    seen_t event_kind;
    event_kind = seen_t'(index);
    return event_kind.name();
  endfunction

  // The start of the sum bound of the common-mode hold
  function automatic logic sum_in_bound();
    int total;
    total = 0;
    for (int g = 0; g < GROUPS; g++) begin
      if (ref_code[g] == CODE_MIN || ref_code[g] == CODE_MAX) return 1'b0;
      total += ref_code[g];
    end
    return total >= -GROUPS / 2 && total <= GROUPS / 2;
  endfunction

  function automatic void note_outcome();
    if (!exp_decided) return;
    if (!exp_guard_met) seen[SEEN_SKIP]++;
    else if (!exp_applied) seen[SEEN_FROZEN]++;
    else if (ref_tracking) seen[SEEN_UPDATE_TRACK]++;
    else seen[SEEN_UPDATE_ACQ]++;
    if (exp_clamped) seen[SEEN_HOLD_LIMITED]++;
    if (exp_applied && sum_in_bound()) seen[SEEN_SUM_IN_BOUND]++;
    if (exp_applied && ref_updates == 255) seen[SEEN_UPDATES_LIMIT]++;
    for (int g = 0; g < GROUPS; g++) begin
      if (exp_applied && exp_new_code[g] == CODE_MAX && ref_code[g] != CODE_MAX) begin
        seen[SEEN_RAIL_HIGH]++;
      end
      if (exp_applied && exp_new_code[g] == CODE_MIN && ref_code[g] != CODE_MIN) begin
        seen[SEEN_RAIL_LOW]++;
      end
    end
    if (ref_block_log2 == 0 && cfg.settle == '0) seen[SEEN_SHORTEST_CYCLE]++;
    if (ref_block_log2 == LONG_BLOCK_LOG2) seen[SEEN_LONGEST_BLOCK]++;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // Agreement chance of each time position, in percent
  int agree_percent[GROUPS];

  function automatic order_t random_order();
    order_t result;
    result = identity();
    for (int g = GROUPS - 1; g > 0; g--) begin
      int                     other;
      logic [GROUP_IDX_W-1:0] swap;
      other = $urandom_range(0, g);
      swap = result[g];
      result[g] = result[other];
      result[other] = swap;
    end
    return result;
  endfunction

  function automatic fr_cal_mode_cfg_t random_mode();
    fr_cal_mode_cfg_t mode;
    int               pick;
    pick = $urandom_range(0, 99);
    if (pick < 15) mode.block_log2 = BLOCK_LOG2_W'($urandom_range(0, 2));
    else if (pick < 80) mode.block_log2 = BLOCK_LOG2_W'($urandom_range(3, 5));
    else mode.block_log2 = BLOCK_LOG2_W'($urandom_range(6, 8));
    mode.step = STEP_W'($urandom_range(0, 99) < 70 ? $urandom_range(1, 15) : $urandom_range(0, 2));
    pick = $urandom_range(0, 99);
    if (pick < 35) mode.deadband = '0;
    else if (pick < 90) mode.deadband = DEADBAND_W'($urandom_range(1, 12));
    else if (pick < 95) mode.deadband = '1;
    else mode.deadband = DEADBAND_W'($urandom_range(0, 2 ** DEADBAND_W - 1));
    return mode;
  endfunction

  // Some settings at once, as a burst of register writes
  function automatic void change_settings();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 30) cfg.order = random_order();
    pick = $urandom_range(0, 99);
    if (pick < 30) cfg.acq = random_mode();
    pick = $urandom_range(0, 99);
    if (pick < 30) cfg.track = random_mode();
    pick = $urandom_range(0, 99);
    if (pick < 25) begin
      int longest;
      longest = $urandom_range(0, 99) < 85 ? 12 : 255;
      cfg.settle = SETTLE_W'($urandom_range(0, longest));
    end
    pick = $urandom_range(0, 99);
    if (pick < 10) cfg.acq_updates = UPDATES_W'($urandom_range(9, 255));
    else if (pick < 20) cfg.acq_updates = UPDATES_W'($urandom_range(0, 8));
    pick = $urandom_range(0, 99);
    if (pick < 20) begin
      cfg.guard_low  = GUARD_W'($urandom_range(0, 99) < 70 ? 144 : $urandom_range(0, 180));
      cfg.guard_high = GUARD_W'($urandom_range(0, 99) < 70 ? 240 : $urandom_range(170, 255));
    end
  endfunction

  // Live lines, lines with a skewed sub-ADC and lines outside the guard
  function automatic void change_line();
    int pick;
    pick = $urandom_range(0, 99);
    for (int k = 0; k < GROUPS; k++) agree_percent[k] = 70 + $urandom_range(0, 6) - 3;
    if (pick < 40) begin
      agree_percent[$urandom_range(0, GROUPS-1)] = $urandom_range(78, 90);
    end else if (pick < 60) begin
      agree_percent[$urandom_range(0, GROUPS-1)] = $urandom_range(50, 60);
    end else if (pick < 70) begin
      agree_percent[$urandom_range(0, GROUPS-1)] = $urandom_range(0, 99) < 50 ? 50 : 100;
    end
  endfunction

  function automatic pairs_set_t draw_pairs();
    pairs_set_t result;
    for (int k = 0; k < GROUPS; k++) begin
      int agreements;
      agreements = 0;
      for (int j = 0; j < GROUP_SAMPLES; j++) begin
        if ($urandom_range(0, 99) < agree_percent[k]) agreements++;
      end
      result[k] = PAIRS_W'(agreements);
    end
    return result;
  endfunction

  function automatic code_t random_code();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 15) return code_t'($urandom_range(CODE_MAX - 12, CODE_MAX));
    if (pick < 30) return code_t'(CODE_MIN + $urandom_range(0, 12));
    if (pick < 80) return code_t'($urandom_range(0, 8) - 4);
    return code_t'($urandom_range(0, 2 ** CODE_W - 1));
  endfunction

  function automatic void default_cfg();
    cfg             = '0;
    cfg.order       = identity();
    cfg.settle      = SETTLE_RESET;
    cfg.acq         = '{block_log2: 3, step: ACQ_STEP_RESET, deadband: ACQ_DEADBAND_RESET};
    cfg.acq_updates = 8'd4;
    cfg.track       = '{block_log2: 4, step: TRACK_STEP_RESET, deadband: TRACK_DEADBAND_RESET};
    cfg.guard_low   = GUARD_LOW_RESET;
    cfg.guard_high  = GUARD_HIGH_RESET;
  endfunction

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  int   clocks;
  int   disabled_clocks;
  int   reset_clocks;
  int   long_blocks;
  logic quiet;
  logic code_write_last;
  logic after_decide;
  logic reset_after_edge;

  // One clock from a falling edge to the next: drive, check, then step the
  // reference at the rising edge
  task automatic one_clock();
    logic coming_start;
    logic coming_decide;

    code_write    = '0;
    coming_start  = rst_n && cfg.enable && ref_phase == PHASE_SETTLE && ref_count == 0;
    coming_decide = rst_n && cfg.enable && ref_phase == PHASE_DECIDE && ref_count == 0;

    // Datapath reset release
    if (!rst_n && sys_rst_n) begin
      if (reset_clocks > 0) reset_clocks--;
      else rst_n = 1'b1;
    end

    // Settings at b - 1 and b, random bursts otherwise
    if (!quiet) begin
      if (coming_start && $urandom_range(0, 99) < 30) begin
        change_settings();
        seen[SEEN_SETTINGS_BEFORE_START]++;
      end else if (ref_first && $urandom_range(0, 99) < 30) begin
        change_settings();
        seen[SEEN_SETTINGS_AT_START]++;
      end else if ($urandom_range(0, 999) < 5) begin
        change_settings();
      end
    end
    if (coming_start && !quiet && $urandom_range(0, 99) < 20) change_line();

    // ENABLE and FREEZE at u - 1 and u
    if (cfg.enable) begin
      if (coming_decide) begin
        int pick;
        pick = $urandom_range(0, 99);
        if (pick < 8 && !quiet) begin
          cfg.enable = 1'b0;
          seen[SEEN_DISABLE_BEFORE_DECIDE]++;
        end else if (pick < 20 && !quiet) begin
          if (cfg.freeze) seen[SEEN_THAW_BEFORE_DECIDE]++;
          else seen[SEEN_FREEZE_BEFORE_DECIDE]++;
          cfg.freeze = !cfg.freeze;
        end
      end else if (after_decide) begin
        int pick;
        pick = $urandom_range(0, 99);
        if (pick < 8 && !quiet) begin
          cfg.enable = 1'b0;
          seen[SEEN_DISABLE_AT_DECIDE]++;
        end else if (pick < 20 && !quiet) begin
          if (!cfg.freeze) seen[SEEN_FREEZE_AT_DECIDE]++;
          cfg.freeze = !cfg.freeze;
        end
      end else if ($urandom_range(0, 9999) < 5 && !quiet) begin
        cfg.enable = 1'b0;
      end
    end else begin
      // ENABLE was already clear in the clock before, so a write lands two
      // edges or more after the clear, as APB transfers do
      if (disabled_clocks > 0) begin
        disabled_clocks--;
        if ($urandom_range(0, 99) < 30) begin
          code_write.valid = 1'b1;
          code_write.group = GROUP_IDX_W'($urandom_range(0, GROUPS - 1));
          code_write.value = random_code();
          seen[SEEN_CODE_WRITE]++;
        end
      end else if (!code_write_last) begin
        cfg.enable = 1'b1;
        disabled_clocks = $urandom_range(0, 99) < 80 ? $urandom_range(2, 12) :
            $urandom_range(13, 60);
      end
    end

    // Datapath reset, now or just after the coming edge
    reset_after_edge = 1'b0;
    if (rst_n && sys_rst_n && !quiet) begin
      if (coming_decide && $urandom_range(0, 99) < 3) begin
        reset_after_edge = 1'b1;
      end else if ($urandom_range(0, 9999) < 8) begin
        reset_after_edge = 1'b1;
      end
    end

    word_pairs = draw_pairs();
    #1;
    check_outputs();
    note_outcome();

    @(posedge clk);
    after_decide    = exp_decided;
    code_write_last = code_write.valid;
    ref_edge();
    if (reset_after_edge) begin
      #1;
      if (after_decide) seen[SEEN_RESET_AT_DECIDE]++;
      unique case (ref_phase)
        PHASE_IDLE:   seen[SEEN_RESET_IDLE]++;
        PHASE_SETTLE: seen[SEEN_RESET_SETTLE]++;
        PHASE_GATHER: seen[SEEN_RESET_GATHER]++;
        PHASE_DECIDE: seen[SEEN_RESET_DECIDE]++;
      endcase
      rst_n = 1'b0;
      ref_datapath_reset();
      reset_clocks = $urandom_range(1, 4);
    end
    clock++;
    @(negedge clk);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("clocks=%d", clocks)) clocks = DEFAULT_CLOCKS;
    void'($urandom(seed));
    errors = 0;
    clock  = 0;
    for (int index = 0; index < SEEN_COUNT; index++) seen[index] = 0;
    default_cfg();
    code_write = '0;
    word_pairs = '0;
    for (int k = 0; k < GROUPS; k++) agree_percent[k] = 70;
    ref_system_reset();
    disabled_clocks = 0;
    reset_clocks    = 0;
    code_write_last = 1'b0;
    after_decide    = 1'b0;

    repeat (3) @(negedge clk);
    sys_rst_n = 1'b1;
    rst_n = 1'b1;

    // Two blocks of the longest length, one at the count limits
    quiet = 1'b1;
    long_blocks = 2;
    cfg.acq.block_log2 = BLOCK_LOG2_W'(LONG_BLOCK_LOG2);
    cfg.guard_high = '1;
    for (int k = 0; k < GROUPS; k++) agree_percent[k] = k == 0 ? 100 : k == 1 ? 0 : 70;
    cfg.enable = 1'b1;
    while (long_blocks > 0) begin
      one_clock();
      if (after_decide) begin
        long_blocks--;
        for (int k = 0; k < GROUPS; k++) agree_percent[k] = 70 + k % 3;
      end
    end

    // One-word blocks without a settle window
    default_cfg();
    cfg.settle           = '0;
    cfg.acq.block_log2   = '0;
    cfg.track.block_log2 = '0;
    cfg.enable           = 1'b1;
    while (seen[SEEN_SHORTEST_CYCLE] < 4) one_clock();

    // Unbroken updates past the update count limit
    default_cfg();
    cfg.settle     = '0;
    cfg.guard_low  = '0;
    cfg.guard_high = '1;
    cfg.enable     = 1'b1;
    while (seen[SEEN_UPDATES_LIMIT] < 3) one_clock();
    quiet = 1'b0;
    default_cfg();

    // Random run, with one system reset half way
    for (int step = 0; step < clocks; step++) begin
      if (step == clocks / 2) begin
        sys_rst_n = 1'b0;
        rst_n     = 1'b0;
        ref_system_reset();
        default_cfg();
        repeat (2) @(negedge clk);
        sys_rst_n = 1'b1;
        rst_n     = 1'b1;
      end
      one_clock();
    end

    for (int index = 0; index < SEEN_COUNT; index++) begin
      if ($test$plusargs("events")) $display("tb_update: %s %0d", seen_name(index), seen[index]);
      if (seen[index] == 0) begin
        $display("tb_update: %s never seen", seen_name(index));
        errors++;
      end
    end
    if (errors == 0) begin
      $display("PASS tb_update seed %0d, %0d clocks, %0d updates, %0d skipped, %0d rails", seed,
               clock, seen[SEEN_UPDATE_ACQ] + seen[SEEN_UPDATE_TRACK], seen[SEEN_SKIP],
               seen[SEEN_RAIL_HIGH] + seen[SEEN_RAIL_LOW]);
    end else begin
      $display("FAIL tb_update seed %0d: %0d errors", seed, errors);
    end
    $finish;
  end

endmodule
