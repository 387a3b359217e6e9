// ============================================================================
// tb_deskew.sv
// Directed tests of the deskew with modelled marker locks
// ============================================================================

// The bench samples 0.1 ns after each edge, which needs a finer precision than
// a simulator's default of 1 ns.
`timescale 1ns / 1ps

module tb_deskew;
  import fr_fec_pkg::*;

  localparam int PERIOD = 200;  // marker period in lane words
  localparam int MAX_LATENCY = 32;  // longest tag latency and status lag
  localparam int WINDOW_BITS = 2 * LANE_BITS;

  typedef logic [LANE_BITS-1:0] word_t;

  logic                                        clk = 1'b0;
  logic                                        rst_n = 1'b1;
  fr_fec_cfg_t                                 cfg = CFG_RESET;
  logic                                        restart = 1'b0;
  logic                [LANES-1:0]             lane_valid = '0;
  lane_words_t                                 lane_data = '0;
  fr_fec_tag_t                                 tag               [LANES];
  fr_fec_lock_status_t                         lock_status       [LANES];
  logic                                        pair_valid = 1'b0;
  logic                                        pair_bad = 1'b0;
  logic                                        search;
  logic                                        aligned;
  fr_fec_aligned_t                             out;
  logic                                        end_alignment;
  logic                [LANES-1:0][SKEW_W-1:0] skew;
  logic                                        align_loss;
  logic                                        skew_error;
  logic                                        overflow;

  always #1 clk = ~clk;

  fr_fec_deskew u_deskew (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .restart                 (restart),
      .lane_valid              (lane_valid),
      .lane_data               (lane_data),
      .tag                     (tag),
      .lock_status             (lock_status),
      .pair_uncorrectable_valid(pair_valid),
      .pair_uncorrectable      (pair_bad),
      .search                  (search),
      .aligned                 (aligned),
      .out                     (out),
      .end_alignment           (end_alignment),
      .skew                    (skew),
      .align_loss              (align_loss),
      .skew_error              (skew_error),
      .overflow                (overflow)
  );

  // --------------------------------------------------------------------------
  // Lane streams
  // --------------------------------------------------------------------------
  // Aligned word j of logical lane l is a hash of both. Physical lane p carries
  // its logical lane delayed by delay[p] words and offset[p] bits, so the word
  // after a marker word closes its window.
  function automatic logic [31:0] mix(input int lane, input int index, input int part);
    /* verilator no_inline_task */
    logic [31:0] x;
    x = 32'(lane) * 32'h9e37_79b9 ^ 32'(index) * 32'h85eb_ca6b ^ 32'(part) * 32'hc2b2_ae35;
    x ^= x >> 15;
    x *= 32'h2c1b_3c6d;
    x ^= x >> 12;
    x *= 32'h297a_2d39;
    x ^= x >> 15;
    return x;
  endfunction

  function automatic word_t aligned_word(input int lane, input int index);
    /* verilator no_inline_task */
    word_t word;
    for (int part = 0; part < LANE_BITS / 32; part++) word[32*part+:32] = mix(lane, index, part);
    return word;
  endfunction

  int delay[LANES];
  int offset[LANES];
  int logical[LANES];
  int count_bias[LANES];
  int lock_after[LANES];
  int words[LANES];

  function automatic word_t lane_word(input int p, input int n);
    logic [WINDOW_BITS-1:0] both;
    int j;
    j = n - delay[p];
    both = {aligned_word(logical[p], j), aligned_word(logical[p], j - 1)} << offset[p];
    return both[WINDOW_BITS-1:LANE_BITS];
  endfunction

  // --------------------------------------------------------------------------
  // Marker locks
  // --------------------------------------------------------------------------
  // A lock checks a marker when it takes the word after it. It confirms at
  // the first check after lock_after[p] markers, locks at the next and tags
  // every later one. A search command returns it to search, and tags already
  // on their way still arrive.
  fr_fec_lock_state_e state[LANES];
  int markers_seen[LANES];
  fr_fec_tag_t tag_line[LANES][MAX_LATENCY];
  int tag_index_line[LANES][MAX_LATENCY];
  fr_fec_lock_state_e state_line[LANES][MAX_LATENCY];
  int tag_latency;  // clocks from the word after a marker to its tag
  int status_lag;  // clocks from a lock's state to its report
  int last_tag_index[LANES];
  longint last_tag_clock[LANES];
  longint clock_count;
  bit force_unlock[LANES];
  int tag_fill[LANES];  // words from the last tag's address, before the latest tag

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      fr_fec_lock_state_e shown;
      shown = status_lag == 0 ? state[p] : state_line[p][status_lag-1];
      tag[p] = tag_line[p][tag_latency-1];
      lock_status[p].state = shown;
      lock_status[p].lane_number = shown == LOCK_SEARCH ? '0 : LANE_NUMBER_W'(logical[p]);
      lock_status[p].mismatch = 1'b0;
      lock_status[p].lock_loss = 1'b0;
      lock_status[p].slip = 1'b0;
    end
  end

  task automatic reset_locks();
    for (int p = 0; p < LANES; p++) begin
      state[p] = LOCK_SEARCH;
      markers_seen[p] = 0;
      words[p] = 0;
      last_tag_index[p] = -1;
      last_tag_clock[p] = -1;
      force_unlock[p] = 1'b0;
      for (int stage = 0; stage < MAX_LATENCY; stage++) begin
        state_line[p][stage] = LOCK_SEARCH;
        tag_line[p][stage] = '0;
        tag_index_line[p][stage] = -1;
      end
    end
  endtask

  // One edge of the locks, from the lane words accepted at it
  task automatic step_locks(input logic [LANES-1:0] valid);
    int accepted[LANES];
    bit any_tag;
    accepted = words;
    any_tag  = 1'b0;
    for (int p = 0; p < LANES; p++) begin
      fr_fec_tag_t next_tag;
      int j;
      int next_index;
      next_tag = '0;
      next_index = -1;
      j = words[p] - delay[p];
      if (valid[p] && j >= 1 && (j - 1) % PERIOD == 0) begin
        markers_seen[p]++;
        case (state[p])
          LOCK_SEARCH:  if (markers_seen[p] > lock_after[p]) state[p] = LOCK_CONFIRM;
          LOCK_CONFIRM: state[p] = LOCK_LOCKED;
          default: begin
            next_tag.valid = 1'b1;
            next_tag.address = FIFO_ADDR_W'(words[p] - 1);
            next_tag.offset = OFFSET_W'(offset[p]);
            next_tag.count = MARKER_COUNT_W'((j - 1) / PERIOD + count_bias[p]);
            next_index = j - 1;
          end
        endcase
      end
      if (search || force_unlock[p]) begin
        state[p] = LOCK_SEARCH;
        markers_seen[p] = lock_after[p];
        force_unlock[p] = 1'b0;
      end
      if (valid[p]) words[p]++;

      if (tag_line[p][tag_latency-1].valid) begin
        last_tag_index[p] = tag_index_line[p][tag_latency-1];
        last_tag_clock[p] = clock_count;
        any_tag = 1'b1;
      end
      for (int stage = MAX_LATENCY - 1; stage > 0; stage--) begin
        state_line[p][stage] = state_line[p][stage-1];
        tag_line[p][stage] = tag_line[p][stage-1];
        tag_index_line[p][stage] = tag_index_line[p][stage-1];
      end
      tag_line[p][0] = next_tag;
      state_line[p][0] = state[p];
      tag_index_line[p][0] = next_index;
    end

    if (any_tag)
      for (int p = 0; p < LANES; p++) tag_fill[p] = accepted[p] - last_tag_index[p] - delay[p];
  endtask

  // --------------------------------------------------------------------------
  // Output check
  // --------------------------------------------------------------------------
  int errors;
  int alignments;
  int skew_errors;
  int losses;
  int overflows;
  int ends;
  int searches;
  int aligned_clocks;
  int out_words;
  int next_index;
  bit expect_words;
  bit check_words = 1'b1;  // off only where the specification leaves the words open
  int word_shift[LANES];  // stream words between a lane's first word and the marker

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  task automatic check_outputs();
    if (skew_error) skew_errors++;
    if (align_loss) losses++;
    if (overflow) overflows++;
    if (end_alignment) ends++;
    if (search) searches++;
    if (aligned) aligned_clocks++;
    if (end_alignment && out.valid) fail("word presented with the end of alignment");
    if (!out.valid) return;
    if (!check_words) begin
      if (out.first) alignments++;
      if (out_words == 0) find_shifts();
      out_words++;
      return;
    end
    if (!expect_words) begin
      fail("aligned word in a test that expects none");
      return;
    end

    if (out.first) begin
      longint earliest;
      alignments++;
      next_index = last_tag_index[0];
      earliest   = last_tag_clock[0];
      for (int p = 0; p < LANES; p++) begin
        if (last_tag_index[p] != next_index)
          fail($sformatf("lane %0d tagged marker %0d, lane 0 %0d", p, last_tag_index[p], next_index
               ));
        if (last_tag_clock[p] < earliest) earliest = last_tag_clock[p];
      end
      for (int p = 0; p < LANES; p++) begin
        if (int'(skew[p]) != int'(last_tag_clock[p] - earliest)) begin
          fail($sformatf("lane %0d skew %0d, expected %0d", p, skew[p], last_tag_clock[p] - earliest
               ));
        end
      end
    end else if (next_index < 0) begin
      fail("aligned word ahead of a first word");
      return;
    end

    for (int l = 0; l < LANES; l++) begin
      if (out.data[l] !== aligned_word(l, next_index)) begin
        fail($sformatf("logical lane %0d word %0d wrong", l, next_index));
      end
    end
    next_index++;
    out_words++;
  endtask

  // Finds each lane's first word within two FIFOs of the marker that lane 0
  // tagged last
  task automatic find_shifts();
    for (int l = 0; l < LANES; l++) begin
      word_shift[l] = -1000;
      for (int shift = -2 * FIFO_DEPTH; shift <= 2 * FIFO_DEPTH; shift++) begin
        if (out.data[l] === aligned_word(l, last_tag_index[0] + shift)) begin
          word_shift[l] = shift;
          break;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Drive
  // --------------------------------------------------------------------------
  logic [LANES-1:0] hold = '0;  // lanes held invalid
  int               gap_percent = 0;
  int               lane_gap_percent = 0;
  int               drift_limit = 6;

  // Every clock of every test runs in this one process. A tick is a request
  // to it, which keeps the body out of the many callers of tick.
  int               tick_requests = 0;
  int               ticks_done = 0;

  initial
    forever begin
      wait (tick_requests > ticks_done);
      drive_clock();
      ticks_done++;
    end

  task automatic tick();
    tick_requests++;
    wait (ticks_done == tick_requests);
  endtask

  task automatic drive_clock();
    logic [LANES-1:0] valid;
    logic             common_gap;
    int               fewest;
    common_gap = gap_percent > 0 && $urandom_range(0, 99) < gap_percent;
    fewest = words[0];
    for (int p = 1; p < LANES; p++) if (words[p] < fewest) fewest = words[p];
    for (int p = 0; p < LANES; p++) begin
      valid[p] = rst_n && !common_gap && !hold[p];

      // Gaps of one lane alone, within drift_limit words of the others
      if (lane_gap_percent > 0 && $urandom_range(0, 99) < lane_gap_percent) valid[p] = 1'b0;
      if (lane_gap_percent > 0 && words[p] - fewest >= drift_limit) valid[p] = 1'b0;
      lane_data[p] = valid[p] ? lane_word(p, words[p]) : word_t'({8{$urandom}});
    end
    lane_valid = valid;
    @(posedge clk);
    #0.1;
    clock_count++;
    if (rst_n) begin
      check_outputs();
      step_locks(valid);
    end
  endtask

  task automatic run(input int clocks);
    repeat (clocks) tick();
  endtask

  task automatic start_test(input int skews[LANES], input int lock_order[LANES]);
    int order[LANES];
    rst_n = 1'b0;
    restart = 1'b0;
    hold = '0;
    gap_percent = 0;
    lane_gap_percent = 0;
    tag_latency = 3;
    status_lag = 0;
    cfg = CFG_RESET;
    for (int p = 0; p < LANES; p++) order[p] = p;
    order.shuffle();
    for (int p = 0; p < LANES; p++) begin
      delay[p] = skews[p];
      offset[p] = $urandom_range(0, LANE_BITS - 1);
      logical[p] = order[p];
      count_bias[p] = 0;
      lock_after[p] = lock_order[p];
    end
    reset_locks();
    errors = 0;
    alignments = 0;
    skew_errors = 0;
    losses = 0;
    overflows = 0;
    ends = 0;
    searches = 0;
    aligned_clocks = 0;
    out_words = 0;
    next_index = -1;
    expect_words = 1'b1;
    check_words = 1'b1;
    clock_count = 0;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
  endtask

  // Runs until the first aligned word, or fails after the given clocks
  task automatic wait_aligned(input int clocks);
    int previous;
    previous = alignments;
    for (int clock = 0; clock < clocks && alignments == previous; clock++) tick();
    if (alignments == previous) fail("no alignment");
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  int passed;
  int failed;
  int known_failed;

  // Tests that fail on a difference handed back to the design
  string known_failures[$] = {};

  task automatic finish_test(input string name);
    bit    known;
    string note;
    known = 1'b0;
    note  = "";
    foreach (known_failures[k]) if (known_failures[k] == name) known = 1'b1;
    if (known) note = " (known failure passed)";
    if (errors == 0) begin
      passed++;
      $display("  %-32s pass: %0d alignments, %0d words, %0d skew errors, %0d losses%s", name,
               alignments, out_words, skew_errors, losses, note);
    end else if (known) begin
      known_failed++;
      $display("  %-32s known failure: %0d errors", name, errors);
    end else begin
      failed++;
      $display("  %-32s FAIL: %0d errors", name, errors);
    end
  endtask

  function automatic void spread(input int largest, output int skews[LANES]);
    for (int p = 0; p < LANES; p++) skews[p] = (largest * p) / (LANES > 1 ? LANES - 1 : 1);
    skews.shuffle();
  endfunction

  int in_order[LANES] = '{default: 0};

  task automatic test_skews();
    int skews[LANES];
    int total_errors;
    total_errors = 0;
    for (int largest = 0; largest <= SKEW_WORDS; largest++) begin
      spread(largest, skews);
      start_test(skews, in_order);
      wait_aligned(4 * PERIOD);
      run(2 * PERIOD);
      if (skew_errors != 0) fail($sformatf("%0d skew errors at skew %0d", skew_errors, largest));
      if (out_words < 2 * PERIOD - 8) fail($sformatf("%0d words at skew %0d", out_words, largest));
      total_errors += errors;
    end
    errors = total_errors;
    finish_test("skews 0 to SKEW_WORDS");
  endtask

  task automatic test_skew_beyond();
    int skews[LANES];
    spread(SKEW_WORDS + 1, skews);
    start_test(skews, in_order);
    expect_words = 1'b0;
    run(8 * PERIOD);
    if (aligned) fail("aligned beyond SKEW_WORDS");
    if (skew_errors < 4) fail($sformatf("only %0d skew errors", skew_errors));
    finish_test("skew of SKEW_WORDS + 1");
  endtask

  task automatic test_period_behind();
    int skews[LANES];
    skews = '{default: 0};
    start_test(skews, in_order);
    count_bias[LANES-1] = 1;
    expect_words = 1'b0;
    run(8 * PERIOD);
    if (aligned) fail("aligned on unequal counts");
    if (skew_errors < 4) fail($sformatf("only %0d skew errors", skew_errors));
    finish_test("count mismatch");
  endtask

  // The last lane to lock leads the others, so its next tag is a period
  // after theirs and the first attempt closes with a skew error
  task automatic test_late_leader();
    int skews[LANES];
    int order[LANES];
    for (int p = 0; p < LANES; p++) begin
      skews[p] = p == 0 ? 0 : 40;
      order[p] = p == 0 ? 1 : 0;
    end
    start_test(skews, order);
    wait_aligned(6 * PERIOD);
    if (LANES > 1 && skew_errors != 1) fail($sformatf("%0d skew errors, expected 1", skew_errors));
    run(PERIOD);
    finish_test("leading lane locks last");
  endtask

  // Aligns with skews up to 30, then sends the last lane to search
  task automatic start_unlock();
    int skews[LANES];
    spread(30, skews);
    start_test(skews, in_order);
    wait_aligned(4 * PERIOD);
    run(50);
    force_unlock[LANES-1] = 1'b1;
  endtask

  task automatic test_unlock();
    start_unlock();
    run(4);
    if (ends != 1 || losses != 1 || searches != 1) begin
      fail($sformatf("%0d ends, %0d losses, %0d searches after an unlock", ends, losses, searches));
    end
    next_index = -1;
    wait_aligned(6 * PERIOD);
    run(PERIOD);
    if (losses != 1) fail($sformatf("%0d alignment losses", losses));
    finish_test("unlock and realignment");
  endtask

  task automatic test_overflow();
    int skews [LANES];
    int clock;
    spread(10, skews);
    start_test(skews, in_order);
    wait_aligned(4 * PERIOD);
    run(20);
    hold[0] = 1'b1;
    for (clock = 0; clock < FIFO_DEPTH + 40 && overflows == 0; clock++) tick();
    hold[0] = 1'b0;
    if (overflows != 1) fail("no overflow");

    // The other lanes wait as long, so lane 0 comes back within the skew
    for (int p = 1; p < LANES; p++) hold[p] = 1'b1;
    run(clock);
    hold = '0;
    if (clock < FIFO_DEPTH - 40) fail($sformatf("overflow after %0d clocks", clock));
    run(4);
    if (ends != 1 || losses != 1) fail($sformatf("%0d ends, %0d losses", ends, losses));
    next_index = -1;
    wait_aligned(6 * PERIOD);
    run(PERIOD);
    finish_test("overflow and realignment");
  endtask

  task automatic test_restart();
    int skews[LANES];
    spread(60, skews);
    start_test(skews, in_order);
    gap_percent = 5;
    wait_aligned(5 * PERIOD);
    run(70);
    restart = 1'b1;
    tick();
    restart = 1'b0;
    run(4);
    if (ends != 1 || losses != 0 || searches != 1) begin
      fail($sformatf("%0d ends, %0d losses, %0d searches after restart", ends, losses, searches));
    end
    next_index = -1;
    wait_aligned(7 * PERIOD);
    run(PERIOD);
    finish_test("restart and realignment");
  endtask

  task automatic test_lane_gaps();
    int skews[LANES];
    spread(SKEW_WORDS - 2 * drift_limit, skews);
    start_test(skews, in_order);
    lane_gap_percent = 4;
    wait_aligned(5 * PERIOD);
    run(3 * PERIOD);
    if (skew_errors != 0 || losses != 0 || overflows != 0) begin
      fail($sformatf(
           "%0d skew errors, %0d losses, %0d overflows with lane gaps",
           skew_errors,
           losses,
           overflows
           ));
    end
    if (out_words < 2 * PERIOD) fail($sformatf("only %0d words with lane gaps", out_words));
    finish_test("gaps on each lane");
  endtask

  // At the latency limit the leading FIFO holds one word less than a whole
  // FIFO from its tag when the last tag arrives. One clock later it holds a
  // whole FIFO, where the words are not defined, so that run checks only the
  // attempt and reports where each lane's first word lies in its stream.
  task automatic test_latency_limit(input int over);
    int     skews      [LANES];
    int     fullest;
    longint earliest;
    longint last;
    longint aligned_at;
    spread(SKEW_WORDS, skews);
    start_test(skews, in_order);
    tag_latency = FIFO_DEPTH - SKEW_WORDS - 2 + over;
    check_words = over == 0;

    // The deskew asserts that every lane's fill is nonzero at the start of an
    // alignment, which tags over the limit break on purpose
    if (over != 0) $assertoff(0, u_deskew);
    aligned_at = -1;
    for (int clock = 0; clock < 4 * PERIOD && aligned_at < 0; clock++) begin
      tick();
      if (aligned) aligned_at = clock_count;
    end
    if (aligned_at < 0) fail("no alignment");

    // Attempt and reference fill
    earliest = last_tag_clock[0];
    last = last_tag_clock[0];
    fullest = tag_fill[0];
    for (int p = 0; p < LANES; p++) begin
      if (last_tag_index[p] != last_tag_index[0]) fail($sformatf("lane %0d on another marker", p));
      if (last_tag_clock[p] < earliest) earliest = last_tag_clock[p];
      if (last_tag_clock[p] > last) last = last_tag_clock[p];
      if (tag_fill[p] > fullest) fullest = tag_fill[p];
    end
    if (last - earliest != longint'(SKEW_WORDS))
      fail($sformatf("tags %0d clocks apart", last - earliest));
    if (fullest != FIFO_DEPTH - 1 + over) fail($sformatf("leading FIFO holds %0d words", fullest));
    if (aligned_at != last)
      fail($sformatf("aligned %0d clocks after the last tag", aligned_at - last));
    for (int p = 0; p < LANES; p++) begin
      if (int'(skew[p]) != int'(last_tag_clock[p] - earliest)) begin
        fail($sformatf("lane %0d skew %0d, expected %0d", p, skew[p], last_tag_clock[p] - earliest
             ));
      end
    end

    run(2 * PERIOD);
    if (skew_errors != 0) fail($sformatf("%0d skew errors", skew_errors));
    if (over == 0) begin
      if (out_words < 2 * PERIOD - 8) fail($sformatf("only %0d words", out_words));
      if (losses != 0 || overflows != 0 || ends != 0) begin
        fail($sformatf("%0d losses, %0d overflows, %0d ends", losses, overflows, ends));
      end
      finish_test("tags at the latency limit");
    end else begin
      string shifts;
      string delays;
      shifts = "";
      delays = "";
      for (int p = 0; p < LANES; p++) begin
        shifts = {shifts, $sformatf(" %0d", out_words == 0 ? 0 : word_shift[logical[p]])};
        delays = {delays, $sformatf(" %0d", delay[p])};
      end
      $display("    %0d words, %0d overflows, %0d losses, %0d ends, first words%s from the marker",
               out_words, overflows, losses, ends, shifts);
      $display("    on lanes delayed%s", delays);
      $asserton(0, u_deskew);
      finish_test("tags a clock over the limit");
    end
  endtask

  // RESTART lands while every lane has a tag on its way and the locks report
  // their state late, so the tags arrive while the lanes still show locked
  task automatic test_stale_tags();
    int skews[LANES];
    skews = '{default: 0};
    start_test(skews, in_order);
    status_lag = 6;
    wait_aligned(4 * PERIOD);
    while (!tag_line[0][0].valid) tick();
    restart = 1'b1;
    tick();
    restart = 1'b0;
    next_index = -1;
    run(PERIOD / 2);
    if (alignments != 1) fail("aligned on tags from before RESTART");
    wait_aligned(4 * PERIOD);
    run(PERIOD);
    if (losses != 0 || skew_errors != 0) begin
      fail($sformatf("%0d losses, %0d skew errors after RESTART", losses, skew_errors));
    end
    finish_test("stale tags after restart");
  endtask

  // Waits for the tag that opens the first attempt, the leading lane's tag
  // once every lane is locked
  task automatic wait_attempt(output int lagging);
    int leading;
    leading = 0;
    lagging = 0;
    for (int p = 0; p < LANES; p++) begin
      if (delay[p] < delay[leading]) leading = p;
      if (delay[p] > delay[lagging]) lagging = p;
    end
    forever begin
      bit all_locked;
      all_locked = 1'b1;
      for (int p = 0; p < LANES; p++) if (state[p] != LOCK_LOCKED) all_locked = 1'b0;
      if (all_locked && tag[leading].valid) break;
      tick();
    end
    run(10);
  endtask

  task automatic test_attempt_dropped(input bit by_restart);
    int skews[LANES];
    int lagging;
    spread(60, skews);
    start_test(skews, in_order);
    wait_attempt(lagging);
    if (by_restart) begin
      restart = 1'b1;
      tick();
      restart = 1'b0;
    end else begin
      force_unlock[lagging] = 1'b1;
    end
    run(PERIOD / 2);
    if (alignments != 0) fail("aligned on a dropped attempt");
    if (skew_errors != 0 || losses != 0) begin
      fail($sformatf("%0d skew errors, %0d losses on a dropped attempt", skew_errors, losses));
    end
    if (by_restart && searches != 1) fail($sformatf("%0d searches", searches));
    wait_aligned(5 * PERIOD);
    run(PERIOD);
    finish_test(by_restart ? "restart during an attempt" : "unlock during an attempt");
  endtask

  task automatic send_pairs(input int count, input logic bad);
    repeat (count) begin
      pair_valid = 1'b1;
      pair_bad   = bad;
      tick();
      pair_valid = 1'b0;
      pair_bad   = 1'b0;
      run(7);
    end
  endtask

  task automatic test_uncorrectable_run();
    int skews[LANES];
    spread(20, skews);
    start_test(skews, in_order);
    cfg.uncorrectable_run = 8'd3;
    wait_aligned(4 * PERIOD);
    send_pairs(2, 1'b1);
    send_pairs(1, 1'b0);
    send_pairs(2, 1'b1);
    if (ends != 0) fail("run ended ahead of its third pair");
    send_pairs(1, 1'b1);
    if (ends != 1 || losses != 1)
      fail($sformatf("%0d ends, %0d losses at a run of 3", ends, losses));
    next_index = -1;
    cfg.uncorrectable_run = 8'd0;
    wait_aligned(6 * PERIOD);
    send_pairs(12, 1'b1);
    if (ends != 1) fail("run ended with the check off");
    finish_test("uncorrectable run");
  endtask

  // --------------------------------------------------------------------------
  // Requests that meet
  // --------------------------------------------------------------------------
  // Lead is the number of clocks by which RESTART lands before the other
  // request, so -1 puts it one clock after.
  function automatic string placement(input int lead);
    if (lead == 0) return "same clock";
    return lead > 0 ? "restart first" : "restart after";
  endfunction

  function automatic bit all_locked();
    for (int p = 0; p < LANES; p++) if (state[p] != LOCK_LOCKED) return 1'b0;
    return 1'b1;
  endfunction

  task automatic pulse_restart();
    restart = 1'b1;
    tick();
    restart = 1'b0;
  endtask

  // RESTART against the tag that opens the first attempt (leading lane) or
  // the one that completes it (lagging lane). Only a tag taken a clock
  // before the restart may align, and then the restart ends it.
  task automatic test_restart_at_tag(input bit last_tag, input int lead);
    int skews  [LANES];
    int lane;
    int stage;
    bit aligns;
    spread(60, skews);
    start_test(skews, in_order);
    lane = 0;
    for (int p = 0; p < LANES; p++) begin
      if (last_tag ? delay[p] > delay[lane] : delay[p] < delay[lane]) lane = p;
    end

    // Tag stage that lands lead clocks after the next edge
    stage = tag_latency - 1 - (lead > 0 ? lead : 0);
    while (!(all_locked() && tag_line[lane][stage].valid)) tick();
    if (lead < 0) tick();
    pulse_restart();
    run(3 * PERIOD / 4);

    aligns = last_tag && lead < 0;
    if (aligns && aligned_clocks == 0) fail("no alignment on a tag taken before RESTART");
    if (aligns && (ends != 1 || losses != 0)) begin
      fail($sformatf("%0d ends, %0d losses after RESTART", ends, losses));
    end
    if (!aligns && (aligned_clocks != 0 || alignments != 0)) fail("aligned on a dropped tag");
    if (skew_errors != 0 || losses != 0 || searches != 1) begin
      fail($sformatf("%0d skew errors, %0d losses, %0d searches", skew_errors, losses, searches));
    end

    next_index = -1;
    wait_aligned(6 * PERIOD);
    run(PERIOD / 2);
    if (losses != 0) fail($sformatf("%0d alignment losses", losses));
    finish_test($sformatf("restart at %s tag, %s", last_tag ? "last" : "first", placement(lead)));
  endtask

  // RESTART against an end of alignment by a lane that leaves locked. The
  // lane's state is seen one edge after force_unlock is set.
  task automatic test_restart_at_unlock(input int lead);
    start_unlock();
    case (lead)
      1: begin
        pulse_restart();
        tick();
      end
      0: begin
        tick();
        pulse_restart();
      end
      default: begin
        tick();
        tick();
        pulse_restart();
      end
    endcase
    run(4);
    if (aligned) fail("still aligned");
    if (losses != (lead < 0 ? 1 : 0)) fail($sformatf("%0d alignment losses", losses));
    if (searches != (lead < 0 ? 2 : 1)) fail($sformatf("%0d searches", searches));
    if (ends < 1) fail("no end of alignment");

    next_index = -1;
    wait_aligned(6 * PERIOD);
    run(PERIOD / 2);
    if (losses != (lead < 0 ? 1 : 0)) fail($sformatf("%0d alignment losses", losses));
    finish_test($sformatf("restart at an unlock, %s", placement(lead)));
  endtask

  // RESTART against the pair that completes an uncorrectable run
  task automatic test_restart_at_run(input int lead);
    int skews[LANES];
    spread(20, skews);
    start_test(skews, in_order);
    cfg.uncorrectable_run = 8'd2;
    wait_aligned(4 * PERIOD);
    send_pairs(1, 1'b1);
    if (lead > 0) pulse_restart();
    pair_valid = 1'b1;
    pair_bad   = 1'b1;
    restart    = lead == 0;
    tick();
    pair_valid = 1'b0;
    pair_bad   = 1'b0;
    restart    = 1'b0;
    if (lead < 0) pulse_restart();
    run(4);
    if (aligned) fail("still aligned");
    if (losses != (lead < 0 ? 1 : 0)) fail($sformatf("%0d alignment losses", losses));

    next_index = -1;
    wait_aligned(6 * PERIOD);
    run(PERIOD / 2);
    finish_test($sformatf("restart at a run end, %s", placement(lead)));
  endtask

  // RESTART against the write that overflows the leading FIFO. Lane 0 is held
  // until the reads stop, so every read pointer stands still, and it comes
  // back with the overflowing word, so that a read could follow the end.
  task automatic test_restart_at_overflow(input int lead);
    int skews[LANES];
    int leading;
    int overflow_word;
    int held_clocks;
    int end_losses;
    spread(10, skews);
    start_test(skews, in_order);
    wait_aligned(4 * PERIOD);
    run(20);
    hold[0] = 1'b1;

    // Reads stop once lane 0's last word has been taken, and the read pointer
    // of the leading lane then stands one word past the word that matches it.
    // The word that finds a whole FIFO from there overflows at the next edge.
    leading = 1;
    for (int p = 2; p < LANES; p++) if (delay[p] < delay[leading]) leading = p;
    overflow_word = words[0] - delay[0] + delay[leading] + FIFO_DEPTH;
    held_clocks   = 0;
    while (words[leading] < overflow_word) begin
      tick();
      held_clocks++;
    end
    if (ends != 0 || overflows != 0) fail("alignment ended ahead of the overflow");

    // Overflowing word
    hold[0] = 1'b0;
    restart = lead > 0;
    tick();
    restart = 1'b0;
    if (lead > 0) begin
      next_index = -1;
      if (ends != 1 || losses != 0)
        fail($sformatf("%0d ends, %0d losses at RESTART", ends, losses));
    end else if (ends != 0 || overflows != 0) begin
      fail("alignment ended at the edge of the overflowing word");
    end

    // Overflow edge
    restart = lead == 0;
    tick();
    restart = 1'b0;
    next_index = -1;
    end_losses = lead < 0 ? 1 : 0;
    if (ends != 1) fail($sformatf("%0d ends by the overflow edge", ends));
    if (losses != end_losses) fail($sformatf("%0d losses at the overflow edge", losses));
    if (lead < 0 && overflows != 1)
      fail($sformatf("%0d overflows at the overflow edge", overflows));
    if (lead < 0) pulse_restart();
    run(4);
    if (aligned) fail("still aligned");
    if (lead >= 0 && ends != 1) fail($sformatf("%0d ends", ends));
    if (losses != end_losses) fail($sformatf("%0d alignment losses", losses));
    if (searches != (lead < 0 ? 2 : 1)) fail($sformatf("%0d searches", searches));

    // Lane 0 back within the skew
    for (int p = 1; p < LANES; p++) hold[p] = 1'b1;
    run(held_clocks);
    hold = '0;
    wait_aligned(6 * PERIOD);
    run(PERIOD / 2);
    if (losses != end_losses) fail($sformatf("%0d alignment losses", losses));
    finish_test($sformatf("restart at an overflow, %s", placement(lead)));
  endtask

  // Every asynchronous reset sees a falling edge before the first clock edge,
  // also in a four-state simulator
  initial #0.5 rst_n = 1'b0;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    tag_latency = 3;
    status_lag  = 0;
    reset_locks();
    passed = 0;
    failed = 0;
    known_failed = 0;

    test_skews();
    test_lane_gaps();
    test_skew_beyond();
    test_period_behind();
    test_late_leader();
    test_unlock();
    test_overflow();
    test_restart();
    test_attempt_dropped(1'b0);
    test_attempt_dropped(1'b1);
    test_latency_limit(0);
    test_stale_tags();
    test_uncorrectable_run();
    for (int lead = -1; lead <= 1; lead++) begin
      test_restart_at_tag(1'b0, lead);
      test_restart_at_tag(1'b1, lead);
      test_restart_at_unlock(lead);
      test_restart_at_run(lead);
    end
    for (int lead = -1; lead <= 1; lead++) test_restart_at_overflow(lead);
    test_latency_limit(1);

    $display("%0d passed, %0d failed, %0d known failures", passed, failed, known_failed);
    if (failed == 0) begin
      $display("PASS tb_deskew");
      $finish;
    end else begin
      $display("FAIL tb_deskew");
      $fatal(1);
    end
  end

endmodule
