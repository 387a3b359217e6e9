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
  // The discrepancy array runs from 0 to 3T. Each clock after the load takes
  // two of the 2T iterations, and the last two go straight to the result.
  localparam int CELLS = 3 * T + 1;
  localparam int ITERATIONS_PER_CLOCK = 2;
  localparam int STEPS = PARITY / ITERATIONS_PER_CLOCK;
  localparam int STEP_W = $clog2(STEPS + 1);
  localparam int ORDER_W = $clog2(PARITY + 1) + 1;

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
  // register length.
  function automatic state_t iterate(input state_t state);
    gf_t    [CELLS:0] extended;
    logic             swap;
    state_t           next;
    extended = {gf_t'(0), state.delta};
    swap     = state.delta[0] != '0 && state.order >= 0;
    for (int i = 0; i < CELLS; i++) begin
      next.delta[i] = gf_mul(state.gamma, extended[i+1]) ^ gf_mul(state.delta[0], state.theta[i]);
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
  state_t state;
  state_t next_state;
  step_t  step;
  logic   running;

  // The load takes the syndromes as they come and iterates only from the
  // next clock, because its select would otherwise sit ahead of the two
  // multiplies on the longest path.
  assign running    = step != '0 && step != step_t'(STEPS);
  assign next_state = iterate(iterate(state));

  always_ff @(posedge clk) begin
    if (load) begin
      state <= initial_state(syndrome);
    end else if (running) begin
      state <= next_state;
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
  // The result is the last two iterations while step is STEPS, and the
  // engine takes new syndromes at that edge.
  logic [ORDER_W-1:0] twice_length;

  assign busy         = running;
  assign done         = step == step_t'(STEPS);
  assign twice_length = ORDER_W'(PARITY) - ORDER_W'(next_state.order);
  assign length       = twice_length[LENGTH_W:1];

  always_comb begin
    for (int i = 0; i <= T; i++) begin
      lambda[i] = next_state.delta[T+i];
    end
    for (int i = 0; i < T; i++) begin
      omega[i] = next_state.delta[i];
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
`endif

endmodule
