// ============================================================================
// tb_gearbox.sv
// Gearbox unit order, framing and discard against a reference
// ============================================================================

module tb_gearbox;
  import fr_fec_pkg::*;

  localparam int SLICE_BITS = SLICE_UNITS * UNIT_BITS;
  localparam int RANDOM_CLOCKS = 30000;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  fr_fec_cfg_t     cfg = CFG_RESET;
  fr_fec_aligned_t in = '0;
  logic            end_alignment = 1'b0;
  fr_fec_word_t    word;
  logic            discard;

  always #5 clk = ~clk;

  fr_fec_gearbox u_gearbox (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .in           (in),
      .end_alignment(end_alignment),
      .word         (word),
      .discard      (discard)
  );

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  // Each logical lane keeps every bit of the alignment. Decoder word W holds
  // unit w * UNITS + u of pair p in unit u, for p = W div PAIR_WORDS and
  // w = W mod PAIR_WORDS, and pair unit k is unit k div LANES of lane
  // k mod LANES. A word can leave once every lane has all of its bits.
  bit           lane_bits        [LANES][$];
  bit           gathering;
  int           produced;
  fr_fec_word_t expected_word;
  bit           expected_discard;

  function automatic fr_fec_word_t reference_word(input int number);
    fr_fec_word_t result;
    int           pair;
    int           position;
    result        = '0;
    pair          = number / PAIR_WORDS;
    result.valid  = 1'b1;
    result.index  = WORD_INDEX_W'(number % PAIR_WORDS);
    result.start  = number % PAIR_WORDS == 0;
    result.last   = number % PAIR_WORDS == PAIR_WORDS - 1;
    result.marker = result.start && pair % int'(cfg.am_period) == 0;
    for (int unit = 0; unit < UNITS; unit++) begin
      int pair_unit;
      pair_unit = (number % PAIR_WORDS) * UNITS + unit;
      position  = pair * LANE_PAIR_BITS + (pair_unit / LANES) * UNIT_BITS;
      for (int b = 0; b < UNIT_BITS; b++) begin
        result.data[unit][b] = lane_bits[pair_unit%LANES][position+b];
      end
    end
    return result;
  endfunction

  function automatic void reference_reset();
    for (int lane = 0; lane < LANES; lane++) lane_bits[lane].delete();
    gathering        = 1'b0;
    produced         = 0;
    expected_word    = '0;
    expected_discard = 1'b0;
  endfunction

  // Inputs as sampled at a rising edge
  function automatic void reference_edge();
    bit accepted;
    expected_word    = '0;
    expected_discard = 1'b0;
    if (end_alignment || (in.valid && in.first)) begin
      expected_discard = gathering && produced % PAIR_WORDS != 0;
      for (int lane = 0; lane < LANES; lane++) lane_bits[lane].delete();
      produced  = 0;
      gathering = !end_alignment;
    end
    accepted = gathering && in.valid && !end_alignment;
    if (accepted) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int b = 0; b < LANE_BITS; b++) lane_bits[lane].push_back(in.data[lane][b]);
      end
      if (lane_bits[0].size() >= (produced + 1) * SLICE_BITS) begin
        expected_word = reference_word(produced);
        produced++;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  int errors;
  int words_seen;
  int marker_words;
  int discards;
  bit [PAIR_WORDS:0] end_index_seen;

  task automatic check(input string phase);
    fr_fec_word_t seen;
    seen = word;
    if (!seen.valid) seen.data = '0;
    if (seen !== expected_word || discard !== expected_discard) begin
      if (errors < 10) begin
        $display("tb_gearbox %s: word %0d valid %b/%b index %0d/%0d start %b/%b last %b/%b", phase,
                 produced, seen.valid, expected_word.valid, word.index, expected_word.index,
                 word.start, expected_word.start, word.last, expected_word.last);
        $display("  marker %b/%b discard %b/%b data %s", word.marker, expected_word.marker,
                 discard, expected_discard, seen.data == expected_word.data ? "equal" : "differs");
      end
      errors++;
    end
    words_seen += int'(word.valid);
    marker_words += int'(word.valid && word.marker);
    discards += int'(discard);
  endtask

  task automatic step(input string phase);
    @(posedge clk);
    reference_edge();
    @(negedge clk);
    check(phase);
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  function automatic lane_words_t random_words();
    lane_words_t words;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int chunk = 0; chunk < LANE_BITS / 32; chunk++) begin
        words[lane][chunk*32+:32] = $urandom;
      end
    end
    return words;
  endfunction

  task automatic drive_word(input bit first, input int gap_percent);
    in.valid = $urandom_range(0, 99) >= gap_percent;
    in.first = in.valid && first;
    in.data  = random_words();
  endtask

  task automatic idle();
    in            = '0;
    end_alignment = 1'b0;
  endtask

  // Starts an alignment and runs until the given word of a pair has been
  // presented, then ends it in the next clock
  task automatic run_to(input int pair_words, input int stop_index, input int gap_percent,
                        input bit end_with_word);
    drive_word(1'b1, 0);
    step("start");
    while (!(produced >= pair_words * PAIR_WORDS && produced % PAIR_WORDS == stop_index)) begin
      drive_word(1'b0, gap_percent);
      step("run");
    end
    end_index_seen[stop_index] = 1'b1;
    if (end_with_word) drive_word(1'b0, 0);
    else in = '0;
    end_alignment = 1'b1;
    step("end");
    idle();
    repeat ($urandom_range(1, 3)) step("idle");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors         = 0;
    end_index_seen = '0;
    reference_reset();

    // Reset
    force u_gearbox.rst_n = 1'b1;
    #1 release u_gearbox.rst_n;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Words before alignment are ignored
    for (int clock = 0; clock < 20; clock++) begin
      drive_word(1'b0, 30);
      step("unaligned");
    end

    // End of alignment after every word index of a pair, and on a boundary
    cfg.am_period = AM_PERIOD_W'(2);
    for (int stop = 0; stop < PAIR_WORDS; stop++) begin
      run_to(stop % 3, stop, 20, stop % 2 == 1);
    end
    run_to(1, 0, 0, 1'b0);

    // Long random run with valid gaps, ends and restarts at random places
    cfg.am_period = AM_PERIOD_W'(3);
    drive_word(1'b1, 0);
    step("random");
    for (int clock = 0; clock < RANDOM_CLOCKS; clock++) begin
      int roll;
      roll          = $urandom_range(0, 999);
      end_alignment = roll == 0;
      drive_word(roll == 1 || (!gathering && roll < 50), 15);
      step("random");
      end_alignment = 1'b0;
    end

    // A first word while gathering starts the framing again
    idle();
    step("idle");
    drive_word(1'b1, 0);
    step("restart");
    repeat (3 * PAIR_WORDS / 2) begin
      drive_word(1'b0, 0);
      step("restart");
    end
    drive_word(1'b1, 0);
    step("restart");
    repeat (2 * PAIR_WORDS) begin
      drive_word(1'b0, 0);
      step("restart");
    end
    idle();
    repeat (2) step("idle");

    $display("tb_gearbox: %0d words, %0d marker words, %0d discards", words_seen, marker_words,
             discards);
    if (errors == 0 && &end_index_seen[PAIR_WORDS-1:0] && discards >= PAIR_WORDS - 1 &&
        marker_words > 10) begin
      $display("PASS tb_gearbox %0d lanes seed %0d", LANES, seed);
    end else begin
      $display("FAIL tb_gearbox %0d lanes seed %0d: %0d mismatches", LANES, seed, errors);
    end
    $finish;
  end

endmodule
