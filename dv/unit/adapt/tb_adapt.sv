// ============================================================================
// tb_adapt.sv
// Unit testbench of the sign-sign LMS adaptation
// ============================================================================

module tb_adapt;
  import fr_pkg::*;

  localparam int S = SYMBOLS;
  localparam int RANDOM_CLOCKS = 40000;
  localparam int TIMEOUT_CLOCKS = 200000;
  localparam int LANDING = 8;
  localparam int FFE_DISTANCE = 2;
  localparam int DFE_DISTANCE = 4;

  // Fields of the reference, in the order of the accumulators
  localparam int FIELD_H1 = FFE_TAPS;
  localparam int FIELD_A = FFE_TAPS + 1;
  localparam int FIELD_LEVEL = FFE_TAPS + 2;
  localparam int FIELD_AGC = FIELD_LEVEL + LEVELS;
  localparam int FIELDS = FIELD_AGC + 1;

  // Steps in the order of ADAPT_STEP
  localparam int STEP_TAP = 0;
  localparam int STEP_H1 = 1;
  localparam int STEP_A = 2;
  localparam int STEP_LEVEL = 3;
  localparam int STEP_AGC = 4;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic           clk = 1'b0;
  logic           rst_n = 1'b1;
  logic           dp_rst_n = 1'b1;
  logic           dp_reset_landing = 1'b0;
  fr_cfg_t        cfg;
  fr_adapt_set_t  live;
  logic           in_sample_valid = 1'b0;
  sample_word_t   in_sample;
  logic           in_ffe_valid = 1'b0;
  sample_word_t   in_ffe;
  logic           in_dfe_valid = 1'b0;
  decision_word_t in_decision;
  z_word_t        in_z;
  err_word_t      in_err;
  fr_dp_cfg_t     in_cfg;
  logic           out_update;
  fr_adapt_en_t   out_mask;
  fr_adapt_set_t  out_value;

  // Delays count in tenths of the clock period
  always #5 clk = ~clk;

  fr_adapt u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .dp_rst_n        (dp_rst_n),
      .cfg             (cfg),
      .live            (live),
      .dp_reset_landing(dp_reset_landing),
      .in_sample_valid (in_sample_valid),
      .in_sample       (in_sample),
      .in_ffe_valid    (in_ffe_valid),
      .in_ffe          (in_ffe),
      .in_dfe_valid    (in_dfe_valid),
      .in_decision     (in_decision),
      .in_z            (in_z),
      .in_err          (in_err),
      .in_cfg          (in_cfg),
      .out_update      (out_update),
      .out_mask        (out_mask),
      .out_value       (out_value)
  );

  // ==========================================================================
  // Arithmetic of the reference
  // ==========================================================================
  function automatic int sgn(input int value);
    return (value > 0) ? 1 : (value < 0) ? -1 : 0;
  endfunction

  function automatic int level_value(input int d);
    return 48 * d - 72;
  endfunction

  function automatic int round7(input int value);
    return (value + 64) >>> 7;
  endfunction

  function automatic int increment(input int step);
    return 1 << (8 - ((step > 8) ? 8 : step));
  endfunction

  function automatic int saturate(input int value, input bit is_signed);
    int low;
    int high;
    low  = is_signed ? -32768 : 0;
    high = is_signed ? 32767 : 65535;
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic int to_signed8(input int value);
    return (value & 255) >= 128 ? (value & 255) - 256 : (value & 255);
  endfunction

  function automatic int to_signed(input int value, input int width);
    int wrapped;
    wrapped = value & ((1 << width) - 1);
    return (wrapped >= (1 << (width - 1))) ? wrapped - (1 << width) : wrapped;
  endfunction

  // ==========================================================================
  // Register state as the register file holds it
  // ==========================================================================
  bit [FFE_TAPS-1:0] tap_enable;
  bit                h1_enable;
  bit                a_enable;
  bit                level_enable;
  bit                agc_enable;
  int                step            [         5];
  bit                loop_closed;

  // Active set of the reference and the one that the design's updates build
  int                reference_live  [    FIELDS];
  int                reference_thresh[THRESHOLDS];
  int                design_live     [    FIELDS];
  int                design_thresh   [THRESHOLDS];
  int                accumulator     [    FIELDS];

  function automatic bit field_signed(input int field);
    return field != FIELD_AGC;
  endfunction

  function automatic bit field_enabled(input int field);
    if (field < FFE_TAPS) return tap_enable[field];
    if (field == FIELD_H1) return h1_enable;
    if (field == FIELD_A) return a_enable;
    if (field == FIELD_AGC) return agc_enable;
    return level_enable;
  endfunction

  function automatic int field_step(input int field);
    if (field < FFE_TAPS) return step[STEP_TAP];
    if (field == FIELD_H1) return step[STEP_H1];
    if (field == FIELD_A) return step[STEP_A];
    if (field == FIELD_AGC) return step[STEP_AGC];
    return step[STEP_LEVEL];
  endfunction

  function automatic int reset_value(input int field);
    if (field == 0) return 64;
    if (field < FFE_TAPS) return 0;
    if (field == FIELD_H1 || field == FIELD_A) return 0;
    if (field == FIELD_AGC) return 128;
    return level_value(field - FIELD_LEVEL);
  endfunction

  function automatic int reset_thresh(input int index);
    return 48 * index - 48;
  endfunction

  task automatic reset_registers();
    tap_enable   = '0;
    h1_enable    = 1'b0;
    a_enable     = 1'b0;
    level_enable = 1'b0;
    agc_enable   = 1'b0;
    for (int index = 0; index < 5; index++) step[index] = 6;
    loop_closed = 1'b0;
    for (int field = 0; field < FIELDS; field++) begin
      reference_live[field] = reset_value(field);
      design_live[field]    = reset_value(field);
      accumulator[field]    = reset_value(field) * 256;
    end
    for (int index = 0; index < THRESHOLDS; index++) begin
      reference_thresh[index] = reset_thresh(index);
      design_thresh[index]    = reset_thresh(index);
    end
  endtask

  function automatic fr_cfg_t random_cfg();
    for (int index = 0; index < $bits(fr_cfg_t); index++) random_cfg[index] = 1'($urandom);
  endfunction

  function automatic fr_dp_cfg_t random_dp_cfg();
    for (int index = 0; index < $bits(fr_dp_cfg_t); index++) random_dp_cfg[index] = 1'($urandom);
  endfunction

  // Unrelated fields are random, so that a read of the wrong field shows
  task automatic drive_registers();
    cfg                  = random_cfg();
    cfg.adapt_en.tap     = tap_enable;
    cfg.adapt_en.h1      = h1_enable;
    cfg.adapt_en.a       = a_enable;
    cfg.adapt_en.level   = level_enable;
    cfg.adapt_en.agc     = agc_enable;
    cfg.adapt_step.tap   = STEP_W'(step[STEP_TAP]);
    cfg.adapt_step.h1    = STEP_W'(step[STEP_H1]);
    cfg.adapt_step.a     = STEP_W'(step[STEP_A]);
    cfg.adapt_step.level = STEP_W'(step[STEP_LEVEL]);
    cfg.adapt_step.agc   = STEP_W'(step[STEP_AGC]);
    cfg.cdr_loop         = loop_closed;
    for (int tap = 0; tap < FFE_TAPS; tap++) live.ffe_tap[tap] = COEF_W'(design_live[tap]);
    live.dfe_h1 = COEF_W'(design_live[FIELD_H1]);
    live.mlse_a = COEF_W'(design_live[FIELD_A]);
    for (int level = 0; level < LEVELS; level++) begin
      live.level[level] = SAMPLE_W'(design_live[FIELD_LEVEL+level]);
    end
    live.agc_gain = GAIN_W'(design_live[FIELD_AGC]);
    for (int index = 0; index < THRESHOLDS; index++) begin
      live.thresh[index] = SAMPLE_W'(design_thresh[index]);
    end
  endtask

  // ==========================================================================
  // Samples in flight
  // ==========================================================================
  typedef struct {
    int landing;
    int x[FFE_TAPS];
    int y;
    int d;
    int previous;
    int z;
    int e;
    int cursor;
    int a;
    bit nrz;
  } observation_t;

  typedef struct {sample_word_t data;} ffe_plan_t;

  typedef struct {
    decision_word_t decision;
    z_word_t        z;
    err_word_t      err;
    fr_dp_cfg_t     cfg;
  } dfe_plan_t;

  observation_t in_flight        [$];
  ffe_plan_t    ffe_plan         [int];
  dfe_plan_t    dfe_plan         [int];

  int           edge_count;
  int           word_index;
  int           previous_word    [S];
  int           carried_decision;

  task automatic restart_stream();
    in_flight.delete();
    ffe_plan.delete();
    dfe_plan.delete();
    word_index       = 0;
    carried_decision = 0;
    for (int slot = 0; slot < S; slot++) previous_word[slot] = 0;
  endtask

  // Forced stimulus of the directed cases. A field below -1000 is left random.
  typedef struct {
    bit on;
    int sample;
    int e;
    int d;
    int previous;
    int z;
    int y;
    int cursor;
  } force_t;

  force_t forcing;

  function automatic int pick(input int forced, input int random_value);
    return (forcing.on && forced > -1000) ? forced : random_value;
  endfunction

  function automatic int random_sample();
    int roll;
    roll = $urandom_range(0, 15);
    if (roll == 0) return 0;
    if (roll == 1) return -128;
    if (roll == 2) return 127;
    return to_signed8($urandom);
  endfunction

  // One aligned word with its FFE and DFE words, drawn at the edge after which
  // the aligned word is driven
  task automatic start_word();
    observation_t   sample;
    int             current   [S];
    int             slot;
    int             cursor;
    fr_dp_cfg_t     word_cfg;
    sample_word_t   filtered;
    decision_word_t decisions;
    z_word_t        z_values;
    err_word_t      errors;
    int             z;
    int             level;

    slot   = word_index % S;
    cursor = pick(forcing.cursor, $urandom_range(0, FFE_TAPS - 1));
    for (int index = 0; index < S; index++) begin
      current[index]   = pick(forcing.sample, random_sample());
      in_sample[index] = SAMPLE_W'(current[index]);
    end

    for (int tap = 0; tap < FFE_TAPS; tap++) begin
      int offset;
      offset = slot - 7 + cursor - tap;
      sample.x[tap] = (offset >= 0) ? current[offset] : previous_word[S+offset];
    end
    previous_word = current;

    word_cfg = random_dp_cfg();
    word_cfg.ffe_cursor = CURSOR_W'(cursor);
    word_cfg.mode.nrz = $urandom_range(0, 3) == 0;

    for (int index = 0; index < S; index++) filtered[index] = SAMPLE_W'(random_sample());
    filtered[slot] = SAMPLE_W'(pick(forcing.y, to_signed8(int'(filtered[slot]))));

    for (int index = 0; index < S; index++) begin
      decisions[index] = 2'($urandom);
      z_values[index]  = Z_W'($urandom);
      errors[index]    = ERR_W'($urandom);
    end
    if (forcing.on && forcing.previous > -1000) begin
      for (int index = 0; index < S; index++) decisions[index] = 2'(forcing.previous);
    end
    decisions[slot] = 2'(pick(forcing.d, int'(decisions[slot])));

    // Near the live level, so that equality and both signs all occur
    level = int'(decisions[slot]);
    z = ($urandom_range(0, 1) == 0) ? reference_live[FIELD_LEVEL+level] + $urandom_range(0, 6) - 3 :
        to_signed(int'($urandom), Z_W);
    z_values[slot] = Z_W'(pick(forcing.z, z));
    errors[slot] =
        ERR_W'(pick(forcing.e, ($urandom_range(0, 7) == 0) ? 0 : to_signed(int'($urandom), ERR_W)));

    sample.landing = edge_count + LANDING;
    sample.y = to_signed8(int'(filtered[slot]));
    sample.d = int'(decisions[slot]);
    sample.previous = (slot == 0) ? carried_decision : int'(decisions[slot-1]);
    sample.z = to_signed(int'(z_values[slot]), Z_W);
    sample.e = to_signed(int'(errors[slot]), ERR_W);
    sample.cursor = cursor;
    sample.a = to_signed8(int'(word_cfg.mlse_a));
    sample.nrz = word_cfg.mode.nrz;
    carried_decision = int'(decisions[S-1]);

    in_flight.push_back(sample);
    ffe_plan[edge_count+FFE_DISTANCE] = '{data: filtered};
    dfe_plan[edge_count+DFE_DISTANCE] = '{
        decision: decisions,
        z: z_values,
        err: errors,
        cfg: word_cfg
    };
    word_index++;
  endtask

  task automatic drive_streams(input bit word_valid);
    in_sample_valid = word_valid;
    if (word_valid) begin
      start_word();
    end else begin
      for (int index = 0; index < S; index++) in_sample[index] = SAMPLE_W'($urandom);
    end

    in_ffe_valid = ffe_plan.exists(edge_count);
    if (in_ffe_valid) begin
      in_ffe = ffe_plan[edge_count].data;
      ffe_plan.delete(edge_count);
    end else begin
      for (int index = 0; index < S; index++) in_ffe[index] = SAMPLE_W'($urandom);
    end

    in_dfe_valid = dfe_plan.exists(edge_count);
    if (in_dfe_valid) begin
      in_decision = dfe_plan[edge_count].decision;
      in_z        = dfe_plan[edge_count].z;
      in_err      = dfe_plan[edge_count].err;
      in_cfg      = dfe_plan[edge_count].cfg;
      dfe_plan.delete(edge_count);
    end else begin
      for (int index = 0; index < S; index++) begin
        in_decision[index] = 2'($urandom);
        in_z[index]        = Z_W'($urandom);
        in_err[index]      = ERR_W'($urandom);
      end
      in_cfg = random_dp_cfg();
    end
  endtask

  // ==========================================================================
  // Expected update at the coming edge
  // ==========================================================================
  bit           expect_update;
  fr_adapt_en_t expect_mask;
  int           expect_acc       [    FIELDS];
  int           expect_thresh    [THRESHOLDS];

  // Counts of the cases reached
  int           updates;
  int           field_updates    [    FIELDS];
  int           saturations_high [    FIELDS];
  int           saturations_low  [    FIELDS];
  int           nrz_thresholds;
  int           dropped_by_reset;
  int           errors;

  task automatic predict();
    observation_t sample;
    int           direction  [FIELDS];
    bit           eligible   [FIELDS];
    int           e_sign;
    int           mlse_error;
    int           level      [LEVELS];

    expect_update = 1'b0;
    expect_mask   = '0;
    for (int field = 0; field < FIELDS; field++) expect_acc[field] = accumulator[field];
    if (!rst_n || !dp_rst_n || in_flight.size() == 0) return;
    if (in_flight[0].landing != edge_count + 1 || dp_reset_landing) return;

    sample        = in_flight[0];
    expect_update = 1'b1;
    e_sign        = sgn(sample.e);

    for (int tap = 0; tap < FFE_TAPS; tap++) begin
      direction[tap] = -e_sign * sgn(sample.x[tap]);
      eligible[tap]  = tap != sample.cursor && !(loop_closed && tap == sample.cursor - 1);
    end
    direction[FIELD_H1] = e_sign * sgn(2 * sample.previous - 3);
    eligible[FIELD_H1] = 1'b1;

    mlse_error = sample.y - round7(sample.a * level_value(sample.previous)) - level_value(sample.d);
    direction[FIELD_A] = sgn(mlse_error) * sgn(2 * sample.previous - 3);
    eligible[FIELD_A] = 1'b1;

    for (int index = 0; index < LEVELS; index++) begin
      direction[FIELD_LEVEL+index] = (index == sample.d) ?
          sgn(sample.z - reference_live[FIELD_LEVEL+index]) : 0;
      eligible[FIELD_LEVEL+index] = 1'b1;
    end

    direction[FIELD_AGC] = -e_sign * sgn(2 * sample.d - 3);
    eligible[FIELD_AGC]  = sample.d == 0 || sample.d == 3;

    for (int field = 0; field < FIELDS; field++) begin
      if (field_enabled(field) && eligible[field]) begin
        expect_acc[field] = saturate(
            accumulator[field] + direction[field] * increment(
                field_step(field)
            ),
            field_signed(
                field)
        );
        field_updates[field] += int'(direction[field] != 0);
        if (direction[field] > 0 && accumulator[field] + increment(
                field_step(field)
            ) > saturate(
                32'h7fff_ffff, field_signed(field)
            )) begin
          saturations_high[field]++;
        end
        if (direction[field] < 0 && accumulator[field] - increment(
                field_step(field)
            ) < saturate(
                -32'sh7fff_ffff, field_signed(field)
            )) begin
          saturations_low[field]++;
        end
      end
    end

    for (int tap = 0; tap < FFE_TAPS; tap++)
      expect_mask.tap[tap] = tap_enable[tap] && eligible[tap];
    expect_mask.h1    = h1_enable;
    expect_mask.a     = a_enable;
    expect_mask.level = level_enable;
    expect_mask.agc   = agc_enable && eligible[FIELD_AGC];

    for (int index = 0; index < LEVELS; index++) begin
      level[index] = expect_acc[FIELD_LEVEL+index] >>> 8;
    end
    expect_thresh[0] = (level[0] + level[1]) >>> 1;
    expect_thresh[1] = sample.nrz ? (level[0] + level[3]) >>> 1 : (level[1] + level[2]) >>> 1;
    expect_thresh[2] = (level[2] + level[3]) >>> 1;
    if (level_enable && sample.nrz) nrz_thresholds++;
    updates++;
  endtask

  // ==========================================================================
  // Checks before every edge
  // ==========================================================================
  function automatic bit field_in_mask(input fr_adapt_en_t mask, input int field);
    if (field < FFE_TAPS) return mask.tap[field];
    if (field == FIELD_H1) return mask.h1;
    if (field == FIELD_A) return mask.a;
    if (field == FIELD_AGC) return mask.agc;
    return mask.level;
  endfunction

  function automatic int value_of(input fr_adapt_set_t set, input int field);
    if (field < FFE_TAPS) return to_signed8(int'(set.ffe_tap[field]));
    if (field == FIELD_H1) return to_signed8(int'(set.dfe_h1));
    if (field == FIELD_A) return to_signed8(int'(set.mlse_a));
    if (field == FIELD_AGC) return int'(set.agc_gain);
    return to_signed8(int'(set.level[field-FIELD_LEVEL]));
  endfunction

  function automatic int live_of(input int acc, input int field);
    return field_signed(field) ? acc >>> 8 : acc >> 8;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR at edge %0d: %s", edge_count + 1, what);
  endtask

  // The outputs as they stood before the edge, which the design's copy takes
  bit            design_update;
  fr_adapt_en_t  design_mask;
  fr_adapt_set_t design_value;

  task automatic check_outputs();
    design_update = out_update === 1'b1;
    design_mask   = out_mask;
    design_value  = out_value;
    predict();
    if ($isunknown(out_update) || $isunknown(out_mask)) begin
      fail("update or mask unknown");
      return;
    end
    if (out_update !== expect_update) begin
      fail($sformatf("update %0b, expected %0b", out_update, expect_update));
      return;
    end
    if (out_mask !== expect_mask) begin
      fail($sformatf("mask %h, expected %h", out_mask, expect_mask));
      return;
    end
    if (!expect_update) return;
    for (int field = 0; field < FIELDS; field++) begin
      if (field_in_mask(
              expect_mask, field
          ) && value_of(
              out_value, field
          ) !== live_of(
              expect_acc[field], field
          )) begin
        fail($sformatf(
             "field %0d is %0d, expected %0d",
             field,
             value_of(
                 out_value, field
             ),
             live_of(
                 expect_acc[field], field
             )
             ));
      end
    end
    if (expect_mask.level) begin
      for (int index = 0; index < THRESHOLDS; index++) begin
        if (to_signed8(int'(out_value.thresh[index])) !== expect_thresh[index]) begin
          fail($sformatf(
               "threshold %0d is %0d, expected %0d",
               index,
               to_signed8(
                   int'(out_value.thresh[index])
               ),
               expect_thresh[index]
               ));
        end
      end
    end
  endtask

  // ==========================================================================
  // State after every edge
  // ==========================================================================
  // A register write that lands at the coming edge, drawn one clock ahead
  typedef enum {
    WRITE_NONE,
    WRITE_CTRL,
    WRITE_STEP,
    WRITE_LOOP,
    WRITE_APPLY,
    WRITE_DP_RESET,
    WRITE_DP_RELEASE
  } write_kind_t;

  write_kind_t                next_write;
  bit          [FFE_TAPS+3:0] next_enables;
  int                         next_steps      [5];
  int                         last_write_edge;
  bit                         apply_defaults;
  int                         release_edge;

  task automatic commit_edge();
    if (!rst_n) begin
      next_write = WRITE_NONE;
      return;
    end


    // Enables as they stood before the edge
    for (int field = 0; field < FIELDS; field++) begin
      if (!field_enabled(field)) begin
        accumulator[field] = reference_live[field] * 256;
      end else if (expect_update && field_in_mask(expect_mask, field)) begin
        accumulator[field] = expect_acc[field];
      end
    end
    if (expect_update) begin
      for (int field = 0; field < FIELDS; field++) begin
        if (field_in_mask(expect_mask, field)) begin
          reference_live[field] = live_of(expect_acc[field], field);
        end
      end
      if (expect_mask.level) reference_thresh = expect_thresh;
    end
    if (design_update) begin
      for (int field = 0; field < FIELDS; field++) begin
        if (field_in_mask(design_mask, field)) design_live[field] = value_of(design_value, field);
      end
      if (design_mask.level) begin
        for (int index = 0; index < THRESHOLDS; index++) begin
          design_thresh[index] = to_signed8(int'(design_value.thresh[index]));
        end
      end
    end
    if (in_flight.size() > 0 && in_flight[0].landing == edge_count) void'(in_flight.pop_front());

    // The write that landed at this edge
    case (next_write)
      WRITE_CTRL: begin
        tap_enable   = next_enables[FFE_TAPS-1:0];
        h1_enable    = next_enables[FFE_TAPS];
        a_enable     = next_enables[FFE_TAPS+1];
        level_enable = next_enables[FFE_TAPS+2];
        agc_enable   = next_enables[FFE_TAPS+3];
      end
      WRITE_STEP: step = next_steps;
      WRITE_LOOP: loop_closed = !loop_closed;
      WRITE_APPLY: begin
        for (int field = 0; field < FIELDS; field++) begin
          if (!field_enabled(field) && (apply_defaults || $urandom_range(0, 1) == 0)) begin
            design_live[field] = apply_defaults ? reset_value(field) : field_signed(field) ?
                to_signed8($urandom) : $urandom_range(0, 255);
            reference_live[field] = design_live[field];
          end
        end
        if (!level_enable) begin
          for (int index = 0; index < THRESHOLDS; index++) begin
            design_thresh[index]    = apply_defaults ? reset_thresh(index) : to_signed8($urandom);
            reference_thresh[index] = design_thresh[index];
          end
        end
      end
      WRITE_DP_RESET: begin
        dropped_by_reset += in_flight.size();
        restart_stream();
        dp_rst_n = 1'b0;
        release_edge = -1;
      end
      WRITE_DP_RELEASE: release_edge = edge_count + 2;
      default: ;
    endcase
    if (next_write != WRITE_NONE) last_write_edge = edge_count;
    next_write = WRITE_NONE;
    if (edge_count == release_edge) dp_rst_n = 1'b1;
  endtask

  task automatic plan_write(input write_kind_t kind);
    next_write = kind;
    dp_reset_landing = kind == WRITE_DP_RESET && dp_rst_n;
  endtask

  // ==========================================================================
  // Clock loop
  // ==========================================================================
  // Each clock is checked before its edge and committed at it, and the writes
  // and words for the next edge are then drawn. The sequence below only sets
  // the requests and waits, which keeps the simulator's copies of the timed
  // tasks small.
  bit   run_words;
  int   valid_percent;
  bit   word_request;
  bit   random_request;
  event driven;

  always @(negedge clk) check_outputs();

  always @(posedge clk) begin
    edge_count++;
    #1;
    commit_edge();
    dp_reset_landing = 1'b0;
    drive_registers();
    if (random_request) begin
      drive_streams(dp_rst_n && run_words && $urandom_range(1, 100) <= valid_percent);
    end else begin
      drive_streams(dp_rst_n && word_request);
    end
    ->driven;
  end

  task automatic clock(input bit word_valid = 1'b0, input bit use_random = 1'b0);
    word_request   = word_valid;
    random_request = use_random;
    @(driven);
  endtask

  // The delay counts from one unit after the edge. A delay of 4 would meet
  // the check at the falling edge, so it is moved on by one.
  task automatic system_reset(input int delay);
    #((delay == 4) ? 5 : delay);
    rst_n         = 1'b0;
    dp_rst_n      = 1'b0;
    expect_update = 1'b0;
    design_update = 1'b0;
    reset_registers();
    restart_stream();
    next_write = WRITE_NONE;
    dp_reset_landing = 1'b0;
    release_edge = -1;
    drive_registers();
    in_sample_valid = 1'b0;
    in_ffe_valid = 1'b0;
    in_dfe_valid = 1'b0;
    repeat (3) clock(1'b0, 1'b0);
    rst_n = 1'b1;
    drive_registers();
  endtask

  task automatic release_datapath();
    while (edge_count == last_write_edge) clock(1'b0, 1'b0);
    plan_write(WRITE_DP_RELEASE);
    clock(1'b0, 1'b0);
    while (!dp_rst_n) clock(1'b0, 1'b0);
  endtask

  task automatic idle(input int clocks);
    repeat (clocks) clock(1'b0, 1'b0);
  endtask

  // One write landing at the coming edge, two edges after the last
  task automatic write_and_clock(input write_kind_t kind, input bit word_valid = 1'b0);
    if (edge_count - last_write_edge < 1) fail("writes planned closer than two edges");
    plan_write(kind);
    clock(word_valid, 1'b0);
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  task automatic random_enables();
    for (int bit_index = 0; bit_index < FFE_TAPS + 4; bit_index++) begin
      next_enables[bit_index] = $urandom_range(0, 9) < 7;
    end
  endtask

  task automatic random_steps();
    for (int index = 0; index < 5; index++) begin
      next_steps[index] = ($urandom_range(0, 7) == 0) ? $urandom_range(9, 15) :
          $urandom_range(0, 8);
    end
  endtask

  task automatic run_random(input int clocks);
    int roll;
    run_words = 1'b1;
    for (int index = 0; index < clocks; index++) begin
      if (index % 1000 == 0)
        valid_percent = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(50, 95);
      if (edge_count > last_write_edge) begin
        roll = $urandom_range(0, 999);
        if (!dp_rst_n) begin
          if (release_edge < 0 && roll < 100) plan_write(WRITE_DP_RELEASE);
        end else if (roll < 25) begin
          random_enables();
          plan_write(WRITE_CTRL);
        end else if (roll < 40) begin
          random_steps();
          plan_write(WRITE_STEP);
        end else if (roll < 50) begin
          plan_write(WRITE_LOOP);
        end else if (roll < 75) begin
          plan_write(WRITE_APPLY);
        end else if (roll < 78) begin
          plan_write(WRITE_DP_RESET);
        end
      end
      clock(1'b0, 1'b1);
      if ($urandom_range(0, 9999) == 0) begin
        system_reset($urandom_range(1, 8));
        release_datapath();
      end
    end
    run_words = 1'b0;
    idle(12);
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  function automatic force_t pushing(input bit up);
    force_t push;
    push.on       = 1'b1;
    push.sample   = 1;
    push.e        = up ? -1 : 1;
    push.d        = 3;
    push.previous = 0;
    push.z        = up ? 255 : -256;
    push.y        = up ? -128 : 127;
    push.cursor   = -2000;
    return push;
  endfunction

  task automatic set_all_enables(input bit value);
    next_enables = {(FFE_TAPS + 4) {value}};
    write_and_clock(WRITE_CTRL);
    idle(1);
  endtask

  task automatic set_all_steps(input int value);
    for (int index = 0; index < 5; index++) next_steps[index] = value;
    write_and_clock(WRITE_STEP);
    idle(1);
  endtask

  function automatic bit same_set(input int first[FIELDS], input int first_thresh[THRESHOLDS],
                                  input int second[FIELDS], input int second_thresh[THRESHOLDS]);
    return first == second && first_thresh == second_thresh;
  endfunction

  // Saturation at both ends of every accumulator. Each group of fields is
  // pushed on its own, because the decisions that move one move another the
  // wrong way.
  task automatic saturation_case();
    force_t push;
    run_words = 1'b0;
    set_all_steps(0);
    for (int group = 0; group < 5; group++) begin
      for (int up = 1; up >= 0; up--) begin
        push = pushing(up[0]);
        next_enables = '0;
        case (group)
          0:       next_enables[FFE_TAPS-1:0] = '1;
          1:       next_enables[FFE_TAPS] = 1'b1;
          2: begin
            next_enables[FFE_TAPS+1] = 1'b1;
            push.d                   = (up != 0) ? 3 : 0;
            push.previous            = 0;
          end
          3: begin
            next_enables[FFE_TAPS+2] = 1'b1;
            push.d                   = -2000;
            push.previous            = -2000;
          end
          default: next_enables[FFE_TAPS+3] = 1'b1;
        endcase
        if (group == 1) push.previous = 0;
        if (group == 4) push.d = 3;
        forcing = push;
        write_and_clock(WRITE_CTRL);
        // Levels share the words four ways
        for (int index = 0; index < ((group == 3) ? 1500 : 600); index++) clock(1'b1, 1'b0);
        idle(10);

        // One small step back from the rail
        set_all_steps(8);
        forcing = pushing(!up[0]);
        if (group == 2) forcing.d = (up != 0) ? 0 : 3;
        if (group == 3) begin
          forcing.d        = -2000;
          forcing.previous = -2000;
        end
        clock(1'b1, 1'b0);
        idle(10);
        set_all_steps(0);
      end
    end
    forcing.on = 1'b0;
    set_all_enables(1'b0);
    for (int field = 0; field < FIELDS; field++) begin
      if (saturations_high[field] == 0 || saturations_low[field] == 0) begin
        fail($sformatf("field %0d did not saturate at both ends", field));
      end
    end
  endtask

  // One word whose update is cut at each offset from the edge after which its
  // aligned word is driven. kind is 0 for a datapath reset, 1 for rst_n, 2 for
  // a disable and 3 for an enable.
  task automatic stage_case(input int kind, input int offset);
    int old_live[FIELDS];
    int old_thresh[THRESHOLDS];
    int new_live[FIELDS];
    int new_thresh[THRESHOLDS];
    bit should_land;
    int start_edge;

    run_words = 1'b0;
    set_all_steps(0);
    set_all_enables(1'b0);
    apply_defaults = 1'b1;
    write_and_clock(WRITE_APPLY);
    apply_defaults = 1'b0;
    idle(1);
    if (kind != 3) set_all_enables(1'b1);
    forcing = pushing($urandom_range(0, 1) == 1);
    forcing.cursor = 7;
    idle(12);
    old_live = design_live;
    old_thresh = design_thresh;

    // The word, then the cut. Offset 0 puts the write at the edge after which
    // the aligned word is driven.
    next_enables = {(FFE_TAPS + 4) {kind == 3}};
    if (offset == 0) begin
      write_and_clock(WRITE_CTRL, 1'b1);
    end else begin
      clock(1'b1, 1'b0);
      start_edge = edge_count;
      while (edge_count < start_edge + offset - 1) clock(1'b0, 1'b0);
      case (kind)
        0: write_and_clock(WRITE_DP_RESET);
        1: begin
          clock(1'b0, 1'b0);
          system_reset($urandom_range(1, 8));
        end
        default: write_and_clock(WRITE_CTRL);
      endcase
    end
    idle(12);
    forcing.on = 1'b0;

    new_live   = design_live;
    new_thresh = design_thresh;
    case (kind)
      0, 1: should_land = offset > LANDING;
      2: should_land = offset >= LANDING;
      default: should_land = offset < LANDING;
    endcase
    if (kind == 1) begin
      for (int field = 0; field < FIELDS; field++) begin
        if (design_live[field] != reset_value(field)) begin
          fail($sformatf(
               "rst_n at offset %0d left field %0d at %0d", offset, field, design_live[field]));
        end
      end
    end else if (should_land == same_set(old_live, old_thresh, new_live, new_thresh)) begin
      fail(
          $sformatf(
          "case %0d at offset %0d: update %s", kind, offset, should_land ? "missing" : "not dropped"
          ));
    end
    if (!dp_rst_n) release_datapath();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int    seed;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "all";
    void'($urandom(seed));
    forcing.on = 1'b0;
    last_write_edge = -10;
    release_edge = -1;
    valid_percent = 80;
    system_reset(1);
    release_datapath();

    if (test == "all" || test == "directed") begin
      saturation_case();
      for (int kind = 0; kind < 4; kind++) begin
        for (int offset = 0; offset <= LANDING + 2; offset++) begin
          if (kind < 2 && offset == 0) continue;
          stage_case(kind, offset);
        end
      end
    end
    if (test == "all" || test == "random") begin
      run_random(RANDOM_CLOCKS);
    end
    idle(4);

    $display("updates %0d, dropped by reset %0d, NRZ thresholds %0d", updates, dropped_by_reset,
             nrz_thresholds);
    for (int field = 0; field < FIELDS; field++) begin
      if (field_updates[field] == 0) fail($sformatf("field %0d never moved", field));
    end
    if (test != "directed" && (dropped_by_reset == 0 || nrz_thresholds == 0)) begin
      fail("random traffic missed a datapath reset or an NRZ threshold");
    end
    if (errors == 0) begin
      $display("PASS tb_adapt %0d %s %0d", S, test, seed);
      $finish;
    end else begin
      $display("FAIL tb_adapt %0d %s %0d: %0d errors", S, test, seed, errors);
      $fatal(1, "tb_adapt failed");
    end
  end

  initial begin
    repeat (TIMEOUT_CLOCKS) @(posedge clk);
    $display("FAIL tb_adapt: timeout");
    $fatal(1, "tb_adapt timed out");
  end

endmodule
