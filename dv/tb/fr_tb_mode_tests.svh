// ============================================================================
// fr_tb_mode_tests.svh
// MLSE and run-time mode tests of fr_tb
// ============================================================================

// verilog_format: off
localparam int VITERBI_BLOCK     = 16;
localparam int VITERBI_WARMUP    = 16;
localparam int VITERBI_LOOKAHEAD = 12;
localparam int VITERBI_STEPS     = VITERBI_WARMUP + VITERBI_BLOCK + VITERBI_LOOKAHEAD;
localparam int VITERBI_SPREAD    = 12288;
localparam int SPREAD_SETUP_A    = -126;
localparam int SPREAD_PEAK_A     = -84;
localparam int SPREAD_PEAK       = 8395;
localparam int VITERBI_BLOCKS    = SYMBOLS / VITERBI_BLOCK;
localparam int POST_CURSOR_A     = 77;
localparam int SWITCH_BAD_WORDS  = 4;
// verilog_format: on

// Totals of the independent reference over the words it decided
typedef struct {
  int words;
  int mismatches;
  int compares;
  int ties;
  int spread;
} reference_totals_t;

class fr_tb_mode_tests extends fr_tb_cdr_tests;

  // verilog_format: off
  fr_tb_config   shadow_set;
  fr_tb_config   applied        [int];
  int            constant_from_tag;
  fr_tb_apb_item status_reads   [$];

  // Per aligned word of the reference, from the tags
  int            reference_y    [$];
  int            reference_a    [$];
  bit            reference_nrz  [$];
  // verilog_format: on

  function new(string test_name, int unsigned seed, string cases_dir);
    super.new(test_name, seed, cases_dir);
    constant_from_tag = 0;
  endfunction

  // ==========================================================================
  // Settings and applies
  // ==========================================================================
  // Unity trims and a unity FFE, with the detectors set for the 1 + 0.6D
  // channel
  function fr_tb_config unity_config(bit nrz, bit gray, bit precode, bit mlse, int h1, int a);
    fr_tb_config config_set;
    config_set         = new();
    config_set.order   = afe_order;
    config_set.nrz     = nrz;
    config_set.gray    = gray;
    config_set.precode = precode;
    config_set.mlse    = mlse;
    config_set.h1      = h1;
    config_set.mlse_a  = a;
    return config_set;
  endfunction

  // Every shadow register, then APPLY, with the applied set kept under its tag
  task apply_set(fr_tb_config config_set);
    shadow_set = config_set.copy();
    load_config(config_set);
    applied[apply_count] = config_set.copy();
  endtask

  // Some registers of the set written alone, then APPLY
  task apply_register(fr_tb_config config_set, addr_t addr, addr_t other = addr);
    addr_t addrs [$];
    data_t values[$];
    config_set.shadow_writes(addrs, values);
    foreach (addrs[i]) begin
      if (addrs[i] == addr || addrs[i] == other) write(addrs[i], values[i], 4'hF, 0);
    end
    shadow_set = config_set.copy();
    apply();
    applied[apply_count] = config_set.copy();
  endtask

  function fr_tb_config set_of_tag(int tag);
    if (!applied.exists(tag)) fail($sformatf("no settings kept for tag %0d", tag));
    return applied[tag];
  endfunction

  task set_prbs(int word_errors, int bad_words, bit reseed = 1'b0);
    write(FR_PRBS_CTRL, (reseed ? PRBS_CTRL_RESEED : 0) | data_t'({8'h0, 8'(bad_words), 7'h0,
                                                                   9'(word_errors)}), 4'hF, 0);
  endtask

  // ==========================================================================
  // Independent detectors for constant FFE inputs
  // ==========================================================================
  function int level_sign(int d);
    return 2 * d - 3;
  endfunction

  function bit in_state_set(int state, bit nrz);
    return !nrz || state == 0 || state == 3;
  endfunction

  function int round_shift(longint value, int shift);
    if (shift == 0) return int'(value);
    return int'((value + (longint'(1) << (shift - 1))) >>> shift);
  endfunction

  function int saturate8(longint value);
    if (value > 127) return 127;
    if (value < -128) return -128;
    return int'(value);
  endfunction

  function int branch_metric(int y, int a, int from, int to);
    int u;
    int square;
    int product;
    u       = 128 * level_sign(to) + a * level_sign(from);
    square  = (3 * u * u) >>> 9;
    product = (a * y) >>> 4;
    return square - 8 * level_sign(to) * y - level_sign(from) * product;
  endfunction

  function bit metric_below(int first, int second);
    shortint difference;
    difference = shortint'(first - second);
    return difference < 0;
  endfunction

  // One sliding block, with the ties and the largest spread of a state set
  function void viterbi_block(input int y[VITERBI_STEPS], input int a[VITERBI_STEPS],
                              input bit nrz[VITERBI_STEPS], input bit previous_nrz,
                              output int decision[VITERBI_BLOCK], inout reference_totals_t totals);
    int metric  [4];
    int next    [4];
    int survivor[VITERBI_STEPS][4];
    int state;
    int best;
    bit found;
    foreach (metric[x]) metric[x] = 0;
    foreach (next[x]) next[x] = 0;
    for (int step = 0; step < VITERBI_STEPS; step++) begin
      bit prior_nrz;
      prior_nrz = step == 0 ? previous_nrz : nrz[step-1];
      for (int to = 0; to < 4; to++) begin
        if (!in_state_set(to, nrz[step])) continue;
        found = 1'b0;
        best  = 0;
        for (int from = 0; from < 4; from++) begin
          int candidate;
          if (!in_state_set(from, prior_nrz)) continue;
          candidate = (metric[from] + branch_metric(y[step], a[step], from, to)) & 32'hFFFF;
          if (found) begin
            totals.compares++;
            if (shortint'(candidate - best) == 0) totals.ties++;
          end
          if (!found || metric_below(candidate, best)) begin
            best = candidate;
            survivor[step][to] = from;
            found = 1'b1;
          end
        end
        next[to] = best;
      end
      metric = next;
      for (int first = 0; first < 4; first++) begin
        for (int second = 0; second < 4; second++) begin
          shortint apart;
          if (!in_state_set(first, nrz[step]) || !in_state_set(second, nrz[step])) continue;
          apart = shortint'(metric[first] - metric[second]);
          if (int'(apart) > totals.spread) totals.spread = int'(apart);
        end
      end
    end

    // Best final state, ties to the lowest index, then the traceback
    found = 1'b0;
    state = 0;
    for (int x = 0; x < 4; x++) begin
      if (!in_state_set(x, nrz[VITERBI_STEPS-1])) continue;
      if (found) begin
        totals.compares++;
        if (shortint'(metric[x] - metric[state]) == 0) totals.ties++;
      end
      if (!found || metric_below(metric[x], metric[state])) state = x;
      found = 1'b1;
    end
    for (int step = VITERBI_STEPS - 1; step >= VITERBI_WARMUP; step--) begin
      if (step < VITERBI_WARMUP + VITERBI_BLOCK) decision[step-VITERBI_WARMUP] = state;
      state = survivor[step][state];
    end
  endfunction

  // Trimmed value of a silent ADC sample, equal in every group
  function int constant_sample(fr_tb_config config_set);
    longint product;
    product = longint'(-config_set.trim_offset[0]) * config_set.trim_gain[0] * config_set.agc;
    return saturate8(round_shift(product, 14));
  endfunction

  // FFE outputs and MLSE settings of every aligned word since the release,
  // each word with its own set and each sample with the trim of its own word
  function void reference_stream();
    int          words;
    int          sample;
    fr_tb_config config_set;
    words = aligned_tags.size();
    reference_y.delete();
    reference_a.delete();
    reference_nrz.delete();
    for (int word = 0; word < words; word++) begin
      config_set = set_of_tag(aligned_tags[word]);
      for (int i = 0; i < SYMBOLS; i++) begin
        longint sum;
        sum = 0;
        for (int k = 0; k < FFE_TAPS; k++) begin
          int index;
          index = SYMBOLS * word + i - 7 + config_set.cursor - k;
          sample = index < 0 ? 0 : constant_sample(set_of_tag(aligned_tags[index/SYMBOLS]));
          sum += longint'(config_set.tap[k]) * sample;
        end
        reference_y.push_back(saturate8(round_shift(sum, config_set.shift)));
        reference_a.push_back(config_set.mlse_a);
        reference_nrz.push_back(config_set.nrz);
      end
    end
  endfunction

  function void observation(int m, output int y, output int a, output bit nrz);
    if (m < 0) begin
      y   = 0;
      a   = 0;
      nrz = 1'b0;
    end else begin
      y   = reference_y[m];
      a   = reference_a[m];
      nrz = reference_nrz[m];
    end
  endfunction

  function void mlse_word(int word, output int decision[SYMBOLS], inout reference_totals_t totals);
    int y        [VITERBI_STEPS];
    int a        [VITERBI_STEPS];
    bit nrz      [VITERBI_STEPS];
    int block_out[VITERBI_BLOCK];
    int unused_y;
    int unused_a;
    bit previous_nrz;
    for (int b = 0; b < VITERBI_BLOCKS; b++) begin
      int start;
      start = SYMBOLS * word + VITERBI_BLOCK * b - VITERBI_WARMUP;
      for (int step = 0; step < VITERBI_STEPS; step++) begin
        observation(start + step, y[step], a[step], nrz[step]);
      end
      observation(start - 1, unused_y, unused_a, previous_nrz);
      viterbi_block(y, a, nrz, previous_nrz, block_out, totals);
      for (int i = 0; i < VITERBI_BLOCK; i++) decision[VITERBI_BLOCK*b+i] = block_out[i];
    end
  endfunction

  function int dfe_decision(fr_tb_config config_set, int y, int previous);
    int shift;
    int count;
    shift = round_shift(longint'(config_set.h1) * (LEVEL_UNIT * level_sign(previous)), 7);
    if (config_set.nrz) return y >= config_set.thresh[1] + shift ? 3 : 0;
    count = 0;
    foreach (config_set.thresh[j]) if (y >= config_set.thresh[j] + shift) count++;
    return count;
  endfunction

  function logic [1:0] decode(fr_tb_config config_set, int d, int previous);
    int g;
    if (config_set.nrz) return {1'b0, 1'(d >> 1) ^ (config_set.precode ? 1'(previous >> 1) : 1'b0)};
    g = config_set.precode ? (d + previous) % 4 : d;
    if (config_set.gray) return {1'(g >> 1), 1'(g >> 1) ^ 1'(g)};
    return 2'(g);
  endfunction

  // Every kept output word whose FFE inputs were all constant, decided by both
  // detectors from the stream and decoded with its own word's mode
  function void check_constant_words(output reference_totals_t totals);
    int          mlse_out  [SYMBOLS];
    int          selected;
    int          dfe_last;
    int          decode_last;
    int          first_word;
    data_word_t  expected;
    fr_tb_config config_set;
    totals     = '{0, 0, 0, 0, 0};
    reference_stream();
    dfe_last    = 0;
    decode_last = 0;
    first_word  = 0;
    while (first_word < aligned_tags.size() && aligned_tags[first_word] < constant_from_tag)
      first_word++;
    foreach (outputs[o]) begin
      int word;
      word = outputs[o].index;
      if (word + 1 >= aligned_tags.size()) break;
      config_set = set_of_tag(aligned_tags[word]);
      mlse_word(word, mlse_out, totals);
      for (int i = 0; i < SYMBOLS; i++) begin
        int dfe_out;
        dfe_out  = dfe_decision(config_set, reference_y[SYMBOLS*word+i], dfe_last);
        dfe_last = dfe_out;
        selected = config_set.mlse ? mlse_out[i] : dfe_out;
        expected[2*i+:2] = decode(config_set, selected, decode_last);
        decode_last = selected;
      end

      // Words within reach of a non-constant sample are decided but not held
      // to the reference
      if (constant_from_tag > 0 && word < first_word + 2) continue;
      totals.words++;
      if (outputs[o].data !== expected) begin
        if (totals.mismatches == 0) begin
          $display("tb: reference word %0d at edge %0d (tag %0d, mode 0x%0h, a %0d): %s", word,
                   outputs[o].at_edge, aligned_tags[word], config_set.mode_word(),
                   config_set.mlse_a, word_difference(expected, outputs[o].data));
        end
        totals.mismatches++;
      end
    end
    $display(
        "tb: reference detectors: %0d words, %0d mismatches, %0d ties in %0d comparisons, largest spread %0d",
        totals.words, totals.mismatches, totals.ties, totals.compares, totals.spread);
  endfunction

  // ==========================================================================
  // MLSE line codes on 1 + 0.6D
  // ==========================================================================
  // h1 of -77 sets the slicer against the post-cursor, so a clean link shows
  // that the MLSE decisions reach the output
  task test_mlse_line_code(bit nrz, bit gray, bit precode);
    reset_block(rng.range(2, 6));
    apply_set(unity_config(nrz, gray, precode, 1'b1, -POST_CURSOR_A, POST_CURSOR_A));
    set_dp_reset(1'b0);
    cycles(60 + DETECT_DELAY);
    check_clean_link(nrz, 200);

    // Noise that both detectors feel, compared word for word
    model_set("snr_db", nrz ? 14.0 : 21.0);
    for (int round = 0; round < 6; round++) begin
      cycles(rng.range(20, 60));
      read_any();
    end

    // Clean again, on both detectors in turn
    model_set("noise_rms", 0.0);
    write(FR_PRBS_CTRL, PRBS_CTRL_RESEED | 32'h0004_0040, 4'hF, 0);
    cycles(20 + DETECT_DELAY);
    check_clean_link(nrz, 150);
    apply_set(unity_config(nrz, gray, precode, 1'b0, POST_CURSOR_A, POST_CURSOR_A));
    cycles(20 + DETECT_DELAY);
    check_clean_link(nrz, 150);
    drain();
    check_accounting(1'b0);
    pass(900);
  endtask

  // ==========================================================================
  // Path-metric ties on constant inputs
  // ==========================================================================
  // A silent channel and equal trim offsets give a constant FFE input, so
  // every step of a block sees one value of y. With a = 0 the branch metric
  // does not depend on the previous state, so every comparison between
  // states of equal metric ties, and NRZ at y = 0 ties on every comparison.
  typedef struct {
    bit nrz;
    bit gray;
    int a;
    int y;
  } tie_case_t;

  function void tie_cases(ref tie_case_t cases[$]);
    cases = '{
        '{1'b1, 1'b0, 0, 0},
        '{1'b0, 1'b0, 0, 0},
        '{1'b0, 1'b1, 0, 24},
        '{1'b0, 1'b0, 0, -24},
        '{1'b0, 1'b0, 0, 48},
        '{1'b0, 1'b1, 0, -48},
        '{1'b0, 1'b0, 0, 72},
        '{1'b0, 1'b0, 77, 0},
        '{1'b1, 1'b0, 77, 0},
        '{1'b0, 1'b0, -128, 0},
        '{1'b1, 1'b0, 127, 0},
        '{1'b0, 1'b0, 64, 24}
    };
  endfunction

  // The trim offset gives -y at unity gain, and the FFE is unity
  function fr_tb_config constant_config(bit nrz, bit gray, bit mlse, int a, int y);
    fr_tb_config config_set;
    config_set = unity_config(nrz, gray, 1'b0, mlse, 0, a);
    for (int g = 0; g < GROUPS; g++) config_set.trim_offset[g] = -y;
    return config_set;
  endfunction

  // Changes of one case at a random word: the whole set, a alone, the mode
  // alone or the trims alone
  task apply_case(tie_case_t tie_case, bit mlse);
    fr_tb_config config_set;
    fr_tb_config whole_set;
    whole_set  = constant_config(tie_case.nrz, tie_case.gray, mlse, tie_case.a, tie_case.y);
    config_set = shadow_set.copy();
    case (rng.range(0, 3))
      0: apply_set(whole_set);
      1: begin
        config_set.mlse_a = whole_set.mlse_a;
        apply_register(config_set, FR_MLSE);
      end
      2: begin
        config_set.nrz  = whole_set.nrz;
        config_set.gray = whole_set.gray;
        config_set.mlse = whole_set.mlse;
        apply_register(config_set, FR_MODE);
      end
      default: begin
        config_set.trim_offset = whole_set.trim_offset;
        foreach (config_set.trim_offset[g]) begin
          write(FR_TRIM + addr_t'(4 * g), config_set.trim_word(g), 4'hF, 0);
        end
        shadow_set = config_set.copy();
        apply();
        applied[apply_count] = config_set.copy();
      end
    endcase
  endtask

  // NRZ at a = 0 and y = 0 must tie on every comparison of a block
  function void check_full_tie();
    int                y       [VITERBI_STEPS];
    int                a       [VITERBI_STEPS];
    bit                nrz     [VITERBI_STEPS];
    int                decision[VITERBI_BLOCK];
    reference_totals_t totals;
    totals = '{0, 0, 0, 0, 0};
    foreach (y[step]) begin
      y[step]   = 0;
      a[step]   = 0;
      nrz[step] = 1'b1;
    end
    viterbi_block(y, a, nrz, 1'b1, decision, totals);
    require(totals.compares > 0 && totals.ties == totals.compares, $sformatf(
            "NRZ at a = y = 0 tied %0d of %0d comparisons", totals.ties, totals.compares));
  endfunction

  task test_mlse_ties();
    tie_case_t         cases [$];
    reference_totals_t totals;
    int                order [$];
    check_full_tie();
    reset_block(rng.range(2, 6));
    tie_cases(cases);
    apply_set(constant_config(1'b1, 1'b0, 1'b1, 0, 0));
    keep_outputs = 1'b1;
    set_dp_reset(1'b0);

    // Each case for a few words, and then at random with random applies
    foreach (cases[i]) order.insert(rng.range(0, order.size()), i);
    foreach (order[i]) begin
      apply_case(cases[order[i]], 1'b1);
      cycles(rng.range(2, 14));
    end
    for (int round = 0; round < 40; round++) begin
      apply_case(cases[rng.range(0, cases.size() - 1)], rng.chance(85));
      cycles(rng.range(0, 12));
    end

    // Taps, shift and cursor under the constant input
    for (int round = 0; round < 12; round++) begin
      fr_tb_config config_set;
      config_set = shadow_set.copy();
      foreach (config_set.tap[k]) config_set.tap[k] = rng.range(-12, 12);
      config_set.cursor = rng.range(0, FFE_TAPS - 1);
      config_set.tap[config_set.cursor] = rng.range(40, 90);
      config_set.shift = rng.range(5, 7);
      config_set.mlse_a = rng.range(-128, 127);
      apply_set(config_set);
      cycles(rng.range(0, 10));
    end
    drain();
    check_constant_words(totals);
    require(totals.mismatches == 0, $sformatf(
            "%0d of %0d words differ from the reference detectors", totals.mismatches, totals.words
            ));
    require(totals.words >= 300 && totals.ties > 0, $sformatf(
            "%0d ties in %0d comparisons over %0d words", totals.ties, totals.compares, totals.words
            ));
    require(totals.spread <= VITERBI_SPREAD, $sformatf(
            "reference spread %0d above %0d", totals.spread, VITERBI_SPREAD));
    check_accounting(1'b0);
    pass(400);
  endtask

  // ==========================================================================
  // Full-scale inputs at the largest |a|
  // ==========================================================================
  task test_mlse_full_scale();
    fr_tb_config       config_set;
    reference_totals_t totals;
    counts_t           counts;
    int                edges [$];
    reset_block(rng.range(2, 6));
    config_set = full_scale_config(1'b1);
    config_set.mlse = 1'b1;
    config_set.mlse_a = -128;
    apply_set(config_set);
    set_dp_reset(1'b0);
    clear_counters();
    cycles(DETECT_DELAY + 20);

    // Saturating taps, a at both ends, PAM4 and NRZ, changed at random words
    for (int round = 0; round < 16; round++) begin
      config_set = shadow_set.copy();
      if (round >= 4) begin
        foreach (config_set.tap[k]) config_set.tap[k] = rng.chance(50) ? 127 : -128;
        config_set.cursor = rng.range(0, FFE_TAPS - 1);
        config_set.shift  = rng.range(3, 7);
      end
      config_set.mlse_a = round % 2 == 0 ? -128 : 127;
      config_set.nrz    = round % 8 >= 6;
      config_set.gray   = rng.chance(50);
      config_set.precode = rng.chance(30);
      apply_set(config_set);
      cycles(rng.range(5, 40));
    end
    cycles(DETECT_DELAY);
    check_snapshot(counts);
    require(counts.ffe_sat > 0, "no FFE saturation in the full-scale rounds");

    // Constant inputs at the ends of the FFE output, where the branch metrics
    // span SPREAD_BOUND at a = y = -128
    model_set("pulse[0]", 0.0);
    model_set("pulse[1]", 0.0);
    cycles(4);
    constant_from_tag = apply_count + 1;
    keep_outputs = 1'b1;
    for (int round = 0; round < 16; round++) begin
      config_set = constant_config(round % 4 == 3, 1'b0, 1'b1, round % 2 == 0 ? -128 : 127, 0);
      if (round < 8) begin
        // Trimmed sample -65 or 65 through a tap of 127 at shift 6 saturates
        config_set.tap[config_set.cursor] = 127;
        foreach (config_set.trim_offset[g]) config_set.trim_offset[g] = round % 4 < 2 ? 65 : -65;
      end else begin
        int offset;
        offset = rng.range(-128, 127);
        foreach (config_set.trim_offset[g]) config_set.trim_offset[g] = offset;
      end
      apply_set(config_set);
      cycles(rng.range(6, 30));
    end
    drain();
    check_constant_words(totals);
    require(totals.mismatches == 0 && totals.words >= 100, $sformatf(
            "%0d of %0d full-scale words differ from the reference detectors",
            totals.mismatches,
            totals.words
            ));
    require(totals.spread <= VITERBI_SPREAD, $sformatf(
            "reference spread %0d above %0d", totals.spread, VITERBI_SPREAD));
    check_accounting(1'b0);
    pass(500);
  endtask

  // ==========================================================================
  // Path-metric spread
  // ==========================================================================
  // Every FFE output is -128. While a stays near -128 the metrics of states
  // 1 to 3 climb above state 0, and the first step after a change of a then
  // takes states 0 and 3 apart from their common survivor 0. A block that
  // sees 32 steps at SPREAD_SETUP_A and the next at SPREAD_PEAK_A reaches
  // SPREAD_PEAK, the largest spread of any single change of a on this input.
  function fr_tb_config spread_config(int a);
    fr_tb_config config_set;
    config_set = constant_config(1'b0, 1'b0, 1'b1, a, 0);
    // Trimmed sample -65 through a tap of 127 at shift 6 saturates to -128
    config_set.tap[config_set.cursor] = 127;
    foreach (config_set.trim_offset[g]) config_set.trim_offset[g] = 65;
    return config_set;
  endfunction

  task test_mlse_spread();
    fr_tb_config       config_set;
    reference_totals_t totals;
    counts_t           counts;
    reset_block(rng.range(2, 6));
    config_set = spread_config(SPREAD_SETUP_A);
    apply_set(config_set);
    keep_outputs = 1'b1;
    set_dp_reset(1'b0);
    clear_counters();
    cycles(rng.range(2, 6));

    // a is held for at least three words before each change to the peak
    // value, so that some block sees 32 steps of it
    for (int round = 0; round < 10; round++) begin
      config_set.mlse_a = SPREAD_PEAK_A;
      apply_register(config_set, FR_MLSE);
      cycles(rng.range(0, 8));
      config_set.mlse_a = SPREAD_SETUP_A;
      apply_register(config_set, FR_MLSE);
      cycles(rng.range(3, 10));
    end
    drain();
    check_snapshot(counts);
    require(counts.ffe_sat > 0, "no FFE saturation on the full-scale input");
    check_constant_words(totals);
    $display("tb: largest path-metric spread %0d, bound %0d", totals.spread, VITERBI_SPREAD);
    require(totals.mismatches == 0 && totals.words >= 100, $sformatf(
            "%0d of %0d words differ from the reference detectors", totals.mismatches, totals.words
            ));
    require(totals.spread <= VITERBI_SPREAD, $sformatf(
            "reference spread %0d above %0d", totals.spread, VITERBI_SPREAD));
    require(totals.spread >= SPREAD_PEAK, $sformatf(
            "reference spread %0d below the %0d of the pattern", totals.spread, SPREAD_PEAK));
    check_accounting(1'b0);
    pass(100);
  endtask

  // ==========================================================================
  // Mode switches under traffic
  // ==========================================================================
  // The receiver takes a new mode by APPLY and the transmitter switches on its
  // own schedule, up to ten words before or after it. The checker may lock on
  // a word that mixes both codes and then needs BAD_WORDS bad words, a reseed
  // and its seeding words again, so it must hold its lock from the word
  // BAD_WORDS + 2 * seeding words - 1 after the first clean one. WORD_ERRORS
  // is 1, so a garbage word passes as good only by a chance of 2^-16 or less.
  typedef struct {
    int     tag;
    bit     transmitter;
    longint symbol_low;
    longint symbol_high;
  } mode_event_t;

  function int seeding_words(bit nrz);
    int bits;
    bits = bits_per_word(nrz);
    return (31 + bits - 1) / bits;
  endfunction

  function void switch_transmitter(fr_tb_config config_set, inout mode_event_t event_item);
    // The transmitter runs ahead of the AFE by the span of its pulse, so the
    // first symbol of the new code lies within 16 of the newest one sampled
    event_item.transmitter = 1'b1;
    event_item.symbol_low  = afe_last_symbol + 1;
    event_item.symbol_high = afe_last_symbol + 16;
    set_transmitter(config_set.nrz, config_set.gray, config_set.precode);
  endfunction

  task read_status_for(int edges);
    fr_tb_apb_item item;
    int            last_edge;
    last_edge = edge_count + edges;
    while (edge_count < last_edge) begin
      item = post(1'b0, FR_STATUS, 0, 0, 0, 0);
      status_reads.push_back(item);
      finish(item);
    end
  endtask

  // Index of the first kept output word that meets the test, or -1
  function int first_output(int tag, longint symbol);
    foreach (outputs[o]) if (outputs[o].tag >= tag && outputs[o].first_symbol >= symbol) return o;
    return -1;
  endfunction

  function int first_touched(mode_event_t event_item);
    foreach (outputs[o]) begin
      if (outputs[o].tag >= event_item.tag) return o;
      if (event_item.transmitter && outputs[o].first_symbol + SYMBOLS - 1 >= event_item.symbol_low)
        return o;
    end
    return -1;
  endfunction

  // The lock bound of every switch against the STATUS reads between it and
  // the next one
  function void check_relock(const ref mode_event_t events[$], output int longest, output int reseeds);
    longest = 0;
    reseeds = 0;
    foreach (events[e]) begin
      int          clean;
      int          bound;
      int          next_touch;
      int          stable;
      int          reads;
      bit          unlocked;
      fr_tb_config config_set;
      config_set = set_of_tag(events[e].tag);
      clean = first_output(events[e].tag, events[e].transmitter ? events[e].symbol_high : 0);
      if (clean < 0) fail($sformatf("switch %0d reached no output word", e));
      bound = clean + SWITCH_BAD_WORDS + 2 * seeding_words(config_set.nrz) - 1;
      next_touch = e + 1 < events.size() ? first_touched(events[e+1]) : outputs.size();
      if (next_touch < 0) next_touch = outputs.size();
      if (bound >= next_touch || bound >= outputs.size()) begin
        fail($sformatf("switch %0d: the bound word %0d lies past the next switch at %0d", e, bound,
                       next_touch));
      end

      // Reads that show the state after a word from the bound on, and up to
      // the last word the next switch leaves alone
      stable   = -1;
      reads    = 0;
      unlocked = 1'b0;
      foreach (status_reads[i]) begin
        int landed;
        int shown;
        landed = status_reads[i].edge_landed;
        shown  = -1;
        foreach (outputs[o]) if (outputs[o].at_edge + COUNT_LATENCY + 1 <= landed) shown = o;
        if (shown < clean - 1 || shown >= next_touch) continue;
        if ((status_reads[i].rdata & STATUS_PRBS_LOCKED) == 0) begin
          unlocked = 1'b1;
          stable   = -1;
          if (shown >= bound) begin
            fail($sformatf(
                 "switch %0d: STATUS read at edge %0d shows no lock after word %0d, the bound is word %0d",
                 e, landed, shown, bound));
          end
        end else if (stable < 0) begin
          stable = shown;
        end
        if (shown >= bound) reads++;
      end
      if (reads == 0) fail($sformatf("switch %0d: no STATUS read after the bound word", e));
      if (unlocked) reseeds++;
      if (stable >= 0 && stable - clean > longest) longest = stable - clean;
      if (trace) begin
        $display("tb: switch %0d to mode 0x%0h: clean from word %0d, bound %0d, locked from %0d",
                 e, config_set.mode_word(), clean, bound, stable);
      end
    end
  endfunction

  task test_mode_switch();
    fr_tb_config config_set;
    mode_event_t events[$];
    counts_t     counts;
    int          longest;
    int          relocked;
    int          detector_only;
    reset_block(rng.range(2, 6));
    config_set = unity_config(rng.chance(30), rng.chance(50), rng.chance(50), rng.chance(50),
                              POST_CURSOR_A, POST_CURSOR_A);
    set_transmitter(config_set.nrz, config_set.gray, config_set.precode);
    apply_set(config_set);
    set_prbs(1, SWITCH_BAD_WORDS);
    keep_outputs = 1'b1;
    set_dp_reset(1'b0);
    cycles(60 + DETECT_DELAY);
    set_prbs(1, SWITCH_BAD_WORDS, 1'b1);
    cycles(20);
    detector_only = 0;

    for (int round = 0; round < 14; round++) begin
      mode_event_t event_item;
      int          lead;
      int          kind;
      bit          line_code;
      config_set = shadow_set.copy();
      kind = round < 5 ? round : rng.range(0, 4);
      case (kind)
        0: config_set.mlse = !config_set.mlse;
        1: config_set.nrz = !config_set.nrz;
        2: config_set.gray = !config_set.gray;
        3: config_set.precode = !config_set.precode;
        default: begin
          do begin
            if (rng.chance(50)) config_set.mlse = !config_set.mlse;
            if (rng.chance(50)) config_set.nrz = !config_set.nrz;
            if (rng.chance(50)) config_set.gray = !config_set.gray;
            if (rng.chance(50)) config_set.precode = !config_set.precode;
          end while (config_set.mode_word() == shadow_set.mode_word());
        end
      endcase
      line_code = config_set.nrz != shadow_set.nrz || config_set.precode != shadow_set.precode ||
          (!config_set.nrz && config_set.gray != shadow_set.gray);

      // A detector switch alone must pass without a single PRBS error
      if (!line_code) begin
        check_snapshot(counts, 1'b1);
        apply_register(config_set, FR_MODE);
        read_status_for(RELEASE_LATENCY + RX_LATENCY + DETECT_DELAY + 20);
        check_snapshot(counts);
        require(counts.prbs_err == 0 && counts.prbs_reseed == 0 && counts.prbs_bits > 0, $sformatf(
                "detector switch at tag %0d: %0d PRBS errors, %0d reseeds in %0d bits",
                apply_count,
                counts.prbs_err,
                counts.prbs_reseed,
                counts.prbs_bits
                ));
        detector_only++;
        cycles(rng.range(0, 10));
        continue;
      end

      // The transmitter leads or lags the first word of the new set
      lead = rng.range(-10, 10);
      event_item.transmitter = 1'b0;
      if (lead > 0) begin
        switch_transmitter(config_set, event_item);
        cycles(lead);
      end
      if (rng.chance(50)) apply_register(config_set, FR_MODE);
      else apply_set(config_set);
      event_item.tag = apply_count;
      if (lead <= 0) begin
        cycles(RELEASE_LATENCY - lead);
        switch_transmitter(config_set, event_item);
      end
      events.push_back(event_item);
      read_status_for(RELEASE_LATENCY + RX_LATENCY + DETECT_DELAY + 30 +
                      (SWITCH_BAD_WORDS + 4 * seeding_words(config_set.nrz)) * 2);
    end
    drain();
    check_relock(events, longest, relocked);
    $display(
        "tb: %0d line-code switches, %0d of them through a reseed, longest relock %0d words after the first clean word, %0d detector switches",
        events.size(), relocked, longest, detector_only);
    require(relocked > 0, "no switch took the checker through a reseed");
    require(detector_only > 0, "no detector switch was made alone");
    check_accounting(1'b0);
    pass(800);
  endtask

  // ==========================================================================
  // Slips and bubbles in MLSE mode
  // ==========================================================================
  // The lock channel's residual post-cursor is the h1 of its settings
  task apply_lock_mlse();
    fr_tb_config config_set;
    config_set        = lock_config();
    config_set.mlse   = 1'b1;
    config_set.mlse_a = config_set.h1;
    write(FR_MLSE, data_t'(8'(config_set.mlse_a)), 4'hF, 0);
    write(FR_MODE, config_set.mode_word(), 4'hF, 0);
    apply();
  endtask

  // A manual ramp of SYMBOLS + 8 forward slips takes the fill through every
  // value, so a slot is removed at every position of the word, and at every
  // block edge in particular, and the fill of 0 drops a word
  task test_mlse_bubbles();
    counts_t counts;
    int      missing;
    start_lock_link(rng.range(0, 3));
    apply_lock_mlse();
    cycles(DETECT_DELAY);
    clear_counters();
    ramp_code_by(128 * (SYMBOLS + 8), 63);
    cycles(20);
    check_snapshot(counts);
    missing = 0;
    for (int fill = 0; fill < SYMBOLS; fill++) if (!fill_at_slip.exists(fill)) missing++;
    $display("tb: MLSE bubbles, manual ramp: %0d forward slips, %0d dropped clocks, %0d fills missed",
             counts.slip_forward, counts.dropped, missing);
    require(missing == 0, $sformatf("%0d fill values saw no forward slip", missing));
    require(counts.dropped >= 1, "no dropped clock in the ramp");
    drain();
    check_accounting(1'b1);
    require(valid_low_checked >= bubbles && bubbles > 0, "no valid-low clock was checked");
    pass(500);
  endtask

  // Closed loop at -200 ppm on the clean lock channel
  task test_mlse_drift();
    counts_t counts;
    int      symbols;
    longint  expected;
    start_lock_link(0);
    apply_lock_mlse();
    set_loop(1'b1);
    drift_counts(LOCK_HOLD_FROM, LOCK_CLOCKS, counts, symbols);
    expected = longint'(symbols * 200e-6 + 0.5);
    $display(
        "tb: MLSE drift, %0d ppm, %0d symbols: %0d forward slips, %0d dropped clocks, %0d PRBS errors, %0d reseeds",
        ppm, symbols, counts.slip_forward, counts.dropped, counts.prbs_err, counts.prbs_reseed);
    require(counts.slip_backward == 0, "backward slip while tracking -200 ppm");
    require(counts.slip_forward >= expected - 2 && counts.slip_forward <= expected + 2, $sformatf(
            "%0d forward slips in %0d symbols at -200 ppm, about %0d expected",
            counts.slip_forward,
            symbols,
            expected
            ));
    require(counts.dropped >= 1, "no dropped clock in a run of forward slips");
    require(counts.prbs_err == 0 && counts.prbs_reseed == 0, $sformatf(
            "%0d PRBS errors and %0d reseeds across forward slips in MLSE mode",
            counts.prbs_err,
            counts.prbs_reseed
            ));
    drain();
    check_accounting(1'b0, takeover_edge + LOCK_HOLD_FROM);
    require(valid_low_checked >= bubbles && bubbles > 0, "no valid-low clock was checked");
    pass(LOCK_CLOCKS - 200);
  endtask

  // ==========================================================================
  // a and taps under traffic
  // ==========================================================================
  task test_mlse_apply();
    fr_tb_config config_set;
    reset_block(rng.range(2, 6));
    config_set = unity_config(1'b0, rng.chance(50), rng.chance(50), 1'b1, POST_CURSOR_A,
                              POST_CURSOR_A);
    apply_set(config_set);
    write(FR_ALIGN, rng.range(0, SYMBOLS - 1), 4'hF, 0);
    set_dp_reset(1'b0);
    cycles(DETECT_DELAY);

    for (int round = 0; round < 40; round++) begin
      config_set = shadow_set.copy();
      case (rng.range(0, 4))
        0: begin
          config_set.mlse_a = rng.chance(50) ? POST_CURSOR_A + rng.range(-20, 20) :
              rng.range(-128, 127);
          apply_register(config_set, FR_MLSE);
        end
        1: begin
          foreach (config_set.tap[k]) config_set.tap[k] = rng.range(-6, 6);
          config_set.tap[config_set.cursor] = rng.range(56, 72);
          apply_register(config_set, FR_FFE_TAP_LO, FR_FFE_TAP_HI);
        end
        2: begin
          int tap;
          tap = rng.range(0, FFE_TAPS - 1);
          config_set.mlse_a = rng.range(-128, 127);
          config_set.tap[tap] += rng.range(-8, 8);
          apply_set(config_set);
        end

        // Back-to-back applies around a write of a
        3: begin
          fr_tb_apb_item item;
          config_set.mlse_a = rng.range(-128, 127);
          void'(post(1'b1, FR_CTRL, CTRL_APPLY, 4'hF, 0, 0));
          void'(post(1'b1, FR_MLSE, data_t'(8'(config_set.mlse_a)), 4'hF, 0, 0));
          item = post(1'b1, FR_CTRL, CTRL_APPLY, 4'hF, 0, 0);
          finish(item);
          shadow_set = config_set.copy();
        end
        default: begin
          config_set.mlse = !config_set.mlse;
          config_set.nrz  = rng.chance(20);
          apply_register(config_set, FR_MODE);
        end
      endcase
      cycles(rng.range(0, 30));
    end
    drain();
    check_accounting(1'b0);
    pass(700);
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================
  function void mlse_channel(bit nrz, bit gray, bit precode);
    start("tb_mlse.scn");
    set_transmitter(nrz, gray, precode);
  endfunction

  function void setup();
    case (test_name)
      "tb_mlse_pam4":              mlse_channel(1'b0, 1'b0, 1'b0);
      "tb_mlse_pam4_gray":         mlse_channel(1'b0, 1'b1, 1'b0);
      "tb_mlse_pam4_precode":      mlse_channel(1'b0, 1'b0, 1'b1);
      "tb_mlse_pam4_gray_precode": mlse_channel(1'b0, 1'b1, 1'b1);
      "tb_mlse_nrz":               mlse_channel(1'b1, 1'b0, 1'b0);
      "tb_mlse_nrz_precode":       mlse_channel(1'b1, 1'b0, 1'b1);
      "tb_mlse_ties":       start("tb_silent.scn");
      "tb_mlse_full_scale": start("tb_full_scale.scn");
      "tb_mlse_spread":     start("tb_silent.scn");
      "tb_mode_switch":     start("tb_mlse.scn");
      "tb_mlse_apply": begin
        start("tb_mlse.scn");
        model_set("snr_db", 22.0);
        set_transmitter(1'b0, 1'b0, 1'b0);
      end
      "tb_mlse_bubbles": begin
        lock_channel(0, 1'b1);
        model_set("noise_rms", 0);
      end
      "tb_mlse_drift": begin
        lock_channel(-200, 1'b1);
        model_set("noise_rms", 0);
      end
      default:              super.setup();
    endcase
  endfunction

  task run();
    case (test_name)
      "tb_mlse_pam4":              test_mlse_line_code(1'b0, 1'b0, 1'b0);
      "tb_mlse_pam4_gray":         test_mlse_line_code(1'b0, 1'b1, 1'b0);
      "tb_mlse_pam4_precode":      test_mlse_line_code(1'b0, 1'b0, 1'b1);
      "tb_mlse_pam4_gray_precode": test_mlse_line_code(1'b0, 1'b1, 1'b1);
      "tb_mlse_nrz":               test_mlse_line_code(1'b1, 1'b0, 1'b0);
      "tb_mlse_nrz_precode":       test_mlse_line_code(1'b1, 1'b0, 1'b1);
      "tb_mlse_ties":              test_mlse_ties();
      "tb_mlse_full_scale":        test_mlse_full_scale();
      "tb_mlse_spread":            test_mlse_spread();
      "tb_mode_switch":            test_mode_switch();
      "tb_mlse_bubbles":           test_mlse_bubbles();
      "tb_mlse_drift":             test_mlse_drift();
      "tb_mlse_apply":             test_mlse_apply();
      default:                     super.run();
    endcase
  endtask

endclass
