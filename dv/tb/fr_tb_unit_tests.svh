// ============================================================================
// fr_tb_unit_tests.svh
// Unit rules of fr_tb checked against the specification
// ============================================================================

localparam int STATIC_RUN_WORDS = 40;
localparam int PRBS_RUN_WORDS = 300;
localparam int SERIAL_SKIP_WORDS = 4;
localparam int PRBS_TAP_LONG = 31;
localparam int PRBS_TAP_SHORT = 28;

class fr_tb_unit_tests extends fr_tb_adapt_tests;

  // verilog_format: off
  // Constant samples of one round and the serial datapath that they give
  int          static_x      [GROUPS];
  int          static_align;
  fr_tb_config static_set;
  fr_tb_config static_sets   [int];
  int          static_trimmed[int][GROUPS];
  int          static_group  [int][GROUPS];
  int          static_apply_edges[$];
  int          static_apply_tags [$];
  int          static_capture;
  bit          static_forward[int];
  int          static_kept_word[$];
  int          static_kept_slot[$];
  int          static_y      [$];
  int          static_d      [$];
  int          static_z      [$];
  bit          static_sat    [$];
  int          static_rounds;
  int          static_compared;
  int          static_bins_read;
  longint      static_saturated;
  int          trim_high;
  int          trim_low;
  int          trim_halves;
  int          ffe_high;
  int          ffe_low;
  int          z_beyond;

  // PRBS_CTRL writes, snapshots and STATUS reads of the reference run
  data_t       prbs_register;
  int          prbs_write_edges    [$];
  data_t       prbs_write_values   [$];
  bit          prbs_write_reseed   [$];
  int          prbs_count_from;
  int          prbs_snapshot_edges [$];
  int          prbs_snapshot_from  [$];
  counts_t     prbs_snapshot_counts[$];
  int          prbs_status_edges   [$];
  bit          prbs_status_locked  [$];
  // verilog_format: on

  function new(string test_name, int unsigned seed, string cases_dir);
    super.new(test_name, seed, cases_dir);
    static_set       = new();
    static_align     = 0;
    static_rounds    = 0;
    static_compared  = 0;
    static_bins_read = 0;
    static_saturated = 0;
    trim_high        = 0;
    trim_low         = 0;
    trim_halves      = 0;
    ffe_high         = 0;
    ffe_low          = 0;
    z_beyond         = 0;
    prbs_register    = 32'h0004_0000 | data_t'(SYMBOLS / 2);
    prbs_count_from  = 0;
  endfunction

  // ==========================================================================
  // Number formats
  // ==========================================================================
  // round_shift and saturate8 come from fr_tb_mode_tests
  function int trim_sample(int x, int offset, int gain, int agc);
    return saturate8(round_shift((4 * x - offset) * gain * agc, 14));
  endfunction

  function int level_of(int d);
    return (2 * d - 3) * LEVEL_UNIT;
  endfunction

  // ==========================================================================
  // Serial datapath on constant samples
  // ==========================================================================
  // Every sub-ADC delivers one constant code, so the ordered stream repeats
  // the trimmed value of each group at the slots that ORDER gives it, and
  // the aligned stream, the FFE outputs, the DFE recurrence, the histogram
  // bins and the decoded words follow from the formulas alone. Each set is
  // kept under the APPLY count that the testbench tags its words with.
  function void static_keep_set(int tag, int at_edge);
    static_sets[tag] = static_set.copy();
    static_apply_edges.push_back(at_edge);
    static_apply_tags.push_back(tag);
    for (int g = 0; g < GROUPS; g++) begin
      int product;
      static_trimmed[tag][g] = trim_sample(static_x[g], static_set.trim_offset[g],
                                           static_set.trim_gain[g], static_set.agc);
      static_group[tag][static_set.order[g]] = g;
      product = (4 * static_x[g] - static_set.trim_offset[g]) * static_set.trim_gain[g] *
          static_set.agc;
      if (round_shift(product, 14) > 127) trim_high++;
      if (round_shift(product, 14) < -128) trim_low++;
      if (product % 16384 == 8192 || product % 16384 == -8192) trim_halves++;
    end
  endfunction

  function void static_restart();
    static_apply_edges.delete();
    static_apply_tags.delete();
    static_forward.delete();
    static_kept_word.delete();
    static_kept_slot.delete();
    static_y.delete();
    static_d.delete();
    static_z.delete();
    static_sat.delete();
  endfunction

  // The set of aligned word j is the one of ADC word j, trimmed after edge
  // t - 3 of its capture
  function int tag_of_word(int word);
    int tag;
    tag = tag_of_aligned(word);
    if (!static_sets.exists(tag))
      fail($sformatf("aligned word %0d has no kept set (tag %0d)", word, tag));
    return tag;
  endfunction

  // ADC word n, captured at edge t, is trimmed with the set of the last
  // APPLY that landed at t - 3 or before
  function int tag_of_adc_word(int word);
    int tag;
    tag = -1;
    foreach (static_apply_edges[i]) begin
      if (static_apply_edges[i] <= static_capture + word - 3) tag = static_apply_tags[i];
    end
    if (!static_sets.exists(tag)) fail($sformatf("ADC word %0d has no kept set", word));
    return tag;
  endfunction

  // The aligned stream is the ordered stream without the slot 0 of every
  // word with a forward slip, after the ALIGN zero samples. Held samples
  // keep the trim and order of their own ADC word.
  function int aligned_sample(int m);
    int ordered;
    int word;
    int tag;
    ordered = m - static_align;
    if (ordered < 0) return 0;
    while (static_kept_word.size() <= ordered) begin
      word = static_kept_word.size() == 0 ? 0 : static_kept_word[$] + 1;
      for (int slot = static_forward.exists(word) ? 1 : 0; slot < SYMBOLS; slot++) begin
        static_kept_word.push_back(word);
        static_kept_slot.push_back(slot);
      end
    end
    tag = tag_of_adc_word(static_kept_word[ordered]);
    return static_trimmed[tag][static_group[tag][static_kept_slot[ordered]%GROUPS]];
  endfunction

  function int post_cursor(fr_tb_config set, int d);
    return round_shift(set.h1 * level_of(d), 7);
  endfunction

  function int slicer(fr_tb_config set, int y, int d_before);
    int c;
    int d;
    c = post_cursor(set, d_before);
    if (set.nrz) return y >= set.thresh[1] + c ? 3 : 0;
    d = 0;
    for (int j = 0; j < THRESHOLDS; j++) if (y >= set.thresh[j] + c) d++;
    return d;
  endfunction

  function void static_extend(int words);
    while (static_y.size() < words * SYMBOLS) begin
      int m;
      int acc;
      int rounded;
      int y;
      int d_before;
      int d;
      fr_tb_config set;
      m   = static_y.size();
      set = static_sets[tag_of_word(m/SYMBOLS)];
      acc = 0;
      for (int k = 0; k < FFE_TAPS; k++) begin
        acc += set.tap[k] * aligned_sample(m - 7 + set.cursor - k);
      end
      rounded  = round_shift(acc, set.shift);
      y        = saturate8(rounded);
      d_before = m == 0 ? 0 : static_d[m-1];
      d        = slicer(set, y, d_before);
      static_y.push_back(y);
      static_sat.push_back(y != rounded);
      if (rounded > 127) ffe_high++;
      if (rounded < -128) ffe_low++;
      static_d.push_back(d);
      static_z.push_back(y - post_cursor(set, d_before));
    end
  endfunction

  function int static_sat_count(int word);
    int count = 0;
    static_extend(word + 1);
    for (int i = 0; i < SYMBOLS; i++) if (static_sat[SYMBOLS*word+i]) count++;
    return count;
  endfunction

  function int static_bin(int word);
    int m;
    static_extend(word + 1);
    m = SYMBOLS * word + word % SYMBOLS;
    if (static_z[m] > 127 || static_z[m] < -128) z_beyond++;
    return 256 * static_d[m] + saturate8(static_z[m]) + 128;
  endfunction

  // Decode of section 6.5 on the DFE decisions of one aligned word
  function data_word_t static_rx_word(int word);
    data_word_t  data;
    int          carried;
    int          d;
    int          g;
    fr_tb_config set;
    static_extend(word + 1);
    set = static_sets[tag_of_word(word)];
    data = '0;
    carried = word == 0 ? 0 : static_d[SYMBOLS*word-1];
    for (int i = 0; i < SYMBOLS; i++) begin
      d = static_d[SYMBOLS*word+i];
      if (set.nrz) begin
        data[2*i] = set.precode ? d[1] ^ carried[1] : d[1];
      end else begin
        g = set.precode ? (d + carried) % 4 : d;
        data[2*i+1] = g[1];
        data[2*i] = set.gray ? g[1] ^ g[0] : g[0];
      end
      carried = d;
    end
    return data;
  endfunction

  // ==========================================================================
  // Rounds on constant samples
  // ==========================================================================
  // One round with the datapath held, then released and run. The output
  // words, CNT_WORDS, CNT_FFE_SAT and the histogram bins of the round are
  // checked against the serial datapath above.
  task static_round(string what, int changes = 0, int ramp = 0);
    fr_tb_apb_item item;
    counts_t       counts;
    int            first_record;
    int            release_edge;
    int            snapshot_edge;
    int            stop_edge;
    int            expected_sat;
    int            expected_bins [int];
    int            bin;
    int            wrong;

    for (int g = 0; g < GROUPS; g++) model_set($sformatf("adc_offset[%0d]", g), static_x[g]);
    static_restart();
    write(FR_ALIGN, static_align, 4'hF, 0);
    load_config(static_set);
    static_keep_set(apply_count, 0);
    set_hist(1'b1, 1'b1);
    wait_hist_idle();

    first_record = outputs.size();
    set_dp_reset(1'b0);
    release_edge   = dp_release_edge;
    static_capture = release_edge + RELEASE_LATENCY;
    cycles(RELEASE_LATENCY + RX_LATENCY + DETECT_DELAY + rng.range(0, 4));
    if (ramp != 0) ramp_code_by(ramp, 40);
    for (int change = 0; change < changes; change++) begin
      change_set(rng.range(0, 12));
      cycles(rng.range(0, 3) == 0 ? 0 : rng.range(1, 30));
    end
    clear_counters(rng.chance(50));
    cycles(STATIC_RUN_WORDS + rng.range(0, 8));
    item = post(1'b1, FR_CNT_CTRL, CNT_CTRL_SNAPSHOT, 4'hF, 0);
    finish(item);
    snapshot_edge = item.edge_landed;
    item = post(1'b1, FR_HIST_CTRL, 0, 4'hF, 0);
    finish(item);
    stop_edge = item.edge_landed;
    read_counters(counts);
    set_dp_reset(1'b1);
    foreach (forward_edges[i]) begin
      int capture;
      capture = forward_edges[i] - RX_LATENCY;
      if (capture >= static_capture) static_forward[capture-static_capture] = 1'b1;
    end

    // Output words, each the decode of its own aligned word
    for (int r = first_record; r < outputs.size(); r++) begin
      data_word_t expected;
      expected = static_rx_word(outputs[r].index);
      require(outputs[r].data == expected, $sformatf(
              "%s: word %0d at edge %0d differs from the serial datapath: %s",
              what,
              outputs[r].index,
              outputs[r].at_edge,
              word_difference(
                  expected, outputs[r].data
              )
              ));
      static_compared++;
    end
    require(outputs.size() - first_record >= STATIC_RUN_WORDS, $sformatf(
            "%s: %0d output words", what, outputs.size() - first_record));

    // Counters of the words with r in the snapshot window
    expected_sat = 0;
    for (int r = first_record; r < outputs.size(); r++) begin
      if (outputs[r].at_edge >= count_from && outputs[r].at_edge <= snapshot_edge - COUNT_LATENCY - 1)
        expected_sat += static_sat_count(outputs[r].index);
    end
    require(counts.words == longint'(expected_words(snapshot_edge)), $sformatf(
            "%s: CNT_WORDS %0d, the testbench saw %0d",
            what,
            counts.words,
            expected_words(
                snapshot_edge
            )
            ));
    require(counts.ffe_sat == longint'(expected_sat), $sformatf(
            "%s: CNT_FFE_SAT %0d, the serial datapath gives %0d in %0d words",
            what,
            counts.ffe_sat,
            expected_sat,
            counts.words
            ));
    static_saturated += longint'(expected_sat);
    require(counts.slip_forward == longint'(expected_events(forward_edges, snapshot_edge
            )) && counts.slip_backward == longint'(expected_events(backward_edges, snapshot_edge
            )) && counts.dropped == longint'(expected_events(bubble_edges, snapshot_edge)),
            $sformatf(
            "%s: slips %0d forward %0d backward %0d dropped, the slip rule gives %0d %0d %0d",
            what,
            counts.slip_forward,
            counts.slip_backward,
            counts.dropped,
            expected_events(
                forward_edges, snapshot_edge
            ),
            expected_events(
                backward_edges, snapshot_edge
            ),
            expected_events(
                bubble_edges, snapshot_edge
            )
            ));

    // Bins of the samples entered between the release and RUN cleared
    foreach (hist_entry_edges[i]) begin
      if (hist_entry_edges[i] <= release_edge || hist_entry_edges[i] > stop_edge) continue;
      bin = static_bin(hist_entry_words[i]);
      if (expected_bins.exists(bin)) expected_bins[bin]++;
      else expected_bins[bin] = 1;
    end
    require(expected_bins.size() > 0, $sformatf("%s: no histogram sample entered", what));
    for (int extra = 0; extra < 4; extra++) begin
      bin = rng.range(0, HIST_BIN_COUNT - 1);
      if (!expected_bins.exists(bin)) expected_bins[bin] = 0;
    end
    wait_hist_idle();
    wrong = 0;
    foreach (expected_bins[b]) begin
      item = post(1'b0, hist_addr(b) | addr_t'(rng.range(0, 3)), '0, '0, 0);
      finish(item);
      static_bins_read++;
      if (item.rdata != data_t'(expected_bins[b])) begin
        $display("tb: %s: bin %0d holds %0d, expected %0d", what, b, item.rdata, expected_bins[b]);
        wrong++;
      end
    end
    require(wrong == 0, $sformatf("%s: %0d bins differ from the serial datapath", what, wrong));
    static_rounds++;
  endtask

  // A new set under traffic: the whole shadow or one group of registers,
  // then an APPLY after the given idle clocks
  task change_set(int idle);
    fr_tb_config   before_set;
    fr_tb_apb_item item;
    int            part;
    int            align;
    int            x          [GROUPS];

    // The samples and ALIGN stay, because they change only at a release
    before_set = static_set.copy();
    align      = static_align;
    x          = static_x;
    ffe_round(rng.range(0, 31));
    static_align = align;
    static_x     = x;
    part         = rng.range(0, 5);
    if (part > 0) begin
      fr_tb_config changed;
      changed    = static_set;
      static_set = before_set;
      case (part)
        1: begin
          static_set.nrz     = changed.nrz;
          static_set.gray    = changed.gray;
          static_set.precode = changed.precode;
          write(FR_MODE, static_set.mode_word(), 4'hF, 0);
        end
        2: begin
          static_set.tap    = changed.tap;
          static_set.shift  = changed.shift;
          static_set.cursor = changed.cursor;
          write(FR_FFE_TAP_LO, static_set.tap_word(0), 4'hF, 0);
          write(FR_FFE_TAP_HI, static_set.tap_word(1), 4'hF, 0);
          write(FR_FFE_CTRL, static_set.ffe_ctrl_word(), 4'hF, 0);
        end
        3: begin
          static_set.thresh = changed.thresh;
          static_set.h1     = changed.h1;
          write(FR_THRESH, static_set.thresh_word(), 4'hF, 0);
          write(FR_DFE, data_t'(8'(static_set.h1)), 4'hF, 0);
        end
        4: begin
          static_set.agc         = changed.agc;
          static_set.trim_gain   = changed.trim_gain;
          static_set.trim_offset = changed.trim_offset;
          write(FR_AGC, data_t'(8'(static_set.agc)), 4'hF, 0);
          for (int g = 0; g < GROUPS; g++) begin
            write(FR_TRIM + addr_t'(4 * g), static_set.trim_word(g), 4'hF, 0);
          end
        end
        default: begin
          static_set.order = changed.order;
          write(FR_ORDER, static_set.order_word(), 4'hF, 0);
        end
      endcase
    end else begin
      load_config(static_set, 1'b0);
    end
    item = post(1'b1, FR_CTRL, CTRL_APPLY, 4'hF, 0, idle);
    finish(item);
    static_keep_set(apply_count, item.edge_landed);
  endtask

  function int edge_value(int low, int high);
    case (rng.range(
        0, 5
    ))
      0: return low;
      1: return high;
      2: return low + 1;
      3: return high - 1;
      default: return rng.range(low, high);
    endcase
  endfunction

  function void random_thresholds(bit ordered);
    foreach (static_set.thresh[j]) static_set.thresh[j] = rng.range(-128, 127);
    if (ordered) begin
      static_set.thresh[0] = rng.range(-100, -20);
      static_set.thresh[1] = rng.range(-16, 16);
      static_set.thresh[2] = rng.range(20, 100);
    end
  endfunction

  function void random_mode();
    static_set.nrz     = rng.chance(30);
    static_set.mlse    = 1'b0;
    static_set.gray    = rng.chance(50);
    static_set.precode = rng.chance(50);
    static_set.mlse_a  = rng.range(-128, 127);
  endfunction

  function void unity_ffe();
    static_set.cursor = rng.range(0, FFE_TAPS - 1);
    foreach (static_set.tap[k]) static_set.tap[k] = 0;
    static_set.tap[static_set.cursor] = 64;
    static_set.shift = 6;
  endfunction

  // Trim at the ends of every field, through a unity FFE with h1 at 0, so
  // that the bins show every trimmed value exactly
  function void trim_round(int round);
    static_set.reset_values();
    rng.permutation(static_set.order);
    static_align   = rng.range(0, SYMBOLS - 1);
    static_set.agc = round % 4 == 0 ? 128 : edge_value(0, 255);
    for (int g = 0; g < GROUPS; g++) begin
      static_x[g]               = edge_value(-32, 31);
      static_set.trim_offset[g] = edge_value(-128, 127);
      static_set.trim_gain[g]   = edge_value(0, 255);
    end

    // Gain products of 2^13 put odd trimmed inputs on exact halves
    if (round % 3 == 2) begin
      static_set.agc = rng.chance(50) ? 128 : 64;
      for (int g = 0; g < GROUPS; g++) begin
        static_set.trim_gain[g]   = static_set.agc == 128 ? 64 : 128;
        static_x[g]               = rng.range(-8, 8);
        static_set.trim_offset[g] = 2 * rng.range(-10, 10) + 1;
      end
    end
    unity_ffe();
    static_set.h1 = 0;
    random_thresholds(1'b1);
    random_mode();
  endfunction

  // Every ALIGN value, and interleave orders from the identity, its
  // reverse and a rotation to random permutations, on distinct group values
  function int align_of_round(int round);
    int values[16];
    if (SYMBOLS <= 16) return round % SYMBOLS;
    values = '{
        0,
        1,
        2,
        7,
        8,
        9,
        15,
        16,
        SYMBOLS / 2 - 1,
        SYMBOLS / 2,
        SYMBOLS - 9,
        SYMBOLS - 8,
        SYMBOLS - 7,
        SYMBOLS - 2,
        SYMBOLS - 1,
        3
    };
    return values[round%16];
  endfunction

  function void order_round(int round);
    int values[GROUPS];
    static_set.reset_values();
    static_align = align_of_round(round);
    case (round)
      0: for (int g = 0; g < GROUPS; g++) static_set.order[g] = g;
      1: for (int g = 0; g < GROUPS; g++) static_set.order[g] = GROUPS - 1 - g;
      2: for (int g = 0; g < GROUPS; g++) static_set.order[g] = (g + int'(seed)) % GROUPS;
      default: rng.permutation(static_set.order);
    endcase
    rng.permutation(values);
    for (int g = 0; g < GROUPS; g++) static_x[g] = 7 * values[g] - 25;
    if (rng.chance(50)) begin
      unity_ffe();
      static_set.h1 = 0;
    end else begin
      static_set.cursor = rng.range(0, FFE_TAPS - 1);
      foreach (static_set.tap[k]) static_set.tap[k] = rng.range(-12, 12);
      static_set.tap[static_set.cursor] = rng.range(50, 70);
      static_set.h1 = rng.range(-30, 30);
    end
    random_thresholds(1'b1);
    random_mode();
  endfunction

  // Slips under constant samples: ramps of the manual code of two to four
  // UI either way, with a low ALIGN so that forward slips find the fill at 0
  function int slip_ramp(int round);
    int distance;
    distance = 128 * rng.range(2, 4) + rng.range(0, 60);
    return round % 2 == 0 ? distance : -distance;
  endfunction

  function void slip_round(int round);
    order_round(round + 3);
    static_align = round % 4 == 0 ? rng.range(0, SYMBOLS - 1) : rng.range(0, 1);
  endfunction

  // Every cursor and every shift, with taps that saturate on both sides,
  // any h1 and thresholds in any order
  function void ffe_round(int round);
    static_set.reset_values();
    rng.permutation(static_set.order);
    static_align = rng.range(0, SYMBOLS - 1);
    static_set.cursor = round % FFE_TAPS;
    static_set.shift  = (round / 2 + int'(seed)) % 16;
    static_set.agc    = rng.range(100, 160);
    for (int g = 0; g < GROUPS; g++) begin
      static_x[g]               = rng.range(-32, 31);
      static_set.trim_gain[g]   = rng.range(100, 160);
      static_set.trim_offset[g] = rng.range(-20, 20);
    end
    case (round % 3)
      0: foreach (static_set.tap[k]) static_set.tap[k] = rng.range(-128, 127);
      1: foreach (static_set.tap[k]) static_set.tap[k] = rng.chance(50) ? 127 : -128;
      default: begin
        foreach (static_set.tap[k]) static_set.tap[k] = rng.range(-8, 8);
        static_set.tap[static_set.cursor] = rng.chance(50) ? rng.range(64, 127) :
            rng.range(-128, -64);
      end
    endcase
    static_set.h1 = rng.range(-128, 127);
    random_thresholds(rng.chance(50));
    random_mode();
  endfunction

  task test_static(string flavour);
    int rounds;
    reset_block(rng.range(2, 6));
    keep_outputs = 1'b1;
    wait_hist_idle();
    case (flavour)
      "trim":  rounds = 24;
      "order": rounds = SYMBOLS <= 16 ? SYMBOLS + 4 : 20;
      "apply": rounds = 16;
      "slip":  rounds = 16;
      default: rounds = 32;
    endcase
    for (int round = 0; round < rounds; round++) begin
      case (flavour)
        "trim":  trim_round(round);
        "order": order_round(round);
        "slip":  slip_round(round);
        default: ffe_round(round);
      endcase
      static_round($sformatf("%s round %0d", flavour, round), flavour == "apply" ? rng.range(1, 4
                   ) : 0, flavour == "slip" ? slip_ramp(round) : 0);
    end
    $display(
        "tb: %0d rounds, %0d words against the serial datapath, %0d bins read, %0d saturated outputs counted",
        static_rounds, static_compared, static_bins_read, static_saturated);
    $display(
        "tb: trims above 127 %0d, below -128 %0d, on a half %0d, FFE outputs above 127 %0d, below -128 %0d, binned z beyond 8 bits %0d",
        trim_high, trim_low, trim_halves, ffe_high, ffe_low, z_beyond);
    if (flavour == "trim") begin
      require(trim_high > 0 && trim_low > 0 && trim_halves > 0, "trim extremes not reached");
    end
    if (flavour == "slip") begin
      require(
          forward_slips > 0 && backward_slips > 0 && bubbles > 0, $sformatf(
          "%0d forward and %0d backward slips, %0d bubbles", forward_slips, backward_slips, bubbles
          ));
    end
    if (flavour == "ffe") begin
      require(static_saturated > 0 && ffe_high > 0 && ffe_low > 0,
              "FFE saturation not reached on both sides");
    end
    drain();
    // Code ramps move the sampling instant by up to half a UI a step
    check_accounting(flavour == "slip");
    pass(rounds * STATIC_RUN_WORDS);
  endtask

  // ==========================================================================
  // Serial bit order of rx_data
  // ==========================================================================
  // On a clean PRBS31 link the decoded bits, taken in the order of section
  // 6.5 (rx_data[k] in PAM4, rx_data[2i] in NRZ), must obey the PRBS
  // recurrence by themselves, and in NRZ every odd bit is 0
  function void line_code_of_seed(output bit nrz, output bit gray, output bit precode);
    int code;
    code    = (int'(seed) - 1) % 6;
    nrz     = code >= 4;
    gray    = code == 1 || code == 3;
    precode = code == 2 || code == 3 || code == 5;
  endfunction

  function void check_serial_prbs(bit nrz, int first_record, output int checked);
    bit stream[$];
    int last_edge;
    int wrong;
    int odd_set;
    int ones;
    checked   = 0;
    ones      = 0;
    wrong     = 0;
    odd_set   = 0;
    last_edge = -10;
    for (int r = first_record; r < outputs.size(); r++) begin
      if (outputs[r].index < SERIAL_SKIP_WORDS) continue;
      if (outputs[r].at_edge != last_edge + 1) stream.delete();
      last_edge = outputs[r].at_edge;
      for (int i = 0; i < SYMBOLS; i++) begin
        if (nrz) begin
          if (outputs[r].data[2*i+1]) odd_set++;
          stream.push_back(outputs[r].data[2*i]);
        end else begin
          stream.push_back(outputs[r].data[2*i]);
          stream.push_back(outputs[r].data[2*i+1]);
        end
      end
      for (int k = stream.size() - (nrz ? SYMBOLS : 2 * SYMBOLS); k < stream.size(); k++) begin
        if (k < PRBS_TAP_LONG) continue;
        if (stream[k] != (stream[k-PRBS_TAP_LONG] ^ stream[k-PRBS_TAP_SHORT])) wrong++;
        if (stream[k]) ones++;
        checked++;
      end
    end
    require(odd_set == 0, $sformatf("%0d NRZ symbols with b1 set on rx_data", odd_set));
    require(ones > checked / 4 && ones < checked - checked / 4, $sformatf(
            "%0d ones in %0d rx_data bits", ones, checked));
    require(wrong == 0, $sformatf(
            "%0d of %0d rx_data bits in serial order break the PRBS31 recurrence", wrong, checked));
  endfunction

  task test_rx_bit_order();
    fr_tb_config config_set;
    bit          nrz;
    bit          gray;
    bit          precode;
    int          first_record;
    int          checked;
    line_code_of_seed(nrz, gray, precode);
    reset_block(rng.range(2, 6));
    keep_outputs = 1'b1;
    config_set   = clean_config(nrz, gray, precode);
    write(FR_ALIGN, rng.range(0, SYMBOLS - 1), 4'hF, 0);
    load_config(config_set);
    first_record = outputs.size();
    set_dp_reset(1'b0);
    cycles(60 + DETECT_DELAY);
    check_clean_link(nrz, 300);
    check_serial_prbs(nrz, first_record, checked);
    $display("tb: %s%s%s: %0d rx_data bits obey the PRBS31 recurrence", nrz ? "NRZ" : "PAM4",
             gray ? " Gray" : "", precode ? " precoded" : "", checked);
    require(checked >= 250 * (nrz ? SYMBOLS : 2 * SYMBOLS), $sformatf(
            "checked %0d bits in serial order", checked));
    drain();
    check_accounting(1'b0);
    pass(300);
  endtask

  // ==========================================================================
  // PRBS reseed after the programmed number of bad words
  // ==========================================================================
  // The transmitter sends random bits, so every word that the checker
  // predicts is bad with WORD_ERRORS at 1. The checker then runs in cycles
  // of the seeding words and BAD_WORDS locked words, and the snapshot window
  // cuts at most one cycle at each end.
  task check_bad_word_cycle(bit nrz, int bad_words, int word_errors);
    counts_t counts;
    longint  locked;
    longint  seeding;
    longint  reseeds;
    int      bits;
    int      seeding_words;
    write(FR_PRBS_CTRL, PRBS_CTRL_RESEED | data_t'({8'(bad_words), 7'h0, 9'(word_errors)}), 4'hF,
          0);
    cycles(10);
    clear_counters();
    cycles(PRBS_RUN_WORDS);
    check_snapshot(counts);
    bits          = bits_per_word(nrz);
    seeding_words = (PRBS_TAP_LONG + bits - 1) / bits;
    require(counts.prbs_bits % longint'(bits) == 0, $sformatf(
            "%0d PRBS bits checked, not whole words of %0d", counts.prbs_bits, bits));
    locked  = counts.prbs_bits / longint'(bits);
    seeding = counts.words - locked;
    reseeds = counts.prbs_reseed;
    $display("tb: %s BAD_WORDS %0d WORD_ERRORS %0d: %0d words, %0d locked, %0d reseeds, %0d errors",
             nrz ? "NRZ" : "PAM4", bad_words, word_errors, counts.words, locked, reseeds,
             counts.prbs_err);
    if (word_errors > bits) begin
      require(reseeds == 0 && seeding == 0, $sformatf(
              "WORD_ERRORS %0d above the word: %0d reseeds, %0d words not checked",
              word_errors,
              reseeds,
              seeding
              ));
      return;
    end
    require(reseeds > 0 && counts.prbs_err > 0, $sformatf(
            "random bits gave %0d reseeds and %0d errors", reseeds, counts.prbs_err));
    require(locked > bad_words * (reseeds - 1) && locked < bad_words * (reseeds + 1), $sformatf(
            "BAD_WORDS %0d: %0d locked words for %0d reseeds", bad_words, locked, reseeds));
    require(seeding >= seeding_words * (reseeds - 1) && seeding <= seeding_words * (reseeds + 1),
            $sformatf(
            "%0d seeding words for %0d reseeds, each seeding takes %0d words of %0d bits",
            seeding,
            reseeds,
            seeding_words,
            bits
            ));
  endtask

  task test_prbs_bad_words();
    fr_tb_config config_set;
    int          bad_words  [8];
    reset_block(rng.range(2, 6));
    config_set = clean_config(1'b0, 1'b0, 1'b0);
    load_config(config_set);
    set_dp_reset(1'b0);
    cycles(DETECT_DELAY + 20);
    bad_words = '{1, 2, 3, 5, 8, 1, 2, 4};
    foreach (bad_words[round]) begin
      if (round == 5) begin
        write(FR_MODE, MODE_NRZ, 4'hF, 0);
        apply();
        cycles(DETECT_DELAY + 10);
      end
      check_bad_word_cycle(round >= 5, bad_words[round], 1);
    end
    check_bad_word_cycle(1'b1, 1, SYMBOLS + 1);
    write(FR_MODE, 0, 4'hF, 0);
    apply();
    cycles(DETECT_DELAY + 10);
    check_bad_word_cycle(1'b0, 1, 2 * SYMBOLS + 1);
    check_bad_word_cycle(1'b0, 255, 1);
    drain();
    pass(10 * PRBS_RUN_WORDS);
  endtask

  // ==========================================================================
  // PRBS checker against a serial checker of the testbench
  // ==========================================================================
  // A checker written from section 7.1 runs over the rx_data words after the
  // run, with the PRBS_CTRL writes at their landing edges, and every snapshot
  // and STATUS read of the run is compared with it. BAD_WORDS changes only
  // with a RESEED, so no run of bad words is cut by a new value.
  task prbs_control(data_t value, strb_t strb);
    fr_tb_apb_item item;
    item = post(1'b1, FR_PRBS_CTRL, value, strb, 0);
    finish(item);
    prbs_register = merge_strobes(prbs_register, value, strb) & 32'h00FF_01FF;
    prbs_write_edges.push_back(item.edge_landed);
    prbs_write_values.push_back(prbs_register);
    prbs_write_reseed.push_back(strb[3] && value[31]);
  endtask

  task prbs_snapshot(bit clear);
    fr_tb_apb_item item;
    counts_t       counts;
    item = post(1'b1, FR_CNT_CTRL, CNT_CTRL_SNAPSHOT | (clear ? CNT_CTRL_CLEAR : 0), 4'hF, 0);
    finish(item);
    read_counters(counts);
    prbs_snapshot_edges.push_back(item.edge_landed);
    prbs_snapshot_from.push_back(prbs_count_from);
    prbs_snapshot_counts.push_back(counts);
    if (clear) prbs_count_from = item.edge_landed - COUNT_LATENCY;
  endtask

  task prbs_status_read(int idle);
    fr_tb_apb_item item;
    item = post(1'b0, FR_STATUS, '0, '0, 0, idle);
    finish(item);
    prbs_status_edges.push_back(item.edge_landed);
    prbs_status_locked.push_back(item.rdata[1]);
  endtask

  // Counts of every word, by its r edge, and the checker state after it
  function void prbs_replay(int first_record, bit nrz, output int word_errors[int],
                            output int word_bits[int], output int word_reseeds[int],
                            output bit locked_after[int]);
    bit    history[$];
    bit    seeding;
    int    taken;
    int    run;
    int    next_write;
    data_t control;
    seeding    = 1'b1;
    taken      = 0;
    run        = 0;
    next_write = 0;
    control    = 32'h0004_0000 | data_t'(SYMBOLS / 2);
    for (int r = first_record; r < outputs.size(); r++) begin
      int at_edge;
      int errors;
      int bits;
      bit reseed;
      at_edge = outputs[r].at_edge;
      reseed  = 1'b0;
      while (next_write < prbs_write_edges.size() && prbs_write_edges[next_write] <= at_edge) begin
        control = prbs_write_values[next_write];
        if (prbs_write_reseed[next_write]) reseed = 1'b1;
        next_write++;
      end
      if (reseed) begin
        seeding = 1'b1;
        taken   = 0;
        run     = 0;
      end
      errors = 0;
      bits   = 0;
      for (int k = 0; k < (nrz ? SYMBOLS : 2 * SYMBOLS); k++) begin
        bit received;
        bit predicted;
        received = nrz ? outputs[r].data[2*k] : outputs[r].data[k];
        if (seeding) begin
          history.push_back(received);
        end else begin
          predicted = history[history.size()-PRBS_TAP_LONG] ^ history[history.size()-PRBS_TAP_SHORT];
          history.push_back(predicted);
          if (received != predicted) errors++;
          bits++;
        end
        if (history.size() > PRBS_TAP_LONG) void'(history.pop_front());
      end
      word_reseeds[at_edge] = 0;
      if (seeding) begin
        taken += nrz ? SYMBOLS : 2 * SYMBOLS;
        if (taken >= PRBS_TAP_LONG) seeding = 1'b0;
      end else begin
        if (errors >= int'(control[8:0])) run++;
        else run = 0;
        if (control[23:16] != 0 && run >= int'(control[23:16])) begin
          word_reseeds[at_edge] = 1;
          seeding               = 1'b1;
          taken                 = 0;
          run                   = 0;
        end
      end
      word_errors[at_edge]  = errors;
      word_bits[at_edge]    = bits;
      locked_after[at_edge] = !seeding;
    end
  endfunction

  task test_prbs_reference();
    fr_tb_config config_set;
    bit          nrz;
    bit          gray;
    bit          precode;
    int          first_record;
    int          word_errors    [int];
    int          word_bits      [int];
    int          word_reseeds   [int];
    bit          locked_after   [int];
    longint      errors_total;
    longint      reseeds_total;
    int          status_checked;
    line_code_of_seed(nrz, gray, precode);
    reset_block(rng.range(2, 6));
    keep_outputs  = 1'b1;
    prbs_register = 32'h0004_0000 | data_t'(SYMBOLS / 2);
    config_set    = clean_config(nrz, gray, precode);
    load_config(config_set);
    first_record = outputs.size();
    set_dp_reset(1'b0);
    cycles(RELEASE_LATENCY + RX_LATENCY + DETECT_DELAY + 4);
    prbs_snapshot(1'b1);

    for (int round = 0; round < 60; round++) begin
      // STATUS is read back to back after a RESEED, where PRBS_LOCKED is low
      // for one or two edges only
      case (rng.range(
          0, 7
      ))
        0: begin
          prbs_control(PRBS_CTRL_RESEED | data_t'({8'(rng.range(0, 4)), 7'h0, 9'(rng.range(1, 3))}),
                       4'hF);
          for (int i = 0; i < 8; i++) prbs_status_read(i == 0 ? rng.range(0, 1) : 0);
        end
        1: prbs_control(data_t'(rng.range(1, 6)) | (rng.next32() & 32'h7FFF_FE00), 4'b0011);
        2: begin
          prbs_control(PRBS_CTRL_RESEED | (rng.next32() & 32'h00FF_01FF), 4'b1000);
          for (int i = 0; i < 8; i++) prbs_status_read(i == 0 ? rng.range(0, 1) : 0);
        end
        3: prbs_snapshot(1'b0);
        4: prbs_snapshot(1'b1);
        5: for (int i = 0; i < rng.range(2, 8); i++) prbs_status_read(rng.range(0, 2));
        default: cycles(rng.range(1, 40));
      endcase
    end
    prbs_snapshot(1'b0);
    set_dp_reset(1'b1);
    cycles(8);

    // Counters and STATUS against the serial checker
    prbs_replay(first_record, nrz, word_errors, word_bits, word_reseeds, locked_after);
    errors_total  = 0;
    reseeds_total = 0;
    foreach (word_errors[r]) begin
      errors_total += longint'(word_errors[r]);
      reseeds_total += longint'(word_reseeds[r]);
    end
    foreach (prbs_snapshot_edges[i]) begin
      counts_t expected;
      expected.prbs_err    = 0;
      expected.prbs_bits   = 0;
      expected.prbs_reseed = 0;
      foreach (word_errors[r]) begin
        if (r < prbs_snapshot_from[i] || r > prbs_snapshot_edges[i] - COUNT_LATENCY - 1) continue;
        expected.prbs_err += longint'(word_errors[r]);
        expected.prbs_bits += longint'(word_bits[r]);
        expected.prbs_reseed += longint'(word_reseeds[r]);
      end
      require(
          prbs_snapshot_counts[i].prbs_err == expected.prbs_err &&
                  prbs_snapshot_counts[i].prbs_bits == expected.prbs_bits &&
                  prbs_snapshot_counts[i].prbs_reseed == expected.prbs_reseed,
          $sformatf(
          "snapshot at edge %0d: %0d errors, %0d bits, %0d reseeds, the serial checker gives %0d %0d %0d",
          prbs_snapshot_edges[i],
          prbs_snapshot_counts[i].prbs_err,
          prbs_snapshot_counts[i].prbs_bits,
          prbs_snapshot_counts[i].prbs_reseed,
          expected.prbs_err,
          expected.prbs_bits,
          expected.prbs_reseed
          ));
    end
    status_checked = 0;
    foreach (prbs_status_edges[i]) begin
      int r;
      r = prbs_status_edges[i] - COUNT_LATENCY - 1;
      if (!locked_after.exists(r)) continue;
      require(prbs_status_locked[i] == locked_after[r], $sformatf(
              "STATUS read at edge %0d: PRBS_LOCKED %0d, the serial checker gives %0d after the word of edge %0d",
              prbs_status_edges[i],
              prbs_status_locked[i],
              locked_after[r],
              r
              ));
      status_checked++;
    end
    $display(
        "tb: serial checker: %0d words, %0d errors, %0d reseeds, %0d snapshots and %0d STATUS reads compared",
        word_errors.size(), errors_total, reseeds_total, prbs_snapshot_edges.size(),
        status_checked);
    require(errors_total > 0 && reseeds_total > 0, "the run made no PRBS error or no reseed");
    drain();
    check_accounting(1'b0);
    pass(500);
  endtask

  // ==========================================================================
  // Byte strobes on every register
  // ==========================================================================
  // The datapath stays in reset, so every register holds what the accepted
  // writes left in it, and the expected value of each read comes from the
  // register table and the access rules alone
  function bit order_is_permutation(data_t value);
    bit seen[GROUPS];
    foreach (seen[g]) seen[g] = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      int slot;
      slot = int'(value[4*g+:3]);
      if (slot >= GROUPS || seen[slot]) return 1'b0;
      seen[slot] = 1'b1;
    end
    return 1'b1;
  endfunction

  // Registers whose value moves by itself with the datapath held
  function bit value_tracked(addr_t addr);
    return !(addr >= FR_LIVE_TAP_LO && addr <= FR_LIVE_AGC) && addr != FR_HIST_STATUS;
  endfunction

  function data_t strobe_value(addr_t addr, strb_t strb);
    data_t value;
    value = rng.next32();
    case (addr)
      FR_CTRL: value[0] = 1'b1;
      FR_ORDER: if (rng.chance(60)) value = (value & 32'h8888_8888) | random_order_word();
      FR_ALIGN: begin
        if (rng.chance(60)) value[6:0] = 7'(rng.range(0, SYMBOLS - 1));
        if (rng.chance(70)) value[31:7] = '0;
      end
      FR_AFE_LATENCY: if (rng.chance(60)) value[3:0] = 4'(rng.range(1, AFE_LAT_MAX));
      default: ;
    endcase
    return value;
  endfunction

  function bit strobe_refused(reg_row_t row, data_t merged, strb_t strb);
    if (row.read_only) return 1'b1;
    case (row.addr)
      FR_ORDER: return !order_is_permutation(merged);
      FR_ALIGN: return int'(merged[6:0]) >= SYMBOLS;
      FR_AFE_LATENCY: return merged[3:0] == 0 || int'(merged[3:0]) > AFE_LAT_MAX;
      default: return 1'b0;
    endcase
  endfunction

  task test_reg_strobes();
    reg_row_t rows        [     $];
    data_t    image       [addr_t];
    addr_t    shadow_addrs[     7];
    addr_t    live_addrs  [     7];
    data_t    live_masks  [     7];
    int       refused;
    int       accepted;
    reset_block(rng.range(2, 6));
    register_table(rows);
    foreach (rows[i]) image[rows[i].addr] = rows[i].reset;
    wait_hist_idle();

    refused  = 0;
    accepted = 0;
    for (int pass_index = 0; pass_index < 2; pass_index++) begin
      foreach (rows[i]) begin
        strb_t order[16];
        for (int s = 0; s < 16; s++) order[s] = strb_t'(s);
        for (int s = 15; s > 0; s--) begin
          int    pick;
          strb_t swap;
          pick = rng.range(0, s);
          swap = order[s];
          order[s] = order[pick];
          order[pick] = swap;
        end
        foreach (order[s]) begin
          data_t value;
          data_t merged;
          bit    error;
          addr_t low;
          value  = strobe_value(rows[i].addr, order[s]);
          merged = merge_strobes(image[rows[i].addr], value, order[s]);
          error  = strobe_refused(rows[i], merged, order[s]);
          low    = addr_t'(rng.range(0, 3));
          write(rows[i].addr | low, value, order[s], int'(error));
          if (error) refused++;
          else accepted++;
          if (!error) image[rows[i].addr] = merged & rows[i].writable;
          if (value_tracked(rows[i].addr)) begin
            read_expect(rows[i].addr | addr_t'(rng.range(0, 3)), image[rows[i].addr]);
          end else begin
            data_t ignored;
            read(rows[i].addr, ignored, 0);
          end
        end
      end
    end
    $display("tb: %0d strobed writes accepted and %0d refused", accepted, refused);
    write(FR_AFE_LATENCY, 2, 4'hF, 0);

    // Shadows written by partial strobes reach the live set at one APPLY
    shadow_addrs = '{FR_FFE_TAP_LO, FR_FFE_TAP_HI, FR_DFE, FR_MLSE, FR_THRESH, FR_LEVEL, FR_AGC};
    live_addrs = '{
        FR_LIVE_TAP_LO,
        FR_LIVE_TAP_HI,
        FR_LIVE_DFE,
        FR_LIVE_MLSE,
        FR_LIVE_THRESH,
        FR_LIVE_LEVEL,
        FR_LIVE_AGC
    };
    live_masks = '{
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFF,
        32'hFF,
        32'h00FF_FFFF,
        32'hFFFF_FFFF,
        32'hFF
    };
    write(FR_ADAPT_CTRL, 0, 4'hF, 0);
    for (int round = 0; round < 8; round++) begin
      foreach (shadow_addrs[i]) begin
        data_t value;
        strb_t strb;
        value = rng.next32();
        strb  = strb_t'(rng.range(1, 15));
        write(shadow_addrs[i] | addr_t'(rng.range(0, 3)), value, strb, 0);
        image[shadow_addrs[i]] = merge_strobes(image[shadow_addrs[i]], value, strb) & live_masks[i];
      end
      apply();
      foreach (live_addrs[i]) read_expect(live_addrs[i], image[shadow_addrs[i]]);
    end
    drain();
    pass(0, 2000);
  endtask

  // ==========================================================================
  // APPLY of MLSE while a adapts
  // ==========================================================================
  // A written MLSE shadow must not replace an adapting a, and lands once
  // A_EN is cleared. The far shadow value tells a jump from the updates.
  task test_adapt_apply_mlse();
    fr_tb_config config_set;
    live_set_t   prior;
    live_set_t   after;
    data_t       enables;
    int          written_a;
    config_set = mistuned_config(1'b0, 1'b1);
    config_set.tap[ADAPT_CURSOR-1] = 0;
    start_adapt_link(config_set, mistuned_levels(1'b0), 1'b0);
    write(FR_ADAPT_STEP, adapt_steps(0, 0, 0, 0, 0), 4'hF, 0);
    enables = ADAPT_H1_EN | ADAPT_A_EN;
    write(FR_ADAPT_CTRL, enables, 4'hF, 0);
    cycles(300);

    for (int round = 0; round < 4; round++) begin
      read_live_set(prior);
      write(FR_MLSE, data_t'(8'(far_value(prior.a))), 4'hF, 0);
      apply_between_reads(prior, after);
      require(within_updates(prior.a, after.a, after.last_edge - prior.first_edge), $sformatf(
              "adapting a jumped from %0d to %0d through an APPLY of MLSE", prior.a, after.a));
      cycles(rng.range(20, 80));
    end

    // Under traffic an update lands at nearly every edge and takes a after an
    // APPLY anyway. In datapath reset none lands, so only the APPLY can move a.
    set_dp_reset(1'b1);
    cycles(20);
    read_live_set(prior);
    write(FR_MLSE, data_t'(8'(far_value(prior.a))), 4'hF, 0);
    apply();
    read_live_set(after);
    require(after.a == prior.a, $sformatf(
            "adapting a moved from %0d to %0d through an APPLY in datapath reset", prior.a, after.a
            ));
    set_dp_reset(1'b0);
    cycles(300);

    write(FR_ADAPT_CTRL, enables & ~ADAPT_A_EN, 4'hF, 0);
    read_live_set(prior);
    written_a = prior.a + (prior.a > 0 ? -6 : 6);
    write(FR_MLSE, data_t'(8'(written_a)), 4'hF, 0);
    apply();
    read_live_set(after);
    require(after.a == written_a, $sformatf(
            "a written while disabled reads %0d, not %0d", after.a, written_a));
    run_reading(300);
    drain();
    check_accounting(1'b0);
    pass(800);
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================
  function void setup();
    bit nrz;
    bit gray;
    bit precode;
    case (test_name)
      "tb_trim_extremes", "tb_order_align", "tb_ffe_cursor_shift", "tb_apply_static",
          "tb_slip_static": begin
        start("tb_silent.scn");
        watchdog_limit = 120000;
      end
      "tb_rx_bit_order": begin
        line_code_of_seed(nrz, gray, precode);
        set_line_code(nrz, gray, precode);
      end
      "tb_prbs_bad_words": begin
        start("tb_clean.scn");
        model_set("tx_random", 1);
        watchdog_limit = 40000;
      end
      "tb_prbs_reference": begin
        line_code_of_seed(nrz, gray, precode);
        set_line_code(nrz, gray, precode);
        model_set("snr_db", nrz ? 7.5 : 15.5);
      end
      "tb_reg_strobes": begin
        start("tb_clean.scn");
        watchdog_limit = 60000;
      end
      "tb_adapt_apply_mlse": begin
        start("tb_adapt_mlse.scn");
        watchdog_limit = 80000;
      end
      default: super.setup();
    endcase
  endfunction

  task run();
    case (test_name)
      "tb_trim_extremes":    test_static("trim");
      "tb_order_align":      test_static("order");
      "tb_ffe_cursor_shift": test_static("ffe");
      "tb_apply_static":     test_static("apply");
      "tb_slip_static":      test_static("slip");
      "tb_rx_bit_order":     test_rx_bit_order();
      "tb_prbs_bad_words":   test_prbs_bad_words();
      "tb_prbs_reference":   test_prbs_reference();
      "tb_reg_strobes":      test_reg_strobes();
      "tb_adapt_apply_mlse": test_adapt_apply_mlse();
      default:               super.run();
    endcase
  endtask

endclass
