// ============================================================================
// fr_dfe_resolver.sv
// Two-stage prefix resolver of speculative decision maps
// ============================================================================

module fr_dfe_resolver #(
    parameter int SYMBOLS = fr_pkg::SYMBOLS,
    localparam int STATES = 2 ** $bits(fr_pkg::decision_t),
    localparam int LEVELS = $clog2(SYMBOLS),
    parameter int EARLY_LEVELS = LEVELS / 2
) (
    input  logic                                        clk,
    input  fr_pkg::decision_t [SYMBOLS-1:0][STATES-1:0] in_map,
    input  fr_pkg::decision_t                           in_carry,
    output fr_pkg::decision_t [SYMBOLS-1:0]             out_decision
);

  typedef fr_pkg::decision_t decision_t;
  typedef decision_t [STATES-1:0] state_map_t;
  typedef state_map_t [SYMBOLS-1:0] map_word_t;

  // --------------------------------------------------------------------------
  // Map composition
  // --------------------------------------------------------------------------
  function automatic state_map_t compose(input state_map_t later, input state_map_t earlier);
    for (int state = 0; state < STATES; state++) begin
      compose[state] = later[earlier[state]];
    end
  endfunction

  // Every symbol in the upper half of a block of 2^(level+1) symbols takes on
  // the prefix that ends just below that half.
  function automatic map_word_t sklansky_level(input map_word_t prefix, input int level);
    int source;
    sklansky_level = prefix;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      if (((symbol >> level) & 1) == 1) begin
        source = ((symbol >> level) << level) - 1;
        sklansky_level[symbol] = compose(prefix[symbol], prefix[source]);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stage 1: early levels
  // --------------------------------------------------------------------------
  map_word_t early_prefix;
  map_word_t block_prefix;

  always_comb begin
    early_prefix = in_map;
    for (int level = 0; level < EARLY_LEVELS; level++) begin
      early_prefix = sklansky_level(early_prefix, level);
    end
  end

  always_ff @(posedge clk) begin
    block_prefix <= early_prefix;
  end

  // --------------------------------------------------------------------------
  // Stage 2: late levels and carry select
  // --------------------------------------------------------------------------
  map_word_t word_prefix;

  always_comb begin
    word_prefix = block_prefix;
    for (int level = EARLY_LEVELS; level < LEVELS; level++) begin
      word_prefix = sklansky_level(word_prefix, level);
    end
  end

  always_comb begin
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      out_decision[symbol] = word_prefix[symbol][in_carry];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SYMBOLS >= 1)
    else $error("fr_dfe_resolver needs at least one symbol");
    assert (EARLY_LEVELS >= 0 && EARLY_LEVELS <= LEVELS)
    else $error("fr_dfe_resolver early levels out of range");
  end

  // The registered block prefix of a symbol, applied to the decision just
  // before its block, must give the same decision as the late levels.
  function automatic logic blocks_agree(input map_word_t prefix, input decision_t carry,
                                        input decision_t [SYMBOLS-1:0] decision);
    int        block_start;
    decision_t before_block;
    blocks_agree = 1'b1;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      block_start  = (symbol >> EARLY_LEVELS) << EARLY_LEVELS;
      before_block = (block_start == 0) ? carry : decision[block_start-1];
      if (decision[symbol] != prefix[symbol][before_block]) begin
        blocks_agree = 1'b0;
      end
    end
  endfunction

  // The decisions of the serial recurrence through the maps of the last word
  function automatic decision_t [SYMBOLS-1:0] serial_decisions(input map_word_t maps,
                                                               input decision_t carry);
    decision_t previous;
    previous = carry;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      previous = maps[symbol][previous];
      serial_decisions[symbol] = previous;
    end
  endfunction

  // The maps at the edge before, and the checked conditions
  map_word_t               past_map;
  decision_t [SYMBOLS-1:0] serial_decision;
  logic                    serial_known;
  logic                    prefix_known;
  logic                    prefix_agrees;

  always_ff @(posedge clk) begin
    past_map <= in_map;
  end

  assign serial_decision = serial_decisions(past_map, in_carry);
  assign serial_known    = !$isunknown({past_map, in_carry});
  assign prefix_known    = !$isunknown({block_prefix, in_carry});
  assign prefix_agrees   = blocks_agree(block_prefix, in_carry, out_decision);

  // Checked from the second edge, which compares the first loaded register
  a_matches_serial :
  assert property (@(posedge clk) ##1 !serial_known || out_decision == serial_decision);

  a_blocks_agree :
  assert property (@(posedge clk) !prefix_known || prefix_agrees);
`endif

endmodule
