// ============================================================================
// tb_core_smoke.sv
// Decoder core smoke test on encoded random codewords
// ============================================================================

`timescale 1ns / 1ps

module tb_core_smoke;
  import fr_fec_pkg::*;

  import "DPI-C" function void smoke_seed(input int seed);
  import "DPI-C" function void smoke_case_random(input int errors);
  import "DPI-C" function void smoke_case_places(
    input int places[T],
    input int count
  );
  import "DPI-C" function void smoke_case_neighbour();
  import "DPI-C" function void smoke_case_short_lambda();
  import "DPI-C" function int smoke_received(input int k);
  import "DPI-C" function int smoke_expected(input int k);
  import "DPI-C" function int smoke_random(input int limit);
  import "DPI-C" function int smoke_is_codeword(input int word[CODE_N]);
  import "DPI-C" function int smoke_self_check();

  // Cases of each random error count and copies of the directed cases
  localparam int FEW_COPIES = 4;
  localparam int MANY_COPIES = 2;
  localparam int MOST_ERRORS = 40;
  localparam int DIRECTED_COPIES = 3;
  localparam int DRAIN_CLOCKS = DECODE_LATENCY + 4 * PAIR_WORDS;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              valid = 1'b0;
  logic              start = 1'b0;
  logic              last = 1'b0;
  logic              discard = 1'b0;
  symbols_t          symbols = '0;
  fr_fec_syndromes_t syndromes;
  fr_fec_key_t       key;
  fr_fec_decision_t  decision;
  fr_fec_errors_t    errors;

  always #1 clk = ~clk;

  fr_fec_syndrome u_syndrome (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (valid),
      .start    (start),
      .last     (last),
      .discard  (discard),
      .symbols  (symbols),
      .syndromes(syndromes)
  );

  fr_fec_kes u_kes (
      .clk      (clk),
      .rst_n    (rst_n),
      .syndromes(syndromes),
      .key      (key)
  );

  fr_fec_chien u_chien (
      .clk     (clk),
      .rst_n   (rst_n),
      .key     (key),
      .decision(decision),
      .errors  (errors)
  );

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------
  // A random case above T has no known answer, and only the distance rule
  // checks it. The short lambda case has S0 = 1 and Sj = alpha^(100(j-1)),
  // whose lambda has one root and L = 2. The neighbour case has T + 1 errors
  // and lies T from another codeword.
  typedef enum {
    CASE_RANDOM,
    CASE_PLACES,
    CASE_NEIGHBOUR,
    CASE_SHORT_LAMBDA
  } case_kind_e;

  class smoke_case;
    case_kind_e kind;
    int         errors;
    int         symbols_due;
    int         received    [CODE_N];
    int         expected    [CODE_N];
    int         decoded     [CODE_N];
    logic       correctable;
    int         symbols;
    int         next_word;

    function new(case_kind_e kind, int errors, int places[T]);
      this.kind   = kind;
      this.errors = errors;
      case (kind)
        CASE_RANDOM:    smoke_case_random(errors);
        CASE_PLACES:    smoke_case_places(places, errors);
        CASE_NEIGHBOUR: smoke_case_neighbour();
        default:        smoke_case_short_lambda();
      endcase
      symbols_due = (kind == CASE_NEIGHBOUR) ? T : errors;
      for (int k = 0; k < CODE_N; k++) begin
        received[k] = smoke_received(k);
        expected[k] = smoke_expected(k);
        decoded[k]  = 0;
      end
      next_word = 0;
    endfunction

    // The decoder must correct exactly the expected errors
    function bit known();
      return kind == CASE_PLACES || kind == CASE_NEIGHBOUR || (kind == CASE_RANDOM && errors <= T);
    endfunction

    function string name();
      return $sformatf("%s with %0d errors", kind.name(), errors);
    endfunction
  endclass

  smoke_case pending                [$];
  smoke_case keyed                  [$];
  smoke_case decided                [$];

  int        failures = 0;
  int        finished = 0;
  int        sent = 0;
  int        dropped = 0;
  int        known_seen = 0;
  int        short_lambda_seen = 0;
  int        corrected_many = 0;
  int        uncorrectable_many = 0;

  task automatic fail(input string message);
    failures++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------
  // Inputs change at the falling edge and hold for one clock
  task automatic idle(input logic discard_only = 1'b0);
    @(negedge clk);
    valid   = 1'b0;
    start   = 1'b0;
    last    = 1'b0;
    discard = discard_only;
  endtask

  // Words of a pair, with gaps of one to three clocks at the given chance in
  // sixteen
  task automatic send_words(input int words[CODE_N], input int count, input int gap_chance);
    for (int w = 0; w < count; w++) begin
      while (smoke_random(
          16
      ) < gap_chance) begin
        repeat (1 + smoke_random(3)) idle();
      end
      @(negedge clk);
      valid   = 1'b1;
      start   = w == 0;
      last    = w == PAIR_WORDS - 1;
      discard = 1'b0;
      for (int u = 0; u < UNITS; u++) begin
        symbols[u] = SYMBOL_W'(words[w*UNITS+u]);
      end
    end
  endtask

  // A pair cut short and discarded, the discard alone in its clock as the
  // gearbox sends it, right after the last word or after a gap
  task automatic send_dropped();
    int words[CODE_N];
    for (int k = 0; k < CODE_N; k++) begin
      words[k] = smoke_random(1 << SYMBOL_W);
    end
    send_words(words, 1 + smoke_random(PAIR_WORDS - 1), 0);
    repeat (smoke_random(3)) idle();
    idle(1'b1);
    dropped++;
  endtask

  task automatic send_case(input smoke_case item, input int gap_chance);
    pending.push_back(item);
    send_words(item.received, PAIR_WORDS, gap_chance);
    sent++;
  endtask

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------
  function automatic int degree(input fr_fec_key_t value);
    degree = 0;
    for (int i = 0; i <= T; i++) begin
      if (value.lambda[i] != '0) degree = i;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && key.valid) begin
      if (pending.size() == 0) begin
        fail("key without a pair");
      end else begin
        automatic smoke_case item = pending.pop_front();
        if (item.known() &&
            (int'(key.length) != item.symbols_due || key.nonzero != (item.symbols_due != 0))) begin
          fail($sformatf("%s: key length %0d, nonzero %0b", item.name(), key.length, key.nonzero));
        end
        if (item.kind == CASE_SHORT_LAMBDA && (key.length != 2 || degree(key) != 1)) begin
          fail($sformatf("short lambda case: length %0d, degree %0d", key.length, degree(key)));
        end
        keyed.push_back(item);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && decision.valid) begin
      if (keyed.size() == 0) begin
        fail("decision without a key");
      end else begin
        automatic smoke_case item = keyed.pop_front();
        item.correctable = decision.correctable;
        item.symbols     = int'(decision.symbols);
        if (item.known()) begin
          if (!decision.correctable || item.symbols != item.symbols_due ||
              decision.nonzero != (item.symbols_due != 0)) begin
            fail($sformatf(
                 "%s: correctable %0b, symbols %0d, nonzero %0b",
                 item.name(),
                 decision.correctable,
                 decision.symbols,
                 decision.nonzero
                 ));
          end
        end else if (item.kind == CASE_SHORT_LAMBDA) begin
          if (decision.correctable || !decision.nonzero) begin
            fail("short lambda case taken as correctable");
          end
        end else if (!decision.nonzero) begin
          fail($sformatf("%s: every syndrome zero", item.name()));
        end
        decided.push_back(item);
      end
    end

    if (rst_n && errors.valid) begin
      if (decided.size() == 0) begin
        fail("error values without a decision");
      end else begin
        automatic smoke_case item = decided[0];
        if (int'(errors.index) != item.next_word) begin
          fail($sformatf("error word %0d where %0d was due", errors.index, item.next_word));
        end
        for (int u = 0; u < UNITS; u++) begin
          item.decoded[item.next_word*UNITS+u] = int'(errors.value[u]);
        end
        item.next_word++;
        if (item.next_word == PAIR_WORDS) begin
          void'(decided.pop_front());
          check_values(item);
        end
      end
    end
  end

  // A correctable word must end as a codeword within T of the received one,
  // and a known case as exactly the expected codeword
  task automatic check_values(input smoke_case item);
    int word[CODE_N];
    int changed = 0;
    int wrong = 0;
    finished++;
    if (item.known()) known_seen++;
    if (item.kind == CASE_SHORT_LAMBDA) short_lambda_seen++;
    if (!item.correctable) begin
      if (item.kind == CASE_RANDOM && !item.known()) uncorrectable_many++;
      return;
    end
    for (int k = 0; k < CODE_N; k++) begin
      word[k] = item.received[k] ^ item.decoded[k];
      if (item.decoded[k] != 0) changed++;
      if (item.known() && item.decoded[k] != item.expected[k]) begin
        if (wrong == 0) begin
          fail($sformatf(
               "%s: symbol %0d error value %0h, expected %0h",
               item.name(),
               k,
               item.decoded[k],
               item.expected[k]
               ));
        end
        wrong++;
      end
    end
    if (changed != item.symbols || changed > T) begin
      fail($sformatf("%s: %0d symbols changed, %0d reported", item.name(), changed, item.symbols));
    end
    if (smoke_is_codeword(word) == 0) begin
      fail($sformatf("%s: corrected word is no codeword", item.name()));
    end
    if (item.kind == CASE_RANDOM && !item.known()) corrected_many++;
  endtask

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  // First and last unit of every word, for the cases at the word edges
  function automatic void edge_places(output int first[T], output int final_places[T]);
    int places[2*PAIR_WORDS];
    for (int w = 0; w < PAIR_WORDS; w++) begin
      places[2*w]   = w * UNITS;
      places[2*w+1] = w * UNITS + UNITS - 1;
    end
    for (int n = 0; n < T; n++) begin
      first[n]        = places[n];
      final_places[n] = places[2*PAIR_WORDS-T+n];
    end
  endfunction

  initial begin
    automatic int seed = 1;
    smoke_case    schedule    [$];
    smoke_case    item;
    int           first_places[T];
    int           final_places[T];
    int           no_places   [T];
    int           gap_chance;

    no_places = '{default: 0};
    void'($value$plusargs("seed=%d", seed));
    smoke_seed(seed);
    if (smoke_self_check() == 0) fail("encoder self-check");

    for (int n = 0; n <= T; n++) begin
      for (int copy = 0; copy < FEW_COPIES; copy++) begin
        item = new(CASE_RANDOM, n, no_places);
        schedule.push_back(item);
      end
    end
    for (int n = T + 1; n <= MOST_ERRORS; n++) begin
      for (int copy = 0; copy < MANY_COPIES; copy++) begin
        item = new(CASE_RANDOM, n, no_places);
        schedule.push_back(item);
      end
    end
    edge_places(first_places, final_places);
    for (int copy = 0; copy < DIRECTED_COPIES; copy++) begin
      item = new(CASE_SHORT_LAMBDA, 0, no_places);
      schedule.push_back(item);
      item = new(CASE_NEIGHBOUR, T + 1, no_places);
      schedule.push_back(item);
      item = new(CASE_PLACES, T, first_places);
      schedule.push_back(item);
      item = new(CASE_PLACES, T, final_places);
      schedule.push_back(item);
    end
    for (int index = schedule.size() - 1; index > 0; index--) begin
      automatic int other = smoke_random(index + 1);
      automatic smoke_case held = schedule[index];
      schedule[index] = schedule[other];
      schedule[other] = held;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Runs of pairs back to back alternate with runs that have gaps
    for (int index = 0; index < schedule.size(); index++) begin
      if (index % 16 == 0) gap_chance = (index % 32 == 0) ? 0 : 3;
      if (smoke_random(10) == 0) send_dropped();
      send_case(schedule[index], gap_chance);
    end
    repeat (DRAIN_CLOCKS) idle();

    if (finished != sent || pending.size() != 0 || keyed.size() != 0 || decided.size() != 0) begin
      fail($sformatf("%0d of %0d pairs finished", finished, sent));
    end
    if (short_lambda_seen != DIRECTED_COPIES) fail("short lambda cases missing");
    $display("tb_core_smoke: %0d pairs (%0d with a known result), %0d dropped", sent, known_seen,
             dropped);
    $display("tb_core_smoke: random above T: %0d uncorrectable, %0d corrected", uncorrectable_many,
             corrected_many);
    if (failures == 0) begin
      $display("PASS tb_core_smoke seed %0d", seed);
    end else begin
      $display("FAIL tb_core_smoke seed %0d, %0d failures", seed, failures);
    end
    $finish;
  end

endmodule
