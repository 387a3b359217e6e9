// ============================================================================
// mlse_acs_formal.sv
// Proof harness of one add-compare-select step
// ============================================================================

module mlse_acs_formal
  import fr_pkg::*;
#(
    parameter  int TARGET      = 0,
    parameter  int OTHER       = 0,
    localparam int HALF_STATES = MLSE_STATES / 2,
    localparam int PRODUCT_W   = SAMPLE_W + 4,
    localparam int TRUE_W      = 18
) (
    input logic                                                     clk,
    input logic    [MLSE_STATES-1:0][     TRUE_W-1:0]               in_true,
    input logic    [MLSE_STATES-1:0][   METRIC_W-1:0]               in_outside,
    input sample_t                                                  in_previous_sample,
    input sample_t                                                  in_sample,
    input logic    [  PRODUCT_W-1:0]                                in_product,
    input logic    [MLSE_STATES-1:0][HALF_STATES-1:0][SQUARE_W-1:0] in_square,
    input logic                                                     in_previous_nrz,
    input logic    [MLSE_STATES-1:0][MLSE_STATES-1:0][  TRUE_W-1:0] in_candidate,
    input logic    [MLSE_STATES-1:0][     TRUE_W-1:0]               in_after
);

  localparam int WEIGHT_W = SAMPLE_W + 4;
  localparam int SOURCE_W = WEIGHT_W + 2;

  // Ranges of p = (a * y) >>> 4 and Q = (3 * u * u) >> 9 over every a and y
  localparam int PRODUCT_LOW = -1016;
  localparam int PRODUCT_HIGH = 1024;
  localparam int SQUARE_HIGH = 3456;

  typedef logic signed [TRUE_W-1:0] true_t;
  typedef logic [METRIC_W-1:0] metric_t;
  typedef true_t [MLSE_STATES-1:0] true_set_t;

  // --------------------------------------------------------------------------
  // Branch terms
  // --------------------------------------------------------------------------
  function automatic true_t level(input int state);
    level = true_t'(2 * state - 3);
  endfunction

  // Q(x', x) = Q(3 - x', 3 - x), so the table holds the targets 2 and 3
  function automatic true_t square(input int from, input int to);
    if (to >= HALF_STATES) begin
      square = true_t'(in_square[from][to-HALF_STATES]);
    end else begin
      square = true_t'(in_square[MLSE_STATES-1-from][HALF_STATES-1-to]);
    end
  endfunction

  function automatic logic in_set(input int state);
    in_set = !in_previous_nrz || state == 0 || state == MLSE_STATES - 1;
  endfunction

  function automatic logic terms_in_range();
    terms_in_range = $signed(in_product) >= PRODUCT_LOW && $signed(in_product) <= PRODUCT_HIGH;
    for (int from = 0; from < MLSE_STATES; from ++) begin
      for (int to = 0; to < HALF_STATES; to++) begin
        if (in_square[from][to] > SQUARE_HIGH) terms_in_range = 1'b0;
      end
    end
  endfunction

  function automatic logic input_within();
    input_within = $signed(in_true[0]) >= -(2 ** METRIC_W) && $signed(in_true[0]) < 2 ** METRIC_W;
    for (int first = 0; first < MLSE_STATES; first++) begin
      for (int second = 0; second < MLSE_STATES; second++) begin
        if (in_set(
                first
            ) && in_set(
                second
            ) && $signed(
                in_true[first]
            ) - $signed(
                in_true[second]
            ) > SPREAD_BOUND) begin
          input_within = 1'b0;
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Step inputs as the block forms them
  // --------------------------------------------------------------------------
  // A state of the set stores its true metric + 8 * l(x) * y of the
  // observation before the step, modulo 2^16, and states outside the set
  // store anything. The source term -l(x') * (8 * y[m-1] + p) takes the
  // observation term off again.
  logic [MLSE_STATES-1:0][METRIC_W-1:0] stored;
  logic [MLSE_STATES-1:0][SOURCE_W-1:0] source;

  always_comb begin
    true_t weight;
    weight = 8 * true_t'(in_previous_sample) + true_t'($signed(in_product));
    for (int from = 0; from < MLSE_STATES; from ++) begin
      source[from] = SOURCE_W'(-level(from) * weight);
      if (in_set(from)) begin
        stored[from] = metric_t'(in_true[from]) +
            metric_t'(8 * level(from) * true_t'(in_previous_sample));
      end else begin
        stored[from] = in_outside[from];
      end
    end
  end

  logic [MLSE_STATES-1:0][METRIC_W-1:0] out_metric;
  logic [MLSE_STATES-1:0][         1:0] out_select;

  fr_mlse_acs u_acs (
      .clk            (clk),
      .in_valid       (1'b1),
      .in_metric      (stored),
      .in_source      (source),
      .in_square      (in_square),
      .in_previous_nrz(in_previous_nrz),
      .out_metric     (out_metric),
      .out_select     (out_select)
  );

  // --------------------------------------------------------------------------
  // Unbounded step
  // --------------------------------------------------------------------------
  // A true candidate is held less the term -8 * l(x) * y that every
  // candidate of target x shares, as the design holds it. The select tasks
  // take the candidates free and tie them to the design by the lemmas.
  true_t candidate[MLSE_STATES][MLSE_STATES];

  always_comb begin
    for (int to = 0; to < MLSE_STATES; to++) begin
      for (int from = 0; from < MLSE_STATES; from ++) begin
`ifdef CUT_CANDIDATES
        candidate[to][from] = true_t'(in_candidate[to][from]);
`else
        candidate[to][from] = true_t'($signed(in_true[from])) + square(from, to) -
            level(from) * true_t'($signed(in_product));
`endif
      end
    end
  end

  // Survivor over the predecessor set, ties to the lowest state, and its
  // candidate
  logic      [MLSE_STATES-1:0][1:0] expected_select;
  true_set_t                        expected_candidate;
  true_set_t                        after;

  always_comb begin
    for (int to = 0; to < MLSE_STATES; to++) begin
      expected_select[to]    = '0;
      expected_candidate[to] = '0;
      for (int from = MLSE_STATES - 1; from >= 0; from --) begin
        logic lowest;
        lowest = in_set(from);
        for (int other = 0; other < MLSE_STATES; other++) begin
          if (in_set(
                  other
              ) && other != from && (other < from ? candidate[to][other] <= candidate[to][from] :
                                     candidate[to][other] < candidate[to][from])) begin
            lowest = 1'b0;
          end
        end
        if (lowest) begin
          expected_select[to]    = 2'(from);
          expected_candidate[to] = candidate[to][from];
        end
      end
`ifdef CUT_AFTER
      after[to] = true_t'(in_after[to]);
`else
      after[to] = expected_candidate[to] - 8 * level(to) * true_t'(in_sample);
`endif
    end
  end

  // --------------------------------------------------------------------------
  // Lemmas
  // --------------------------------------------------------------------------
  function automatic logic candidates_match(input int to);
    candidates_match = 1'b1;
    for (int from = 0; from < MLSE_STATES; from ++) begin
      if (in_set(from) && u_acs.candidate[to][from] != metric_t'(candidate[to][from])) begin
        candidates_match = 1'b0;
      end
    end
  endfunction

  function automatic logic candidates_close(input int to);
    candidates_close = 1'b1;
    for (int first = 0; first < MLSE_STATES; first++) begin
      for (int second = 0; second < MLSE_STATES; second++) begin
        int apart;
        apart = int'(candidate[to][first]) - int'(candidate[to][second]);
        if (in_set(
                first
            ) && in_set(
                second
            ) && (apart >= 2 ** (METRIC_W - 1) || apart <= -(2 ** (METRIC_W - 1)))) begin
          candidates_close = 1'b0;
        end
      end
    end
  endfunction

  // Instance of the compare lemma, which holds for every two close values
  function automatic logic candidates_ordered(input int to);
    candidates_ordered = 1'b1;
    for (int first = 0; first < MLSE_STATES; first++) begin
      for (int second = 0; second < MLSE_STATES; second++) begin
        if (in_set(
                first
            ) && in_set(
                second
            ) && metric_below(
                metric_t'(candidate[to][first]), metric_t'(candidate[to][second])
            ) != (candidate[to][first] < candidate[to][second])) begin
          candidates_ordered = 1'b0;
        end
      end
    end
  endfunction

  // Every output state counts, because the next step may take either set
  function automatic logic after_within(input int first, input int second);
    after_within = int'(after[first]) - int'(after[second]) <= SPREAD_BOUND;
  endfunction

  function automatic logic after_set_within();
    after_set_within = 1'b1;
    for (int first = 0; first < MLSE_STATES; first++) begin
      for (int second = 0; second < MLSE_STATES; second++) begin
        if (!after_within(first, second)) after_set_within = 1'b0;
      end
    end
  endfunction

  function automatic logic after_ordered();
    after_ordered = 1'b1;
    for (int first = 0; first < MLSE_STATES; first++) begin
      for (int second = 0; second < MLSE_STATES; second++) begin
        if (metric_below(
                metric_t'(after[first]), metric_t'(after[second])
            ) != (after[first] < after[second])) begin
          after_ordered = 1'b0;
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Assumptions and checks
  // --------------------------------------------------------------------------
  always_comb begin
    m_input_within : assume (input_within());
  end

  always_comb begin
    m_terms_in_range : assume (terms_in_range());
  end

`ifdef PROOF_IDENTITY
  always_comb begin
    a_identity : assert (candidates_match(TARGET));
  end
`endif

`ifdef PROOF_DISTANCE
  always_comb begin
    a_distance : assert (candidates_close(TARGET));
  end
`endif

`ifdef PROOF_SELECT
  always_comb begin
    m_identity : assume (candidates_match(TARGET));
  end

  always_comb begin
    m_ordered : assume (candidates_ordered(TARGET));
  end

  always_comb begin
    a_select : assert (u_acs.select_next[TARGET] == expected_select[TARGET]);
  end

  always_comb begin
    a_metric : assert (u_acs.metric_next[TARGET] == metric_t'(expected_candidate[TARGET]));
  end
`endif

`ifdef PROOF_BOUND
  always_comb begin
    a_bound : assert (after_within(TARGET, OTHER));
  end
`endif

`ifdef PROOF_ORDER
  always_comb begin
    m_within : assume (after_set_within());
  end

  always_comb begin
    a_order : assert (after_ordered());
  end
`endif

`ifdef COVER
  // Every survivor of every target, a compare and a stored metric across the
  // wrap, and the largest output spread
  for (genvar to = 0; to < MLSE_STATES; to++) begin : g_cover
    for (genvar from = 0; from < MLSE_STATES; from ++) begin : g_from
      always_comb begin
        c_select :
        cover (u_acs.select_next[to] == 2'(from) &&
                      u_acs.metric_next[to] == metric_t'(expected_candidate[to]));
      end
    end

    always_comb begin
      c_wrap :
      cover (!in_previous_nrz && candidate[to][0] < candidate[to][3] &&
                    u_acs.candidate[to][0] > u_acs.candidate[to][3]);
    end
  end

  always_comb begin
    c_stored_wrap :
    cover (!in_previous_nrz && $signed(in_true[0]) < $signed(in_true[1]) && stored[0] > stored[1]);
  end

  always_comb begin
    c_spread : cover (after[3] - after[0] > 9000);
  end
`endif

endmodule
