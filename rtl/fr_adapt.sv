// ============================================================================
// fr_adapt.sv
// Sign-sign LMS adaptation of the equalizer settings
// ============================================================================

module fr_adapt
  import fr_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           dp_rst_n,
    // Only the enables, steps and the loop bit are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  fr_cfg_t        cfg,
    input  fr_adapt_set_t  live,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           dp_reset_landing,
    input  logic           in_sample_valid,
    input  sample_word_t   in_sample,
    input  logic           in_ffe_valid,
    input  sample_word_t   in_ffe,
    input  logic           in_dfe_valid,
    input  decision_word_t in_decision,
    input  z_word_t        in_z,
    input  err_word_t      in_err,
    input  fr_dp_cfg_t     in_cfg,
    output logic           out_update,
    output fr_adapt_en_t   out_mask,
    output fr_adapt_set_t  out_value
);

  // --------------------------------------------------------------------------
  // Sizes and types
  // --------------------------------------------------------------------------
  // The sample window runs from slot q-14 to slot q, which covers x_k for
  // every cursor.
  localparam int REACH = FFE_TAPS - 1;
  localparam int HISTORY = 2 * REACH;
  localparam int WINDOW = HISTORY + 1;
  localparam int SPAN = HISTORY + SYMBOLS;
  localparam int ACC_W = SAMPLE_W + ADAPT_FRAC;
  localparam int STEP_MAX = ADAPT_FRAC;
  localparam int H1_FRAC = 7;
  localparam int ROUND_HALF = 2 ** (H1_FRAC - 1);
  localparam int ECHO_W = SAMPLE_W + H1_FRAC + 2;
  localparam int RESIDUAL_W = ERR_W;

  typedef logic [SYMBOL_IDX_W-1:0] slot_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic [ACC_W-1:0] gain_acc_t;
  typedef logic [ADAPT_FRAC:0] increment_t;
  typedef logic signed [ECHO_W-1:0] echo_t;
  typedef logic signed [RESIDUAL_W-1:0] residual_t;

  typedef struct packed {
    logic negative;
    logic nonzero;
  } sign_t;

  typedef struct packed {
    logic up;
    logic down;
  } direction_t;

  function automatic sign_t sign_of(input err_t value);
    sign_of.negative = value[ERR_W-1];
    sign_of.nonzero  = value != '0;
  endfunction

  // Product of two signs, negated on request
  function automatic direction_t direction_of(input sign_t first, input sign_t second,
                                              input logic negate);
    logic negative;
    negative = first.negative ^ second.negative ^ negate;
    direction_of.up = first.nonzero && second.nonzero && !negative;
    direction_of.down = first.nonzero && second.nonzero && negative;
  endfunction

  // l(d) = 2d - 3 is never zero, and negative for levels 0 and 1
  function automatic sign_t level_sign(input logic upper_half);
    level_sign.negative = !upper_half;
    level_sign.nonzero  = 1'b1;
  endfunction

  function automatic increment_t increment_of(input logic [STEP_W-1:0] step);
    if (step >= STEP_W'(STEP_MAX)) begin
      increment_of = increment_t'(1);
    end else begin
      increment_of = increment_t'(1) << (STEP_MAX - int'(step));
    end
  endfunction

  // The candidates are formed ahead of the direction, so that only a select
  // follows it.
  function automatic acc_t step_signed(input acc_t value, input direction_t direction,
                                       input increment_t increment);
    logic signed [ACC_W:0] raised;
    logic signed [ACC_W:0] lowered;
    raised  = (ACC_W + 1)'(value) + (ACC_W + 1)'(increment);
    lowered = (ACC_W + 1)'(value) - (ACC_W + 1)'(increment);
    if (direction.up) begin
      step_signed = (raised[ACC_W] != raised[ACC_W-1]) ? {1'b0, {(ACC_W - 1) {1'b1}}} :
          raised[ACC_W-1:0];
    end else if (direction.down) begin
      step_signed = (lowered[ACC_W] != lowered[ACC_W-1]) ? {1'b1, {(ACC_W - 1) {1'b0}}} :
          lowered[ACC_W-1:0];
    end else begin
      step_signed = value;
    end
  endfunction

  function automatic gain_acc_t step_unsigned(input gain_acc_t value, input direction_t direction,
                                              input increment_t increment);
    logic [ACC_W:0] raised;
    logic [ACC_W:0] lowered;
    raised  = {1'b0, value} + (ACC_W + 1)'(increment);
    lowered = {1'b0, value} - (ACC_W + 1)'(increment);
    if (direction.up) begin
      step_unsigned = raised[ACC_W] ? '1 : raised[ACC_W-1:0];
    end else if (direction.down) begin
      step_unsigned = lowered[ACC_W] ? '0 : lowered[ACC_W-1:0];
    end else begin
      step_unsigned = value;
    end
  endfunction

  // The helpers below drop low bits on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SAMPLE_W-1:0] whole(input logic [ACC_W-1:0] value);
    whole = value[ACC_W-1:ADAPT_FRAC];
  endfunction

  // Midpoint of two levels after one of them moves by a whole unit
  function automatic logic [SAMPLE_W-1:0] moved_midpoint(
      input logic [SAMPLE_W-1:0] low, input logic [SAMPLE_W-1:0] high, input logic touched,
      input direction_t step);
    logic signed [SAMPLE_W:0] sum;
    logic signed [SAMPLE_W:0] raised;
    logic signed [SAMPLE_W:0] lowered;
    sum = (SAMPLE_W + 1)'($signed(low)) + (SAMPLE_W + 1)'($signed(high));
    raised = (SAMPLE_W + 1)'($signed(low)) + (SAMPLE_W + 1)'($signed(high)) + 1'b1;
    lowered = (SAMPLE_W + 1)'($signed(low)) + (SAMPLE_W + 1)'($signed(high)) - 1'b1;
    if (touched && step.up) begin
      moved_midpoint = raised[SAMPLE_W:1];
    end else if (touched && step.down) begin
      moved_midpoint = lowered[SAMPLE_W:1];
    end else begin
      moved_midpoint = sum[SAMPLE_W:1];
    end
  endfunction

  // Move of the whole part that a step makes, which is at most one unit
  // because the increment is at most 256
  function automatic direction_t whole_step(input logic [ACC_W-1:0] value,
                                            input direction_t direction,
                                            input increment_t increment, input logic is_signed);
    logic [SAMPLE_W-1:0] top;
    logic [ADAPT_FRAC:0] fraction;
    logic [ADAPT_FRAC+1:0] sum;
    logic at_max;
    logic at_min;
    top = value[ACC_W-1:ADAPT_FRAC];
    fraction = {1'b0, value[ADAPT_FRAC-1:0]};
    sum = {1'b0, fraction} + {1'b0, increment};
    at_max = top == (is_signed ? {1'b0, {(SAMPLE_W - 1) {1'b1}}} : {SAMPLE_W{1'b1}});
    at_min = top == (is_signed ? {1'b1, {(SAMPLE_W - 1) {1'b0}}} : {SAMPLE_W{1'b0}});
    whole_step.up = direction.up && (sum[ADAPT_FRAC+1:ADAPT_FRAC] != '0) && !at_max;
    whole_step.down = direction.down && (fraction < increment) && !at_min;
  endfunction

  function automatic logic [SAMPLE_W-1:0] moved(input logic [SAMPLE_W-1:0] top,
                                                input direction_t step);
    if (step.up) begin
      moved = top + 1'b1;
    end else if (step.down) begin
      moved = top - 1'b1;
    end else begin
      moved = top;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Slot count and sample window (edge t+2)
  // --------------------------------------------------------------------------
  sign_t [HISTORY-1:0] history;
  sign_t [   SPAN-1:0] span;
  slot_t               slot;

  always_comb begin
    span[HISTORY-1:0] = history;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      span[HISTORY+symbol] = sign_of(err_t'($signed(in_sample[symbol])));
    end
  end

  sign_t [WINDOW-1:0] window_next;

  always_comb begin
    for (int position = 0; position < WINDOW; position++) begin
      window_next[position] = span[int'(slot)+position];
    end
  end

  logic               window_valid;
  slot_t              window_slot;
  sign_t [WINDOW-1:0] window_sign;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      slot         <= '0;
      history      <= '0;
      window_valid <= 1'b0;
      window_slot  <= '0;
      window_sign  <= '0;
    end else begin
      window_valid <= in_sample_valid;
      if (in_sample_valid) begin
        slot        <= slot + 1'b1;
        history     <= span[SPAN-1-:HISTORY];
        window_slot <= slot;
        window_sign <= window_next;
      end
    end
  end

  // --------------------------------------------------------------------------
  // FFE output of the slot (edge t+4)
  // --------------------------------------------------------------------------
  localparam int CARRY_W = 1 + SYMBOL_IDX_W + $bits(window_sign);

  logic               paired_valid;
  slot_t              paired_slot;
  sign_t [WINDOW-1:0] paired_sign;

  fr_delay #(
      .WIDTH(CARRY_W),
      .DEPTH(1)
  ) u_window_delay (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .in_data ({window_valid, window_slot, window_sign}),
      .out_data({paired_valid, paired_slot, paired_sign})
  );

  logic                 filtered_valid;
  slot_t                filtered_slot;
  sign_t   [WINDOW-1:0] filtered_sign;
  sample_t              filtered_y;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      filtered_valid <= 1'b0;
      filtered_slot  <= '0;
      filtered_sign  <= '0;
      filtered_y     <= '0;
    end else begin
      filtered_valid <= in_ffe_valid;
      filtered_slot  <= paired_slot;
      filtered_sign  <= paired_sign;
      filtered_y     <= in_ffe[paired_slot];
    end
  end

  // --------------------------------------------------------------------------
  // DFE outputs of the slot (edge t+6)
  // --------------------------------------------------------------------------
  localparam int DECIDED_W = 1 + SYMBOL_IDX_W + $bits(filtered_sign) + SAMPLE_W;

  logic                 decided_valid;
  slot_t                decided_slot;
  sign_t   [WINDOW-1:0] decided_sign;
  sample_t              decided_y;

  fr_delay #(
      .WIDTH(DECIDED_W),
      .DEPTH(1)
  ) u_filtered_delay (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .in_data ({filtered_valid, filtered_slot, filtered_sign, filtered_y}),
      .out_data({decided_valid, decided_slot, decided_sign, decided_y})
  );

  decision_t carried;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      carried <= '0;
    end else if (in_dfe_valid) begin
      carried <= in_decision[SYMBOLS-1];
    end
  end

  sign_t [FFE_TAPS-1:0] x_sign_next;

  always_comb begin
    for (int tap = 0; tap < FFE_TAPS; tap++) begin
      x_sign_next[tap] = decided_sign[REACH+int'(in_cfg.ffe_cursor)-tap];
    end
  end

  logic                     picked_valid;
  decision_t                picked_decision;
  decision_t                picked_previous;
  zsample_t                 picked_z;
  err_t                     picked_err;
  sample_t                  picked_y;
  sign_t     [FFE_TAPS-1:0] picked_x_sign;
  logic      [CURSOR_W-1:0] picked_cursor;
  logic      [  COEF_W-1:0] picked_a;
  logic                     picked_nrz;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      picked_valid    <= 1'b0;
      picked_decision <= '0;
      picked_previous <= '0;
      picked_z        <= '0;
      picked_err      <= '0;
      picked_y        <= '0;
      picked_x_sign   <= '0;
      picked_cursor   <= '0;
      picked_a        <= '0;
      picked_nrz      <= 1'b0;
    end else begin
      picked_valid    <= in_dfe_valid;
      picked_decision <= in_decision[decided_slot];
      picked_previous <= (decided_slot == '0) ? carried : in_decision[decided_slot-1'b1];
      picked_z        <= in_z[decided_slot];
      picked_err      <= in_err[decided_slot];
      picked_y        <= decided_y;
      picked_x_sign   <= x_sign_next;
      picked_cursor   <= in_cfg.ffe_cursor;
      picked_a        <= in_cfg.mlse_a;
      picked_nrz      <= in_cfg.mode.nrz;
    end
  end

  // --------------------------------------------------------------------------
  // Signs of the updates (edges t+7 and t+8)
  // --------------------------------------------------------------------------
  sign_t                     err_sign;
  direction_t [FFE_TAPS-1:0] tap_direction_next;
  echo_t                     echo_product;

  always_comb begin
    err_sign = sign_of(picked_err);
    for (int tap = 0; tap < FFE_TAPS; tap++) begin
      tap_direction_next[tap] = direction_of(err_sign, picked_x_sign[tap], 1'b1);
    end
    echo_product = echo_t'($signed(picked_a)) * echo_t'(level_of(picked_previous)) +
        echo_t'(ROUND_HALF);
  end

  logic                      signed_valid;
  direction_t [FFE_TAPS-1:0] signed_tap;
  direction_t                signed_h1;
  direction_t                signed_agc;
  logic                      signed_agc_active;
  residual_t                 signed_residual;
  residual_t                 signed_echo;
  sign_t                     signed_previous;
  decision_t                 signed_decision;
  zsample_t                  signed_z;
  logic       [CURSOR_W-1:0] signed_cursor;
  logic                      signed_nrz;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      signed_valid      <= 1'b0;
      signed_tap        <= '0;
      signed_h1         <= '0;
      signed_agc        <= '0;
      signed_agc_active <= 1'b0;
      signed_residual   <= '0;
      signed_echo       <= '0;
      signed_previous   <= '0;
      signed_decision   <= '0;
      signed_z          <= '0;
      signed_cursor     <= '0;
      signed_nrz        <= 1'b0;
    end else begin
      signed_valid      <= picked_valid;
      signed_tap        <= tap_direction_next;
      signed_h1         <= direction_of(err_sign, level_sign(picked_previous[1]), 1'b0);
      signed_agc        <= direction_of(err_sign, level_sign(picked_decision[1]), 1'b1);
      signed_agc_active <= picked_decision == 2'd0 || picked_decision == 2'd3;
      signed_residual   <= residual_t'(picked_y) - residual_t'(level_of(picked_decision));
      signed_echo       <= residual_t'(echo_product >>> H1_FRAC);
      signed_previous   <= level_sign(picked_previous[1]);
      signed_decision   <= picked_decision;
      signed_z          <= picked_z;
      signed_cursor     <= picked_cursor;
      signed_nrz        <= picked_nrz;
    end
  end

  residual_t mlse_err;

  assign mlse_err = signed_residual - signed_echo;

  logic                      pending_valid;
  direction_t [FFE_TAPS-1:0] pending_tap;
  direction_t                pending_h1;
  direction_t                pending_a;
  direction_t                pending_agc;
  logic                      pending_agc_active;
  decision_t                 pending_decision;
  zsample_t                  pending_z;
  logic       [CURSOR_W-1:0] pending_cursor;
  logic                      pending_nrz;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      pending_valid      <= 1'b0;
      pending_tap        <= '0;
      pending_h1         <= '0;
      pending_a          <= '0;
      pending_agc        <= '0;
      pending_agc_active <= 1'b0;
      pending_decision   <= '0;
      pending_z          <= '0;
      pending_cursor     <= '0;
      pending_nrz        <= 1'b0;
    end else begin
      pending_valid      <= signed_valid;
      pending_tap        <= signed_tap;
      pending_h1         <= signed_h1;
      pending_a          <= direction_of(sign_of(err_t'(mlse_err)), signed_previous, 1'b0);
      pending_agc        <= signed_agc;
      pending_agc_active <= signed_agc_active;
      pending_decision   <= signed_decision;
      pending_z          <= signed_z;
      pending_cursor     <= signed_cursor;
      pending_nrz        <= signed_nrz;
    end
  end

  // --------------------------------------------------------------------------
  // Accumulators
  // --------------------------------------------------------------------------
  acc_t         [FFE_TAPS-1:0] tap_acc;
  acc_t                        h1_acc;
  acc_t                        a_acc;
  acc_t         [  LEVELS-1:0] level_acc;
  gain_acc_t                   agc_acc;

  // --------------------------------------------------------------------------
  // Update at the landing edge (t+9)
  // --------------------------------------------------------------------------
  // The enables, steps and loop bit are read as they stand before the landing
  // edge, so this stage has no register behind it. The update is dropped when
  // a DP_RESET write lands at the same edge, because it belongs to the reset.
  fr_adapt_en_t                enable;
  logic                        update;
  increment_t                  tap_increment;
  increment_t                  h1_increment;
  increment_t                  a_increment;
  increment_t                  level_increment;
  increment_t                  agc_increment;
  direction_t                  level_direction;
  acc_t         [FFE_TAPS-1:0] tap_next;
  acc_t                        h1_next;
  acc_t                        a_next;
  acc_t         [  LEVELS-1:0] level_next;
  gain_acc_t                   agc_next;

  assign enable          = cfg.adapt_en;
  assign update          = pending_valid && !dp_reset_landing;

  assign tap_increment   = increment_of(cfg.adapt_step.tap);
  assign h1_increment    = increment_of(cfg.adapt_step.h1);
  assign a_increment     = increment_of(cfg.adapt_step.a);
  assign level_increment = increment_of(cfg.adapt_step.level);
  assign agc_increment   = increment_of(cfg.adapt_step.agc);

  always_comb begin
    zsample_t estimate;
    estimate = zsample_t'($signed(whole(level_acc[pending_decision])));
    level_direction.up = pending_z > estimate;
    level_direction.down = pending_z < estimate;
  end

  always_comb begin
    for (int tap = 0; tap < FFE_TAPS; tap++) begin
      tap_next[tap] = step_signed(tap_acc[tap], pending_tap[tap], tap_increment);
    end
    h1_next = step_signed(h1_acc, pending_h1, h1_increment);
    a_next  = step_signed(a_acc, pending_a, a_increment);
    for (int level = 0; level < LEVELS; level++) begin
      level_next[level] = (decision_t'(level) == pending_decision) ?
          step_signed(level_acc[level], level_direction, level_increment) : level_acc[level];
    end
    agc_next = step_unsigned(agc_acc, pending_agc, agc_increment);
  end

  // Mask
  // The cursor tap and a frozen tap p-1 keep their accumulator, fraction
  // included, while their enable stays set.
  always_comb begin
    out_mask = '0;
    for (int tap = 0; tap < FFE_TAPS; tap++) begin
      out_mask.tap[tap] = update && enable.tap[tap] && (tap != int'(pending_cursor)) &&
          !(cfg.cdr_loop && (tap == int'(pending_cursor) - 1));
    end
    out_mask.h1    = update && enable.h1;
    out_mask.a     = update && enable.a;
    out_mask.level = update && enable.level;
    out_mask.agc   = update && enable.agc && pending_agc_active;
  end

  // Values
  // They are formed from the whole part and one carry of each accumulator, so
  // that the 16-bit add stays off the path into the register file.
  direction_t [FFE_TAPS-1:0] tap_moved;
  direction_t                h1_moved;
  direction_t                a_moved;
  direction_t                level_moved;
  direction_t                agc_moved;
  logic       [  LEVELS-1:0] level_touched;

  always_comb begin
    for (int tap = 0; tap < FFE_TAPS; tap++) begin
      tap_moved[tap] = whole_step(tap_acc[tap], pending_tap[tap], tap_increment, 1'b1);
    end
    h1_moved    = whole_step(h1_acc, pending_h1, h1_increment, 1'b1);
    a_moved     = whole_step(a_acc, pending_a, a_increment, 1'b1);
    level_moved = whole_step(level_acc[pending_decision], level_direction, level_increment, 1'b1);
    agc_moved   = whole_step(agc_acc, pending_agc, agc_increment, 1'b0);
    for (int level = 0; level < LEVELS; level++) begin
      level_touched[level] = decision_t'(level) == pending_decision;
    end
  end

  always_comb begin
    for (int tap = 0; tap < FFE_TAPS; tap++) begin
      out_value.ffe_tap[tap] = moved(whole(tap_acc[tap]), tap_moved[tap]);
    end
    out_value.dfe_h1 = moved(whole(h1_acc), h1_moved);
    out_value.mlse_a = moved(whole(a_acc), a_moved);
    for (int level = 0; level < LEVELS; level++) begin
      out_value.level[level] = level_touched[level] ? moved(whole(level_acc[level]), level_moved) :
          whole(level_acc[level]);
    end
    out_value.agc_gain = moved(whole(agc_acc), agc_moved);
    out_value.thresh[0] = moved_midpoint(whole(level_acc[0]), whole(level_acc[1]),
                                         level_touched[0] || level_touched[1], level_moved);
    if (pending_nrz) begin
      out_value.thresh[1] = moved_midpoint(whole(level_acc[0]), whole(level_acc[3]),
                                           level_touched[0] || level_touched[3], level_moved);
    end else begin
      out_value.thresh[1] = moved_midpoint(whole(level_acc[1]), whole(level_acc[2]),
                                           level_touched[1] || level_touched[2], level_moved);
    end
    out_value.thresh[2] = moved_midpoint(whole(level_acc[2]), whole(level_acc[3]),
                                         level_touched[2] || level_touched[3], level_moved);
  end

  assign out_update = update;

  // A disabled value follows the live value with a zero fraction. The
  // accumulators reset with rst_n alone, so a datapath reset keeps them.
  localparam acc_t H1_RESET = acc_t'({fr_regs_pkg::DFE_RESET[SAMPLE_W-1:0], {ADAPT_FRAC{1'b0}}});
  localparam acc_t A_RESET = acc_t'({fr_regs_pkg::MLSE_RESET[SAMPLE_W-1:0], {ADAPT_FRAC{1'b0}}});
  localparam gain_acc_t AGC_RESET_ACC = {fr_regs_pkg::AGC_RESET[GAIN_W-1:0], {ADAPT_FRAC{1'b0}}};

  function automatic acc_t tap_reset(input int tap);
    logic [2*APB_DATA_W-1:0] taps;
    taps = {fr_regs_pkg::FFE_TAP_HI_RESET, fr_regs_pkg::FFE_TAP_LO_RESET};
    tap_reset = {taps[SAMPLE_W*tap+:SAMPLE_W], {ADAPT_FRAC{1'b0}}};
  endfunction

  function automatic acc_t level_reset(input int level);
    level_reset = {fr_regs_pkg::LEVEL_RESET[SAMPLE_W*level+:SAMPLE_W], {ADAPT_FRAC{1'b0}}};
  endfunction

  function automatic acc_t following(input logic [SAMPLE_W-1:0] value);
    following = {value, {ADAPT_FRAC{1'b0}}};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tap = 0; tap < FFE_TAPS; tap++) begin
        tap_acc[tap] <= tap_reset(tap);
      end
      h1_acc <= H1_RESET;
      a_acc  <= A_RESET;
      for (int level = 0; level < LEVELS; level++) begin
        level_acc[level] <= level_reset(level);
      end
      agc_acc <= AGC_RESET_ACC;
    end else begin
      for (int tap = 0; tap < FFE_TAPS; tap++) begin
        if (!enable.tap[tap]) begin
          tap_acc[tap] <= following(live.ffe_tap[tap]);
        end else if (out_mask.tap[tap]) begin
          tap_acc[tap] <= tap_next[tap];
        end
      end

      if (!enable.h1) begin
        h1_acc <= following(live.dfe_h1);
      end else if (out_mask.h1) begin
        h1_acc <= h1_next;
      end

      if (!enable.a) begin
        a_acc <= following(live.mlse_a);
      end else if (out_mask.a) begin
        a_acc <= a_next;
      end

      for (int level = 0; level < LEVELS; level++) begin
        if (!enable.level) begin
          level_acc[level] <= following(live.level[level]);
        end else if (out_mask.level) begin
          level_acc[level] <= level_next[level];
        end
      end

      if (!enable.agc) begin
        agc_acc <= following(live.agc_gain);
      end else if (out_mask.agc) begin
        agc_acc <= agc_next;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SYMBOLS >= 2 && (SYMBOLS & (SYMBOLS - 1)) == 0)
    else $error("fr_adapt needs a power-of-two word");
  end

  // Values at earlier edges, bit n from n edges before
  logic                                      past_rst_n;
  logic         [         7:1]               past_dp_rst_n;
  logic         [         7:1]               past_sample_valid;
  logic         [         2:1]               past_ffe_valid;
  fr_adapt_en_t                              past_enable;
  logic         [FFE_TAPS-1:0][SAMPLE_W-1:0] past_live_tap;
  logic         [  LEVELS-1:0][SAMPLE_W-1:0] past_live_level;
  logic         [SAMPLE_W-1:0]               past_live_h1;
  logic         [SAMPLE_W-1:0]               past_live_a;
  logic         [SAMPLE_W-1:0]               past_live_agc;

  always_ff @(posedge clk) begin
    past_rst_n        <= rst_n;
    past_dp_rst_n     <= {past_dp_rst_n[6:1], dp_rst_n};
    past_sample_valid <= {past_sample_valid[6:1], in_sample_valid};
    past_ffe_valid    <= {past_ffe_valid[1], in_ffe_valid};
    past_enable       <= enable;
    past_live_tap     <= live.ffe_tap;
    past_live_level   <= live.level;
    past_live_h1      <= live.dfe_h1;
    past_live_a       <= live.mlse_a;
    past_live_agc     <= live.agc_gain;
  end

  // The reset checks start at the second edge, because the first one samples
  // the state from before any reset reached the flops.
  a_datapath_in_system_reset :
  assert property (@(posedge clk) 1'b1 |=> (!rst_n |-> !dp_rst_n));

  a_no_update_in_reset :
  assert property (@(posedge clk) 1'b1 |=> (!dp_rst_n |-> !out_update));

  a_mask_with_update :
  assert property (@(posedge clk) disable iff (!rst_n) !out_update |-> out_mask == '0);

  a_mask_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (out_mask & ~cfg.adapt_en) == '0);

  a_cursor_never_adapts :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_update |-> !out_mask.tap[pending_cursor]);

  a_precursor_frozen_by_loop :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_update && cfg.cdr_loop && pending_cursor != '0 |-> !out_mask.tap[pending_cursor-1'b1]);

  a_agc_outer_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_mask.agc |-> pending_decision == 2'd0 || pending_decision == 2'd3);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({out_update, out_mask}));

  a_value_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_update |-> !$isunknown(out_value));

  // The fast values agree with the full accumulator step
  function automatic logic values_agree();
    values_agree = 1'b1;
    for (int tap = 0; tap < FFE_TAPS; tap++) begin
      values_agree &= out_value.ffe_tap[tap] == whole(tap_next[tap]);
    end
    for (int level = 0; level < LEVELS; level++) begin
      values_agree &= out_value.level[level] == whole(level_next[level]);
    end
    values_agree &= out_value.dfe_h1 == whole(h1_next);
    values_agree &= out_value.mlse_a == whole(a_next);
    values_agree &= out_value.agc_gain == whole(agc_next);
  endfunction

  a_values_agree :
  assert property (@(posedge clk) disable iff (!rst_n) out_update |-> values_agree());

  // The streams keep the fixed distance of the FFE and the DFE
  a_ffe_distance :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      &past_dp_rst_n[2:1] |-> in_ffe_valid == past_sample_valid[2]);

  a_dfe_distance :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      &past_dp_rst_n[2:1] |-> in_dfe_valid == past_ffe_valid[2]);

  a_pairing :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      paired_valid == in_ffe_valid && decided_valid == in_dfe_valid);

  a_landing_latency :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      &past_dp_rst_n[7:1] |-> pending_valid == past_sample_valid[7]);

  // A disabled accumulator holds the live value of the edge before it with a
  // zero fraction. An enabled one keeps in step with the active set, which
  // only this unit writes while the value is enabled.
  for (genvar tap = 0; tap < FFE_TAPS; tap++) begin : g_tap_checks
    a_tap_follows :
    assert property (@(posedge clk) disable iff (!rst_n) past_rst_n && !past_enable.tap[tap] |->
        tap_acc[tap] == {past_live_tap[tap], ADAPT_FRAC'(0)});

    a_tap_in_step :
    assert property (@(posedge clk) disable iff (!rst_n) past_rst_n && enable.tap[tap] &&
        past_enable.tap[tap] |-> tap_acc[tap][ACC_W-1:ADAPT_FRAC] == live.ffe_tap[tap]);
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level_checks
    a_level_follows :
    assert property (@(posedge clk) disable iff (!rst_n) past_rst_n && !past_enable.level |->
        level_acc[level] == {past_live_level[level], ADAPT_FRAC'(0)});

    a_level_in_step :
    assert property (@(posedge clk) disable iff (!rst_n) past_rst_n && enable.level &&
        past_enable.level |-> level_acc[level][ACC_W-1:ADAPT_FRAC] == live.level[level]);
  end

  a_h1_follows :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n && !past_enable.h1 |->
      h1_acc == {past_live_h1, ADAPT_FRAC'(0)});

  a_a_follows :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n && !past_enable.a |->
      a_acc == {past_live_a, ADAPT_FRAC'(0)});

  a_agc_follows :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n && !past_enable.agc |->
      agc_acc == {past_live_agc, ADAPT_FRAC'(0)});

  a_h1_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n && enable.h1 && past_enable.h1
      |-> h1_acc[ACC_W-1:ADAPT_FRAC] == live.dfe_h1);

  a_a_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n && enable.a && past_enable.a |->
      a_acc[ACC_W-1:ADAPT_FRAC] == live.mlse_a);

  a_agc_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n && enable.agc && past_enable.agc
      |-> agc_acc[ACC_W-1:ADAPT_FRAC] == live.agc_gain);
`endif

endmodule
