// ============================================================================
// dfe_resolver_formal.sv
// Proof harness of the resolver against the serial recurrence
// ============================================================================

module dfe_resolver_formal #(
    parameter  int SYMBOLS      = 4,
    localparam int STATES       = 2 ** $bits(fr_pkg::decision_t),
    parameter  int EARLY_LEVELS = $clog2(SYMBOLS) / 2
) (
    input logic                                        clk,
    input fr_pkg::decision_t [SYMBOLS-1:0][STATES-1:0] in_map,
    input fr_pkg::decision_t                           in_carry
);

  typedef fr_pkg::decision_t decision_t;
  typedef decision_t [SYMBOLS-1:0][STATES-1:0] map_word_t;
  typedef decision_t [SYMBOLS-1:0] decisions_t;

  decisions_t out_decision;

  fr_dfe_resolver #(
      .SYMBOLS     (SYMBOLS),
      .EARLY_LEVELS(EARLY_LEVELS)
  ) u_resolver (
      .clk         (clk),
      .in_map      (in_map),
      .in_carry    (in_carry),
      .out_decision(out_decision)
  );

  function automatic decisions_t serial_decisions(input map_word_t maps, input decision_t carry);
    decision_t previous;
    previous = carry;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      previous = maps[symbol][previous];
      serial_decisions[symbol] = previous;
    end
  endfunction

  // The harness's own start flag, so the first step checks no unloaded register
  logic primed = 1'b0;

  always_ff @(posedge clk) begin
    primed <= 1'b1;
  end

  a_matches_serial :
  assert property (@(posedge clk) !primed || out_decision == serial_decisions(
      $past(in_map), in_carry
  ));

endmodule
