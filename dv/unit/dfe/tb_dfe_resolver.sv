// ============================================================================
// tb_dfe_resolver.sv
// Resolver bench against the serial recurrence
// ============================================================================

module tb_dfe_resolver #(
    parameter int          SYMBOLS      = 4,
    parameter int unsigned SEED         = 32'h1,
    parameter int          RANDOM_WORDS = 2000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  import fr_pkg::decision_t;

  localparam int STATES = 4;

  typedef decision_t [STATES-1:0] state_map_t;
  typedef state_map_t [SYMBOLS-1:0] map_word_t;
  typedef decision_t [SYMBOLS-1:0] decisions_t;

  map_word_t  in_map;
  decision_t  in_carry;
  decisions_t out_decision;

  fr_dfe_resolver #(
      .SYMBOLS(SYMBOLS)
  ) u_resolver (
      .clk         (clk),
      .in_map      (in_map),
      .in_carry    (in_carry),
      .out_decision(out_decision)
  );

  // --------------------------------------------------------------------------
  // Reference and stimulus helpers
  // --------------------------------------------------------------------------
  function automatic decisions_t serial_decisions(input map_word_t maps, input decision_t carry);
    decision_t previous;
    previous = carry;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      previous = maps[symbol][previous];
      serial_decisions[symbol] = previous;
    end
  endfunction

  int unsigned random_state = SEED;

  function automatic int unsigned next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  function automatic state_map_t map_of(input int unsigned table_bits);
    for (int state = 0; state < STATES; state++) begin
      map_of[state] = decision_t'(table_bits >> (2 * state));
    end
  endfunction

  localparam state_map_t IDENTITY = state_map_t'(8'b11_10_01_00);
  localparam state_map_t ROTATE = state_map_t'(8'b00_11_10_01);
  localparam state_map_t SWAP_LOW = state_map_t'(8'b11_10_00_01);

  // --------------------------------------------------------------------------
  // Word check
  // --------------------------------------------------------------------------
  int words_checked = 0;

  // The maps are driven at the falling edge and registered at the next rising
  // edge, after which every carry is tried against the second stage.
  task automatic check_word(input map_word_t maps, input string name);
    decisions_t expected;
    @(negedge clk);
    in_map = maps;
    @(posedge clk);
    for (int carry = 0; carry < STATES; carry++) begin
      #1;
      in_carry = decision_t'(carry);
      #1;
      expected = serial_decisions(maps, in_carry);
      if (out_decision !== expected) begin
        errors++;
        $error("resolver %0d symbols, %s, carry %0d: got %h, expected %h", SYMBOLS, name, carry,
               out_decision, expected);
      end
    end
    in_carry = decision_t'(next_random());
    words_checked++;
  endtask

  // --------------------------------------------------------------------------
  // Directed and random words
  // --------------------------------------------------------------------------
  initial begin
    map_word_t maps;
    done     = 1'b0;
    errors   = 0;
    in_map   = '0;
    in_carry = '0;

    for (int symbol = 0; symbol < SYMBOLS; symbol++) maps[symbol] = IDENTITY;
    check_word(maps, "identity");

    for (int value = 0; value < STATES; value++) begin
      for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
        maps[symbol] = {STATES{decision_t'(value)}};
      end
      check_word(maps, $sformatf("constant %0d", value));
    end

    for (int position = 0; position < SYMBOLS; position++) begin
      for (int symbol = 0; symbol < SYMBOLS; symbol++) maps[symbol] = IDENTITY;
      maps[position] = {STATES{decision_t'(position + 1)}};
      check_word(maps, $sformatf("one constant at %0d", position));
    end

    for (int symbol = 0; symbol < SYMBOLS; symbol++) maps[symbol] = ROTATE;
    check_word(maps, "rotate");

    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      maps[symbol] = (symbol % 2 == 0) ? SWAP_LOW : ROTATE;
    end
    check_word(maps, "swap and rotate");

    for (int word = 0; word < RANDOM_WORDS; word++) begin
      for (int symbol = 0; symbol < SYMBOLS; symbol++) maps[symbol] = map_of(next_random());
      check_word(maps, $sformatf("random word %0d", word));
    end

    // Permutations only, so no decision collapses the later ones
    for (int word = 0; word < RANDOM_WORDS / 4; word++) begin
      for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
        case (next_random() % 3)
          0: maps[symbol] = ROTATE;
          1: maps[symbol] = SWAP_LOW;
          default: maps[symbol] = IDENTITY;
        endcase
      end
      check_word(maps, $sformatf("permutation word %0d", word));
    end

    @(negedge clk);
    $display("resolver %0d symbols: %0d words, %0d errors", SYMBOLS, words_checked, errors);
    done = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Concurrent form of the proved property
  // --------------------------------------------------------------------------
  logic primed = 1'b0;

  always @(posedge clk) begin
    primed <= 1'b1;
  end

  a_matches_serial :
  assert property (@(posedge clk) primed |-> out_decision == serial_decisions(
      $past(in_map), in_carry
  ))
  else begin
    errors++;
    $error("resolver %0d symbols: concurrent check failed", SYMBOLS);
  end

endmodule
