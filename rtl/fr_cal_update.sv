// ============================================================================
// fr_cal_update.sv
// Calibration controller, decide pipeline and skew codes
// ============================================================================

module fr_cal_update
  import fr_cal_pkg::*;
(
    input  logic               clk,
    input  logic               sys_rst_n,
    input  logic               rst_n,
    input  fr_cal_cfg_t        cfg,
    input  fr_cal_code_write_t code_write,
    input  count_set_t         count,
    output logic               take,
    output logic               first,
    output order_t             order,
    output code_set_t          skew_code,
    output fr_cal_decide_t     decide,
    output fr_cal_status_t     status
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int PHASE_COUNT_W = (BLOCK_LOG2_MAX > SETTLE_W) ? BLOCK_LOG2_MAX : SETTLE_W;
  localparam int DECIDE_START = DECIDE_LATENCY - 2;

  // Decide phase counts during the clock before each pipeline edge. The first
  // stage loads once the last word of the block is in the accumulators.
  localparam int E1_AT = DECIDE_START - COUNT_LATENCY + 1;
  localparam int E2_AT = E1_AT - 1;
  localparam int E3_AT = E2_AT - 1;

  localparam int STEPPED_W = CODE_W + 1;
  localparam int SUM_W = STEPPED_W + GROUPS_LOG2;
  localparam int HOLD_W = STEP_W + 1;
  localparam int NET_STEP_W = HOLD_W + GROUPS_LOG2;
  localparam int NEW_W = STEPPED_W + 1;
  localparam int COMPARE_W = ((COUNT_W > DEADBAND_W) ? COUNT_W : DEADBAND_W) + 2;
  localparam int SHIFT_W = $clog2(BLOCK_LOG2_MAX + GROUP_SAMPLES_LOG2 + 1);

  typedef logic [PHASE_COUNT_W-1:0] phase_count_t;
  typedef logic [UPDATES_W-1:0] updates_t;
  typedef logic [GUARD_LIMIT_W-1:0] guard_limit_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic signed [STEPPED_W-1:0] stepped_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [HOLD_W-1:0] hold_t;
  typedef logic signed [NET_STEP_W-1:0] net_step_t;
  typedef logic signed [NEW_W-1:0] new_code_t;
  typedef logic signed [COMPARE_W-1:0] compare_t;

  typedef stepped_t [GROUPS-1:0] stepped_set_t;

  localparam new_code_t NEW_MAX = new_code_t'(CODE_MAX);
  localparam new_code_t NEW_MIN = new_code_t'(CODE_MIN);

  // Gather count of a block of 2^block_log2 words
  function automatic phase_count_t block_last(input logic [BLOCK_LOG2_W-1:0] block_log2);
    phase_count_t mask;
    for (int b = 0; b < PHASE_COUNT_W; b++) begin
      mask[b] = b < int'(block_log2);
    end
    return mask;
  endfunction

  // --------------------------------------------------------------------------
  // Controller
  // --------------------------------------------------------------------------
  phase_t            phase;
  phase_count_t      phase_count;
  updates_t          updates;
  logic              decide_last;
  fr_cal_block_cfg_t held;

  phase_t            phase_next;
  phase_count_t      phase_count_next;
  updates_t          updates_next;
  logic              start_block;
  logic              decide_edge;
  logic              apply;
  logic              start_tracking;
  fr_cal_mode_cfg_t  start_mode;

  assign start_tracking = updates >= cfg.acq_updates;
  assign start_mode     = start_tracking ? cfg.track : cfg.acq;

  // The last clock of decide is registered from the next state, so that the
  // decide outcome and the counters behind it do not wait on the count compare.
  assign decide_edge    = cfg.enable && decide_last;

  always_comb begin
    phase_next       = phase;
    phase_count_next = phase_count;
    updates_next     = updates;
    start_block      = 1'b0;

    if (!cfg.enable) begin
      phase_next       = PHASE_IDLE;
      phase_count_next = '0;
    end else begin
      unique case (phase)
        PHASE_IDLE: begin
          phase_next       = PHASE_SETTLE;
          phase_count_next = phase_count_t'(cfg.settle);
          updates_next     = '0;
        end

        PHASE_SETTLE: begin
          if (phase_count != '0) begin
            phase_count_next = phase_count - 1'b1;
          end else begin
            phase_next       = PHASE_GATHER;
            phase_count_next = block_last(start_mode.block_log2);
            start_block      = 1'b1;
          end
        end

        PHASE_GATHER: begin
          if (phase_count != '0) begin
            phase_count_next = phase_count - 1'b1;
          end else begin
            phase_next       = PHASE_DECIDE;
            phase_count_next = phase_count_t'(DECIDE_START);
          end
        end

        PHASE_DECIDE: begin
          if (phase_count != '0) begin
            phase_count_next = phase_count - 1'b1;
          end else begin
            phase_next       = PHASE_SETTLE;
            phase_count_next = phase_count_t'(cfg.settle);
            if (apply && updates != '1) begin
              updates_next = updates + 1'b1;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase       <= PHASE_IDLE;
      phase_count <= '0;
      updates     <= '0;
      take        <= 1'b0;
      first       <= 1'b0;
      decide_last <= 1'b0;
    end else begin
      phase       <= phase_next;
      phase_count <= phase_count_next;
      updates     <= updates_next;
      take        <= phase_next == PHASE_GATHER;
      first       <= start_block;
      decide_last <= phase_next == PHASE_DECIDE && phase_count_next == '0;
    end
  end

  // --------------------------------------------------------------------------
  // Block settings
  // --------------------------------------------------------------------------
  // The mode bit alone is cleared on the way to idle, because the status
  // shows it. The other settings are only read inside a block.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '{
          order: identity_order(),
          tracking: 1'b0,
          mode: '0,
          guard_low: '0,
          guard_high: '0
      };
    end else if (start_block) begin
      held <= '{
          order: cfg.order,
          tracking: start_tracking,
          mode: start_mode,
          guard_low: cfg.guard_low,
          guard_high: cfg.guard_high
      };
    end else if (phase_next == PHASE_IDLE) begin
      held.tracking <= 1'b0;
    end
  end

  assign order = held.order;

  // Guard limits, fractions of 256 times the 2^(block_log2 + GROUP_SAMPLES_LOG2)
  // pairs of a position. They follow the held settings one clock later, long
  // before the first pipeline stage reads them.
  guard_limit_t guard_low_limit;
  guard_limit_t guard_high_limit;
  shift_t       guard_shift;

  assign guard_shift = shift_t'(held.mode.block_log2) + shift_t'(GROUP_SAMPLES_LOG2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_low_limit  <= '0;
      guard_high_limit <= '0;
    end else begin
      guard_low_limit  <= guard_limit_t'(held.guard_low) << guard_shift;
      guard_high_limit <= guard_limit_t'(held.guard_high) << guard_shift;
    end
  end

  // --------------------------------------------------------------------------
  // E1: errors, guard window and code sum
  // --------------------------------------------------------------------------
  // The dead band is compared on the counts, so that the subtract and the
  // compare form one three-input sum. D > band when D - band - 1 >= 0, and
  // ~band is -band - 1.
  diff_set_t              diff;
  logic      [GROUPS-1:0] late_position;
  logic      [GROUPS-1:0] early_position;
  logic      [GROUPS-1:0] in_window;

  always_comb begin
    compare_t band_inverted;
    band_inverted = ~compare_t'({1'b0, held.mode.deadband});
    for (int k = 0; k < GROUPS; k++) begin
      compare_t     this_count;
      compare_t     before_count;
      compare_t     late_margin;
      compare_t     early_margin;
      guard_limit_t scaled;
      this_count        = compare_t'(count[k]);
      before_count      = compare_t'(count[(k+GROUPS-1)%GROUPS]);
      diff[k]           = diff_t'(count[k]) - diff_t'(count[(k+GROUPS-1)%GROUPS]);
      late_margin       = this_count - before_count + band_inverted;
      early_margin      = before_count - this_count + band_inverted;
      late_position[k]  = !late_margin[COMPARE_W-1];
      early_position[k] = !early_margin[COMPARE_W-1];
      scaled            = {count[k], GUARD_W'(0)};
      in_window[k]      = scaled >= guard_low_limit && scaled <= guard_high_limit;
    end
  end

  // Code sum
  sum_t code_total;

  always_comb begin
    code_total = '0;
    for (int g = 0; g < GROUPS; g++) begin
      code_total += sum_t'(skew_code[g]);
    end
  end

  diff_set_t              e1_diff;
  logic      [GROUPS-1:0] e1_late;
  logic      [GROUPS-1:0] e1_early;
  logic      [GROUPS-1:0] e1_in_window;
  sum_t                   e1_code_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_diff       <= '0;
      e1_late       <= '0;
      e1_early      <= '0;
      e1_in_window  <= '0;
      e1_code_total <= '0;
    end else if (phase == PHASE_DECIDE && phase_count == phase_count_t'(E1_AT)) begin
      e1_diff       <= diff;
      e1_late       <= late_position;
      e1_early      <= early_position;
      e1_in_window  <= in_window;
      e1_code_total <= code_total;
    end
  end

  // --------------------------------------------------------------------------
  // E2: stepped codes and their sum
  // --------------------------------------------------------------------------
  // The codes are read from E1 on, three edges before the decide edge. No code
  // write can land in between, because the register file takes one only while
  // ENABLE is clear, and a clear ENABLE drops the block. The sum is the code
  // sum plus the net step, with the rounding half of the mean added in.
  stepped_set_t stepped;
  net_step_t    net_step;
  sum_t         stepped_sum;

  always_comb begin
    stepped_t step;
    step     = stepped_t'({1'b0, held.mode.step});
    net_step = '0;
    for (int g = 0; g < GROUPS; g++) begin
      stepped_t delta;
      if (e1_late[held.order[g]]) begin
        delta = -step;
      end else if (e1_early[held.order[g]]) begin
        delta = step;
      end else begin
        delta = '0;
      end
      stepped[g] = stepped_t'(skew_code[g]) + delta;
      net_step += net_step_t'(delta);
    end
    stepped_sum = e1_code_total + sum_t'(GROUPS / 2) + sum_t'(net_step);
  end

  stepped_set_t e2_stepped;
  sum_t         e2_sum;
  logic         e2_guard_met;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_stepped   <= '0;
      e2_sum       <= '0;
      e2_guard_met <= 1'b0;
    end else if (phase == PHASE_DECIDE && phase_count == phase_count_t'(E2_AT)) begin
      e2_stepped   <= stepped;
      e2_sum       <= stepped_sum;
      e2_guard_met <= &e1_in_window;
    end
  end

  // --------------------------------------------------------------------------
  // E3: common-mode hold and new codes
  // --------------------------------------------------------------------------
  stepped_t               mean;
  hold_t                  hold;
  new_code_t [GROUPS-1:0] limited;
  code_set_t              new_code;
  logic      [GROUPS-1:0] saturated;

  always_comb begin
    stepped_t limit;
    mean  = stepped_t'(e2_sum >>> GROUPS_LOG2);
    limit = stepped_t'({1'b0, held.mode.step});
    // Below -limit when ~mean >= limit
    if (mean > limit) begin
      hold = hold_t'(limit);
    end else if (~mean >= limit) begin
      hold = -hold_t'(limit);
    end else begin
      hold = hold_t'(mean);
    end

    for (int g = 0; g < GROUPS; g++) begin
      new_code_t wide;
      wide = new_code_t'(e2_stepped[g]) - new_code_t'(hold);
      if (wide > NEW_MAX) begin
        limited[g] = NEW_MAX;
      end else if (wide < NEW_MIN) begin
        limited[g] = NEW_MIN;
      end else begin
        limited[g] = wide;
      end
      saturated[g] = wide > NEW_MAX || wide < NEW_MIN;
      new_code[g]  = code_t'(limited[g]);
    end
  end

  code_set_t              e3_new_code;
  logic      [GROUPS-1:0] e3_saturated;
  logic                   e3_guard_met;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e3_new_code  <= '0;
      e3_saturated <= '0;
      e3_guard_met <= 1'b0;
    end else if (phase == PHASE_DECIDE && phase_count == phase_count_t'(E3_AT)) begin
      e3_new_code  <= new_code;
      e3_saturated <= saturated;
      e3_guard_met <= e2_guard_met;
    end
  end

  // --------------------------------------------------------------------------
  // Decide edge
  // --------------------------------------------------------------------------
  assign apply = decide_edge && e3_guard_met && !cfg.freeze;

  assign decide = '{
          decided: decide_edge,
          skipped: decide_edge && !e3_guard_met,
          applied_acq: apply && !held.tracking,
          applied_track: apply && held.tracking,
          saturations: apply ? SAT_COUNT_W'($countones(e3_saturated)) : '0,
          count: decide_edge ? count : '0,
          diff: decide_edge ? e1_diff : '0
      };

  // --------------------------------------------------------------------------
  // Codes
  // --------------------------------------------------------------------------
  code_set_t code;

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      code <= '0;
    end else if (apply) begin
      code <= e3_new_code;
    end else if (code_write.valid) begin
      code[code_write.group] <= code_write.value;
    end
  end

  assign skew_code = code;

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  logic [GROUPS-1:0] rail;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      rail[g] = code[g] == code_t'(CODE_MIN) || code[g] == code_t'(CODE_MAX);
    end
  end

  assign status = '{phase: phase, tracking: held.tracking, updates: updates, rail: rail};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (E3_AT == 1)
    else $error("fr_cal_update needs DECIDE_LATENCY = COUNT_LATENCY + 4");
    assert (GROUPS == 2 ** GROUPS_LOG2 && GROUPS >= 2)
    else $error("fr_cal_update needs a power of two of groups");
    assert (GUARD_W == 8 && 2 ** STEP_W <= 2 ** (CODE_W - 1))
    else $error("fr_cal_update needs 8-bit guard fractions and steps below the code range");
  end

  function automatic int code_sum(input code_set_t codes);
    int sum;
    sum = 0;
    for (int g = 0; g < GROUPS; g++) begin
      sum += int'(codes[g]);
    end
    return sum;
  endfunction

  function automatic logic sum_in_bound(input code_set_t codes);
    return code_sum(codes) >= -GROUPS / 2 && code_sum(codes) <= GROUPS / 2;
  endfunction

  function automatic logic moves_within(input code_set_t old_codes, input code_set_t new_codes,
                                        input int step);
    for (int g = 0; g < GROUPS; g++) begin
      int change;
      change = int'(new_codes[g]) - int'(old_codes[g]);
      if (change > 2 * step || change < -2 * step) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic is_permutation(input order_t candidate);
    logic [GROUPS-1:0] seen;
    seen = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (int'(candidate[g]) >= GROUPS) return 1'b0;
      seen[candidate[g]] = 1'b1;
    end
    return &seen;
  endfunction

  function automatic logic limited_in_range(input new_code_t [GROUPS-1:0] values);
    for (int g = 0; g < GROUPS; g++) begin
      if (values[g] > NEW_MAX || values[g] < NEW_MIN) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Codes and sums before and after each edge
  code_set_t past_codes;
  logic      moved_within_steps;
  logic      sum_start_in_bound;
  logic      sum_still_in_bound;
  logic      new_in_range;
  logic      code_total_current;

  always_ff @(posedge clk) begin
    past_codes <= skew_code;
  end

  assign moved_within_steps = moves_within(past_codes, skew_code, int'(held.mode.step));
  assign sum_start_in_bound = rail == '0 && !code_write.valid && sum_in_bound(skew_code);
  assign sum_still_in_bound = rail != '0 || sum_in_bound(skew_code);
  assign new_in_range       = limited_in_range(limited);
  assign code_total_current = int'(e1_code_total) == code_sum(skew_code);

  // New codes stay in range, and no update wraps a code past a rail
  a_codes_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase == PHASE_DECIDE && phase_count == phase_count_t'(E3_AT) |-> new_in_range);

  // The code sum taken at E1 is still that of the codes at the decide edge
  a_code_total_current :
  assert property (@(posedge clk) disable iff (!rst_n) decide_edge |-> code_total_current);

  a_update_within_steps :
  assert property (@(posedge clk) disable iff (!rst_n) apply |=> moved_within_steps);

  // The code sum returns into +-GROUPS/2 from a start inside it
  a_sum_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply && sum_start_in_bound |=> sum_still_in_bound);

  // Codes move only at an update or a write
  a_codes_hold :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      !apply && !code_write.valid |=> skew_code == past_codes);

  a_write_not_at_decide :
  assert property (@(posedge clk) disable iff (!sys_rst_n) code_write.valid |-> !decide_edge);

  a_write_while_idle :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      code_write.valid |-> !cfg.enable && phase == PHASE_IDLE);

  a_decide_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_last == (phase == PHASE_DECIDE && phase_count == '0));

  // Take and first
  a_take_in_gather :
  assert property (@(posedge clk) disable iff (!rst_n) take == (phase == PHASE_GATHER));

  a_first_takes :
  assert property (@(posedge clk) disable iff (!rst_n) first |-> take);

  a_take_starts_first :
  assert property (@(posedge clk) disable iff (!rst_n) take && !first |-> $past(take));

  // Words of a block, counted from take
  int block_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_words <= 0;
    end else if (first) begin
      block_words <= 1;
    end else if (take) begin
      block_words <= block_words + 1;
    end
  end

  a_block_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_edge |-> block_words == 2 ** int'(held.mode.block_log2));

  // The decide edge comes DECIDE_LATENCY edges after the last word. Bit i of
  // the history is take as sampled i + 1 edges before.
  logic [DECIDE_LATENCY-2:0] take_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_history <= '0;
    end else begin
      take_history <= {take_history[DECIDE_LATENCY-3:0], take};
    end
  end

  a_decide_after_last_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_edge |-> take_history[DECIDE_LATENCY-2] && !take_history[DECIDE_LATENCY-3]);

  a_decide_comes :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && cfg.enable ##1 !take && cfg.enable ##1 cfg.enable [* DECIDE_LATENCY - 2] |->
      decide_edge);

  // Edges since the cycle entered settle, against SETTLE + L + DECIDE_LATENCY
  int cycle_edges;
  int cycle_settle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_edges  <= 0;
      cycle_settle <= 0;
    end else if (phase_next == PHASE_SETTLE && phase != PHASE_SETTLE) begin
      cycle_edges  <= 0;
      cycle_settle <= int'(cfg.settle);
    end else begin
      cycle_edges <= cycle_edges + 1;
    end
  end

  a_cycle_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase == PHASE_SETTLE |-> cycle_edges <= cycle_settle);

  a_block_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase inside {PHASE_GATHER, PHASE_DECIDE} |->
      cycle_edges < cycle_settle + 2 ** int'(held.mode.block_log2) + DECIDE_LATENCY);

  a_cycle_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_edge |->
      cycle_edges == cycle_settle + 2 ** int'(held.mode.block_log2) + DECIDE_LATENCY - 1);

  // Settings, status and outcome
  a_order_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) is_permutation(held.order));

  a_tracking_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n) phase == PHASE_IDLE |-> !held.tracking);

  a_decide_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !decide_edge |-> decide == '0);

  a_decide_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) decide.decided |-> $onehot0(
      {decide.skipped, decide.applied_acq, decide.applied_track}
  ));

  a_saturations_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide.saturations != '0 |-> apply && int'(decide.saturations) <= GROUPS);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {take, first, order, decide, status}
  ));

  a_codes_known :
  assert property (@(posedge clk) disable iff (!sys_rst_n) !$isunknown(skew_code));
`endif

endmodule
