// ============================================================================
// fr_prbs_check.sv
// PRBS31 checker with seeding, error counts and reseed
// ============================================================================

module fr_prbs_check
  import fr_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  data_word_t                   in_data,
    input  logic                         in_nrz,
    input  logic       [            8:0] word_errors,
    input  logic       [            7:0] bad_words,
    input  logic                         reseed,
    output logic                         locked,
    output logic       [BIT_COUNT_W-1:0] err_count,
    output logic       [BIT_COUNT_W-1:0] bit_count,
    output logic                         reseed_event
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // x^31 + x^28 + 1
  localparam int PRBS_ORDER = 31;
  localparam int PRBS_TAP = 28;

  localparam int GROUP_BITS = 16;
  localparam int ERROR_GROUPS = (WORD_BITS + GROUP_BITS - 1) / GROUP_BITS;
  localparam int PADDED_BITS = ERROR_GROUPS * GROUP_BITS;
  localparam int GROUP_COUNT_W = $clog2(GROUP_BITS + 1);
  localparam int TOTAL_W = $clog2(ERROR_GROUPS * ((1 << GROUP_COUNT_W) - 1) + 1);
  localparam int COMPARE_W = (TOTAL_W > 9) ? TOTAL_W : 9;
  localparam int SEED_W = $clog2(PRBS_ORDER + 1);
  localparam int SEED_SUM_W = SEED_W + BIT_COUNT_W;
  localparam int RUN_W = 8;
  localparam logic [SEED_SUM_W-1:0] SEED_TARGET = SEED_SUM_W'(PRBS_ORDER);

  localparam logic [BIT_COUNT_W-1:0] PAM4_BITS = BIT_COUNT_W'(WORD_BITS);
  localparam logic [BIT_COUNT_W-1:0] NRZ_BITS = BIT_COUNT_W'(SYMBOLS);

  // Bit PRBS_ORDER-1 of a history is the newest bit
  typedef logic [PRBS_ORDER-1:0] history_t;
  typedef logic [PRBS_ORDER-1:0][PRBS_ORDER-1:0] advance_t;
  typedef logic [WORD_BITS-1:0][PRBS_ORDER-1:0] predict_t;

  // --------------------------------------------------------------------------
  // Sequence matrices
  // --------------------------------------------------------------------------
  // Each row is the set of history bits whose XOR gives one bit. Both are
  // found by running the recurrence on one-hot masks.
  function automatic predict_t predict_masks();
    advance_t lane;
    history_t feedback;
    for (int position = 0; position < PRBS_ORDER; position++) begin
      lane[position] = history_t'(1) << position;
    end
    for (int step = 0; step < WORD_BITS; step++) begin
      feedback = lane[0] ^ lane[PRBS_ORDER-PRBS_TAP];
      predict_masks[step] = feedback;
      lane = advance_t'({feedback, lane[PRBS_ORDER-1:1]});
    end
  endfunction

  function automatic advance_t advance_masks(input int steps);
    history_t feedback;
    for (int position = 0; position < PRBS_ORDER; position++) begin
      advance_masks[position] = history_t'(1) << position;
    end
    for (int step = 0; step < steps; step++) begin
      feedback = advance_masks[0] ^ advance_masks[PRBS_ORDER-PRBS_TAP];
      advance_masks = advance_t'({feedback, advance_masks[PRBS_ORDER-1:1]});
    end
  endfunction

  localparam predict_t PREDICT = predict_masks();
  localparam advance_t ADVANCE_PAM4 = advance_masks(WORD_BITS);
  localparam advance_t ADVANCE_NRZ = advance_masks(SYMBOLS);

  function automatic history_t advance(input history_t state, input advance_t masks);
    for (int position = 0; position < PRBS_ORDER; position++) begin
      advance[position] = ^(state & masks[position]);
    end
  endfunction

  // Appends the first count bits of a word, oldest first
  function automatic history_t shift_in(input history_t state, input data_word_t bits,
                                        input int count);
    for (int position = 0; position < PRBS_ORDER; position++) begin
      if (position + count < PRBS_ORDER) begin
        shift_in[position] = state[position+count];
      end else begin
        shift_in[position] = bits[position+count-PRBS_ORDER];
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stage 1: serial bits and received history
  // --------------------------------------------------------------------------
  data_word_t serial_bits;

  always_comb begin
    serial_bits = in_data;
    if (in_nrz) begin
      serial_bits = '0;
      for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
        serial_bits[symbol] = in_data[2*symbol];
      end
    end
  end

  logic                   take_valid;
  logic                   take_nrz;
  logic                   take_reseed;
  logic       [      8:0] take_word_errors;
  logic       [RUN_W-1:0] take_bad_words;
  history_t               received;
  data_word_t             take_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid       <= 1'b0;
      take_nrz         <= 1'b0;
      take_reseed      <= 1'b0;
      take_word_errors <= '0;
      take_bad_words   <= '0;
      received         <= '0;
    end else begin
      take_valid       <= in_valid;
      take_nrz         <= in_nrz;
      take_reseed      <= reseed;
      take_word_errors <= word_errors;
      take_bad_words   <= bad_words;
      if (in_valid) begin
        received <= in_nrz ? shift_in(received, serial_bits, SYMBOLS) :
            shift_in(received, serial_bits, WORD_BITS);
      end
    end
  end

  always_ff @(posedge clk) begin
    take_bits <= serial_bits;
  end

  // --------------------------------------------------------------------------
  // Stage 2: prediction and group error counts
  // --------------------------------------------------------------------------
  // The word ahead of this one is resolved in stage 3 during the same cycle,
  // so its history is taken from history_next. Only its lock state, which is
  // a register, steers that history, to keep its error count off this path.
  history_t history;
  history_t history_next;
  logic check_valid;
  history_t basis;
  data_word_t predicted;
  logic [PADDED_BITS-1:0] mismatch;

  assign basis = check_valid ? history_next : history;

  always_comb begin
    for (int position = 0; position < WORD_BITS; position++) begin
      predicted[position] = ^(basis & PREDICT[position]);
    end
    mismatch = PADDED_BITS'(predicted ^ take_bits);
    if (take_nrz) begin
      mismatch[PADDED_BITS-1:SYMBOLS] = '0;
    end
  end

  logic [ERROR_GROUPS-1:0][GROUP_COUNT_W-1:0] group_errors_next;

  for (genvar group = 0; group < ERROR_GROUPS; group++) begin : g_group
    fr_prbs_sum #(
        .COUNT(GROUP_BITS),
        .IN_W (1),
        .OUT_W(GROUP_COUNT_W)
    ) u_group_sum (
        .in_values(mismatch[group*GROUP_BITS+:GROUP_BITS]),
        .out_sum  (group_errors_next[group])
    );
  end

  logic                                           check_nrz;
  logic                                           check_reseed;
  logic     [             8:0]                    check_word_errors;
  logic     [       RUN_W-1:0]                    check_bad_words;
  history_t                                       check_received;
  logic     [ERROR_GROUPS-1:0][GROUP_COUNT_W-1:0] group_errors;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid       <= 1'b0;
      check_nrz         <= 1'b0;
      check_reseed      <= 1'b0;
      check_word_errors <= '0;
      check_bad_words   <= '0;
    end else begin
      check_valid       <= take_valid;
      check_nrz         <= take_nrz;
      check_reseed      <= take_reseed;
      check_word_errors <= take_word_errors;
      check_bad_words   <= take_bad_words;
    end
  end

  always_ff @(posedge clk) begin
    check_received <= received;
    group_errors   <= group_errors_next;
  end

  // --------------------------------------------------------------------------
  // Stage 3: word total and checker state
  // --------------------------------------------------------------------------
  logic [TOTAL_W-1:0] error_total;

  fr_prbs_sum #(
      .COUNT(ERROR_GROUPS),
      .IN_W (GROUP_COUNT_W),
      .OUT_W(TOTAL_W)
  ) u_total_sum (
      .in_values(group_errors),
      .out_sum  (error_total)
  );

  logic [SEED_W-1:0] seed_bits;
  logic [RUN_W-1:0] bad_run;
  logic word_locked;
  logic [BIT_COUNT_W-1:0] word_bits;
  logic [SEED_SUM_W-1:0] seed_sum;
  logic seeded;
  logic [RUN_W:0] run_next;
  logic bad;
  logic run_full;
  logic counted;

  assign word_locked = locked && !check_reseed;
  assign word_bits = check_nrz ? NRZ_BITS : PAM4_BITS;
  assign seed_sum = SEED_SUM_W'(check_reseed ? '0 : seed_bits) + SEED_SUM_W'(word_bits);
  assign seeded = seed_sum >= SEED_TARGET;
  assign run_next = (RUN_W + 1)'(bad_run) + 1'b1;
  assign bad = COMPARE_W'(error_total) >= COMPARE_W'(check_word_errors);
  assign run_full = check_bad_words != '0 && run_next >= (RUN_W + 1)'(check_bad_words);
  assign counted = check_valid && word_locked;

  // A seeding word loads the received history whole. That equals a shift
  // into the own history once 31 bits are taken, and before then nothing
  // predicted from it is counted.
  always_comb begin
    history_next = check_received;
    if (word_locked) begin
      history_next = check_nrz ? advance(history, ADVANCE_NRZ) : advance(history, ADVANCE_PAM4);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else if (check_valid) begin
      history <= history_next;
    end
  end

  // Seeding, lock and bad-word run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked    <= 1'b0;
      seed_bits <= '0;
      bad_run   <= '0;
    end else if (check_valid && word_locked) begin
      if (bad && run_full) begin
        locked  <= 1'b0;
        bad_run <= '0;
      end else if (bad) begin
        bad_run <= (bad_run == '1) ? bad_run : run_next[RUN_W-1:0];
      end else begin
        bad_run <= '0;
      end
    end else if (check_valid) begin
      locked    <= seeded;
      seed_bits <= seeded ? '0 : seed_sum[SEED_W-1:0];
      bad_run   <= '0;
    end else if (check_reseed) begin
      locked    <= 1'b0;
      seed_bits <= '0;
      bad_run   <= '0;
    end
  end

  // Counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_count    <= '0;
      bit_count    <= '0;
      reseed_event <= 1'b0;
    end else begin
      err_count    <= counted ? BIT_COUNT_W'(error_total) : '0;
      bit_count    <= counted ? word_bits : '0;
      reseed_event <= counted && bad && run_full;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (WORD_BITS >= PRBS_ORDER)
    else $error("fr_prbs_check needs a PAM4 word of at least 31 bits");
  end

  // Checked conditions, and the lock at the edge before
  logic input_known;
  logic output_known;
  logic past_locked;

  assign input_known  = !$isunknown({in_valid, reseed, word_errors, bad_words});
  assign output_known = !$isunknown({locked, err_count, bit_count, reseed_event});

  always_ff @(posedge clk) begin
    past_locked <= locked;
  end

  a_input_known :
  assert property (@(posedge clk) disable iff (!rst_n) input_known);

  a_word_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown({in_data, in_nrz}));

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) output_known);

  a_no_word_no_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_valid |-> ##3 bit_count == '0 && err_count == '0 && !reseed_event);

  a_bit_count_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      bit_count == '0 || bit_count == NRZ_BITS || bit_count == PAM4_BITS);

  a_errors_within_bits :
  assert property (@(posedge clk) disable iff (!rst_n) err_count <= bit_count);

  a_reseed_unlocks :
  assert property (@(posedge clk) disable iff (!rst_n) reseed_event |-> !locked && bit_count != '0);

  a_seed_count_clear :
  assert property (@(posedge clk) disable iff (!rst_n) locked |-> seed_bits == '0);

  a_lock_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !check_valid && !check_reseed |=> locked === past_locked);
`endif

endmodule
