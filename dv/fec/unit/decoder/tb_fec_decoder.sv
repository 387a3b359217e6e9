// ============================================================================
// tb_fec_decoder.sv
// Unit testbench of the FEC decoder core
// ============================================================================

module tb_fec_decoder;
  import fr_fec_pkg::*;

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  import "DPI-C" function void fr_fec_tb_seed(input int seed);
  import "DPI-C" function int fr_fec_tb_random(input int range);
  import "DPI-C" function int fr_fec_tb_selftest();
  import "DPI-C" function int fr_fec_tb_make(
    input int slot,
    input int codeword,
    input int kind,
    input int count,
    input int position,
    input int fill,
    input int unit_count
  );
  import "DPI-C" function int fr_fec_tb_received(
    input int slot,
    input int codeword,
    input int position
  );
  import "DPI-C" function int fr_fec_tb_error(
    input int slot,
    input int codeword,
    input int position
  );
  import "DPI-C" function int fr_fec_tb_syndrome(
    input int slot,
    input int codeword,
    input int j
  );
  import "DPI-C" function int fr_fec_tb_injected(
    input int slot,
    input int codeword
  );
  import "DPI-C" function int fr_fec_tb_nonzero(
    input int slot,
    input int codeword
  );
  import "DPI-C" function int fr_fec_tb_length(
    input int slot,
    input int codeword
  );
  import "DPI-C" function int fr_fec_tb_degree(
    input int slot,
    input int codeword
  );
  import "DPI-C" function int fr_fec_tb_correctable(
    input int slot,
    input int codeword
  );
  import "DPI-C" function int fr_fec_tb_symbols(
    input int slot,
    input int codeword
  );
  import "DPI-C" function void fr_fec_tb_lambda_put(
    input int index,
    input int value
  );
  import "DPI-C" function int fr_fec_tb_lambda_scaled(
    input int slot,
    input int codeword
  );

  typedef enum int {
    KIND_RANDOM,
    KIND_PARITY,
    KIND_ENDS,
    KIND_WORD_ENDS,
    KIND_BURST,
    KIND_BURST_FULL,
    KIND_ONE_ROOT,
    KIND_GEOMETRIC,
    KIND_S0_CHANGED,
    KIND_OUTSIDE
  } kind_e;

  typedef enum int {
    FILL_RANDOM,
    FILL_ZERO,
    FILL_ONES
  } fill_e;

  typedef enum int {
    SYNDROMES,
    KEY,
    DECISION,
    ERRORS,
    OUTPUT,
    EVENT,
    RUN,
    CHECKS
  } check_e;

  localparam int CODEWORDS = 2;
  localparam int SLOTS = 64;
  localparam int REPORT_LIMIT = 8;
  localparam int EDGE_LIMIT = 200000;

  // Edges after a pair's last decoder word
  localparam int KEY_EDGE = SYNDROME_LATENCY + KES_LATENCY;
  localparam int DECISION_EDGE = KEY_EDGE + DECISION_LATENCY;
  localparam int ERROR_EDGE = KEY_EDGE + ERROR_LATENCY;
  localparam int OUTPUT_EDGE = ERROR_EDGE + 1;
  // The counts need every word's error values, so the event follows the
  // pair's last output word and its counts land COUNT_LATENCY after it
  localparam int EVENT_EDGE = OUTPUT_EDGE + PAIR_WORDS - 1 + COUNT_LATENCY - 1;
  localparam int DRAIN_EDGES = EVENT_EDGE + PAIR_WORDS + 4;

  // --------------------------------------------------------------------------
  // Units under test
  // --------------------------------------------------------------------------
  logic                     clk = 1'b0;
  logic                     rst_n = 1'b1;
  fr_fec_word_t             word = '0;
  logic                     discard = 1'b0;
  logic                     correct = 1'b1;
  logic                     indicate = 1'b1;
  symbols_t                 symbols           [CODEWORDS];
  fr_fec_syndromes_t        syndromes         [CODEWORDS];
  fr_fec_key_t              key               [CODEWORDS];
  fr_fec_decision_t         decision          [CODEWORDS];
  fr_fec_errors_t           errors            [CODEWORDS];
  logic                     fec_valid;
  logic                     fec_start;
  logic                     fec_marker;
  logic               [1:0] fec_uncorrectable;
  decoder_data_t            fec_data;
  fr_fec_pair_event_t       pair_event;

  always #5 clk = ~clk;

  for (genvar codeword = 0; codeword < CODEWORDS; codeword++) begin : g_codeword
    for (genvar u = 0; u < UNITS; u++) begin : g_unit
      assign symbols[codeword][u] = word.data[u][codeword*SYMBOL_W+:SYMBOL_W];
    end

    fr_fec_syndrome u_syndrome (
        .clk      (clk),
        .rst_n    (rst_n),
        .valid    (word.valid),
        .start    (word.start),
        .last     (word.last),
        .discard  (discard),
        .symbols  (symbols[codeword]),
        .syndromes(syndromes[codeword])
    );

    fr_fec_kes u_kes (
        .clk      (clk),
        .rst_n    (rst_n),
        .syndromes(syndromes[codeword]),
        .key      (key[codeword])
    );

    fr_fec_chien u_chien (
        .clk     (clk),
        .rst_n   (rst_n),
        .key     (key[codeword]),
        .decision(decision[codeword]),
        .errors  (errors[codeword])
    );

    // Cover points
    c_full_correction :
    cover property (@(posedge clk) decision[codeword].valid && decision[codeword].correctable &&
                    decision[codeword].symbols == COUNT_SYMBOLS_W'(T));
    c_uncorrectable :
    cover property (@(posedge clk) decision[codeword].valid && !decision[codeword].correctable);
    c_short_locator :
    cover property (@(posedge clk) key[codeword].valid && key[codeword].length <= LENGTH_W'(T) &&
                    key[codeword].lambda[key[codeword].length] == '0);
  end

  fr_fec_correct u_correct (
      .clk              (clk),
      .rst_n            (rst_n),
      .correct          (correct),
      .indicate         (indicate),
      .word             (word),
      .discard          (discard),
      .decision         (decision),
      .errors           (errors),
      .fec_valid        (fec_valid),
      .fec_start        (fec_start),
      .fec_marker       (fec_marker),
      .fec_uncorrectable(fec_uncorrectable),
      .fec_data         (fec_data),
      .pair_event       (pair_event)
  );

  c_marker_pair :
  cover property (@(posedge clk) fec_valid && fec_start && fec_marker);
  c_both_flagged :
  cover property (@(posedge clk) fec_valid && fec_uncorrectable == 2'b11);
  c_discard :
  cover property (@(posedge clk) discard);

  // --------------------------------------------------------------------------
  // Expected pairs
  // --------------------------------------------------------------------------
  gf_t   received              [ SLOTS] [CODEWORDS] [CODE_N];
  gf_t   error                 [ SLOTS] [CODEWORDS] [CODE_N];
  gf_t   syndrome              [ SLOTS] [CODEWORDS] [PARITY];
  int    length                [ SLOTS] [CODEWORDS];
  int    degree                [ SLOTS] [CODEWORDS];
  int    correctable           [ SLOTS] [CODEWORDS];
  int    corrected_symbols     [ SLOTS] [CODEWORDS];
  int    nonzero               [ SLOTS] [CODEWORDS];
  int    injected              [ SLOTS] [CODEWORDS];
  int    kind_of               [ SLOTS] [CODEWORDS];
  int    event_bits            [ SLOTS];
  int    event_lane_symbols    [ SLOTS] [    LANES];
  int    pair_number           [ SLOTS];
  bit    pair_marker           [ SLOTS];
  bit    pair_correct          [ SLOTS];
  bit    pair_indicate         [ SLOTS];

  // Slot, or slot * PAIR_WORDS + word, due at an edge
  int    syndromes_due         [int];
  int    key_due               [int];
  int    decision_due          [int];
  int    errors_due            [int];
  int    output_due            [int];
  int    event_due             [int];

  bit    correct_seen          [int];
  bit    indicate_seen         [int];

  string test_name;
  int    seed;
  int    pairs;
  int    edge_count = 0;
  int    failures = 0;
  int    check_failures        [CHECKS];
  int    pairs_made = 0;
  int    pairs_discarded = 0;
  int    resets = 0;
  bit    toggle_modes = 1'b0;
  bit    verbose = 1'b0;
  int    checked_syndromes = 0;
  int    checked_keys = 0;
  int    checked_lambdas = 0;
  int    checked_decisions = 0;
  int    checked_errors = 0;
  int    checked_words = 0;
  int    checked_events = 0;
  int    flagged_codewords = 0;
  int    short_locators = 0;

  always @(posedge clk) edge_count <= edge_count + 1;

  function automatic void mismatch(input check_e check, input string what);
    failures++;
    check_failures[check]++;
    if (check_failures[check] <= REPORT_LIMIT) begin
      $display("MISMATCH %s seed %0d edge %0d: %s", test_name, seed, edge_count, what);
    end
  endfunction

  function automatic string label(input int slot, input int codeword);
    return $sformatf(
        "pair %0d %s (kind %0d, %0d injected, L %0d, degree %0d)",
        pair_number[slot],
        codeword == 0 ? "A" : "B",
        kind_of[slot][codeword],
        injected[slot][codeword],
        length[slot][codeword],
        degree[slot][codeword]
    );
  endfunction

  // Loads the reference's view of a pair just made in its slot
  function automatic void load_pair(input int slot);
    event_bits[slot] = 0;
    for (int lane = 0; lane < LANES; lane++) event_lane_symbols[slot][lane] = 0;

    for (int codeword = 0; codeword < CODEWORDS; codeword++) begin
      for (int i = 0; i < CODE_N; i++) begin
        received[slot][codeword][i] = gf_t'(fr_fec_tb_received(slot, codeword, i));
        error[slot][codeword][i]    = gf_t'(fr_fec_tb_error(slot, codeword, i));
      end
      for (int j = 0; j < PARITY; j++)
      syndrome[slot][codeword][j] = gf_t'(fr_fec_tb_syndrome(slot, codeword, j));
      length[slot][codeword]            = fr_fec_tb_length(slot, codeword);
      degree[slot][codeword]            = fr_fec_tb_degree(slot, codeword);
      correctable[slot][codeword]       = fr_fec_tb_correctable(slot, codeword);
      corrected_symbols[slot][codeword] = fr_fec_tb_symbols(slot, codeword);
      nonzero[slot][codeword]           = fr_fec_tb_nonzero(slot, codeword);
      injected[slot][codeword]          = fr_fec_tb_injected(slot, codeword);

      if (correctable[slot][codeword] != 0) begin
        for (int i = 0; i < CODE_N; i++) begin
          if (error[slot][codeword][i] != '0) begin
            event_bits[slot] += $countones(error[slot][codeword][i]);
            event_lane_symbols[slot][i%LANES]++;
          end
        end
      end
      if (length[slot][codeword] <= T && degree[slot][codeword] < length[slot][codeword])
        short_locators++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Unit checks
  // --------------------------------------------------------------------------
  task automatic check_syndromes();
    for (int codeword = 0; codeword < CODEWORDS; codeword++) begin
      if (syndromes_due.exists(edge_count)) begin
        int slot = syndromes_due[edge_count];
        checked_syndromes++;
        if (syndromes[codeword].valid !== 1'b1) begin
          mismatch(SYNDROMES, $sformatf("syndromes of %s missing", label(slot, codeword)));
        end else begin
          for (int j = 0; j < PARITY; j++) begin
            if (syndromes[codeword].syndrome[j] !== syndrome[slot][codeword][j]) begin
              mismatch(SYNDROMES, $sformatf(
                       "S%0d of %s: expected %03h, seen %03h",
                       j,
                       label(
                           slot, codeword
                       ),
                       syndrome[slot][codeword][j],
                       syndromes[codeword].syndrome[j]
                       ));
            end
          end
        end
      end else if (syndromes[codeword].valid !== 1'b0) begin
        mismatch(SYNDROMES, $sformatf("unexpected syndromes of %s", codeword == 0 ? "A" : "B"));
      end
    end
    syndromes_due.delete(edge_count);
  endtask

  // Only a locator of degree 15 or less is compared, because riBM keeps 16
  // coefficients. The textbook locator has lambda_0 = 1, and riBM's is a
  // nonzero multiple of it.
  task automatic check_keys();
    for (int codeword = 0; codeword < CODEWORDS; codeword++) begin
      if (key_due.exists(edge_count)) begin
        int slot = key_due[edge_count];
        int seen_degree = 0;
        checked_keys++;
        if (key[codeword].valid !== 1'b1) begin
          mismatch(KEY, $sformatf("key of %s missing", label(slot, codeword)));
          continue;
        end
        if (key[codeword].length !== LENGTH_W'(length[slot][codeword])) begin
          mismatch(KEY, $sformatf(
                   "length of %s: expected %0d, seen %0d",
                   label(
                       slot, codeword
                   ),
                   length[slot][codeword],
                   key[codeword].length
                   ));
        end
        if (key[codeword].nonzero !== (nonzero[slot][codeword] != 0)) begin
          mismatch(KEY, $sformatf(
                   "key nonzero of %s: expected %0d, seen %b",
                   label(
                       slot, codeword
                   ),
                   nonzero[slot][codeword],
                   key[codeword].nonzero
                   ));
        end
        if (length[slot][codeword] > T) continue;
        if ($isunknown(key[codeword].lambda)) begin
          mismatch(KEY, $sformatf("lambda of %s unknown", label(slot, codeword)));
          continue;
        end
        for (int i = 0; i <= T; i++) begin
          if (key[codeword].lambda[i] != '0) seen_degree = i;
          fr_fec_tb_lambda_put(i, int'(key[codeword].lambda[i]));
        end
        checked_lambdas++;
        if (seen_degree != degree[slot][codeword]) begin
          mismatch(KEY, $sformatf(
                   "lambda degree of %s: expected %0d, seen %0d",
                   label(
                       slot, codeword
                   ),
                   degree[slot][codeword],
                   seen_degree
                   ));
        end else if (fr_fec_tb_lambda_scaled(slot, codeword) == 0) begin
          mismatch(KEY, $sformatf(
                   "lambda of %s is not a multiple of the textbook locator, seen %p",
                   label(
                       slot, codeword
                   ),
                   key[codeword].lambda
                   ));
        end
      end else if (key[codeword].valid !== 1'b0) begin
        mismatch(KEY, $sformatf("unexpected key of %s", codeword == 0 ? "A" : "B"));
      end
    end
    key_due.delete(edge_count);
  endtask

  task automatic check_decisions();
    for (int codeword = 0; codeword < CODEWORDS; codeword++) begin
      if (decision_due.exists(edge_count)) begin
        int slot = decision_due[edge_count];
        checked_decisions++;
        if (decision[codeword].valid !== 1'b1) begin
          mismatch(DECISION, $sformatf("decision of %s missing", label(slot, codeword)));
          continue;
        end
        if (decision[codeword].correctable !== (correctable[slot][codeword] != 0)) begin
          mismatch(DECISION, $sformatf(
                   "correctable of %s: expected %0d, seen %b",
                   label(
                       slot, codeword
                   ),
                   correctable[slot][codeword],
                   decision[codeword].correctable
                   ));
        end
        if (decision[codeword].nonzero !== (nonzero[slot][codeword] != 0)) begin
          mismatch(DECISION, $sformatf(
                   "decision nonzero of %s: expected %0d, seen %b",
                   label(
                       slot, codeword
                   ),
                   nonzero[slot][codeword],
                   decision[codeword].nonzero
                   ));
        end
        if (correctable[slot][codeword] != 0 &&
            decision[codeword].symbols !== COUNT_SYMBOLS_W'(corrected_symbols[slot][codeword])) begin
          mismatch(DECISION, $sformatf(
                   "symbols of %s: expected %0d, seen %0d",
                   label(
                       slot, codeword
                   ),
                   corrected_symbols[slot][codeword],
                   decision[codeword].symbols
                   ));
        end
      end else if (decision[codeword].valid !== 1'b0) begin
        mismatch(DECISION, $sformatf("unexpected decision of %s", codeword == 0 ? "A" : "B"));
      end
    end
    decision_due.delete(edge_count);
  endtask

  // Error values are compared with the code's own, which are the injected
  // ones whenever 15 or fewer were injected
  task automatic check_errors();
    for (int codeword = 0; codeword < CODEWORDS; codeword++) begin
      if (errors_due.exists(edge_count)) begin
        int slot = errors_due[edge_count] / PAIR_WORDS;
        int index = errors_due[edge_count] % PAIR_WORDS;
        int wrong = 0;
        checked_errors++;
        if (errors[codeword].valid !== 1'b1) begin
          mismatch(ERRORS, $sformatf(
                   "error values of word %0d of %s missing", index, label(slot, codeword)));
          continue;
        end
        if (errors[codeword].index !== WORD_INDEX_W'(index)) begin
          mismatch(ERRORS, $sformatf(
                   "error index of %s: expected %0d, seen %0d",
                   label(
                       slot, codeword
                   ),
                   index,
                   errors[codeword].index
                   ));
        end
        if (correctable[slot][codeword] == 0) continue;
        for (int u = 0; u < UNITS; u++) begin
          gf_t expected = error[slot][codeword][index*UNITS+u];
          if (errors[codeword].value[u] !== expected) begin
            wrong++;
            if (wrong <= 3) begin
              mismatch(ERRORS, $sformatf(
                       "error value of symbol %0d of %s: expected %03h, seen %03h",
                       index * UNITS + u,
                       label(
                           slot, codeword
                       ),
                       expected,
                       errors[codeword].value[u]
                       ));
            end
          end
        end
      end else if (errors[codeword].valid !== 1'b0) begin
        mismatch(ERRORS, $sformatf("unexpected error values of %s", codeword == 0 ? "A" : "B"));
      end
    end
    errors_due.delete(edge_count);
  endtask

  // A pair takes the mode that stood on the wire one edge before its first
  // output word, so a register write landing at edge E reaches the pairs
  // whose first word is presented at E + 2 or later
  task automatic check_output();
    if (output_due.exists(edge_count)) begin
      int                  slot = output_due[edge_count] / PAIR_WORDS;
      int                  index = output_due[edge_count] % PAIR_WORDS;
      logic          [1:0] flags;
      decoder_data_t       expected;
      int                  wrong = 0;

      checked_words++;
      if (index == 0) begin
        pair_correct[slot] = correct_seen.exists(edge_count - 1) ? correct_seen[edge_count-1] :
            1'b1;
        pair_indicate[slot] = indicate_seen.exists(edge_count - 1) ? indicate_seen[edge_count-1] :
            1'b1;
      end

      for (int codeword = 0; codeword < CODEWORDS; codeword++) begin
        bit fix = pair_correct[slot] && correctable[slot][codeword] != 0;
        if (!pair_indicate[slot]) flags[codeword] = 1'b0;
        else if (pair_correct[slot]) flags[codeword] = correctable[slot][codeword] == 0;
        else flags[codeword] = nonzero[slot][codeword] != 0;
        for (int u = 0; u < UNITS; u++) begin
          gf_t symbol = received[slot][codeword][index*UNITS+u];
          if (fix) symbol ^= error[slot][codeword][index*UNITS+u];
          expected[u][codeword*SYMBOL_W+:SYMBOL_W] = symbol;
        end
        if (index == 0 && flags[codeword]) flagged_codewords++;
      end

      if (fec_valid !== 1'b1) begin
        mismatch(OUTPUT, $sformatf("word %0d of pair %0d missing", index, pair_number[slot]));
      end else begin
        if (fec_start !== (index == 0)) begin
          mismatch(OUTPUT, $sformatf(
                   "start of word %0d of pair %0d: seen %b", index, pair_number[slot], fec_start));
        end
        if (fec_marker !== (index == 0 && pair_marker[slot])) begin
          mismatch(OUTPUT, $sformatf(
                   "marker of word %0d of pair %0d: expected %0d, seen %b",
                   index,
                   pair_number[slot],
                   index == 0 && pair_marker[slot],
                   fec_marker
                   ));
        end
        if (fec_uncorrectable !== flags) begin
          mismatch(OUTPUT, $sformatf(
                   "flags of word %0d of pair %0d (correct %0d, indicate %0d): expected %b, seen %b",
                   index,
                   pair_number[slot],
                   pair_correct[slot],
                   pair_indicate[slot],
                   flags,
                   fec_uncorrectable
                   ));
        end
        for (int u = 0; u < UNITS; u++) begin
          if (fec_data[u] !== expected[u]) begin
            wrong++;
            if (wrong <= 3) begin
              mismatch(OUTPUT, $sformatf(
                       "unit %0d of pair %0d (correct %0d): expected %05h, seen %05h",
                       index * UNITS + u,
                       pair_number[slot],
                       pair_correct[slot],
                       expected[u],
                       fec_data[u]
                       ));
            end
          end
        end
      end
      output_due.delete(edge_count);
    end else if (fec_valid !== 1'b0 || fec_start !== 1'b0 || fec_marker !== 1'b0 ||
                 fec_uncorrectable !== 2'b00 || fec_data !== '0) begin
      mismatch(OUTPUT, $sformatf(
               "output without a word due: valid %b, start %b, marker %b, flags %b, data nonzero %b",
               fec_valid,
               fec_start,
               fec_marker,
               fec_uncorrectable,
               fec_data !== '0
               ));
    end
  endtask

  function automatic string event_text(input fr_fec_pair_event_t pair);
    string text;
    text = $sformatf(
        "uncorrectable %b, corrected %b, symbols %0d/%0d, bits %0d, lanes",
        pair.uncorrectable,
        pair.corrected,
        pair.symbols[0],
        pair.symbols[1],
        pair.bits
    );
    for (int lane = 0; lane < LANES; lane++)
    text = $sformatf("%s %0d", text, pair.lane_symbols[lane]);
    return text;
  endfunction

  // The counts follow the decoder in every mode
  task automatic check_event();
    if (event_due.exists(edge_count)) begin
      int slot = event_due[edge_count];
      fr_fec_pair_event_t expected;

      checked_events++;
      expected = '0;
      expected.valid = 1'b1;
      for (int codeword = 0; codeword < CODEWORDS; codeword++) begin
        expected.uncorrectable[codeword] = correctable[slot][codeword] == 0;
        expected.corrected[codeword] = correctable[slot][codeword] != 0 && corrected_symbols[slot][codeword] > 0;
        expected.symbols[codeword] = COUNT_SYMBOLS_W'(corrected_symbols[slot][codeword]);
      end
      expected.bits = BITS_PAIR_W'(event_bits[slot]);
      for (int lane = 0; lane < LANES; lane++) begin
        expected.lane_symbols[lane] = (COUNT_SYMBOLS_W + 1)'(event_lane_symbols[slot][lane]);
      end
      if (pair_event !== expected) begin
        mismatch(EVENT, $sformatf(
                 "event of pair %0d: expected valid, %s, seen valid %b, %s",
                 pair_number[slot],
                 event_text(
                     expected
                 ),
                 pair_event.valid,
                 event_text(
                     pair_event
                 )
                 ));
      end
      event_due.delete(edge_count);
    end else if (pair_event.valid !== 1'b0) begin
      mismatch(EVENT, $sformatf("unexpected pair event, %s", event_text(pair_event)));
    end
  endtask

  always @(posedge clk) begin
    check_syndromes();
    check_keys();
    check_decisions();
    check_errors();
    check_output();
    check_event();
    correct_seen[edge_count]  = correct;
    indicate_seen[edge_count] = indicate;
    if (edge_count > EDGE_LIMIT) begin
      $display("FAIL tb_fec_decoder %s seed %0d: no end after %0d edges", test_name, seed,
               EDGE_LIMIT);
      $fatal(1, "tb_fec_decoder timed out");
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  function automatic int pick(input int low, input int high);
    return low + fr_fec_tb_random(high - low + 1);
  endfunction

  // Every value of [low, high] once in random order, then random values
  function automatic void shuffled(ref int order[$], input int low, input int high);
    order.delete();
    for (int value = low; value <= high; value++) order.push_back(value);
    for (int i = order.size() - 1; i > 0; i--) begin
      int other = fr_fec_tb_random(i + 1);
      int value = order[i];
      order[i] = order[other];
      order[other] = value;
    end
  endfunction

  function automatic int next_of(ref int order[$], input int low, input int high);
    if (order.size() > 0) return order.pop_front();
    return pick(low, high);
  endfunction

  function automatic int new_slot(input bit marker);
    int slot = pairs_made % SLOTS;
    pair_number[slot] = pairs_made;
    pair_marker[slot] = marker;
    pairs_made++;
    return slot;
  endfunction

  function automatic int random_fill();
    int draw = fr_fec_tb_random(16);
    return draw == 0 ? FILL_ZERO : draw == 1 ? FILL_ONES : FILL_RANDOM;
  endfunction

  function automatic void make(input int slot, input int codeword, input int kind, input int count,
                               input int position = -1);
    kind_of[slot][codeword] = kind;
    if (fr_fec_tb_make(slot, codeword, kind, count, position, random_fill(), UNITS) != 0) begin
      mismatch(RUN, $sformatf(
               "reference fault on pair %0d %s, kind %0d, count %0d",
               pair_number[slot],
               codeword == 0 ? "A" : "B",
               kind,
               count
               ));
    end
  endfunction

  function automatic void schedule(input int slot, input int last_edge);
    if (verbose) begin
      $display("pair %0d last word at edge %0d, marker %0d: %s, %s", pair_number[slot], last_edge,
               pair_marker[slot], label(slot, 0), label(slot, 1));
    end
    syndromes_due[last_edge+SYNDROME_LATENCY] = slot;
    key_due[last_edge+KEY_EDGE] = slot;
    decision_due[last_edge+DECISION_EDGE] = slot;
    for (int index = 0; index < PAIR_WORDS; index++) begin
      errors_due[last_edge+ERROR_EDGE+index]  = slot * PAIR_WORDS + index;
      output_due[last_edge+OUTPUT_EDGE+index] = slot * PAIR_WORDS + index;
    end
    event_due[last_edge+EVENT_EDGE] = slot;
  endfunction

  function automatic void step_modes();
    if (!toggle_modes) return;
    if (fr_fec_tb_random(6) == 0) correct <= ~correct;
    if (fr_fec_tb_random(6) == 0) indicate <= ~indicate;
  endfunction

  // Each step waits for an edge and drives the wire for the next one
  task automatic idle();
    @(posedge clk);
    word    <= '0;
    discard <= 1'b0;
    step_modes();
  endtask

  task automatic idles(input int count);
    repeat (count) idle();
  endtask

  task automatic send(input int slot, input int index);
    fr_fec_word_t next;
    @(posedge clk);
    next        = '0;
    next.valid  = 1'b1;
    next.start  = index == 0;
    next.last   = index == PAIR_WORDS - 1;
    next.marker = index == 0 && pair_marker[slot];
    next.index  = WORD_INDEX_W'(index);
    for (int u = 0; u < UNITS; u++) begin
      next.data[u] = {received[slot][1][index*UNITS+u], received[slot][0][index*UNITS+u]};
    end
    word    <= next;
    discard <= 1'b0;
    step_modes();
    if (next.last) schedule(slot, edge_count + 1);
  endtask

  task automatic send_pair(input int slot, input int gap_in = 0);
    for (int index = 0; index < PAIR_WORDS; index++) begin
      if (gap_in > 0 && index > 0) begin
        while (fr_fec_tb_random(gap_in) == 0) idle();
      end
      send(slot, index);
    end
  endtask

  task automatic pulse_discard();
    @(posedge clk);
    word    <= '0;
    discard <= 1'b1;
    step_modes();
    pairs_discarded++;
    if (verbose) $display("discard at edge %0d", edge_count + 1);
  endtask

  // Asserted between edges, released at an edge, as by a synchronizer. Every
  // pair inside is dropped.
  task automatic pulse_reset(input int hold);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    word <= '0;
    discard <= 1'b0;
    syndromes_due.delete();
    key_due.delete();
    decision_due.delete();
    errors_due.delete();
    output_due.delete();
    event_due.delete();
    resets++;
    if (verbose) $display("reset asserted after edge %0d for %0d edges", edge_count, hold);
    repeat (hold) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  // Error counts of A and B drawn independently, each value of the range
  // once in the first pairs
  task automatic test_counts(input int low, input int high);
    int order_a[$];
    int order_b[$];
    shuffled(order_a, low, high);
    shuffled(order_b, low, high);
    for (int pair = 0; pair < pairs; pair++) begin
      int slot = new_slot(pair == 0 || fr_fec_tb_random(4) == 0);
      make(slot, 0, KIND_RANDOM, next_of(order_a, low, high));
      make(slot, 1, KIND_RANDOM, next_of(order_b, low, high));
      load_pair(slot);
      send_pair(slot);
    end
  endtask

  // Locators of degree below L, one root, roots beyond the 544 positions
  task automatic test_short_locator();
    for (int pair = 0; pair < pairs; pair++) begin
      int slot = new_slot(pair == 0 || fr_fec_tb_random(4) == 0);
      for (int codeword = 0; codeword < CODEWORDS; codeword++) begin
        int draw = fr_fec_tb_random(8);
        if (pair < 3) begin
          if (pair == 2 || pair == codeword) make(slot, codeword, KIND_ONE_ROOT, 0);
          else make(slot, codeword, KIND_RANDOM, pick(0, T));
        end else if (draw < 2) begin
          make(slot, codeword, KIND_ONE_ROOT, 0);
        end else if (draw < 4) begin
          make(slot, codeword, KIND_GEOMETRIC, 0);
        end else if (draw < 6) begin
          make(slot, codeword, KIND_S0_CHANGED, pick(1, T - 1));
        end else if (draw == 6) begin
          make(slot, codeword, KIND_OUTSIDE, pick(1, T));
        end else begin
          make(slot, codeword, KIND_RANDOM, pick(0, T));
        end
      end
      load_pair(slot);
      send_pair(slot);
    end
  endtask

  // Parity symbols, the first and last symbols, and the ends of words
  task automatic test_positions();
    for (int pair = 0; pair < pairs; pair++) begin
      int slot = new_slot(pair == 0 || fr_fec_tb_random(4) == 0);
      for (int codeword = 0; codeword < CODEWORDS; codeword++) begin
        int draw = (pair + codeword) % 3;
        if (draw == 0) make(slot, codeword, KIND_PARITY, pair < 6 ? T + pair % 2 : pick(1, PARITY));
        else if (draw == 1) make(slot, codeword, KIND_ENDS, pick(2, 40));
        else
          make(slot, codeword, KIND_WORD_ENDS, pick(1, 2 * PAIR_WORDS < 40 ? 2 * PAIR_WORDS : 40));
      end
      load_pair(slot);
      send_pair(slot);
    end
  endtask

  // A burst on A, on B or on both at the same units, as on the line
  task automatic test_bursts();
    int order[$];
    shuffled(order, 1, 40);
    for (int pair = 0; pair < pairs; pair++) begin
      int slot = new_slot(pair == 0 || fr_fec_tb_random(4) == 0);
      int burst = next_of(order, 1, 40);
      int where = fr_fec_tb_random(3);
      int kind = fr_fec_tb_random(2) != 0 ? KIND_BURST_FULL : KIND_BURST;
      int draw = fr_fec_tb_random(8);
      int first = draw == 0 ? 0 : draw == 1 ? CODE_N - burst : pick(0, CODE_N - burst);
      for (int codeword = 0; codeword < CODEWORDS; codeword++) begin
        if (where == 2 || where == codeword) make(slot, codeword, kind, burst, first);
        else make(slot, codeword, KIND_RANDOM, pick(0, 4));
      end
      load_pair(slot);
      send_pair(slot);
    end
  endtask

  function automatic int mixed_count();
    int draw = fr_fec_tb_random(4);
    return draw == 0 ? 0 : draw == 3 ? pick(T + 1, 40) : pick(1, T);
  endfunction

  task automatic test_modes();
    toggle_modes = 1'b1;
    for (int pair = 0; pair < pairs; pair++) begin
      int slot = new_slot(pair == 0 || fr_fec_tb_random(4) == 0);
      make(slot, 0, KIND_RANDOM, mixed_count());
      make(slot, 1, KIND_RANDOM, mixed_count());
      load_pair(slot);
      send_pair(slot);
      if (fr_fec_tb_random(3) == 0) idles(pick(1, 3));
    end
  endtask

  // A pair cut after each word in turn, then at random
  task automatic test_discard();
    int order[$];
    shuffled(order, 0, PAIR_WORDS - 2);
    for (int pair = 0; pair < pairs; pair++) begin
      int slot = new_slot(pair == 0 || fr_fec_tb_random(4) == 0);
      make(slot, 0, KIND_RANDOM, mixed_count());
      make(slot, 1, KIND_RANDOM, mixed_count());
      load_pair(slot);
      if (pair % 2 == 1) begin
        int cut = next_of(order, 0, PAIR_WORDS - 2);
        for (int index = 0; index <= cut; index++) send(slot, index);
        idles(fr_fec_tb_random(3));
        pulse_discard();
        idles(fr_fec_tb_random(4));
      end else begin
        send_pair(slot);
      end
    end
  endtask

  // Gaps inside and between pairs, and now and then a drained decoder
  task automatic test_gaps();
    for (int pair = 0; pair < pairs; pair++) begin
      int slot = new_slot(pair == 0 || fr_fec_tb_random(4) == 0);
      make(slot, 0, KIND_RANDOM, pick(0, 40));
      make(slot, 1, KIND_RANDOM, pick(0, 40));
      load_pair(slot);
      send_pair(slot, 4);
      if (fr_fec_tb_random(8) == 0) idles(DRAIN_EDGES);
      else idles(fr_fec_tb_random(6));
    end
  endtask

  // Resets inside a pair, between pairs and while pairs are decoded
  task automatic test_reset();
    for (int pair = 0; pair < pairs; pair++) begin
      int slot = new_slot(pair == 0 || fr_fec_tb_random(4) == 0);
      int draw = fr_fec_tb_random(12);
      make(slot, 0, KIND_RANDOM, mixed_count());
      make(slot, 1, KIND_RANDOM, mixed_count());
      load_pair(slot);
      if (draw == 0) begin
        int cut = pick(0, PAIR_WORDS - 1);
        for (int index = 0; index < cut; index++) send(slot, index);
        pulse_reset(pick(1, 4));
        idles(fr_fec_tb_random(3));
      end else if (draw == 1) begin
        send_pair(slot);
        idles(fr_fec_tb_random(EVENT_EDGE + 2));
        pulse_reset(pick(1, 4));
        idles(fr_fec_tb_random(3));
      end else begin
        send_pair(slot);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int checks;

    if (!$value$plusargs("test=%s", test_name)) test_name = "count_low";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pairs=%d", pairs)) pairs = 48;
    verbose = $test$plusargs("verbose");
    fr_fec_tb_seed(seed);
    foreach (check_failures[check]) check_failures[check] = 0;
    if (fr_fec_tb_selftest() != 0) mismatch(RUN, "reference self test failed");

    // Unit latencies against the block's
    if (OUTPUT_EDGE + PAIR_WORDS - 1 != DECODE_LATENCY) begin
      mismatch(RUN, $sformatf(
               "unit latencies add up to %0d, DECODE_LATENCY is %0d",
               OUTPUT_EDGE + PAIR_WORDS - 1,
               DECODE_LATENCY
               ));
    end
    if (COUNT_LATENCY != 2) mismatch(RUN, $sformatf("COUNT_LATENCY is %0d, not 2", COUNT_LATENCY));

    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    idles(2);

    case (test_name)
      "count_low":     test_counts(0, T);
      "count_high":    test_counts(T + 1, 40);
      "count_mixed":   test_counts(0, 40);
      "short_locator": test_short_locator();
      "positions":     test_positions();
      "bursts":        test_bursts();
      "modes":         test_modes();
      "discard":       test_discard();
      "gaps":          test_gaps();
      "reset":         test_reset();
      default:         mismatch(RUN, $sformatf("unknown test %s", test_name));
    endcase

    idles(DRAIN_EDGES);
    foreach (output_due[due]) mismatch(RUN, $sformatf("word still due at edge %0d", due));
    foreach (event_due[due]) mismatch(RUN, $sformatf("event still due at edge %0d", due));

    checks = checked_syndromes + checked_keys + checked_decisions + checked_errors + checked_words + checked_events;
    if (checked_words == 0 || checked_events == 0) mismatch(RUN, "no pair was checked");
    if (failures == 0) begin
      $display(
          "PASS tb_fec_decoder %s seed %0d: %0d lanes, %0d pairs, %0d discarded, %0d resets, %0d checks (%0d words, %0d locators, %0d error words), %0d codewords flagged, %0d short locators",
          test_name, seed, LANES, pairs_made, pairs_discarded, resets, checks, checked_words,
          checked_lambdas, checked_errors, flagged_codewords, short_locators);
      $finish;
    end else begin
      $display(
          "FAIL tb_fec_decoder %s seed %0d: %0d mismatches (syndromes %0d, key %0d, decision %0d, error values %0d, output %0d, event %0d, run %0d)",
          test_name, seed, failures, check_failures[SYNDROMES], check_failures[KEY],
          check_failures[DECISION], check_failures[ERRORS], check_failures[OUTPUT],
          check_failures[EVENT], check_failures[RUN]);
      $fatal(1, "tb_fec_decoder failed");
    end
  end

endmodule
