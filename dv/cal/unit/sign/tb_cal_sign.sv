// ============================================================================
// tb_cal_sign.sv
// Sign detector and correlator against their edge rules
// ============================================================================

module tb_cal_sign;
  import fr_cal_pkg::*;

  localparam int HISTORY = 8;
  localparam int ADC_MIN = -32;
  localparam int ADC_MAX = 31;
  localparam int LEVEL_TOP = 64 * ADC_MAX;
  localparam longint FULL_BLOCK = longint'(1) << BLOCK_LOG2_MAX;

  typedef logic [GROUPS-1:0][GROUP_SAMPLES-1:0] group_bits_t;
  typedef longint word_pairs_t[GROUPS];

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  fr_pkg::adc_word_t adc_sample = '0;
  order_t            order = identity_order();
  logic              take = 1'b0;
  logic              first = 1'b0;
  sign_word_t        sign_word;
  logic              sign_carry;
  thresh_set_t       thresh;
  count_set_t        count;

  always #5 clk = ~clk;

  fr_cal_sign u_sign (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc_sample(adc_sample),
      .order     (order),
      .sign_word (sign_word),
      .sign_carry(sign_carry),
      .thresh    (thresh)
  );

  fr_cal_correlate u_correlate (
      .clk       (clk),
      .rst_n     (rst_n),
      .sign_word (sign_word),
      .sign_carry(sign_carry),
      .take      (take),
      .first     (first),
      .count     (count)
  );

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  // Every word is followed from its capture edge c. Its signs are taken
  // against the thresholds after edge c and step them at c+1, it is placed in
  // time order by the order seen at c+2, and its pairs join the block count at
  // c+4 when take was high in the clock after c. A reset edge clears every
  // word in flight, so the first word accepted after it carries in a 0.
  typedef struct packed {
    logic              valid;
    fr_pkg::adc_word_t samples;
    group_bits_t       sign;
    sign_word_t        placed;
    logic              take;
    logic              first;
  } word_t;

  class block_record;
    longint start;
    longint length;
    longint total  [GROUPS];

    function new(input longint block_start, input longint block_length);
      start  = block_start;
      length = block_length;
      foreach (total[k]) total[k] = 0;
    endfunction

    function longint count_edge();
      return start + length - 1 + COUNT_LATENCY;
    endfunction
  endclass

  class detector_reference;
    word_t       history        [HISTORY];
    int          level          [ GROUPS];
    longint      accumulator    [ GROUPS];
    longint      edge_number;
    block_record blocks         [      $];
    sign_word_t  expected_word;
    logic        expected_carry;

    int          ties;
    int          lower_limits;
    int          top_hits;

    function new();
      edge_number  = -1;
      ties         = 0;
      lower_limits = 0;
      top_hits     = 0;
      reset();
    endfunction

    function void reset();
      foreach (history[i]) history[i] = '0;
      foreach (level[g]) level[g] = 0;
      foreach (accumulator[k]) accumulator[k] = 0;
      blocks.delete();
      expected_word  = '0;
      expected_carry = 1'b0;
    endfunction

    function word_t word_at(input longint capture);
      if (capture < 0) return '0;
      return history[int'(capture%HISTORY)];
    endfunction

    function void store(input longint capture, input word_t word);
      if (capture >= 0) history[int'(capture%HISTORY)] = word;
    endfunction

    // Pairs at each time position, slot by slot from the definition
    function word_pairs_t pairs_of(input sign_word_t bits, input logic carry);
      word_pairs_t pairs;
      foreach (pairs[k]) pairs[k] = 0;
      for (int slot = 0; slot < SYMBOLS; slot++) begin
        logic earlier;
        earlier = (slot == 0) ? carry : bits[slot-1];
        pairs[(slot+GROUPS-1)%GROUPS] += longint'(earlier == bits[slot]);
      end
      return pairs;
    endfunction

    // Inputs as sampled at one rising edge
    function void edge_step(input logic reset_n, input fr_pkg::adc_word_t sample,
                            input order_t held_order, input logic word_take,
                            input logic word_first);
      word_t       previous;
      word_t       ordered;
      word_t       counted;
      word_t       carried;
      word_pairs_t pairs;
      edge_number++;
      if (!reset_n) begin
        reset();
        return;
      end

      // Signs of the word captured at the edge before, then the step
      previous = word_at(edge_number - 1);
      if (previous.valid) begin
        for (int g = 0; g < GROUPS; g++) begin
          int ones;
          ones = 0;
          for (int j = 0; j < GROUP_SAMPLES; j++) begin
            previous.sign[g][j] = 64 * int'($signed(previous.samples[g][j])) > level[g];
            ones += int'(previous.sign[g][j]);
          end
          if (2 * ones > GROUP_SAMPLES) begin
            level[g] = (level[g] == THRESH_MAX) ? THRESH_MAX : level[g] + 1;
          end else if (2 * ones < GROUP_SAMPLES) begin
            lower_limits += int'(level[g] == THRESH_MIN);
            level[g] = (level[g] == THRESH_MIN) ? THRESH_MIN : level[g] - 1;
          end else begin
            ties++;
          end
          top_hits += int'(level[g] == LEVEL_TOP);
        end
      end
      previous.take  = word_take;
      previous.first = word_first;
      store(edge_number - 1, previous);

      // Time order of the word two edges back
      ordered = word_at(edge_number - 2);
      ordered.placed = '0;
      for (int g = 0; g < GROUPS; g++) begin
        for (int j = 0; j < GROUP_SAMPLES; j++) begin
          ordered.placed[GROUPS*j+int'(held_order[g])] = ordered.sign[g][j];
        end
      end
      store(edge_number - 2, ordered);

      // Pairs of the word four edges back
      counted = word_at(edge_number - 4);
      carried = word_at(edge_number - 5);
      pairs   = pairs_of(counted.placed, carried.placed[SYMBOLS-1]);
      if (counted.take) begin
        foreach (accumulator[k]) accumulator[k] = (counted.first ? 0 : accumulator[k]) + pairs[k];
      end
      foreach (blocks[i]) begin
        if (edge_number - 4 >= blocks[i].start &&
            edge_number - 4 < blocks[i].start + blocks[i].length) begin
          foreach (pairs[k]) blocks[i].total[k] += pairs[k];
        end
      end

      // Capture
      store(edge_number, '{valid: 1'b1, samples: sample, default: '0});
      ordered        = word_at(edge_number - 2);
      carried        = word_at(edge_number - 3);
      expected_word  = ordered.placed;
      expected_carry = carried.placed[SYMBOLS-1];
    endfunction
  endclass

  detector_reference reference;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  int errors;
  int failures;
  int blocks_checked;
  int full_blocks;

  function automatic void mismatch(input string what, input longint seen, input longint wanted);
    if (errors < 10) begin
      $display("tb_cal_sign edge %0d: %s %0d, expected %0d", reference.edge_number, what, seen,
               wanted);
    end
    errors++;
  endfunction

  // Every threshold, the sign word and every count after each edge, and the
  // counts of a block at its count edge against the sum of its own words
  function automatic void check();
    for (int g = 0; g < GROUPS; g++) begin
      if (int'(thresh[g]) != reference.level[g]) begin
        mismatch($sformatf("thresh[%0d]", g), longint'(thresh[g]), longint'(reference.level[g]));
      end
    end
    if (sign_word !== reference.expected_word) begin
      for (int slot = 0; slot < SYMBOLS; slot++) begin
        if (sign_word[slot] !== reference.expected_word[slot]) begin
          mismatch($sformatf("sign_word[%0d]", slot), longint'(sign_word[slot]),
                   longint'(reference.expected_word[slot]));
        end
      end
    end
    if (sign_carry !== reference.expected_carry) begin
      mismatch("sign_carry", longint'(sign_carry), longint'(reference.expected_carry));
    end
    for (int k = 0; k < GROUPS; k++) begin
      if (longint'(count[k]) != reference.accumulator[k]) begin
        mismatch($sformatf("count[%0d]", k), longint'(count[k]), reference.accumulator[k]);
      end
    end
    while (reference.blocks.size() > 0 &&
           reference.blocks[0].count_edge() == reference.edge_number) begin
      block_record block;
      block = reference.blocks.pop_front();
      for (int k = 0; k < GROUPS; k++) begin
        if (longint'(count[k]) != block.total[k]) begin
          mismatch($sformatf("block at %0d C(%0d)", block.start, k), longint'(count[k]),
                   block.total[k]);
        end
      end
      if (block.length == FULL_BLOCK) begin
        for (int k = 0; k < GROUPS; k++) begin
          if (longint'(count[k]) != FULL_BLOCK * GROUP_SAMPLES) begin
            mismatch($sformatf("full block C(%0d)", k), longint'(count[k]),
                     FULL_BLOCK * GROUP_SAMPLES);
          end
        end
        full_blocks++;
      end
      blocks_checked++;
    end
  endfunction

  function automatic void expect_that(input bit condition, input string what);
    if (!condition) begin
      $display("tb_cal_sign: %s", what);
      failures++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // Each sub-ADC gives noise of a given spread about an offset, or one stuck
  // value
  int     data_offset    [GROUPS];
  int     data_spread    [GROUPS];
  int     data_stuck     [GROUPS];
  bit     stuck          [GROUPS];

  // Block windows
  longint block_left;
  longint gap_left;
  longint forced_length;
  bit     hold_blocks;
  int     reset_left;
  int     resets;
  int     order_changes;
  int     back_to_back;
  int     single_blocks;
  int     release_blocks;
  bit     after_release;

  function automatic void draw_data();
    for (int g = 0; g < GROUPS; g++) begin
      data_offset[g] = $urandom_range(0, 48) - 24;
      data_spread[g] = $urandom_range(0, 31);
      stuck[g]       = $urandom_range(0, 7) == 0;
      data_stuck[g]  = $urandom_range(0, ADC_MAX - ADC_MIN) + ADC_MIN;
    end
  endfunction

  function automatic void stick_all(input int value);
    for (int g = 0; g < GROUPS; g++) begin
      stuck[g]      = 1'b1;
      data_stuck[g] = value;
    end
  endfunction

  function automatic fr_pkg::adc_word_t next_word();
    fr_pkg::adc_word_t word;
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < GROUP_SAMPLES; j++) begin
        int value;
        value = stuck[g] ? data_stuck[g] :
            data_offset[g] + $urandom_range(0, 2 * data_spread[g]) - data_spread[g];
        value = (value > ADC_MAX) ? ADC_MAX : (value < ADC_MIN) ? ADC_MIN : value;
        word[g][j] = ADC_W'(value);
      end
    end
    return word;
  endfunction

  function automatic order_t random_order();
    int     positions[$];
    order_t shuffled;
    for (int g = 0; g < GROUPS; g++) positions.push_back(g);
    positions.shuffle();
    foreach (positions[g]) shuffled[g] = GROUP_IDX_W'(positions[g]);
    return shuffled;
  endfunction

  function automatic longint next_length();
    int draw;
    draw = $urandom_range(0, 7);
    case (draw)
      0: return 1;
      1: return $urandom_range(2, 4);
      2, 3: return $urandom_range(5, 20);
      default: return $urandom_range(21, 200);
    endcase
  endfunction

  function automatic longint next_gap();
    int draw;
    draw = $urandom_range(0, 5);
    case (draw)
      0: return 0;
      1: return 1;
      default: return $urandom_range(2, 12);
    endcase
  endfunction

  // Take and first for the word captured at the last edge, with the held
  // order of a new block, which changes at the edge of its first word
  function automatic void drive_flags(input bit idle);
    take  = 1'b0;
    first = 1'b0;
    if (idle) begin
      block_left    = 0;
      gap_left      = 0;
      after_release = 1'b1;
      return;
    end
    if (block_left == 0 && (gap_left > 0 || hold_blocks)) begin
      if (gap_left > 0) gap_left--;
      if ($urandom_range(0, 15) == 0) order = random_order();
      after_release = 1'b0;
      return;
    end
    if (block_left == 0) begin
      block_record block;
      block_left    = (forced_length > 0) ? forced_length : next_length();
      forced_length = 0;
      block         = new(reference.edge_number, block_left);
      reference.blocks.push_back(block);
      first = 1'b1;
      if ($urandom_range(0, 1) == 1) begin
        order = random_order();
        order_changes++;
      end
      gap_left = next_gap();
      back_to_back += int'(gap_left == 0);
      single_blocks += int'(block_left == 1);
      release_blocks += int'(after_release);
    end
    after_release = 1'b0;
    take = 1'b1;
    block_left--;
  endfunction

  // One edge, its checks, then the inputs for the next edge. A reset starts
  // at random with the given rate and lasts one to three edges, and every
  // second one lets a block start at the first word accepted after it.
  task automatic cycle(input int reset_rate);
    bit idle;
    @(posedge clk);
    reference.edge_step(rst_n, adc_sample, order, take, first);
    @(negedge clk);
    check();
    idle = !rst_n;
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst_n = 1'b1;
    end else if (reset_rate > 0 && $urandom_range(1, reset_rate) == 1) begin
      rst_n      = 1'b0;
      reset_left = $urandom_range(1, 3);
      idle       = 1'b1;
      resets++;
    end
    drive_flags(idle);
    if (idle && resets % 2 == 1) gap_left = $urandom_range(1, 3);
    adc_sample = next_word();
  endtask

  task automatic run(input int clocks, input int reset_rate, input int data_period);
    for (int i = 0; i < clocks; i++) begin
      if (data_period > 0 && i % data_period == 0) draw_data();
      cycle(reset_rate);
    end
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reference = new();
    block_left = 0;
    gap_left = 0;
    forced_length = 0;
    hold_blocks = 1'b0;
    reset_left = 0;
    after_release = 1'b1;
    draw_data();

    // Reset, then traffic with resets
    rst_n = 1'b0;
    repeat (4) cycle(0);
    rst_n = 1'b1;
    run(8000, 1500, 700);

    // One block of the largest length on a constant line, which also drives
    // every threshold to its lower limit
    hold_blocks = 1'b1;
    while (block_left > 0 || reset_left > 0) cycle(0);
    stick_all(ADC_MIN);
    repeat (4) cycle(0);
    forced_length = FULL_BLOCK;
    hold_blocks   = 1'b0;
    while (full_blocks == 0 && reference.edge_number < longint'(20000) + 2 * FULL_BLOCK) begin
      cycle(0);
    end

    // A full-scale line from the lower limit to the highest level data can
    // reach
    stick_all(ADC_MAX);
    run(2 * LEVEL_TOP + 200, 0, 0);

    // Traffic with resets again, then a drain
    run(8000, 1500, 500);
    hold_blocks = 1'b1;
    while (block_left > 0 || reset_left > 0) cycle(0);
    repeat (COUNT_LATENCY + 2) cycle(0);

    $display(
        "tb_cal_sign: %0d edges, %0d blocks, %0d back to back, %0d of one word, %0d after release, %0d full",
        reference.edge_number + 1, blocks_checked, back_to_back, single_blocks, release_blocks,
        full_blocks);
    $display("tb_cal_sign: %0d resets, %0d order changes, %0d ties, %0d lower limits, %0d top",
             resets, order_changes, reference.ties, reference.lower_limits, reference.top_hits);
    expect_that(blocks_checked >= 100, "fewer than 100 blocks checked");
    expect_that(full_blocks == 1, "the full block was not checked");
    expect_that(back_to_back > 0 && single_blocks > 0, "no back-to-back or one-word block");
    expect_that(release_blocks > 0, "no block at the first word after a reset");
    expect_that(resets >= 3 && order_changes >= 10, "too few resets or order changes");
    expect_that(reference.ties > 0 && reference.lower_limits > 0 && reference.top_hits > 0,
                "a threshold tie, the lower limit or the top level was not reached");
    expect_that(reference.blocks.size() == 0, "a block was left unchecked");

    if (errors == 0 && failures == 0) begin
      $display("PASS tb_cal_sign %0d symbols %0d groups seed %0d", SYMBOLS, GROUPS, seed);
    end else begin
      $display(
          "FAIL tb_cal_sign %0d symbols %0d groups seed %0d: %0d mismatches, %0d failed checks",
          SYMBOLS, GROUPS, seed, errors, failures);
    end
    $finish;
  end

endmodule
