// ============================================================================
// fr_mlse.sv
// Sliding-block Viterbi detector on the 1 + aD residual channel
// ============================================================================

module fr_mlse
  import fr_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           in_valid,
    input  sample_word_t   in_data,
    input  fr_dp_cfg_t     in_cfg,
    output decision_word_t out_decision
);

  // --------------------------------------------------------------------------
  // Schedule
  // --------------------------------------------------------------------------
  // Counted in valid words. Word W is captured at step W, its weights enter
  // the observation line at W+1 and its Q table the settings line at W+2.
  // Step k of every block of word W registers at W + START + k, the block
  // decisions at W + START + MLSE_STEPS + 1, and the pad brings them to
  // W + DETECT_WORDS, one clock ahead of the output register.
  localparam int START = 3;
  localparam int BLOCK_DONE = START + MLSE_STEPS + 1;
  localparam int PAD = DETECT_WORDS - BLOCK_DONE;

  localparam int WEIGHT_W = SAMPLE_W + 4;
  localparam int PRODUCT_W = 2 * SAMPLE_W;
  localparam int PRODUCT_SHIFT = 4;
  localparam int LEVEL_STEP = 128;
  localparam int U_W = 11;
  localparam int U_SQUARE_W = 2 * (U_W - 1);
  localparam int Q_SHIFT = 9;
  localparam int HALF_STATES = MLSE_STATES / 2;

  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef logic [MLSE_STATES-1:0][HALF_STATES-1:0][SQUARE_W-1:0] square_table_t;
  typedef logic [MLSE_STATES-1:0][HALF_STATES-1:0][U_SQUARE_W-1:0] u_square_table_t;

  typedef struct packed {
    logic          nrz;
    square_table_t square;
  } word_setting_t;

  // --------------------------------------------------------------------------
  // Observation positions
  // --------------------------------------------------------------------------
  // Offset of step k of block b from slot 0 of its word, the word it falls in
  // (-2 to 1) and its slot there.
  function automatic int offset_of(input int block, input int step);
    offset_of = MLSE_BLOCK * block - MLSE_WARMUP + step;
  endfunction

  function automatic int word_of(input int offset);
    word_of = (offset >= 0) ? offset / SYMBOLS : -((SYMBOLS - 1 - offset) / SYMBOLS);
  endfunction

  function automatic int slot_of(input int offset);
    slot_of = offset - SYMBOLS * word_of(offset);
  endfunction

  localparam int INITIAL_OFFSET = -MLSE_WARMUP - 1;
  localparam int FINAL_OFFSET = MLSE_STEPS - MLSE_WARMUP - 1;

  // Stages each slot line needs, from the taps of its readers
  function automatic int weight_depth(input int slot);
    weight_depth = 1;
    for (int block = 0; block < MLSE_BLOCKS; block++) begin
      for (int step = 0; step < MLSE_STEPS; step++) begin
        int offset;
        offset = offset_of(block, step);
        if (slot_of(offset) == slot && step - word_of(offset) + 1 > weight_depth) begin
          weight_depth = step - word_of(offset) + 1;
        end
      end
    end
  endfunction

  function automatic int sample_depth(input int slot);
    int offset;
    sample_depth = 1;
    for (int block = 0; block < MLSE_BLOCKS; block++) begin
      for (int step = 0; step < MLSE_STEPS; step++) begin
        offset = offset_of(block, step);
        if (slot_of(offset) == slot && step - word_of(offset) + 2 > sample_depth) begin
          sample_depth = step - word_of(offset) + 2;
        end
      end
      offset = MLSE_BLOCK * block + INITIAL_OFFSET;
      if (slot_of(offset) == slot && 1 - word_of(offset) > sample_depth) begin
        sample_depth = 1 - word_of(offset);
      end
      offset = MLSE_BLOCK * block + FINAL_OFFSET;
      if (slot_of(offset) == slot && MLSE_STEPS + 1 - word_of(offset) > sample_depth) begin
        sample_depth = MLSE_STEPS + 1 - word_of(offset);
      end
    end
  endfunction

  localparam int WEIGHT_TAPS = MLSE_STEPS + 1;
  localparam int SAMPLE_TAPS = MLSE_STEPS + 3;
  localparam int SETTING_DEPTH = MLSE_STEPS + 1;

  // --------------------------------------------------------------------------
  // Capture
  // --------------------------------------------------------------------------
  // Reset to the observations before the first word (y = 0, a = 0, PAM4).
  sample_word_t             capture_sample;
  logic signed [COEF_W-1:0] capture_a;
  logic                     capture_nrz;
  sample_t                  previous_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_sample <= '0;
      capture_a      <= '0;
      capture_nrz    <= 1'b0;
      previous_last  <= '0;
    end else if (in_valid) begin
      capture_sample <= in_data;
      capture_a      <= in_cfg.mlse_a;
      capture_nrz    <= in_cfg.mode.nrz;
      previous_last  <= capture_sample[SYMBOLS-1];
    end
  end

  // --------------------------------------------------------------------------
  // Weights
  // --------------------------------------------------------------------------
  // weight = 8 * y[m-1] + p[m] with p = (a * y) >>> 4. It is the factor of
  // -l(x) that the step after m owes a state x, from the into term of step m
  // and the out term of step m+1.
  weight_t [SYMBOLS-1:0] weight_next;

  always_comb begin
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      logic signed [PRODUCT_W-1:0] product;
      sample_t                     earlier;
      earlier = (slot == 0) ? previous_last : capture_sample[(slot == 0) ? 0 : slot-1];
      product = PRODUCT_W'(capture_a) * PRODUCT_W'($signed(capture_sample[slot]));
      weight_next[slot] = (weight_t'(earlier) <<< 3) + weight_t'(product >>> PRODUCT_SHIFT);
    end
  end

  // --------------------------------------------------------------------------
  // Q table
  // --------------------------------------------------------------------------
  // Q(x', x) = (3 * u * u) >> 9 with u = 128 * l(x) + a * l(x'). Only the
  // targets 2 and 3 are kept, because Q(x', x) = Q(3 - x', 3 - x).
  // u is formed at capture and squared a word later, because the 3a add, the
  // level add and the square did not fit in one clock.
  typedef logic [MLSE_STATES-1:0][HALF_STATES-1:0][U_W-1:0] u_table_t;

  function automatic u_table_t u_values(input logic signed [COEF_W-1:0] a);
    for (int from = 0; from < MLSE_STATES; from++) begin
      for (int to = HALF_STATES; to < MLSE_STATES; to++) begin
        u_values[from][to-HALF_STATES] = U_W'(LEVEL_STEP * (2 * to - 3)) +
            U_W'(a) * U_W'(2 * from - 3);
      end
    end
  endfunction

  function automatic u_square_table_t u_squares(input u_table_t u);
    for (int from = 0; from < MLSE_STATES; from++) begin
      for (int to = 0; to < HALF_STATES; to++) begin
        logic signed [U_SQUARE_W:0] value;
        value = (U_SQUARE_W + 1)'($signed(u[from][to]));
        u_squares[from][to] = U_SQUARE_W'(value * value);
      end
    end
  endfunction

  u_table_t        capture_u;
  u_square_table_t u_square;
  logic            u_square_nrz;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_u    <= u_values('0);
      u_square     <= u_squares(u_values('0));
      u_square_nrz <= 1'b0;
    end else if (in_valid) begin
      capture_u    <= u_values(in_cfg.mlse_a);
      u_square     <= u_squares(capture_u);
      u_square_nrz <= capture_nrz;
    end
  end

  word_setting_t setting_next;

  always_comb begin
    setting_next.nrz = u_square_nrz;
    for (int from = 0; from < MLSE_STATES; from++) begin
      for (int to = 0; to < HALF_STATES; to++) begin
        logic [U_SQUARE_W+1:0] triple;
        triple = (U_SQUARE_W + 2)'(u_square[from][to]) * 3;
        setting_next.square[from][to] = SQUARE_W'(triple >> Q_SHIFT);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lines
  // --------------------------------------------------------------------------
  // Only the sample line is reset, because the first block reads the sample
  // ahead of its warm-up from two words back. Every other value that a real
  // word reads was loaded from the reset capture stage.
  logic [SYMBOLS-1:0][WEIGHT_TAPS-1:0][WEIGHT_W-1:0] weight_tap;
  logic [SYMBOLS-1:0][SAMPLE_TAPS-1:0][SAMPLE_W-1:0] sample_tap;
  word_setting_t [SETTING_DEPTH-1:0]                 setting_tap;

  for (genvar slot = 0; slot < SYMBOLS; slot++) begin : g_slot
    fr_mlse_line #(
        .WIDTH(WEIGHT_W),
        .DEPTH(weight_depth(slot)),
        .TAPS (WEIGHT_TAPS),
        .RESET(1'b0)
    ) u_weight_line (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(in_valid),
        .in_data (weight_next[slot]),
        .out_tap (weight_tap[slot])
    );

    fr_mlse_line #(
        .WIDTH(SAMPLE_W),
        .DEPTH(sample_depth(slot)),
        .TAPS (SAMPLE_TAPS),
        .RESET(1'b1)
    ) u_sample_line (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(in_valid),
        .in_data (capture_sample[slot]),
        .out_tap (sample_tap[slot])
    );
  end

  fr_mlse_line #(
      .WIDTH($bits(word_setting_t)),
      .DEPTH(SETTING_DEPTH),
      .TAPS (SETTING_DEPTH),
      .RESET(1'b0)
  ) u_setting_line (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_data (setting_next),
      .out_tap (setting_tap)
  );

  // --------------------------------------------------------------------------
  // Blocks
  // --------------------------------------------------------------------------
  // A step reads its weight one word ahead, for the source term register of
  // the block, and its Q table, line codes and sample in its own clock.
  decision_word_t block_decision;

  for (genvar block = 0; block < MLSE_BLOCKS; block++) begin : g_block
    logic [MLSE_STEPS-1:0][WEIGHT_W-1:0] step_weight;
    logic [MLSE_STEPS-1:0][MLSE_STATES-1:0][HALF_STATES-1:0][SQUARE_W-1:0] step_square;
    logic [MLSE_STEPS-1:0] step_previous_nrz;
    logic [MLSE_STEPS-1:0] step_nrz;
    logic [MLSE_STEPS-1:0][SAMPLE_W-1:0] step_sample;

    for (genvar step = 0; step < MLSE_STEPS; step++) begin : g_step
      localparam int OFFSET = offset_of(block, step);
      localparam int WORD = word_of(OFFSET);
      localparam int SLOT = slot_of(OFFSET);
      localparam int PREVIOUS_WORD = word_of(OFFSET - 1);

      assign step_weight[step]       = weight_tap[SLOT][step-WORD];
      assign step_square[step]       = setting_tap[step-WORD].square;
      assign step_previous_nrz[step] = setting_tap[step-PREVIOUS_WORD].nrz;
      assign step_nrz[step]          = setting_tap[step-WORD].nrz;
      assign step_sample[step]       = sample_tap[SLOT][step+1-WORD];
    end

    localparam int INITIAL = MLSE_BLOCK * block + INITIAL_OFFSET;
    localparam int FINAL = MLSE_BLOCK * block + FINAL_OFFSET;

    fr_mlse_block #(
        .FILL_WORDS(START + 1)
    ) u_block (
        .clk              (clk),
        .rst_n            (rst_n),
        .in_valid         (in_valid),
        .in_weight        (step_weight),
        .in_square        (step_square),
        .in_previous_nrz  (step_previous_nrz),
        .in_nrz           (step_nrz),
        .in_sample        (step_sample),
        .in_initial_sample(sample_tap[slot_of(INITIAL)][-word_of(INITIAL)]),
        .in_final_sample  (sample_tap[slot_of(FINAL)][MLSE_STEPS-word_of(FINAL)]),
        .in_final_nrz     (setting_tap[MLSE_STEPS-word_of(FINAL)].nrz),
        .out_decision     (block_decision[MLSE_BLOCK*block+:MLSE_BLOCK])
    );
  end

  // --------------------------------------------------------------------------
  // Pad and output
  // --------------------------------------------------------------------------
  logic [PAD-1:0][WORD_BITS-1:0] pad_tap;

  fr_mlse_line #(
      .WIDTH     (WORD_BITS),
      .DEPTH     (PAD),
      .RESET     (1'b0),
      .FILL_WORDS(BLOCK_DONE)
  ) u_pad_line (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_data (block_decision),
      .out_tap (pad_tap)
  );

  // Loaded every clock, because the line it reads moves only on valid words
  always_ff @(posedge clk) begin
    out_decision <= pad_tap[PAD-1];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (PAD >= 1)
    else $error("fr_mlse pipeline is longer than the detector delay");
    assert (SYMBOLS % MLSE_BLOCK == 0 && MLSE_BLOCKS == SYMBOLS / MLSE_BLOCK)
    else $error("fr_mlse needs whole blocks of %0d symbols", MLSE_BLOCK);
  end

  a_input_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_data, in_cfg.mlse_a, in_cfg.mode.nrz}
  ));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid));
`endif

endmodule
