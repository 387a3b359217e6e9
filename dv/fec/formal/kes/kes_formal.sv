// ============================================================================
// kes_formal.sv
// Proof harness of the key equation engine turns
// ============================================================================

module kes_formal
  import fr_fec_pkg::*;
(
    input logic                            clk,
    input logic                            reset_request,
    input logic                            arrival,
    input logic [PARITY-1:0][SYMBOL_W-1:0] syndrome
);

  localparam int TURN_W = (KES_ENGINES > 1) ? $clog2(KES_ENGINES) : 1;
  localparam int QUIET_W = $clog2(PAIR_WORDS + 1);
  localparam int KEY_HISTORY = 2 * PAIR_WORDS;

  typedef logic [TURN_W-1:0] turn_t;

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
  // Syndrome sets
  // --------------------------------------------------------------------------
  // quiet counts the edges since the last set, up to PAIR_WORDS. The syndrome
  // unit sends at most one set a pair, so a set follows the one before it by
  // at least PAIR_WORDS edges.
  fr_fec_syndromes_t               syndromes;
  logic              [QUIET_W-1:0] quiet;

  assign syndromes.valid    = arrival;
  assign syndromes.syndrome = syndrome;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet <= QUIET_W'(PAIR_WORDS);
    end else if (arrival) begin
      quiet <= QUIET_W'(1);
    end else if (quiet != QUIET_W'(PAIR_WORDS)) begin
      quiet <= quiet + QUIET_W'(1);
    end
  end

  always_comb begin
    if (rst_n && arrival) begin
      assume (quiet == QUIET_W'(PAIR_WORDS));
    end
  end

  // --------------------------------------------------------------------------
  // Key equation solver
  // --------------------------------------------------------------------------
  fr_fec_key_t key;

  fr_fec_kes u_kes (
      .clk      (clk),
      .rst_n    (rst_n),
      .syndromes(syndromes),
      .key      (key)
  );

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  // Bit n - 1 of each history stands n edges back: whether a set arrived,
  // whether any of its syndromes was nonzero, and the engine whose turn it
  // was. A key is due exactly KES_LATENCY edges after its set, so the
  // histories are the queue of sets in arrival order.
  logic  [KES_LATENCY-1:0] set_history;
  logic  [KES_LATENCY-1:0] nonzero_history;
  turn_t [KES_LATENCY-1:0] engine_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_history <= '0;
    end else begin
      set_history <= {set_history[KES_LATENCY-2:0], arrival};
    end
  end

  always_ff @(posedge clk) begin
    nonzero_history <= {nonzero_history[KES_LATENCY-2:0], |syndrome};
    engine_history  <= {engine_history[KES_LATENCY-2:0], u_kes.turn};
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // A key leaves exactly when one is due, so every set yields exactly one key
  // and no key leaves without a set.
  a_key_when_due :
  assert property (@(posedge clk) !rst_n || key.valid == set_history[KES_LATENCY-1]);

  // The key carries the flag of its own set, which the free syndromes make
  // differ from the flag of any other set in flight
  a_key_of_its_set :
  assert property (@(posedge clk) !rst_n || !key.valid ||
      key.nonzero == nonzero_history[KES_LATENCY-1]);

  // The result is taken from the engine that was loaded with the set
  a_result_from_its_engine :
  assert property (@(posedge clk) !rst_n || !set_history[KES_LATENCY-2] ||
      u_kes.done == KES_ENGINES'(1) << engine_history[KES_LATENCY-2]);

  a_load_when_free :
  assert property (@(posedge clk) !rst_n || (u_kes.load & u_kes.busy) == '0);

  a_turn_in_range :
  assert property (@(posedge clk) !rst_n || int'(u_kes.turn) < KES_ENGINES);

  // --------------------------------------------------------------------------
  // Reach
  // --------------------------------------------------------------------------
  // Sticky flags that are not reset show that the cases the proof covers can
  // be reached within its depth.
  logic [KEY_HISTORY-1:0] key_history;
  logic [KES_ENGINES-1:0] engine_done_seen = '0;
  logic                   zero_key_seen = 1'b0;
  logic                   nonzero_key_seen = 1'b0;
  logic                   busy_before = 1'b0;
  logic                   busy_reset_seen = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_history <= '0;
    end else begin
      key_history <= {key_history[KEY_HISTORY-2:0], key.valid};
    end
  end

  always_ff @(posedge clk) begin
    engine_done_seen <= engine_done_seen | (rst_n ? u_kes.done : '0);
    zero_key_seen    <= zero_key_seen || (rst_n && key.valid && !key.nonzero);
    nonzero_key_seen <= nonzero_key_seen || (rst_n && key.valid && key.nonzero);
    busy_before      <= rst_n && |u_kes.busy;
    busy_reset_seen  <= busy_reset_seen || (busy_before && !rst_n);
  end

  // Three keys at the closest spacing, which reuses the first engine
  c_keys_closest :
  cover property (@(posedge clk) rst_n && key.valid && key_history[PAIR_WORDS-1] &&
      key_history[2*PAIR_WORDS-1]);

  c_every_engine :
  cover property (@(posedge clk) rst_n && &engine_done_seen);

  c_both_flags :
  cover property (@(posedge clk) rst_n && zero_key_seen && nonzero_key_seen);

  c_key_after_busy_reset :
  cover property (@(posedge clk) rst_n && busy_reset_seen && key.valid);

endmodule
