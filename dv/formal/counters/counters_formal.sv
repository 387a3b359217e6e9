// ============================================================================
// counters_formal.sv
// Proof harness of the monitor counters and snapshot
// ============================================================================

module counters_formal
  import fr_pkg::*;
#(
    parameter int COUNT_W = 32,
    parameter int BITS_COUNT_W = 48
) (
    input logic          clk,
    input logic          reset_request,
    input fr_count_inc_t count_inc,
    input logic          snapshot,
    input logic          clear
);

  localparam int COUNTERS = 8;
  localparam int BITS_INDEX = 4;
  localparam int WIDE_W = BITS_COUNT_W + 1;

  typedef logic [BITS_COUNT_W-1:0] count_t;
  typedef count_t [COUNTERS-1:0] count_set_t;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // The harness's own start flag holds the first step in reset. A reset can
  // come again at any later step.
  logic initialized = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  assign rst_n = initialized && !reset_request;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  logic [     COUNT_W-1:0] words;
  logic [     COUNT_W-1:0] ffe_sat;
  logic [     COUNT_W-1:0] prbs_err;
  logic [BITS_COUNT_W-1:0] prbs_bits;
  logic [     COUNT_W-1:0] prbs_reseed;
  logic [     COUNT_W-1:0] slip_forward;
  logic [     COUNT_W-1:0] slip_backward;
  logic [     COUNT_W-1:0] dropped;

  fr_counters #(
      .COUNT_W     (COUNT_W),
      .BITS_COUNT_W(BITS_COUNT_W)
  ) u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .count_inc    (count_inc),
      .snapshot     (snapshot),
      .clear        (clear),
      .words        (words),
      .ffe_sat      (ffe_sat),
      .prbs_err     (prbs_err),
      .prbs_bits    (prbs_bits),
      .prbs_reseed  (prbs_reseed),
      .slip_forward (slip_forward),
      .slip_backward(slip_backward),
      .dropped      (dropped)
  );

  // --------------------------------------------------------------------------
  // Reference counts
  // --------------------------------------------------------------------------
  // The sets hold the counters in the order of the specification, from
  // words at index 7 down to dropped clocks at index 0.
  //
  // Each reference counts its events since the last reset or clear as a plain
  // sum and stops at the top count of its width. A clear starts from the
  // events of its own edge.
  count_set_t events;
  count_set_t live;
  count_set_t taken;
  count_set_t expected;
  count_set_t expected_snapshot;

  assign events = {
    count_t'(count_inc.words),
    count_t'(count_inc.ffe_sat),
    count_t'(count_inc.prbs_err),
    count_t'(count_inc.prbs_bits),
    count_t'(count_inc.prbs_reseed),
    count_t'(count_inc.slip_forward),
    count_t'(count_inc.slip_backward),
    count_t'(count_inc.dropped)
  };

  assign live = {
    count_t'(u_counters.live_words),
    count_t'(u_counters.live_ffe_sat),
    count_t'(u_counters.live_prbs_err),
    count_t'(u_counters.live_prbs_bits),
    count_t'(u_counters.live_prbs_reseed),
    count_t'(u_counters.live_slip_forward),
    count_t'(u_counters.live_slip_backward),
    count_t'(u_counters.live_dropped)
  };

  assign taken = {
    count_t'(words),
    count_t'(ffe_sat),
    count_t'(prbs_err),
    count_t'(prbs_bits),
    count_t'(prbs_reseed),
    count_t'(slip_forward),
    count_t'(slip_backward),
    count_t'(dropped)
  };

  function automatic int width_of(input int counter);
    width_of = (counter == BITS_INDEX) ? BITS_COUNT_W : COUNT_W;
  endfunction

  function automatic count_t top_of(input int counter);
    top_of = count_t'((WIDE_W'(1) << width_of(counter)) - 1'b1);
  endfunction

  function automatic count_t counted(input count_t count, input count_t increment,
                                     input int counter);
    logic [WIDE_W-1:0] sum;
    sum = WIDE_W'(count) + WIDE_W'(increment);
    counted = (sum > WIDE_W'(top_of(counter))) ? top_of(counter) : count_t'(sum);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected          <= '0;
      expected_snapshot <= '0;
    end else begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        expected[counter] <= clear ? events[counter] :
            counted(expected[counter], events[counter], counter);
      end
      if (snapshot) begin
        expected_snapshot <= expected;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // A snapshot register holds the reference of every counter as it stood
  // before one snapshot edge, so the readable set is atomic.
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    a_live :
    assert property (@(posedge clk) !rst_n || live[counter] == expected[counter]);

    a_snapshot :
    assert property (@(posedge clk) !rst_n || taken[counter] == expected_snapshot[counter]);

    // Reference range, so that the induction starts from a count of the width
    a_expected_width :
    assert property (@(posedge clk) !rst_n || (expected[counter] <= top_of(
        counter
    ) && expected_snapshot[counter] <= top_of(
        counter
    )));
  end

  // --------------------------------------------------------------------------
  // Reach
  // --------------------------------------------------------------------------
  // Meant for narrow counters. Every counter reaches its top count and holds
  // it under further events, a snapshot takes a saturated count, and a clear
  // restarts a saturated counter.
  logic [COUNTERS-1:0] top_reached;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_reached <= '0;
    end else begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        if (clear) begin
          top_reached[counter] <= 1'b0;
        end else if (live[counter] == top_of(counter)) begin
          top_reached[counter] <= 1'b1;
        end
      end
    end
  end

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_reach
    c_top_held :
    cover property (@(posedge clk) rst_n && top_reached[counter] && events[counter] != '0 &&
        live[counter] == top_of(
        counter
    ));

    c_top_taken :
    cover property (@(posedge clk) rst_n && taken[counter] == top_of(counter));

    c_top_cleared :
    cover property (@(posedge clk) rst_n && clear && events[counter] != '0 &&
        live[counter] == top_of(
        counter
    ));
  end

endmodule
