// ============================================================================
// tb_mlse.sv
// Unit testbench of the MLSE against the model
// ============================================================================

module tb_mlse;
  import fr_pkg::*;

  import "DPI-C" function void fr_mlse_tb_observe(
    input int step,
    input int y,
    input int a,
    input int nrz
  );
  import "DPI-C" function int fr_mlse_tb_block(input int previous_nrz);
  import "DPI-C" function int fr_mlse_tb_decision(input int index);

  localparam int REPORT_LIMIT = 10;
  localparam int FLUSH_WORDS = DETECT_WORDS + 2;

  typedef enum int {
    ZERO,
    TIE,
    FULL_SCALE,
    CORNER,
    UNIFORM,
    CHANNEL,
    SWITCHING,
    KINDS
  } kind_t;

  typedef enum int {
    STEADY,
    RANDOM_GAPS,
    EVERY_WORD,
    LONG_GAPS,
    GAP_KINDS
  } gaps_t;

  logic           clk = 1'b0;
  logic           rst_n;
  logic           in_valid;
  sample_word_t   in_data;
  fr_dp_cfg_t     in_cfg;
  decision_word_t out_decision;

  always #5 clk = ~clk;

  fr_mlse u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_data     (in_data),
      .in_cfg      (in_cfg),
      .out_decision(out_decision)
  );

  // --------------------------------------------------------------------------
  // Observations since the last reset
  // --------------------------------------------------------------------------
  int sample_history[$];
  int word_a        [$];
  int word_nrz      [$];

  function automatic int sample_at(input int m);
    return (m < 0) ? 0 : sample_history[m];
  endfunction

  function automatic int a_at(input int m);
    return (m < 0) ? 0 : word_a[m/SYMBOLS];
  endfunction

  function automatic int nrz_at(input int m);
    return (m < 0) ? 0 : word_nrz[m/SYMBOLS];
  endfunction

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  int errors = 0;
  int words_checked = 0;
  int decisions_checked = 0;
  int largest_spread = 0;
  int zero_words = 0;
  int bubbles = 0;
  int resets = 0;

  task automatic check_word(input int word);
    for (int block = 0; block < MLSE_BLOCKS; block++) begin
      int first;
      int spread;
      first = SYMBOLS * word + MLSE_BLOCK * block;
      for (int step = 0; step < MLSE_STEPS; step++) begin
        int m;
        m = first - MLSE_WARMUP + step;
        fr_mlse_tb_observe(step, sample_at(m), a_at(m), nrz_at(m));
      end
      spread = fr_mlse_tb_block(nrz_at(first - MLSE_WARMUP - 1));
      if (spread > largest_spread) largest_spread = spread;
      if (spread > SPREAD_BOUND) begin
        errors++;
        $display("ERROR: model spread %0d above the bound in word %0d block %0d", spread, word,
                 block);
      end
      for (int index = 0; index < MLSE_BLOCK; index++) begin
        int slot;
        int expected;
        slot = MLSE_BLOCK * block + index;
        expected = fr_mlse_tb_decision(index);
        decisions_checked++;
        if ($isunknown(out_decision[slot]) || int'(out_decision[slot]) != expected) begin
          errors++;
          if (errors <= REPORT_LIMIT) begin
            $display("ERROR: word %0d slot %0d decision %0d, model %0d", word, slot,
                     out_decision[slot], expected);
          end
        end
      end
    end
    words_checked++;
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // Words are driven at the falling edge. Word j taken at edge c is checked
  // at the falling edge after c+1, where the output holds word j - 52.
  int   segment_words;
  int   next_word;
  int   pending   [$];
  kind_t kind;
  gaps_t gaps;
  int   segment_a;
  int   segment_nrz;
  int   channel_previous;

  function automatic int saturate(input int value);
    return (value > 127) ? 127 : (value < -128) ? -128 : value;
  endfunction

  function automatic int full_scale();
    return $urandom_range(0, 1) ? 127 : -128;
  endfunction

  task automatic make_word(output sample_word_t data, output int a, output int nrz);
    a   = segment_a;
    nrz = segment_nrz;
    case (kind)
      ZERO: begin
        a   = 0;
        nrz = 0;
      end
      TIE: begin
        a   = $urandom_range(0, 3) == 0 ? 0 : int'($signed(8'($urandom)));
        nrz = $urandom_range(0, 3) == 0;
      end
      FULL_SCALE: begin
        a   = full_scale();
        nrz = $urandom_range(0, 3) == 0;
      end
      CORNER: begin
        a   = $urandom_range(0, 1) ? -128 : 127;
        nrz = 0;
      end
      UNIFORM: begin
        if ($urandom_range(0, 2) == 0) a = int'($signed(8'($urandom)));
        if ($urandom_range(0, 3) == 0) nrz = !nrz;
      end
      SWITCHING: begin
        a   = $urandom_range(0, 1) ? segment_a : -segment_a;
        nrz = next_word % 2;
      end
      default: ;
    endcase
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      int y;
      case (kind)
        ZERO, TIE: y = 0;
        FULL_SCALE: y = full_scale();
        CORNER: y = (a < 0) ? -128 : ($urandom_range(0, 1) ? 127 : -128);
        UNIFORM: y = int'($signed(8'($urandom)));
        default: begin
          int symbol;
          symbol = nrz ? 3 * $urandom_range(0, 1) : $urandom_range(0, 3);
          y = saturate(int'(level_of(2'(symbol))) + ((a * int'(level_of(2'(channel_previous)))) >>> 7)
                       + $urandom_range(0, 24) - 12);
          channel_previous = symbol;
        end
      endcase
      data[slot] = 8'(y);
    end
  endtask

  function automatic logic bubble_now();
    case (gaps)
      RANDOM_GAPS: return $urandom_range(0, 9) < 3;
      EVERY_WORD:  return in_valid;
      LONG_GAPS:   return $urandom_range(0, 15) == 0 || (!in_valid && $urandom_range(0, 4) != 0);
      default:     return 1'b0;
    endcase
  endfunction

  task automatic start_segment(input kind_t new_kind, input gaps_t new_gaps);
    kind        = new_kind;
    gaps        = new_gaps;
    segment_a   = int'($signed(8'($urandom)));
    segment_nrz = $urandom_range(0, 1);
    if (kind == CHANNEL || kind == SWITCHING) segment_a = $urandom_range(0, 154) - 77;
  endtask

  task automatic restart();
    sample_history.delete();
    word_a.delete();
    word_nrz.delete();
    pending.delete();
    next_word = 0;
  endtask

  // One falling edge: check the word taken two edges back, then drive
  task automatic tick(input logic reset_now);
    @(negedge clk);
    if (pending.size() == 2) begin
      int word;
      word = pending.pop_front();
      if (word >= DETECT_WORDS) check_word(word - DETECT_WORDS);
    end
    if (reset_now) begin
      rst_n    = 1'b0;
      in_valid = $urandom_range(0, 1);
      in_data  = '1;
      restart();
      return;
    end
    rst_n = 1'b1;
    if (bubble_now()) begin
      in_valid = 1'b0;
      in_data  = {SYMBOLS{8'($urandom)}};
      in_cfg.mlse_a = 8'($urandom);
      in_cfg.mode.nrz = $urandom_range(0, 1);
      bubbles++;
      pending.push_back(-1);
    end else begin
      sample_word_t data;
      int a;
      int nrz;
      make_word(data, a, nrz);
      in_valid = 1'b1;
      in_data  = data;
      in_cfg   = $urandom_range(0, 1) ? '1 : '0;
      in_cfg.mlse_a = 8'(a);
      in_cfg.mode.nrz = nrz[0];
      for (int slot = 0; slot < SYMBOLS; slot++) sample_history.push_back(int'($signed(data[slot])));
      word_a.push_back(a);
      word_nrz.push_back(nrz);
      if (kind == ZERO || kind == TIE) zero_words++;
      pending.push_back(next_word);
      next_word++;
    end
  endtask

  task automatic run_segment(input kind_t new_kind, input gaps_t new_gaps, input int words);
    int start;
    start_segment(new_kind, new_gaps);
    start = next_word;
    while (next_word < start + words) tick(1'b0);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // Shorter segments for the slower builds
    if (!$value$plusargs("segment_words=%d", segment_words)) segment_words = 90;
    void'($urandom(seed));
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_data  = '0;
    in_cfg   = '0;
    channel_previous = 0;
    restart();
    start_segment(ZERO, STEADY);
    repeat (3) tick(1'b1);

    // Directed: ties, the full-scale corner, then every kind under every gap
    run_segment(ZERO, STEADY, segment_words);
    run_segment(TIE, EVERY_WORD, segment_words);
    run_segment(CORNER, STEADY, segment_words);
    for (int gap = 0; gap < GAP_KINDS; gap++) begin
      for (int segment = 0; segment < KINDS; segment++) begin
        run_segment(kind_t'(segment), gaps_t'(gap), (segment_words + 2) / 3);
      end
    end
    run_segment(CHANNEL, STEADY, segment_words);

    // Reset with words in flight, then random segments
    for (int round = 0; round < 4; round++) begin
      repeat ($urandom_range(1, 3)) tick(1'b1);
      resets++;
      for (int segment = 0; segment < 6; segment++) begin
        run_segment(kind_t'($urandom_range(0, KINDS - 1)), gaps_t'($urandom_range(0, GAP_KINDS - 1)),
                    $urandom_range(5, segment_words));
      end
    end
    run_segment(UNIFORM, RANDOM_GAPS, FLUSH_WORDS);
    repeat (3) tick(1'b0);

    if (errors == 0 && words_checked > 0) begin
      $display("PASS tb_mlse: %0d symbols, seed %0d, %0d words and %0d decisions checked, %0d words of zero samples, %0d bubbles, %0d resets, largest model spread %0d",
               SYMBOLS, seed, words_checked, decisions_checked, zero_words, bubbles, resets,
               largest_spread);
      $finish;
    end else begin
      $display("FAIL tb_mlse: %0d errors, %0d words checked", errors, words_checked);
      $fatal(1, "tb_mlse failed");
    end
  end

endmodule
