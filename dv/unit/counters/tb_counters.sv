// ============================================================================
// tb_counters.sv
// Narrow saturating counters against a reference
// ============================================================================

`timescale 1ns / 1ps

module tb_counters;
  import fr_pkg::*;

  // Widths just above the increment, so every counter saturates within a few
  // hundred clocks. The shipped widths run the same adds and selects.
  localparam int COUNT_W = BIT_COUNT_W + 2;
  localparam int BITS_COUNT_W = BIT_COUNT_W + 4;
  localparam int COUNTERS = 8;
  localparam int CLOCKS = 6000;

  typedef longint unsigned value_t;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  fr_count_inc_t                    count_inc = '0;
  logic                             snapshot = 1'b0;
  logic                             clear = 1'b0;
  logic          [     COUNT_W-1:0] words;
  logic          [     COUNT_W-1:0] ffe_sat;
  logic          [     COUNT_W-1:0] prbs_err;
  logic          [BITS_COUNT_W-1:0] prbs_bits;
  logic          [     COUNT_W-1:0] prbs_reseed;
  logic          [     COUNT_W-1:0] slip_forward;
  logic          [     COUNT_W-1:0] slip_backward;
  logic          [     COUNT_W-1:0] dropped;

  always #5 clk = ~clk;

  fr_counters #(
      .COUNT_W     (COUNT_W),
      .BITS_COUNT_W(BITS_COUNT_W)
  ) dut (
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
  // Reference
  // --------------------------------------------------------------------------
  // Counter order: words, ffe_sat, prbs_err, prbs_bits, prbs_reseed,
  // slip_forward, slip_backward, dropped
  value_t live            [COUNTERS];
  value_t snap            [COUNTERS];
  int     errors;
  int     saturated_edges;

  function automatic value_t limit(int counter);
    return counter == 3 ? (value_t'(1) << BITS_COUNT_W) - 1 : (value_t'(1) << COUNT_W) - 1;
  endfunction

  function automatic value_t increment(int counter);
    case (counter)
      0:       return value_t'(count_inc.words);
      1:       return value_t'(count_inc.ffe_sat);
      2:       return value_t'(count_inc.prbs_err);
      3:       return value_t'(count_inc.prbs_bits);
      4:       return value_t'(count_inc.prbs_reseed);
      5:       return value_t'(count_inc.slip_forward);
      6:       return value_t'(count_inc.slip_backward);
      default: return value_t'(count_inc.dropped);
    endcase
  endfunction

  function automatic value_t seen(int counter);
    case (counter)
      0:       return value_t'(words);
      1:       return value_t'(ffe_sat);
      2:       return value_t'(prbs_err);
      3:       return value_t'(prbs_bits);
      4:       return value_t'(prbs_reseed);
      5:       return value_t'(slip_forward);
      6:       return value_t'(slip_backward);
      default: return value_t'(dropped);
    endcase
  endfunction

  // The edge just taken, from the inputs that it sampled
  function automatic void reference_edge();
    for (int counter = 0; counter < COUNTERS; counter++) begin
      value_t sum;
      if (snapshot) snap[counter] = live[counter];
      sum = clear ? increment(counter) : live[counter] + increment(counter);
      live[counter] = sum > limit(counter) ? limit(counter) : sum;
      if (live[counter] == limit(counter)) saturated_edges++;
    end
  endfunction

  function automatic void reference_reset();
    for (int counter = 0; counter < COUNTERS; counter++) begin
      live[counter] = 0;
      snap[counter] = 0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // Increments are bounded by the bits of a word, as at the top level
  function automatic void drive(int clear_percent, int snapshot_percent);
    count_inc = '0;
    count_inc.words = 1'($urandom_range(0, 3) != 0);
    count_inc.ffe_sat = BIT_COUNT_W'($urandom_range(0, SYMBOLS));
    count_inc.prbs_err = BIT_COUNT_W'($urandom_range(0, 3) == 0 ? $urandom_range(0, WORD_BITS) : 0);
    count_inc.prbs_bits = BIT_COUNT_W'($urandom_range(0, 1) != 0 ? WORD_BITS : SYMBOLS);
    count_inc.prbs_reseed = 1'($urandom_range(0, 7) == 0);
    count_inc.slip_forward = 1'($urandom_range(0, 3) == 0);
    count_inc.slip_backward = 1'($urandom_range(0, 3) == 0);
    count_inc.dropped = 1'($urandom_range(0, 7) == 0);
    clear = $urandom_range(0, 99) < clear_percent;
    snapshot = $urandom_range(0, 99) < snapshot_percent;
  endfunction

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors          = 0;
    saturated_edges = 0;
    reference_reset();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int clock = 0; clock < CLOCKS; clock++) begin
      // Long runs without a clear reach and hold saturation, and a reset
      // lands once in each run
      if (clock % 1000 < 600) drive(0, 10);
      else drive(3, 20);
      if (clock == CLOCKS / 2) begin
        #1 rst_n = 1'b0;
        reference_reset();
        @(negedge clk);
        rst_n = 1'b1;
        continue;
      end
      @(posedge clk);
      reference_edge();
      @(negedge clk);
      for (int counter = 0; counter < COUNTERS; counter++) begin
        if (seen(counter) !== snap[counter]) begin
          if (errors < 10) begin
            $display("tb_counters: clock %0d, counter %0d: snapshot %0d, expected %0d", clock,
                     counter, seen(counter), snap[counter]);
          end
          errors++;
        end
      end
    end

    if (errors == 0 && saturated_edges > 0) begin
      $display("PASS tb_counters seed %0d, %0d saturated counter edges", seed, saturated_edges);
    end else begin
      $display("FAIL tb_counters seed %0d: %0d mismatches, %0d saturated counter edges", seed,
               errors, saturated_edges);
    end
    $finish;
  end

endmodule
