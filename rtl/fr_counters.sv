// ============================================================================
// fr_counters.sv
// Saturating monitor counters with snapshot and clear
// ============================================================================

module fr_counters
  import fr_pkg::*;
#(
    parameter int COUNT_W = 32,
    parameter int BITS_COUNT_W = 48
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  fr_count_inc_t                    count_inc,
    input  logic                             snapshot,
    input  logic                             clear,
    output logic          [     COUNT_W-1:0] words,
    output logic          [     COUNT_W-1:0] ffe_sat,
    output logic          [     COUNT_W-1:0] prbs_err,
    output logic          [BITS_COUNT_W-1:0] prbs_bits,
    output logic          [     COUNT_W-1:0] prbs_reseed,
    output logic          [     COUNT_W-1:0] slip_forward,
    output logic          [     COUNT_W-1:0] slip_backward,
    output logic          [     COUNT_W-1:0] dropped
);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BITS_COUNT_W-1:0] bits_count_t;
  typedef logic [BIT_COUNT_W-1:0] increment_t;

  // --------------------------------------------------------------------------
  // Saturating adds
  // --------------------------------------------------------------------------
  // The sums are built as a parallel prefix, because synthesis made a ripple
  // carry chain of the 48-bit count that missed the clock. The carry out of
  // the add is the overflow flag, so saturation costs one select after the
  // adder and no compare.
  localparam int SUM_W = BITS_COUNT_W + 1;

  typedef logic [SUM_W-1:0] sum_t;

  function automatic sum_t prefix_sum(input sum_t first, input sum_t second);
    sum_t half_sum;
    sum_t generate_bits;
    sum_t propagate_bits;
    half_sum       = first ^ second;
    generate_bits  = first & second;
    propagate_bits = half_sum;
    for (int distance = 1; distance < SUM_W; distance *= 2) begin
      sum_t generate_next;
      sum_t propagate_next;
      generate_next  = generate_bits;
      propagate_next = propagate_bits;
      for (int bit_index = distance; bit_index < SUM_W; bit_index++) begin
        generate_next[bit_index] = generate_bits[bit_index] |
            (propagate_bits[bit_index] & generate_bits[bit_index-distance]);
        propagate_next[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-distance];
      end
      generate_bits  = generate_next;
      propagate_bits = propagate_next;
    end
    prefix_sum = half_sum ^ (generate_bits << 1);
  endfunction

  function automatic count_t add_count(input count_t value, input increment_t increment);
    sum_t sum;
    sum = prefix_sum(SUM_W'(value), SUM_W'(increment));
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  function automatic bits_count_t add_bits(input bits_count_t value, input increment_t increment);
    sum_t sum;
    sum = prefix_sum(SUM_W'(value), SUM_W'(increment));
    return sum[BITS_COUNT_W] ? '1 : sum[BITS_COUNT_W-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Live counters
  // --------------------------------------------------------------------------
  count_t      live_words;
  count_t      live_ffe_sat;
  count_t      live_prbs_err;
  bits_count_t live_prbs_bits;
  count_t      live_prbs_reseed;
  count_t      live_slip_forward;
  count_t      live_slip_backward;
  count_t      live_dropped;

  count_t      next_words;
  count_t      next_ffe_sat;
  count_t      next_prbs_err;
  bits_count_t next_prbs_bits;
  count_t      next_prbs_reseed;
  count_t      next_slip_forward;
  count_t      next_slip_backward;
  count_t      next_dropped;

  // A clear restarts each counter from the increment of the same edge, so
  // that count is kept.
  always_comb begin
    if (clear) begin
      next_words         = COUNT_W'(count_inc.words);
      next_ffe_sat       = COUNT_W'(count_inc.ffe_sat);
      next_prbs_err      = COUNT_W'(count_inc.prbs_err);
      next_prbs_bits     = BITS_COUNT_W'(count_inc.prbs_bits);
      next_prbs_reseed   = COUNT_W'(count_inc.prbs_reseed);
      next_slip_forward  = COUNT_W'(count_inc.slip_forward);
      next_slip_backward = COUNT_W'(count_inc.slip_backward);
      next_dropped       = COUNT_W'(count_inc.dropped);
    end else begin
      next_words         = add_count(live_words, increment_t'(count_inc.words));
      next_ffe_sat       = add_count(live_ffe_sat, count_inc.ffe_sat);
      next_prbs_err      = add_count(live_prbs_err, count_inc.prbs_err);
      next_prbs_bits     = add_bits(live_prbs_bits, count_inc.prbs_bits);
      next_prbs_reseed   = add_count(live_prbs_reseed, increment_t'(count_inc.prbs_reseed));
      next_slip_forward  = add_count(live_slip_forward, increment_t'(count_inc.slip_forward));
      next_slip_backward = add_count(live_slip_backward, increment_t'(count_inc.slip_backward));
      next_dropped       = add_count(live_dropped, increment_t'(count_inc.dropped));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_words         <= '0;
      live_ffe_sat       <= '0;
      live_prbs_err      <= '0;
      live_prbs_bits     <= '0;
      live_prbs_reseed   <= '0;
      live_slip_forward  <= '0;
      live_slip_backward <= '0;
      live_dropped       <= '0;
    end else begin
      live_words         <= next_words;
      live_ffe_sat       <= next_ffe_sat;
      live_prbs_err      <= next_prbs_err;
      live_prbs_bits     <= next_prbs_bits;
      live_prbs_reseed   <= next_prbs_reseed;
      live_slip_forward  <= next_slip_forward;
      live_slip_backward <= next_slip_backward;
      live_dropped       <= next_dropped;
    end
  end

  // --------------------------------------------------------------------------
  // Snapshot
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words         <= '0;
      ffe_sat       <= '0;
      prbs_err      <= '0;
      prbs_bits     <= '0;
      prbs_reseed   <= '0;
      slip_forward  <= '0;
      slip_backward <= '0;
      dropped       <= '0;
    end else if (snapshot) begin
      words         <= live_words;
      ffe_sat       <= live_ffe_sat;
      prbs_err      <= live_prbs_err;
      prbs_bits     <= live_prbs_bits;
      prbs_reseed   <= live_prbs_reseed;
      slip_forward  <= live_slip_forward;
      slip_backward <= live_slip_backward;
      dropped       <= live_dropped;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (BITS_COUNT_W >= COUNT_W && COUNT_W > BIT_COUNT_W)
    else $error("fr_counters needs BITS_COUNT_W >= COUNT_W > BIT_COUNT_W");
  end

  // Live counters never move backwards between clears
  a_words_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> live_words >= $past(live_words));

  a_bits_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> live_prbs_bits >= $past(
      live_prbs_bits
  ));

  // Saturation holds at the maximum
  a_words_saturate :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && live_words == '1 |=> live_words
      == '1);

  a_bits_saturate :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && live_prbs_bits == '1 |=>
      live_prbs_bits == '1);

  // Clear keeps the increment of its own edge
  a_clear_keeps_increment :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> live_prbs_bits == BITS_COUNT_W'(
      $past(
      count_inc.prbs_bits
  )) && live_words == COUNT_W'($past(
      count_inc.words
  )));

  // Snapshot copies the values before its edge and holds otherwise
  a_snapshot_copies :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot |=> words == $past(
      live_words
  ) && ffe_sat == $past(
      live_ffe_sat
  ) && prbs_err == $past(
      live_prbs_err
  ) && prbs_bits == $past(
      live_prbs_bits
  ) && prbs_reseed == $past(
      live_prbs_reseed
  ) && slip_forward == $past(
      live_slip_forward
  ) && slip_backward == $past(
      live_slip_backward
  ) && dropped == $past(
      live_dropped
  ));

  a_snapshot_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !snapshot |=> $stable(
      {words, ffe_sat, prbs_err, prbs_bits, prbs_reseed, slip_forward, slip_backward, dropped}
  ));

  a_counts_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        live_words,
        live_ffe_sat,
        live_prbs_err,
        live_prbs_bits,
        live_prbs_reseed,
        live_slip_forward,
        live_slip_backward,
        live_dropped
      }
  ));
`endif

endmodule
