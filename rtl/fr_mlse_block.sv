// ============================================================================
// fr_mlse_block.sv
// Forward pass and register exchange of one sliding block
// ============================================================================

module fr_mlse_block
  import fr_pkg::*;
#(
    // Valid words after reset until the first step holds a block of a real word
    parameter  int FILL_WORDS = 1,
    localparam int WEIGHT_W   = SAMPLE_W + 4
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      in_valid,
    input  logic           [MLSE_STEPS-1:0][WEIGHT_W-1:0]             in_weight,
    input  logic           [MLSE_STEPS-1:0][MLSE_STATES-1:0][MLSE_STATES/2-1:0][SQUARE_W-1:0] in_square,
    input  logic           [MLSE_STEPS-1:0]                           in_previous_nrz,
    input  logic           [MLSE_STEPS-1:0]                           in_nrz,
    input  logic           [MLSE_STEPS-1:0][SAMPLE_W-1:0]             in_sample,
    input  sample_t                                                   in_initial_sample,
    input  sample_t                                                   in_final_sample,
    input  logic                                                      in_final_nrz,
    output logic           [MLSE_BLOCK-1:0][1:0]                      out_decision
);

  localparam int LAST = MLSE_STEPS - 1;
  localparam int FIRST_DECISION = MLSE_WARMUP;
  localparam int LAST_DECISION = MLSE_WARMUP + MLSE_BLOCK - 1;

  typedef logic [METRIC_W-1:0] metric_t;
  typedef logic [MLSE_STATES-1:0][METRIC_W-1:0] metric_set_t;
  typedef logic [MLSE_STATES-1:0][1:0] select_set_t;
  typedef logic [MLSE_STATES-1:0][MLSE_BLOCK-1:0][1:0] path_set_t;

  // --------------------------------------------------------------------------
  // Source terms, one step ahead
  // --------------------------------------------------------------------------
  // -l(x') * weight for the four source states, each in its own register, so
  // that the candidate adders read them with no inversion and a small load.
  localparam int SOURCE_W = WEIGHT_W + 2;

  typedef logic signed [SOURCE_W-1:0] source_t;

  source_t [MLSE_STEPS-1:0][MLSE_STATES-1:0] source;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int step = 0; step < MLSE_STEPS; step++) begin
        source_t single;
        source_t triple;
        single = SOURCE_W'($signed(in_weight[step]));
        triple = single + (single <<< 1);
        source[step][0] <= triple;
        source[step][1] <= single;
        source[step][2] <= -single;
        source[step][3] <= -triple;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Starting metrics
  // --------------------------------------------------------------------------
  // Every path metric starts at 0. The stored metric of a state carries
  // 8 * l(x) * y of the observation before the block, which the source term
  // of the first step takes off again.
  metric_set_t initial_metric;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int state = 0; state < MLSE_STATES; state++) begin
        initial_metric[state] <= metric_t'(8 * (2 * state - 3) * int'(in_initial_sample));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Trellis steps
  // --------------------------------------------------------------------------
  metric_set_t metric      [MLSE_STEPS];
  metric_set_t step_metric [MLSE_STEPS];
  select_set_t select      [MLSE_STEPS];

  assign step_metric[0] = initial_metric;

  for (genvar step = 1; step < MLSE_STEPS; step++) begin : g_chain
    assign step_metric[step] = metric[step-1];
  end

`ifndef SYNTHESIS
  logic [MLSE_STEPS-1:0] step_checked;
`endif

  for (genvar step = 0; step < MLSE_STEPS; step++) begin : g_step
    fr_mlse_acs u_acs (
`ifndef SYNTHESIS
        .rst_n           (rst_n),
        .in_checked      (step_checked[step]),
`endif
        .clk             (clk),
        .in_valid        (in_valid),
        .in_metric       (step_metric[step]),
        .in_source       (source[step]),
        .in_square       (in_square[step]),
        .in_previous_nrz (in_previous_nrz[step]),
        .out_metric      (metric[step]),
        .out_select      (select[step])
    );
  end

  // --------------------------------------------------------------------------
  // Register exchange
  // --------------------------------------------------------------------------
  // The paths run one step behind the metrics, so that the selects reach
  // them from a register. Entry i of a path is the state at observation
  // m0 + i. The newest entry of a path inside the block is its own state, and
  // entries past it are tied to 0 and never read.
  path_set_t path[FIRST_DECISION:LAST];

  for (genvar step = FIRST_DECISION; step <= LAST; step++) begin : g_path
    localparam int HELD = (step > LAST_DECISION) ? MLSE_BLOCK : step - FIRST_DECISION;

    if (HELD == 0) begin : g_first
      for (genvar state = 0; state < MLSE_STATES; state++) begin : g_state
        assign path[step][state] = {{(MLSE_BLOCK - 1) {2'b00}}, 2'(state)};
      end
    end else begin : g_held
      logic [MLSE_STATES-1:0][HELD-1:0][1:0] held;

      always_ff @(posedge clk) begin
        if (in_valid) begin
          for (int state = 0; state < MLSE_STATES; state++) begin
            for (int entry = 0; entry < HELD; entry++) begin
              held[state][entry] <= path[step-1][select[step][state]][entry];
            end
          end
        end
      end

      for (genvar state = 0; state < MLSE_STATES; state++) begin : g_state
        if (HELD == MLSE_BLOCK) begin : g_full
          assign path[step][state] = held[state];
        end else begin : g_growing
          assign path[step][state] = {{(MLSE_BLOCK - HELD - 1) {2'b00}}, 2'(state), held[state]};
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Best final state
  // --------------------------------------------------------------------------
  // The last stored metrics still carry 8 * l(x) * y of the last observation,
  // which is taken off before the compare. The correction is formed one word
  // ahead from the sample, which arrives a word early for it.
  metric_set_t final_correction;
  metric_set_t final_metric;
  logic [1:0]  best_next;
  logic [1:0]  best;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int state = 0; state < MLSE_STATES; state++) begin
        final_correction[state] <= metric_t'(-8 * (2 * state - 3) * int'(in_final_sample));
      end
    end
  end

  always_comb begin
    logic below_10;
    logic below_20;
    logic below_30;
    logic below_21;
    logic below_31;
    logic below_32;
    for (int state = 0; state < MLSE_STATES; state++) begin
      final_metric[state] = metric[LAST][state] + final_correction[state];
    end
    below_10 = metric_below(final_metric[1], final_metric[0]);
    below_20 = metric_below(final_metric[2], final_metric[0]);
    below_30 = metric_below(final_metric[3], final_metric[0]);
    below_21 = metric_below(final_metric[2], final_metric[1]);
    below_31 = metric_below(final_metric[3], final_metric[1]);
    below_32 = metric_below(final_metric[3], final_metric[2]);
    if (in_final_nrz) begin
      best_next = below_30 ? 2'd3 : 2'd0;
    end else if (below_30 && below_31 && below_32) begin
      best_next = 2'd3;
    end else if (below_20 && below_21) begin
      best_next = 2'd2;
    end else if (below_10) begin
      best_next = 2'd1;
    end else begin
      best_next = 2'd0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      best <= best_next;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_decision <= path[LAST][best];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  int unsigned filled;
  sample_t     checked_sample[MLSE_STEPS];
  logic        checked_nrz   [MLSE_STEPS];
  sample_t     initial_sample;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= 0;
    end else if (in_valid && filled < FILL_WORDS + LAST) begin
      filled <= filled + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int step = 0; step < MLSE_STEPS; step++) begin
        checked_sample[step] <= in_sample[step];
        checked_nrz[step]    <= in_nrz[step];
      end
      initial_sample <= in_initial_sample;
    end
  end

  // Largest difference of the path metrics of a set. A stored metric still
  // carries 8 * l(x) * y of its observation unless the sample given is 0.
  function automatic int spread(input metric_set_t metrics, input sample_t sample, input logic nrz);
    spread = 0;
    for (int first = 0; first < MLSE_STATES; first++) begin
      for (int second = 0; second < MLSE_STATES; second++) begin
        if (!nrz || ((first == 0 || first == 3) && (second == 0 || second == 3))) begin
          logic signed [METRIC_W-1:0] difference;
          difference = METRIC_W'(int'(metrics[first]) - 8 * (2 * first - 3) * int'(sample) -
                                 int'(metrics[second]) + 8 * (2 * second - 3) * int'(sample));
          if (int'(difference) > spread) spread = int'(difference);
        end
      end
    end
  endfunction

  for (genvar step = 0; step < MLSE_STEPS; step++) begin : g_check
    a_spread_bound :
    assert property (@(posedge clk) disable iff (!rst_n) filled >= FILL_WORDS + step |-> spread(
        metric[step], checked_sample[step], checked_nrz[step]
    ) <= SPREAD_BOUND);
  end

  // One step takes a set inside the bound to a set inside the bound. Every
  // block starts with all path metrics at 0, so this holds for every step.
  // A step forms a word one valid word before its output holds it, so its
  // inputs hold only words taken after reset from one word short of the fill
  for (genvar step = 0; step < MLSE_STEPS; step++) begin : g_step_check
    localparam int BEFORE = (step == 0) ? 0 : step - 1;

    sample_t before_sample;
    logic    stepping;
    logic    stepped;
    int      spread_before;
    int      spread_after;

    assign step_checked[step] = filled >= FILL_WORDS - 1 + step;
    assign before_sample      = (step == 0) ? initial_sample : checked_sample[BEFORE];
    assign stepping           = in_valid && step_checked[step];
    assign spread_before      = spread(step_metric[step], before_sample, in_previous_nrz[step]);
    assign spread_after       = spread(metric[step], checked_sample[step], checked_nrz[step]);

    // The antecedent is held in a reset register, so that no attempt started
    // before a reset is checked after it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stepped <= 1'b0;
      end else begin
        stepped <= stepping && spread_before <= SPREAD_BOUND;
      end
    end

    a_step_bound :
    assert property (@(posedge clk) disable iff (!rst_n) stepped |-> spread_after <= SPREAD_BOUND);
  end

  a_final_spread :
  assert property (@(posedge clk) disable iff (!rst_n) filled >= FILL_WORDS + LAST |-> spread(
      final_metric, '0, in_final_nrz
  ) <= SPREAD_BOUND);

  a_best_in_set :
  assert property (@(posedge clk) disable iff (!rst_n) in_final_nrz |-> best_next inside {2'd0, 2'd3});

  // Step inputs inside the ranges of the add-compare-select proof. The source
  // terms of a step are -l(x') times one weight, whose part past 8 * y[m-1]
  // is the product p, and the first step starts from true metrics of 0.
  localparam int PRODUCT_LOW = -1016;
  localparam int PRODUCT_HIGH = 1024;
  localparam int SQUARE_HIGH = 3456;

  function automatic logic sources_in_range(input source_t [MLSE_STATES-1:0] sources,
                                            input sample_t sample);
    int weight;
    int product;
    weight = int'(sources[1]);
    product = weight - 8 * int'(sample);
    sources_in_range = product >= PRODUCT_LOW && product <= PRODUCT_HIGH;
    for (int state = 0; state < MLSE_STATES; state++) begin
      if (sources[state] != SOURCE_W'(-(2 * state - 3) * weight)) sources_in_range = 1'b0;
    end
  endfunction

  function automatic logic squares_in_range(
      input logic [MLSE_STATES-1:0][MLSE_STATES/2-1:0][SQUARE_W-1:0] squares);
    squares_in_range = 1'b1;
    for (int from = 0; from < MLSE_STATES; from ++) begin
      for (int to = 0; to < MLSE_STATES / 2; to++) begin
        if (int'(squares[from][to]) > SQUARE_HIGH) squares_in_range = 1'b0;
      end
    end
  endfunction

  function automatic logic metrics_start(input metric_set_t metrics, input sample_t sample);
    metrics_start = 1'b1;
    for (int state = 0; state < MLSE_STATES; state++) begin
      if (metrics[state] != metric_t'(8 * (2 * state - 3) * int'(sample))) metrics_start = 1'b0;
    end
  endfunction

  for (genvar step = 0; step < MLSE_STEPS; step++) begin : g_input_check
    localparam int BEFORE = (step == 0) ? 0 : step - 1;

    sample_t before_sample;

    assign before_sample = (step == 0) ? initial_sample : checked_sample[BEFORE];

    a_step_sources :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid && step_checked[step] |->
        sources_in_range(
        source[step], before_sample
    ));

    a_step_squares :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid && step_checked[step] |->
        squares_in_range(
        in_square[step]
    ));
  end

  a_step_start :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && step_checked[0] |->
      metrics_start(
      step_metric[0], initial_sample
  ));
`endif

endmodule
