// ============================================================================
// fr_fec_syndrome.sv
// Syndromes of one codeword by Horner's rule
// ============================================================================

module fr_fec_syndrome
  import fr_fec_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              valid,
    input  logic              start,
    input  logic              last,
    input  logic              discard,
    input  symbols_t          symbols,
    output fr_fec_syndromes_t syndromes
);

  typedef logic [PARITY-1:0][SYMBOL_W-1:0] syndrome_set_t;
  typedef gf_t [PARITY-1:0][UNITS-1:0] unit_table_t;
  typedef gf_t [PARITY-1:0] step_table_t;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  // Unit u of a word is the coefficient of x^(UNITS-1-u) within the word, and
  // every word moves the sum up by x^UNITS.
  function automatic unit_table_t unit_weights();
    for (int j = 0; j < PARITY; j++) begin
      for (int u = 0; u < UNITS; u++) begin
        unit_weights[j][u] = gf_alpha(j * (UNITS - 1 - u));
      end
    end
  endfunction

  function automatic step_table_t word_steps();
    for (int j = 0; j < PARITY; j++) begin
      word_steps[j] = gf_alpha(j * UNITS);
    end
  endfunction

  localparam unit_table_t UNIT_WEIGHT = unit_weights();
  localparam step_table_t WORD_STEP = word_steps();

  // --------------------------------------------------------------------------
  // Stage 1: word sums
  // --------------------------------------------------------------------------
  syndrome_set_t word_sum_next;
  syndrome_set_t word_sum;
  logic          word_valid;
  logic          word_start;
  logic          word_last;
  logic          word_discard;

  always_comb begin
    for (int j = 0; j < PARITY; j++) begin
      word_sum_next[j] = '0;
      for (int u = 0; u < UNITS; u++) begin
        word_sum_next[j] ^= gf_mul(symbols[u], UNIT_WEIGHT[j][u]);
      end
    end
  end

  // The word sum is read only under word_valid, so it loads every clock and
  // keeps the select off the sum tree.
  always_ff @(posedge clk) begin
    word_sum <= word_sum_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid   <= 1'b0;
      word_start   <= 1'b0;
      word_last    <= 1'b0;
      word_discard <= 1'b0;
    end else begin
      word_valid   <= valid;
      word_start   <= valid && start;
      word_last    <= valid && last;
      word_discard <= discard;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: accumulation
  // --------------------------------------------------------------------------
  // A discard arrives in a clock without a word and drops the pair in
  // progress, so that no word is added to it before the next start.
  logic          active;
  logic          take;
  logic          finish;
  syndrome_set_t shifted;
  syndrome_set_t sum;

  assign take   = word_valid && (word_start || active);
  assign finish = take && word_last;

  always_comb begin
    for (int j = 0; j < PARITY; j++) begin
      shifted[j] = word_start ? '0 : gf_mul(sum[j], WORD_STEP[j]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (take) begin
      active <= !word_last;
    end else if (word_discard) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      for (int j = 0; j < PARITY; j++) begin
        sum[j] <= shifted[j] ^ word_sum[j];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  logic finished;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finished <= 1'b0;
    end else begin
      finished <= finish;
    end
  end

  assign syndromes.valid    = finished;
  assign syndromes.syndrome = sum;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Words of the pair in progress, counted at the input
  int unsigned words_in;
  logic        open_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_in <= 0;
      open_in  <= 1'b0;
    end else if (valid && start) begin
      words_in <= 1;
      open_in  <= !last;
    end else if (valid && open_in) begin
      words_in <= words_in + 1;
      open_in  <= !last;
    end else if (discard) begin
      words_in <= 0;
      open_in  <= 1'b0;
    end
  end

  a_discard_alone :
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> !valid);

  // A pair starts only after the last one ended or was discarded, and ends
  // with its word PAIR_WORDS - 1
  a_start_outside_pair :
  assert property (@(posedge clk) disable iff (!rst_n) valid && start |-> !open_in);

  a_word_inside_pair :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !start |-> open_in);

  a_last_at_pair_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && last |-> (start ? 1 : words_in + 1) == PAIR_WORDS);

  // The syndromes of a pair leave SYNDROME_LATENCY edges after its last word
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && last && (start || open_in) |-> ##SYNDROME_LATENCY syndromes.valid);

  a_no_extra_output :
  assert property (@(posedge clk) disable iff (!rst_n) syndromes.valid |-> $past(
      valid && last, SYNDROME_LATENCY
  ));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({valid, discard, active}));

  initial begin
    assert (SYNDROME_LATENCY == 2)
    else $error("fr_fec_syndrome has two stages, SYNDROME_LATENCY is %0d", SYNDROME_LATENCY);
  end
`endif

endmodule
