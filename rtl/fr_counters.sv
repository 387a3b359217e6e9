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
  // The increment is narrow, so only the low bits take a real add. The upper
  // bits are incremented by its carry through a log-depth AND prefix, because
  // synthesis built the whole sum as a ripple chain. The carry out of the top
  // is the overflow flag, so saturation costs one select and no compare.
  localparam int LOW_W = BIT_COUNT_W;
  localparam int UPPER_W = BITS_COUNT_W - LOW_W;

  typedef logic [UPPER_W-1:0] upper_t;

  // Bit i of the result is the AND of bits i down to 0
  function automatic upper_t and_prefix(input upper_t bits);
    upper_t prefix;
    upper_t next;
    prefix = bits;
    for (int distance = 1; distance < UPPER_W; distance *= 2) begin
      next = prefix;
      for (int bit_index = distance; bit_index < UPPER_W; bit_index++) begin
        next[bit_index] = prefix[bit_index] & prefix[bit_index-distance];
      end
      prefix = next;
    end
    return prefix;
  endfunction

  // Saturating add at width, with the bits above width zero
  function automatic bits_count_t add_saturating(input bits_count_t value,
                                                 input increment_t increment, input int width);
    logic        [LOW_W:0] low_sum;
    upper_t                upper;
    upper_t                ones_below;
    upper_t                carry_in;
    bits_count_t           sum;
    logic                  overflow;
    low_sum = {1'b0, value[LOW_W-1:0]} + (LOW_W + 1)'(increment);
    upper   = value[BITS_COUNT_W-1:LOW_W];
    for (int bit_index = width - LOW_W; bit_index < UPPER_W; bit_index++) begin
      upper[bit_index] = 1'b1;
    end
    ones_below = and_prefix(upper);
    carry_in   = {ones_below[UPPER_W-2:0], 1'b1} & {UPPER_W{low_sum[LOW_W]}};
    overflow   = low_sum[LOW_W] & ones_below[width-LOW_W-1];
    sum        = {upper ^ carry_in, low_sum[LOW_W-1:0]};
    for (int bit_index = width; bit_index < BITS_COUNT_W; bit_index++) begin
      sum[bit_index] = 1'b0;
    end
    return overflow ? bits_count_t'((bits_count_t'(1) << width) - 1) : sum;
  endfunction

  function automatic count_t add_count(input count_t value, input increment_t increment);
    return count_t'(add_saturating(bits_count_t'(value), increment, COUNT_W));
  endfunction

  function automatic bits_count_t add_bits(input bits_count_t value, input increment_t increment);
    return add_saturating(value, increment, BITS_COUNT_W);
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

  // Live and snapshot sets, and the values at the edge before
  typedef struct packed {
    count_t      words;
    count_t      ffe_sat;
    count_t      prbs_err;
    bits_count_t prbs_bits;
    count_t      prbs_reseed;
    count_t      slip_forward;
    count_t      slip_backward;
    count_t      dropped;
  } counts_t;

  counts_t     live_counts;
  counts_t     snapshot_counts;
  counts_t     past_live;
  count_t      past_words_inc;
  bits_count_t past_bits_inc;

  assign live_counts = {
    live_words,
    live_ffe_sat,
    live_prbs_err,
    live_prbs_bits,
    live_prbs_reseed,
    live_slip_forward,
    live_slip_backward,
    live_dropped
  };
  assign snapshot_counts = {
    words, ffe_sat, prbs_err, prbs_bits, prbs_reseed, slip_forward, slip_backward, dropped
  };

  always_ff @(posedge clk) begin
    past_live <= live_counts;
    past_words_inc <= COUNT_W'(count_inc.words);
    past_bits_inc <= BITS_COUNT_W'(count_inc.prbs_bits);
  end

  // Live counters never move backwards between clears
  a_words_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> live_words >= past_live.words);

  a_bits_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear |=> live_prbs_bits >= past_live.prbs_bits);

  // Saturation holds at the maximum
  a_words_saturate :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear && live_words == '1 |=> live_words == '1);

  a_bits_saturate :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear && live_prbs_bits == '1 |=> live_prbs_bits == '1);

  // Clear keeps the increment of its own edge
  a_clear_keeps_increment :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |=> live_words == past_words_inc && live_prbs_bits == past_bits_inc);

  // Snapshot copies the values before its edge and holds otherwise
  a_snapshot_copies :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot |=> snapshot_counts == past_live);

  a_snapshot_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !snapshot |=> $stable(snapshot_counts));

  a_counts_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(live_counts));

  // Every counter takes exactly its increment up to its top count, stops
  // there, and restarts from the increment of a clear. The sum is plain and
  // one bit wider than the widest counter.
  counts_t increments;
  counts_t past_increments;
  logic    past_clear;

  assign increments = {
    count_t'(count_inc.words),
    count_t'(count_inc.ffe_sat),
    count_t'(count_inc.prbs_err),
    bits_count_t'(count_inc.prbs_bits),
    count_t'(count_inc.prbs_reseed),
    count_t'(count_inc.slip_forward),
    count_t'(count_inc.slip_backward),
    count_t'(count_inc.dropped)
  };

  always_ff @(posedge clk) begin
    past_increments <= increments;
    past_clear      <= clear;
  end

  function automatic bits_count_t counted(input bits_count_t value, input bits_count_t increment,
                                          input logic restart, input int width);
    logic [BITS_COUNT_W:0] sum;
    logic [BITS_COUNT_W:0] top;
    sum = {1'b0, value} + {1'b0, increment};
    top = ({{BITS_COUNT_W{1'b0}}, 1'b1} << width) - 1'b1;
    if (restart) begin
      counted = increment;
    end else begin
      counted = bits_count_t'((sum > top) ? top : sum);
    end
  endfunction

  function automatic count_t counted_count(input count_t value, input count_t increment,
                                           input logic restart);
    counted_count =
        count_t'(counted(bits_count_t'(value), bits_count_t'(increment), restart, COUNT_W));
  endfunction

  function automatic counts_t counted_set(input counts_t values, input counts_t steps,
                                          input logic restart);
    counted_set.words         = counted_count(values.words, steps.words, restart);
    counted_set.ffe_sat       = counted_count(values.ffe_sat, steps.ffe_sat, restart);
    counted_set.prbs_err      = counted_count(values.prbs_err, steps.prbs_err, restart);
    counted_set.prbs_bits     = counted(values.prbs_bits, steps.prbs_bits, restart, BITS_COUNT_W);
    counted_set.prbs_reseed   = counted_count(values.prbs_reseed, steps.prbs_reseed, restart);
    counted_set.slip_forward  = counted_count(values.slip_forward, steps.slip_forward, restart);
    counted_set.slip_backward = counted_count(values.slip_backward, steps.slip_backward, restart);
    counted_set.dropped       = counted_count(values.dropped, steps.dropped, restart);
  endfunction

  a_counts_exact :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> live_counts == counted_set(
      past_live, past_increments, past_clear
  ));
`endif

endmodule
