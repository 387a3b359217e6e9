// ============================================================================
// fr_cal_correlate.sv
// Neighbour sign agreements and block counts
// ============================================================================

module fr_cal_correlate
  import fr_cal_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  sign_word_t sign_word,
    input  logic       sign_carry,
    input  logic       take,
    input  logic       first,
    output count_set_t count
);

  // The sign word is two edges behind its capture, so take and first wait
  // three edges to meet its pair counts.
  localparam int TAKE_DELAY = 3;

  typedef logic [GROUP_SAMPLES-1:0] position_bits_t;

  // --------------------------------------------------------------------------
  // Block flags
  // --------------------------------------------------------------------------
  logic [TAKE_DELAY-1:0] take_delayed;
  logic [TAKE_DELAY-1:0] first_delayed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_delayed  <= '0;
      first_delayed <= '0;
    end else begin
      take_delayed  <= {take_delayed[TAKE_DELAY-2:0], take};
      first_delayed <= {first_delayed[TAKE_DELAY-2:0], first};
    end
  end

  // --------------------------------------------------------------------------
  // Agreements by time position
  // --------------------------------------------------------------------------
  // Slot s pairs with slot s-1 and counts at position (s-1) mod GROUPS, so
  // slot 0 pairs with the carried bit and counts at GROUPS-1.
  sign_word_t                  agree;
  position_bits_t [GROUPS-1:0] position_agree;
  pairs_set_t                  pair_count_next;

  always_comb begin
    agree[0] = sign_carry ~^ sign_word[0];
    for (int slot = 1; slot < SYMBOLS; slot++) begin
      agree[slot] = sign_word[slot-1] ~^ sign_word[slot];
    end

    for (int position = 0; position < GROUPS; position++) begin
      int later;
      later = (position == GROUPS - 1) ? 0 : position + 1;
      for (int index = 0; index < GROUP_SAMPLES; index++) begin
        position_agree[position][index] = agree[GROUPS*index+later];
      end
      pair_count_next[position] = count_ones(position_agree[position]);
    end
  end

  pairs_set_t pair_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_count <= '0;
    end else begin
      pair_count <= pair_count_next;
    end
  end

  // --------------------------------------------------------------------------
  // Block accumulators
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (take_delayed[TAKE_DELAY-1]) begin
      for (int position = 0; position < GROUPS; position++) begin
        count[position] <= (first_delayed[TAKE_DELAY-1] ? count_t'(0) : count[position]) +
            count_t'(pair_count[position]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (TAKE_DELAY + 1 == COUNT_LATENCY && (1 << GROUP_SAMPLES_LOG2) == GROUP_SAMPLES &&
        GROUP_SAMPLES >= 2)
    else $error("fr_cal_correlate needs a power-of-two group size and its count latency");
  end

  // Agreements of one word at one position, counted slot by slot from the
  // definition
  function automatic int reference_pairs(input sign_word_t bits, input logic carry,
                                         input int position);
    int total;
    total = 0;
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      logic earlier;
      earlier = (slot == 0) ? carry : bits[slot-1];
      if ((slot + GROUPS - 1) % GROUPS == position) begin
        total += int'(earlier == bits[slot]);
      end
    end
    return total;
  endfunction

  // Values at the edge before
  sign_word_t past_sign_word;
  logic       past_sign_carry;
  count_set_t past_count;
  pairs_set_t past_pair_count;
  logic       past_take;
  logic       past_first;
  logic       past_running;

  // The checks against the edge before hold from the second edge out of reset
  always_ff @(posedge clk) begin
    past_running    <= rst_n;
    past_sign_word  <= sign_word;
    past_sign_carry <= sign_carry;
    past_count      <= count;
    past_pair_count <= pair_count;
    past_take       <= take_delayed[TAKE_DELAY-1];
    past_first      <= first_delayed[TAKE_DELAY-1];
  end

  pairs_set_t expected_pairs;
  count_set_t expected_count;

  always_comb begin
    for (int position = 0; position < GROUPS; position++) begin
      expected_pairs[position] =
          pairs_t'(reference_pairs(past_sign_word, past_sign_carry, position));
      if (!past_take) begin
        expected_count[position] = past_count[position];
      end else if (past_first) begin
        expected_count[position] = count_t'(past_pair_count[position]);
      end else begin
        expected_count[position] = past_count[position] + count_t'(past_pair_count[position]);
      end
    end
  end

  a_first_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) first |-> take);

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({take, first}));

  a_counts_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(count));

  a_pairs_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_running |-> pair_count == expected_pairs);

  a_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) past_running |-> count == expected_count);

  // A block never holds more pairs than the count can carry
  a_count_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_running && past_take && !past_first |-> count >= past_count);
`endif

endmodule
