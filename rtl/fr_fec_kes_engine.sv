// ============================================================================
// fr_fec_kes_engine.sv
// One riBM key equation engine, two iterations a clock
// ============================================================================

module fr_fec_kes_engine
  import fr_fec_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              load,
    input  logic [  PARITY-1:0][SYMBOL_W-1:0] syndrome,
    output logic                              busy,
    output logic                              done,
    output logic [         T:0][SYMBOL_W-1:0] lambda,
    output logic [       T-1:0][SYMBOL_W-1:0] omega,
    output logic [LENGTH_W-1:0]               length,
    output logic                              nonzero
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // The discrepancy array runs from 0 to 3T. The load takes the first of the
  // 2T iterations, each clock after it two, and the last one goes straight to
  // the result.
  localparam int CELLS = 3 * T + 1;
  localparam int ITERATIONS_PER_CLOCK = 2;
  localparam int STEPS = PARITY / ITERATIONS_PER_CLOCK;
  localparam int STEP_W = $clog2(STEPS + 1);
  localparam int ORDER_W = $clog2(PARITY + 1) + 1;

  // delta_0 and gamma scale every cell in both iterations, and a single
  // register or gate for each missed the clock behind its buffer tree. They
  // are held and computed once for every CELLS_PER_COPY cells instead, and so
  // are delta_1 and theta_0, from which the second iteration's delta_0 comes.
  localparam int CELLS_PER_COPY = 8;
  localparam int COPIES = (CELLS + CELLS_PER_COPY - 1) / CELLS_PER_COPY;

  typedef logic [STEP_W-1:0] step_t;
  typedef logic signed [ORDER_W-1:0] order_t;

  typedef struct packed {
    gf_t [CELLS-1:0] delta;
    gf_t [CELLS-1:0] theta;
    gf_t             gamma;
    order_t          order;
  } state_t;

  // --------------------------------------------------------------------------
  // Iteration
  // --------------------------------------------------------------------------
  // order is riBM's k, which equals the iteration count less twice the
  // register length. Cell i multiplies by delta_zero[i] and gamma[i], the
  // copies of delta_0 and gamma that serve it.
  typedef gf_t [CELLS-1:0] cell_values_t;

  function automatic state_t iterate(input state_t state, input cell_values_t delta_zero,
                                     input cell_values_t gamma);
    gf_t    [CELLS:0] extended;
    logic             swap;
    state_t           next;
    extended = {gf_t'(0), state.delta};
    swap     = state.delta[0] != '0 && state.order >= 0;
    for (int i = 0; i < CELLS; i++) begin
      next.delta[i] = gf_mul(gamma[i], extended[i+1]) ^ gf_mul(delta_zero[i], state.theta[i]);
      next.theta[i] = swap ? extended[i+1] : state.theta[i];
    end
    next.gamma = swap ? state.delta[0] : state.gamma;
    next.order = swap ? -state.order - order_t'(1) : state.order + order_t'(1);
    return next;
  endfunction

  function automatic state_t initial_state(input logic [PARITY-1:0][SYMBOL_W-1:0] values);
    state_t state;
    state.delta = '0;
    for (int i = 0; i < PARITY; i++) begin
      state.delta[i] = values[i];
    end
    state.delta[CELLS-1] = gf_t'(1);
    state.theta = state.delta;
    state.gamma = gf_t'(1);
    state.order = '0;
    return state;
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  typedef gf_t [COPIES-1:0] copies_t;

  state_t       state;
  state_t       loaded;
  state_t       middle;
  state_t       next_state;
  step_t        step;
  logic         running;
  logic         first_swap;
  copies_t      middle_delta_zero;
  copies_t      middle_gamma;
  cell_values_t first_delta_zero;
  cell_values_t first_gamma;
  cell_values_t second_delta_zero;
  cell_values_t second_gamma;

  // The copies must stay apart in synthesis, or the fan-out comes back
  (* keep *)
  copies_t      delta_zero_copy;
  (* keep *)
  copies_t      gamma_copy;
  (* keep *)
  copies_t      delta_one_copy;
  (* keep *)
  copies_t      theta_zero_copy;

  // The load takes the first iteration on the syndromes as they come, where
  // gamma is one, and the result takes the last one. Only the running state
  // then has two multiplies in a row. The state iterates on while idle,
  // because nothing reads it before the next load and a hold would add a
  // select.
  assign running = step != '0 && step != step_t'(STEPS);
  assign loaded = iterate(initial_state(syndrome), {CELLS{syndrome[0]}}, {CELLS{gf_t'(1)}});

  // delta_0 and gamma after the first iteration, once from each copy
  assign first_swap = state.delta[0] != '0 && state.order >= 0;

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      middle_delta_zero[copy] = gf_mul(gamma_copy[copy], delta_one_copy[copy]) ^
          gf_mul(delta_zero_copy[copy], theta_zero_copy[copy]);
      middle_gamma[copy] = first_swap ? delta_zero_copy[copy] : gamma_copy[copy];
    end
  end

  always_comb begin
    for (int i = 0; i < CELLS; i++) begin
      first_delta_zero[i]  = delta_zero_copy[i/CELLS_PER_COPY];
      first_gamma[i]       = gamma_copy[i/CELLS_PER_COPY];
      second_delta_zero[i] = middle_delta_zero[i/CELLS_PER_COPY];
      second_gamma[i]      = middle_gamma[i/CELLS_PER_COPY];
    end
  end

  assign middle     = iterate(state, first_delta_zero, first_gamma);
  assign next_state = iterate(middle, second_delta_zero, second_gamma);

  always_ff @(posedge clk) begin
    if (load) begin
      state           <= loaded;
      delta_zero_copy <= {COPIES{loaded.delta[0]}};
      gamma_copy      <= {COPIES{loaded.gamma}};
      delta_one_copy  <= {COPIES{loaded.delta[1]}};
      theta_zero_copy <= {COPIES{loaded.theta[0]}};
    end else begin
      state           <= next_state;
      delta_zero_copy <= {COPIES{next_state.delta[0]}};
      gamma_copy      <= {COPIES{next_state.gamma}};
      delta_one_copy  <= {COPIES{next_state.delta[1]}};
      theta_zero_copy <= {COPIES{next_state.theta[0]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= '0;
    end else if (load) begin
      step <= step_t'(1);
    end else if (running) begin
      step <= step + step_t'(1);
    end else begin
      step <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      nonzero <= |syndrome;
    end
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  // The result is the last iteration while step is STEPS, and the
  // engine takes new syndromes at that edge.
  logic [ORDER_W-1:0] twice_length;

  assign busy         = running;
  assign done         = step == step_t'(STEPS);
  assign twice_length = ORDER_W'(PARITY) - ORDER_W'(middle.order);
  assign length       = twice_length[LENGTH_W:1];

  always_comb begin
    for (int i = 0; i <= T; i++) begin
      lambda[i] = middle.delta[T+i];
    end
    for (int i = 0; i < T; i++) begin
      omega[i] = middle.delta[i];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (PARITY % ITERATIONS_PER_CLOCK == 0 && KES_LATENCY == STEPS + 1)
    else $error("fr_fec_kes_engine needs KES_LATENCY %0d, not %0d", STEPS + 1, KES_LATENCY);
  end

  a_load_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !running);

  a_done_after_steps :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> ##STEPS done);

  // The register length is whole and at most 2T at the end
  a_length_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> !twice_length[0] && twice_length <= ORDER_W'(2 * PARITY));

  a_step_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({load, step}));

  // The copies stand for delta_0 and gamma while the engine works
  a_copies_equal :
  assert property (@(posedge clk) disable iff (!rst_n)
      running || done |-> delta_zero_copy == {COPIES{state.delta[0]}} &&
      gamma_copy == {COPIES{state.gamma}} && delta_one_copy == {COPIES{state.delta[1]}} &&
      theta_zero_copy == {COPIES{state.theta[0]}});
`endif

endmodule
