// ============================================================================
// fr_fec_chien.sv
// Chien search, decision and Forney error values
// ============================================================================

module fr_fec_chien
  import fr_fec_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  fr_fec_key_t      key,
    output fr_fec_decision_t decision,
    output fr_fec_errors_t   errors
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // The scan register, the evaluation and the four Forney stages come ahead
  // of the error value delay. The root count leaves two edges after the scan
  // of the last word.
  localparam int VALUE_STAGES = 6;
  localparam int ERROR_DELAY = ERROR_LATENCY - VALUE_STAGES;
  localparam int DECISION_DELAY = DECISION_LATENCY - (PAIR_WORDS + 2);
  localparam int UNIT_COUNT_W = $clog2(UNITS + 1);
  localparam int ROOT_COUNT_W = $clog2(CODE_N + 1);
  localparam logic [WORD_INDEX_W-1:0] LAST_INDEX = WORD_INDEX_W'(PAIR_WORDS - 1);

  // riBM's evaluator carries X^(2T) against the textbook one, so the error
  // value is X^(-2T) omega(X^-1) / lambda_odd(X^-1). The factor is taken into
  // the exponents of omega's scan constants.
  localparam int OMEGA_SHIFT = PARITY;

  typedef logic [ROOT_COUNT_W-1:0] root_count_t;
  typedef logic [UNIT_COUNT_W-1:0] unit_count_t;
  typedef gf_t [T:0] lambda_terms_t;
  typedef gf_t [T-1:0] omega_terms_t;
  typedef gf_t [UNITS-1:0][T:0] lambda_unit_table_t;
  typedef gf_t [UNITS-1:0][T-1:0] omega_unit_table_t;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  // A term of exponent e at symbol k of the codeword is c alpha^(e(k-543)).
  // The scan register holds c alpha^(ek) for the first symbol k of the word,
  // so it loads the key as it comes and steps by UNITS symbols a clock. Unit u
  // of the word multiplies by alpha^(e(u-543)), which keeps every multiply off
  // the path from the key port.
  function automatic lambda_terms_t lambda_constants(input int symbols);
    for (int i = 0; i <= T; i++) begin
      lambda_constants[i] = gf_alpha(i * symbols);
    end
  endfunction

  function automatic omega_terms_t omega_constants(input int symbols);
    for (int i = 0; i < T; i++) begin
      omega_constants[i] = gf_alpha((i + OMEGA_SHIFT) * symbols);
    end
  endfunction

  function automatic lambda_unit_table_t lambda_unit_constants();
    for (int u = 0; u < UNITS; u++) begin
      lambda_unit_constants[u] = lambda_constants(u - (CODE_N - 1));
    end
  endfunction

  function automatic omega_unit_table_t omega_unit_constants();
    for (int u = 0; u < UNITS; u++) begin
      omega_unit_constants[u] = omega_constants(u - (CODE_N - 1));
    end
  endfunction

  localparam lambda_terms_t LAMBDA_STEP = lambda_constants(UNITS);
  localparam lambda_unit_table_t LAMBDA_UNIT = lambda_unit_constants();
  localparam omega_terms_t OMEGA_STEP = omega_constants(UNITS);
  localparam omega_unit_table_t OMEGA_UNIT = omega_unit_constants();

  // a^(2^times), a linear map
  function automatic gf_t square_times(input gf_t a, input int times);
    square_times = '0;
    for (int b = 0; b < SYMBOL_W; b++) begin
      if (a[b]) square_times ^= gf_alpha(b << times);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Scan registers
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [LENGTH_W-1:0] length;
    logic                nonzero;
  } key_info_t;

  lambda_terms_t                    lambda_term;
  omega_terms_t                     omega_term;
  logic                             scan_valid;
  logic          [WORD_INDEX_W-1:0] scan_index;
  key_info_t                        scan_info;

  always_ff @(posedge clk) begin
    if (key.valid) begin
      lambda_term       <= key.lambda;
      omega_term        <= key.omega;
      scan_info.length  <= key.length;
      scan_info.nonzero <= key.nonzero;
    end else if (scan_valid) begin
      for (int i = 0; i <= T; i++) begin
        lambda_term[i] <= gf_mul(lambda_term[i], LAMBDA_STEP[i]);
      end
      for (int i = 0; i < T; i++) begin
        omega_term[i] <= gf_mul(omega_term[i], OMEGA_STEP[i]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid <= 1'b0;
      scan_index <= '0;
    end else if (key.valid) begin
      scan_valid <= 1'b1;
      scan_index <= '0;
    end else if (scan_valid) begin
      scan_valid <= scan_index != LAST_INDEX;
      scan_index <= scan_index + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Evaluation
  // --------------------------------------------------------------------------
  logic      [       UNITS-1:0] root_next;
  symbols_t                     odd_next;
  symbols_t                     omega_next;
  logic      [       UNITS-1:0] eval_root;
  symbols_t                     eval_odd;
  symbols_t                     eval_omega;
  logic                         eval_valid;
  logic      [WORD_INDEX_W-1:0] eval_index;
  key_info_t                    eval_info;

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      gf_t even;
      gf_t odd;
      gf_t value;
      even  = '0;
      odd   = '0;
      value = '0;
      for (int i = 0; i <= T; i += 2) begin
        even ^= gf_mul(lambda_term[i], LAMBDA_UNIT[u][i]);
      end
      for (int i = 1; i <= T; i += 2) begin
        odd ^= gf_mul(lambda_term[i], LAMBDA_UNIT[u][i]);
      end
      for (int i = 0; i < T; i++) begin
        value ^= gf_mul(omega_term[i], OMEGA_UNIT[u][i]);
      end
      root_next[u]  = (even ^ odd) == '0;
      odd_next[u]   = odd;
      omega_next[u] = value;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_valid) begin
      eval_root  <= root_next;
      eval_odd   <= odd_next;
      eval_omega <= omega_next;
      eval_index <= scan_index;
      eval_info  <= scan_info;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_valid <= 1'b0;
    end else begin
      eval_valid <= scan_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Pass 1: root count and decision
  // --------------------------------------------------------------------------
  // Exactly L roots is the whole test. A nonzero lambda has no more roots
  // than its degree, and riBM's lambda never has a degree above L, so the
  // count also proves deg lambda = L. It proves L <= T as well, because lambda
  // keeps T + 1 coefficients. A lambda of degree below L, as in the review
  // case of a single root with L = 2, therefore fails.
  root_count_t      root_count;
  root_count_t      root_total;
  unit_count_t      word_roots;
  fr_fec_decision_t decided;

  always_comb begin
    word_roots = '0;
    for (int u = 0; u < UNITS; u++) begin
      word_roots += unit_count_t'(eval_root[u]);
    end
  end

  assign root_total = (eval_index == '0 ? '0 : root_count) + ROOT_COUNT_W'(word_roots);

  always_ff @(posedge clk) begin
    if (eval_valid) begin
      root_count <= root_total;
    end
  end

  always_comb begin
    decided             = '0;
    decided.valid       = eval_valid && eval_index == LAST_INDEX;
    decided.nonzero     = eval_info.nonzero;
    decided.correctable = root_total == ROOT_COUNT_W'(eval_info.length);
    if (decided.correctable) begin
      decided.symbols = COUNT_SYMBOLS_W'(eval_info.length);
    end
  end

  fr_fec_decision_t decision_stage[DECISION_DELAY+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage <= DECISION_DELAY; stage++) begin
        decision_stage[stage] <= '0;
      end
    end else begin
      decision_stage[0] <= decided;
      for (int stage = 1; stage <= DECISION_DELAY; stage++) begin
        decision_stage[stage] <= decision_stage[stage-1];
      end
    end
  end

  assign decision = decision_stage[DECISION_DELAY];

  // --------------------------------------------------------------------------
  // Pass 2: Forney
  // --------------------------------------------------------------------------
  // The inverse is a^1022 by the chain a^3, a^15, a^255, a^511 and a last
  // squaring. The first stage takes two multiplies and every later stage one,
  // because a^255 and a^511 in one stage missed the clock in synthesis. The
  // last squaring goes with the product with omega. A repeated root has
  // lambda_odd zero, whose inverse is zero.
  localparam int FORNEY_STAGES = 4;
  localparam int SLOTS = FORNEY_STAGES + ERROR_DELAY;

  logic                        slot_valid        [        SLOTS];
  logic     [WORD_INDEX_W-1:0] slot_index        [        SLOTS];
  symbols_t                    first_power_next;
  symbols_t                    second_power_next;
  symbols_t                    third_power_next;
  symbols_t                    value_next;
  logic     [       UNITS-1:0] first_root;
  symbols_t                    first_odd;
  symbols_t                    first_power;
  symbols_t                    first_omega;
  logic     [       UNITS-1:0] second_root;
  symbols_t                    second_odd;
  symbols_t                    second_power;
  symbols_t                    second_omega;
  logic     [       UNITS-1:0] third_root;
  symbols_t                    third_power;
  symbols_t                    third_omega;
  symbols_t                    value_stage       [ERROR_DELAY+1];

  // a^15, then a^255, then a^511, then its square times omega
  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      gf_t cube;
      gf_t inverse;
      cube                 = gf_mul(square_times(eval_odd[u], 1), eval_odd[u]);
      first_power_next[u]  = gf_mul(square_times(cube, 2), cube);
      second_power_next[u] = gf_mul(square_times(first_power[u], 4), first_power[u]);
      third_power_next[u]  = gf_mul(square_times(second_power[u], 1), second_odd[u]);
      inverse              = square_times(third_power[u], 1);
      value_next[u]        = third_root[u] ? gf_mul(third_omega[u], inverse) : '0;
    end
  end

  always_ff @(posedge clk) begin
    first_root     <= eval_root;
    first_odd      <= eval_odd;
    first_power    <= first_power_next;
    first_omega    <= eval_omega;
    second_root    <= first_root;
    second_odd     <= first_odd;
    second_power   <= second_power_next;
    second_omega   <= first_omega;
    third_root     <= second_root;
    third_power    <= third_power_next;
    third_omega    <= second_omega;
    value_stage[0] <= value_next;
    for (int stage = 1; stage <= ERROR_DELAY; stage++) begin
      value_stage[stage] <= value_stage[stage-1];
    end
  end

  // Word slots of the Forney stages and the delay
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_valid[slot] <= 1'b0;
      end
    end else begin
      slot_valid[0] <= eval_valid;
      for (int slot = 1; slot < SLOTS; slot++) begin
        slot_valid[slot] <= slot_valid[slot-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    slot_index[0] <= eval_index;
    for (int slot = 1; slot < SLOTS; slot++) begin
      slot_index[slot] <= slot_index[slot-1];
    end
  end

  assign errors.valid = slot_valid[SLOTS-1];
  assign errors.index = slot_index[SLOTS-1];
  assign errors.value = value_stage[ERROR_DELAY];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (ERROR_DELAY >= 0 && DECISION_DELAY >= 0 && DECISION_LATENCY <= ERROR_LATENCY)
    else
      $error(
          "fr_fec_chien needs DECISION_LATENCY from %0d to ERROR_LATENCY and ERROR_LATENCY %0d or more",
          PAIR_WORDS + 2,
          VALUE_STAGES
      );
  end

  // Keys of the edges before, bit n - 1 standing n edges back
  localparam int HISTORY = ERROR_LATENCY + PAIR_WORDS;

  logic [HISTORY-1:0] key_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_history <= '0;
    end else begin
      key_history <= {key_history[HISTORY-2:0], key.valid};
    end
  end

  // A correctable key has deg lambda = L <= T, carried here beside the scan
  logic scan_degree_match;
  logic eval_degree_match;

  function automatic int lambda_degree(input lambda_terms_t lambda);
    lambda_degree = 0;
    for (int i = 0; i <= T; i++) begin
      if (lambda[i] != '0) lambda_degree = i;
    end
  endfunction

  always_ff @(posedge clk) begin
    if (key.valid) begin
      scan_degree_match <= lambda_degree(key.lambda) == int'(key.length) && int'(key.length) <= T;
    end
    if (scan_valid) begin
      eval_degree_match <= scan_degree_match;
    end
  end

  a_correctable_degree :
  assert property (@(posedge clk) disable iff (!rst_n)
      decided.valid && decided.correctable |-> eval_degree_match);

  // A key arrives only as the scan of the one before ends
  a_no_scan_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      key.valid |-> !scan_valid || scan_index == LAST_INDEX);

  a_decision_latency :
  assert property (@(posedge clk) disable iff (!rst_n) key.valid |-> ##DECISION_LATENCY decision.valid);

  a_no_extra_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision.valid |-> key_history[DECISION_LATENCY-1]);

  // Word w of the error values leaves ERROR_LATENCY + w edges after the key
  for (genvar word = 0; word < PAIR_WORDS; word++) begin : g_error_timing
    a_error_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        key.valid |-> ##(ERROR_LATENCY + word) errors.valid && errors.index == WORD_INDEX_W'(word));
  end

  for (genvar word = 0; word < PAIR_WORDS; word++) begin : g_error_source
    a_no_extra_errors :
    assert property (@(posedge clk) disable iff (!rst_n)
        errors.valid && errors.index == WORD_INDEX_W'(word) |-> key_history[ERROR_LATENCY+word-1]);
  end

  a_decision_known :
  assert property (@(posedge clk) disable iff (!rst_n) decision.valid |-> !$isunknown(
      {decision.correctable, decision.symbols}
  ));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {key.valid, scan_valid, decision.valid, errors.valid}
  ));
`endif

endmodule
