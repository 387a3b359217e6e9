// ============================================================================
// fr_fec_kes.sv
// Key equation solver with riBM engines taken in turn
// ============================================================================

module fr_fec_kes
  import fr_fec_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  fr_fec_syndromes_t syndromes,
    output fr_fec_key_t       key
);

  localparam int TURN_W = (KES_ENGINES > 1) ? $clog2(KES_ENGINES) : 1;

  typedef logic [TURN_W-1:0] turn_t;

  // --------------------------------------------------------------------------
  // Engines
  // --------------------------------------------------------------------------
  turn_t                                               turn;
  logic  [KES_ENGINES-1:0]                             load;
  logic  [KES_ENGINES-1:0]                             busy;
  logic  [KES_ENGINES-1:0]                             done;
  logic  [KES_ENGINES-1:0][         T:0][SYMBOL_W-1:0] lambda;
  logic  [KES_ENGINES-1:0][       T-1:0][SYMBOL_W-1:0] omega;
  logic  [KES_ENGINES-1:0][LENGTH_W-1:0]               length;
  logic  [KES_ENGINES-1:0]                             nonzero;

  always_comb begin
    for (int engine = 0; engine < KES_ENGINES; engine++) begin
      load[engine] = syndromes.valid && turn == turn_t'(engine);
    end
  end

  for (genvar engine = 0; engine < KES_ENGINES; engine++) begin : g_engine
    fr_fec_kes_engine u_engine (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (load[engine]),
        .syndrome(syndromes.syndrome),
        .busy    (busy[engine]),
        .done    (done[engine]),
        .lambda  (lambda[engine]),
        .omega   (omega[engine]),
        .length  (length[engine]),
        .nonzero (nonzero[engine])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn <= '0;
    end else if (syndromes.valid) begin
      turn <= (turn == turn_t'(KES_ENGINES - 1)) ? '0 : turn + turn_t'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  fr_fec_key_t result;

  always_comb begin
    result = '0;
    for (int engine = 0; engine < KES_ENGINES; engine++) begin
      if (done[engine]) begin
        result.valid   = 1'b1;
        result.lambda  = lambda[engine];
        result.omega   = omega[engine];
        result.length  = length[engine];
        result.nonzero = nonzero[engine];
      end
    end
  end

  logic                              key_valid;
  logic [         T:0][SYMBOL_W-1:0] key_lambda;
  logic [       T-1:0][SYMBOL_W-1:0] key_omega;
  logic [LENGTH_W-1:0]               key_length;
  logic                              key_nonzero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid <= 1'b0;
    end else begin
      key_valid <= result.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (result.valid) begin
      key_lambda  <= result.lambda;
      key_omega   <= result.omega;
      key_length  <= result.length;
      key_nonzero <= result.nonzero;
    end
  end

  assign key.valid   = key_valid;
  assign key.lambda  = key_lambda;
  assign key.omega   = key_omega;
  assign key.length  = key_length;
  assign key.nonzero = key_nonzero;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The syndrome unit sends at most one set a pair, and the turns rely on it
  a_syndromes_spaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      syndromes.valid |=> !syndromes.valid [* PAIR_WORDS - 1]);

  // Syndromes never reach an engine that is still working
  a_engine_free :
  assert property (@(posedge clk) disable iff (!rst_n) syndromes.valid |-> !busy[turn]);

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(done));

  // Syndromes of the edges before, bit n - 1 standing n edges back, with the
  // turn and the nonzero flag of each edge
  logic  [KES_LATENCY-1:0] syndrome_history;
  turn_t [KES_LATENCY-1:0] turn_history;
  logic  [KES_LATENCY-1:0] nonzero_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syndrome_history <= '0;
    end else begin
      syndrome_history <= {syndrome_history[KES_LATENCY-2:0], syndromes.valid};
    end
  end

  always_ff @(posedge clk) begin
    turn_history    <= {turn_history[KES_LATENCY-2:0], turn};
    nonzero_history <= {nonzero_history[KES_LATENCY-2:0], |syndromes.syndrome};
  end

  // Every key leaves exactly KES_LATENCY edges after its syndromes, and no
  // key leaves without them
  a_key_latency :
  assert property (@(posedge clk) disable iff (!rst_n) syndromes.valid |-> ##KES_LATENCY key.valid);

  a_no_extra_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      key.valid |-> syndrome_history[KES_LATENCY-1]);

  // Keys leave in arrival order, each from the engine that took its set and
  // with the nonzero flag of that set
  a_result_from_its_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
      syndrome_history[KES_LATENCY-2] |-> done == KES_ENGINES'(1) << turn_history[KES_LATENCY-2]);

  a_key_of_its_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      key.valid |-> key.nonzero == nonzero_history[KES_LATENCY-1]);

  a_turn_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(turn) < KES_ENGINES);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({syndromes.valid, key.valid}));
`endif

endmodule
