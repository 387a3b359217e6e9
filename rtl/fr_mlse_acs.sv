// ============================================================================
// fr_mlse_acs.sv
// One add-compare-select step of the 4-state trellis
// ============================================================================

module fr_mlse_acs
  import fr_pkg::*;
#(
    parameter int WEIGHT_W = SAMPLE_W + 4,
    parameter int HALF_STATES = MLSE_STATES / 2
) (
`ifndef SYNTHESIS
    // Read by the assertions only
    input  logic                                                   rst_n,
    input  logic                                                   in_checked,
`endif
    input  logic                                                   clk,
    input  logic                                                   in_valid,
    input  logic        [MLSE_STATES-1:0][   METRIC_W-1:0]         in_metric,
    input  logic        [MLSE_STATES-1:0][   WEIGHT_W+1:0]         in_source,
    input  logic        [MLSE_STATES-1:0][HALF_STATES-1:0][SQUARE_W-1:0] in_square,
    input  logic                                                   in_previous_nrz,
    output logic        [MLSE_STATES-1:0][   METRIC_W-1:0]         out_metric,
    output logic        [MLSE_STATES-1:0][            1:0]         out_select
);

  // Kept as one model for every step, or the simulator build grows with the
  // step count
  /* verilator no_inline_module */

  typedef logic [METRIC_W-1:0] metric_t;

  // --------------------------------------------------------------------------
  // Candidates
  // --------------------------------------------------------------------------
  function automatic logic [SQUARE_W-1:0] square_of(
      input logic [MLSE_STATES-1:0][HALF_STATES-1:0][SQUARE_W-1:0] table_in, input int from,
      input int to);
    if (to >= HALF_STATES) begin
      square_of = table_in[from][to-HALF_STATES];
    end else begin
      square_of = table_in[MLSE_STATES-1-from][HALF_STATES-1-to];
    end
  endfunction

  // Written as plain sums on purpose. A carry-save row written out by hand
  // kept synthesis from timing the candidate and compare adders as one tree.
  metric_t candidate[MLSE_STATES][MLSE_STATES];

  always_comb begin
    for (int to = 0; to < MLSE_STATES; to++) begin
      for (int from = 0; from < MLSE_STATES; from++) begin
        candidate[to][from] = in_metric[from] + metric_t'($signed(in_source[from])) +
            metric_t'(square_of(in_square, from, to));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Compare
  // --------------------------------------------------------------------------
  logic [MLSE_STATES-1:0][MLSE_STATES-1:0] win;

  always_comb begin
    for (int to = 0; to < MLSE_STATES; to++) begin
      logic below_10;
      logic below_20;
      logic below_30;
      logic below_21;
      logic below_31;
      logic below_32;
      below_10    = metric_below(candidate[to][1], candidate[to][0]);
      below_20    = metric_below(candidate[to][2], candidate[to][0]);
      below_30    = metric_below(candidate[to][3], candidate[to][0]);
      below_21    = metric_below(candidate[to][2], candidate[to][1]);
      below_31    = metric_below(candidate[to][3], candidate[to][1]);
      below_32    = metric_below(candidate[to][3], candidate[to][2]);

      // NRZ predecessors are states 0 and 3 only
      win[to][0] = !below_30 && (in_previous_nrz || (!below_10 && !below_20));
      win[to][1] = !in_previous_nrz && below_10 && !below_21 && !below_31;
      win[to][2] = !in_previous_nrz && below_20 && below_21 && !below_32;
      win[to][3] = below_30 && (in_previous_nrz || (below_31 && below_32));
    end
  end

  // --------------------------------------------------------------------------
  // Select
  // --------------------------------------------------------------------------
  metric_t [MLSE_STATES-1:0]      metric_next;
  logic    [MLSE_STATES-1:0][1:0] select_next;

  always_comb begin
    for (int to = 0; to < MLSE_STATES; to++) begin
      metric_next[to] = '0;
      for (int from = 0; from < MLSE_STATES; from++) begin
        metric_next[to] |= candidate[to][from] & {METRIC_W{win[to][from]}};
      end
      select_next[to] = {win[to][2] || win[to][3], win[to][1] || win[to][3]};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_metric <= metric_next;
      out_select <= select_next;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic logic selects_in_nrz_set(input logic [MLSE_STATES-1:0][1:0] selects);
    selects_in_nrz_set = 1'b1;
    for (int to = 0; to < MLSE_STATES; to++) begin
      if (selects[to] != 2'd0 && selects[to] != 2'd3) selects_in_nrz_set = 1'b0;
    end
  endfunction

  a_nrz_predecessors :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_previous_nrz |->
      selects_in_nrz_set(select_next));

  // A stored metric carries 8 * l(x) * y of its observation on top of its
  // path metric, so a set inside the spread bound is stored within this span
  localparam int STORED_BOUND = SPREAD_BOUND + 2 * 8 * 3 * 2 ** (SAMPLE_W - 1);

  function automatic logic in_predecessor_set(input int state);
    in_predecessor_set = !in_previous_nrz || state == 0 || state == MLSE_STATES - 1;
  endfunction

  function automatic int stored_apart(input int first, input int second);
    stored_apart = int'($signed(metric_t'(in_metric[first] - in_metric[second])));
  endfunction

  function automatic logic stored_within();
    stored_within = 1'b1;
    for (int first = 0; first < MLSE_STATES; first++) begin
      for (int second = 0; second < MLSE_STATES; second++) begin
        logic pair;
        pair = in_predecessor_set(first) && in_predecessor_set(second);
        if (pair && stored_apart(first, second) > STORED_BOUND) stored_within = 1'b0;
      end
    end
  endfunction

  // Every compare of two candidates gives the order of their true values,
  // which the exact stored difference and the branch terms give
  function automatic logic compares_exact();
    compares_exact = 1'b1;
    for (int to = 0; to < MLSE_STATES; to++) begin
      for (int first = 0; first < MLSE_STATES; first++) begin
        for (int second = 0; second < MLSE_STATES; second++) begin
          int   apart;
          logic pair;
          logic below;
          apart = stored_apart(first, second) + int'($signed(in_source[first])) -
              int'($signed(in_source[second])) + int'(square_of(in_square, first, to)) -
              int'(square_of(in_square, second, to));
          pair = in_predecessor_set(first) && in_predecessor_set(second);
          below = metric_below(candidate[to][first], candidate[to][second]);
          if (pair && below != (apart < 0)) compares_exact = 1'b0;
        end
      end
    end
  endfunction

  // Checked once the step holds a word taken after reset, because the unreset
  // metrics, source terms and squares hold no trellis state before that
  a_compare_exact :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_checked && stored_within()
      |-> compares_exact());
`endif

endmodule
