// ============================================================================
// code_formal.sv
// Proof harness of the code range and the code sum
// ============================================================================

module code_formal
  import fr_cal_pkg::*;
(
    input logic               clk,
    input logic               reset_request,
    input logic               datapath_reset_request,
    input fr_cal_cfg_t        cfg,
    input fr_cal_code_write_t code_write,
    input count_set_t         count
);

  // Decide phase counts before the three pipeline edges
  localparam int E1_AT = DECIDE_LATENCY - 2 - COUNT_LATENCY + 1;
  localparam int E2_AT = E1_AT - 1;
  localparam int E3_AT = E2_AT - 1;

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------
  // The datapath is in reset whenever the whole block is
  logic initialized = 1'b0;
  logic sys_rst_n;
  logic rst_n;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  assign sys_rst_n = initialized && !reset_request;
  assign rst_n     = sys_rst_n && !datapath_reset_request;

  // --------------------------------------------------------------------------
  // Update unit
  // --------------------------------------------------------------------------
  logic           take;
  logic           first;
  order_t         order;
  code_set_t      skew_code;
  fr_cal_decide_t decide;
  fr_cal_status_t status;

  fr_cal_update u_update (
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
  // Register file rules
  // --------------------------------------------------------------------------
  // A code write is refused while ENABLE is set, and ORDER only ever holds a
  // permutation.
  function automatic logic is_permutation(input order_t candidate);
    logic [GROUPS-1:0] seen;
    seen = '0;
    for (int g = 0; g < GROUPS; g++) begin
      seen[candidate[g]] = 1'b1;
    end
    return &seen;
  endfunction

  always_comb begin
    assume (!code_write.valid || !cfg.enable);
    assume (is_permutation(cfg.order));
  end

  // --------------------------------------------------------------------------
  // Reference arithmetic
  // --------------------------------------------------------------------------
  // Twelve bits hold every sum of the harness and keep the solver's adders
  // short
  typedef logic signed [11:0] wide_t;

  function automatic wide_t clamp(input wide_t value, input wide_t low, input wide_t high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic wide_t code_sum(input code_set_t codes);
    wide_t sum;
    sum = 0;
    for (int g = 0; g < GROUPS; g++) begin
      sum += wide_t'(codes[g]);
    end
    return sum;
  endfunction

  function automatic logic sum_in_bound(input code_set_t codes);
    return code_sum(codes) >= -wide_t'(GROUPS / 2) && code_sum(codes) <= wide_t'(GROUPS / 2);
  endfunction

  function automatic logic any_rail(input code_set_t codes);
    for (int g = 0; g < GROUPS; g++) begin
      if (wide_t'(codes[g]) == wide_t'(CODE_MIN) || wide_t'(codes[g]) == wide_t'(CODE_MAX)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Floor of a signed sum over GROUPS
  function automatic wide_t floor_mean(input wide_t sum);
    return sum >>> GROUPS_LOG2;
  endfunction

  // --------------------------------------------------------------------------
  // Code range
  // --------------------------------------------------------------------------
  // A 9-bit code cannot leave -256 to 255, so the check is on the limited
  // value that the code register takes. It lies in the range and equals the
  // stepped code less the hold, limited without wrapping.
  logic range_met;
  logic range_exact;

  always_comb begin
    range_met   = 1'b1;
    range_exact = 1'b1;
    for (int g = 0; g < GROUPS; g++) begin
      wide_t wide;
      wide = wide_t'(u_update.e2_stepped[g]) - wide_t'(u_update.hold);
      if (wide_t'(u_update.limited[g]) < wide_t'(CODE_MIN) || wide_t'(u_update.limited[g]) > wide_t'(CODE_MAX)) begin
        range_met = 1'b0;
      end
      if (wide_t'(u_update.new_code[g]) != clamp(wide, wide_t'(CODE_MIN), wide_t'(CODE_MAX)) ||
          u_update.saturated[g] != (wide < wide_t'(CODE_MIN) || wide > wide_t'(CODE_MAX))) begin
        range_exact = 1'b0;
      end
    end
  end

`ifdef CODE_RANGE
  a_codes_in_range :
  assert property (@(posedge clk) !rst_n || range_met);

  a_codes_limited :
  assert property (@(posedge clk) !rst_n || range_exact);
`endif

  // Simulation form, for the update unit's own assertions
`ifndef SYNTHESIS
  a_codes_limited_exact :
  assert property (@(posedge clk) disable iff (!rst_n) range_met && range_exact);
`endif

  // --------------------------------------------------------------------------
  // Code sum
  // --------------------------------------------------------------------------
  // An update from codes that sum to within GROUPS/2, with no code at a rail
  // and no code written at that edge, leaves codes that sum to within GROUPS/2
  // again unless one of them now sits at a rail.
  logic sum_armed;

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      sum_armed <= 1'b0;
    end else begin
      sum_armed <= u_update.apply && !any_rail(skew_code) && !code_write.valid &&
          sum_in_bound(skew_code);
    end
  end

  // Invariants that close the induction. The code total taken at E1 and the
  // stepped codes taken at E2 still belong to the codes until the decide
  // edge, the hold is the limited floor of the stepped mean, and the late and
  // early positions of a block never net more than GROUPS-2 steps one way,
  // because the errors of a block sum to zero.
  logic in_decide;
  logic total_current;
  logic stepped_current;
  logic new_current;
  logic hold_exact;
  logic net_within;
  logic new_sum_exact;
  logic stepped_sum_exact;
  logic stepping_exact;
  wide_t   stepped_total;
  wide_t   stepping_total;
  logic positions_balanced;
  wide_t   late_count;
  wide_t   early_count;

  assign in_decide = u_update.phase == PHASE_DECIDE;

  always_comb begin
    late_count  = 0;
    early_count = 0;
    for (int k = 0; k < GROUPS; k++) begin
      late_count += wide_t'(u_update.e1_late[k]);
      early_count += wide_t'(u_update.e1_early[k]);
    end
    positions_balanced = (u_update.e1_late & u_update.e1_early) == '0 &&
        late_count - early_count <= GROUPS - 2 && early_count - late_count <= GROUPS - 2;
    total_current = wide_t'(u_update.e1_code_total) == code_sum(skew_code);
    stepped_current = u_update.e2_stepped == u_update.stepped &&
        u_update.e2_sum == u_update.stepped_sum;
    new_current = u_update.e3_new_code == u_update.new_code;
    net_within = wide_t'(u_update.e2_sum) - wide_t'(GROUPS / 2) - code_sum(skew_code) <=
        wide_t'(GROUPS - 2) * wide_t'(u_update.held.mode.step) &&
        code_sum(skew_code) - wide_t'(u_update.e2_sum) + wide_t'(GROUPS / 2) <=
        wide_t'(GROUPS - 2) * wide_t'(u_update.held.mode.step);
    stepped_total = 0;
    for (int g = 0; g < GROUPS; g++) begin
      stepped_total += wide_t'(u_update.e2_stepped[g]);
    end
    stepped_sum_exact = stepped_total == wide_t'(u_update.e2_sum) - wide_t'(GROUPS / 2);
    stepping_total = 0;
    for (int g = 0; g < GROUPS; g++) begin
      stepping_total += wide_t'(u_update.stepped[g]);
    end
    stepping_exact = stepping_total == wide_t'(u_update.stepped_sum) - wide_t'(GROUPS / 2);

    new_sum_exact = u_update.e3_saturated != '0 || code_sum(u_update.e3_new_code) ==
        stepped_total - wide_t'(GROUPS) * wide_t'(u_update.hold);
    hold_exact = wide_t'(u_update.hold) == clamp(
        floor_mean(wide_t'(u_update.e2_sum)),
        -wide_t'(u_update.held.mode.step),
        wide_t'(u_update.held.mode.step)
    );
  end

`ifdef CODE_SUM
  a_sum_bound :
  assert property (@(posedge clk) !sys_rst_n || !sum_armed || any_rail(skew_code) ||
      sum_in_bound(skew_code));

  a_hold_exact :
  assert property (@(posedge clk) !rst_n || hold_exact);

  a_positions_balanced :
  assert property (@(posedge clk) !rst_n || positions_balanced);

  a_total_current :
  assert property (@(posedge clk) !rst_n || !in_decide || int'(u_update.phase_count) > E2_AT ||
      total_current);

  a_stepped_current :
  assert property (@(posedge clk) !rst_n || !in_decide || int'(u_update.phase_count) > E3_AT ||
      stepped_current);

  a_net_within :
  assert property (@(posedge clk) !rst_n || !in_decide || int'(u_update.phase_count) > E3_AT ||
      net_within);

  a_stepping_exact :
  assert property (@(posedge clk) !rst_n || !in_decide || int'(u_update.phase_count) != E2_AT ||
      stepping_exact);

  a_stepped_sum_exact :
  assert property (@(posedge clk) !rst_n || !in_decide || int'(u_update.phase_count) > E3_AT ||
      stepped_sum_exact);

  a_new_sum_exact :
  assert property (@(posedge clk) !rst_n || !in_decide || u_update.phase_count != '0 ||
      new_sum_exact);

  a_new_current :
  assert property (@(posedge clk) !rst_n || !in_decide || u_update.phase_count != '0 ||
      new_current);

  a_decide_last :
  assert property (@(posedge clk) !rst_n ||
      u_update.decide_last == (in_decide && u_update.phase_count == '0));

  a_order_permutation :
  assert property (@(posedge clk) !rst_n || is_permutation(u_update.held.order));
`endif

  // --------------------------------------------------------------------------
  // Reach
  // --------------------------------------------------------------------------
  // An update that saturates a code, one that moves every code and one that
  // returns the sum from a rail-free start with the hold at its limit
  c_saturated_update :
  cover property (@(posedge clk) rst_n && u_update.apply && u_update.e3_saturated != '0);

  c_sum_held :
  cover property (@(posedge clk) sys_rst_n && sum_armed && skew_code != '0 &&
      sum_in_bound(skew_code));

  c_hold_at_step :
  cover property (@(posedge clk) rst_n && u_update.apply && u_update.held.mode.step != '0 &&
      (wide_t'(u_update.hold) == wide_t'(u_update.held.mode.step) ||
      wide_t'(u_update.hold) == -wide_t'(u_update.held.mode.step)));

endmodule
