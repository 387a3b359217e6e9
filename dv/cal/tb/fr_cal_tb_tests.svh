// ============================================================================
// fr_cal_tb_tests.svh
// Calibration engine top-level tests
// ============================================================================

class fr_cal_tb_tests extends fr_cal_tb_env;
  fr_cal_tb_settings settings;

  function new(string test_name, int unsigned seed);
    super.new(test_name, seed);
    settings = new();
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Short blocks, so that a functional test sees many cycles in a few
  // thousand clocks. A block of 16 symbols then holds as few as 64 pairs a
  // position, so the guard window is opened wide enough that a live line
  // meets it.
  function void quick_settings();
    settings.reset_values();
    settings.settle           = 4;
    settings.acq_block_log2   = 5;
    settings.acq_step         = 4;
    settings.acq_updates      = 4;
    settings.track_block_log2 = 6;
    settings.track_step       = 1;
    settings.guard_low        = 96;
    settings.guard_high       = 250;
  endfunction

  // Blocks of 1024 pairs a position, against which the guard window sits
  // more than four standard deviations from an agreement of one half
  function int guard_block_log2();
    return 10 - GROUP_SAMPLES_LOG2;
  endfunction

  task bring_up();
    reset_block();
    program_settings(settings);
    write_order();
  endtask

  function void live_start(real skew_limit);
    channel_live(1.0, rng.uniform(-0.0625, 0.0625));
    random_afe_order();
    random_skews(skew_limit);
    set_mismatch(0.05, 1.0);
  endfunction

  // Codes written while the engine is disabled, away from the rails
  task write_codes(int low, int high, output int written[GROUPS]);
    for (int g = 0; g < GROUPS; g++) begin
      written[g] = rng.range(low, high);
      write_expect(code_addr(g), data_t'(written[g]) & 32'h1FF, 1'b0);
    end
  endtask

  function bit decided_at(int at_edge);
    foreach (decide_edges[i]) if (decide_edges[i] == at_edge) return 1'b1;
    return 1'b0;
  endfunction

  function bit updated_at(int at_edge);
    foreach (update_edges[i]) if (update_edges[i] == at_edge) return 1'b1;
    return 1'b0;
  endfunction

  // Start of the block after the one now running, from the settings held
  task next_block_start(output int start);
    int running;
    wait_block(running);
    start = block_start + block_length + DECIDE_LATENCY + int'(settle_after[7:0]);
  endtask

  // The first block to start after the count of blocks given
  task wait_block_after(int count, output int start, input int limit = 100_000);
    int stop;
    stop = edge_count + limit;
    while (block_count == count && edge_count < stop) @(cycle_done);
    if (block_count == count) fail($sformatf("no block started in %0d edges", limit));
    start = block_start;
  endtask

  // ==========================================================================
  // Smoke and reset values
  // ==========================================================================
  task check_reset_values();
    data_t value;
    data_t expected[addr_t];
    expected[FR_CAL_CTRL]     = 32'h0000_0000;
    expected[FR_CAL_STATUS]   = 32'h0000_0000;
    expected[FR_CAL_SETTLE]   = 32'h0000_0010;
    expected[FR_CAL_ACQ]      = 32'h0040_040A;
    expected[FR_CAL_TRACK]    = 32'h0000_010E;
    expected[FR_CAL_DEADBAND] = 32'h0000_0000;
    expected[FR_CAL_GUARD]    = 32'h0000_F090;
    expected[FR_CAL_PARAM]    = data_t'({8'h0, 8'(DECIDE_LATENCY), 8'(GROUPS), 8'(SYMBOLS)});
    expected[FR_CAL_ORDER]    = '0;
    for (int g = 0; g < GROUPS; g++) expected[FR_CAL_ORDER][4*g+:4] = 4'(g);
    foreach (expected[addr]) begin
      read(addr, value);
      require(value == expected[addr], $sformatf(
              "0x%03h reads 0x%08h after reset, not 0x%08h", addr, value, expected[addr]));
    end
    for (int g = 0; g < GROUPS; g++) begin
      read(code_addr(g), value);
      require(value == 0, $sformatf("CODE[%0d] reads 0x%08h after reset", g, value));
    end
  endtask

  task test_smoke();
    int counters[COUNTERS];
    quick_settings();
    live_start(0.1);
    reset_block();
    check_reset_values();
    program_settings(settings);
    write_order();
    set_ctrl(CTRL_ENABLE);
    wait_updates(12);
    snapshot_counters(counters);
    require(counters[2] + counters[3] >= 12, "fewer updates counted than made");
    require(counters[1] == 0, "a live line was skipped");
    pass(800 * GROUPS, 25, 20);
  endtask

  // ==========================================================================
  // Bit-exact run with the acquisition settings
  // ==========================================================================
  task test_bitexact();
    int  clocks;
    int  stop;
    int  counters  [COUNTERS];
    real start_rms;
    real end_rms;
    clocks = SYMBOLS >= 128 ? 1 << 16 : 1 << 14;
    settings.reset_values();
    live_start(0.1);
    bring_up();
    start_rms = residual_rms();
    set_ctrl(CTRL_ENABLE);
    stop = edge_count + clocks;
    while (edge_count < stop - 3000) begin
      cycles(rng.range(500, 2500));
      queue_read(FR_CAL_STATUS);
      queue_read(thresh_addr(rng.range(0, GROUPS - 1)));
      queue_read(code_addr(rng.range(0, GROUPS - 1)));
      finish_queued();
    end
    wait_edge(stop);
    snapshot_counters(counters);
    end_rms = residual_rms();
    note($sformatf(
         "residual RMS %.4f UI at the start, %.4f UI after %0d clocks", start_rms, end_rms, clocks
         ));
    require(counters[2] >= clocks / settings.cycle_length(0) - 2, $sformatf(
            "%0d acquisition updates in %0d clocks", counters[2], clocks));
    require(counters[1] == 0, $sformatf("%0d blocks of a live line skipped", counters[1]));
    if (SYMBOLS >= 128) require(end_rms < start_rms / 2, "codes did not converge");
    pass(clocks * GROUPS, 30, 2);
  endtask

  // ==========================================================================
  // Enable, freeze, disable and enable again
  // ==========================================================================
  task test_enable();
    int    held[GROUPS];
    int    updates_held;
    int    earlier[COUNTERS];
    int    after[COUNTERS];
    int    start;
    int    decides;
    int    blocks;
    int    enable_edge;
    data_t status;
    fr_cal_tb_apb_item item;
    quick_settings();
    settings.acq_updates = 3;
    live_start(0.1);
    bring_up();
    set_ctrl(CTRL_ENABLE);
    wait_updates(6);
    read_status(status);
    require(status[3], "not tracking after more updates than ACQ.UPDATES");

    // Freeze
    set_ctrl(CTRL_ENABLE | CTRL_FREEZE);
    held         = codes_now;
    updates_held = updates_now;
    snapshot_counters(earlier);
    wait_decides(3);
    require(codes_equal(codes_now, held), "codes moved while frozen");
    require(updates_now == updates_held, "update count moved while frozen");
    snapshot_counters(after);
    require(after[0] - earlier[0] >= 3, "frozen blocks not counted as decided");
    require(after[2] + after[3] == earlier[2] + earlier[3], "frozen blocks counted as updates");

    // Release
    set_ctrl(CTRL_ENABLE);
    wait_updates(2);
    require(updates_now == updates_held + 2, "updates after the release not counted on");

    // Disable in mid-block
    wait_block(start);
    land_at(start + block_length / 2, 1'b1, FR_CAL_CTRL, 32'h0, item);
    held    = codes_now;
    decides = decide_count;
    cycles(3 * settings.cycle_length(1));
    require(codes_equal(codes_now, held), "codes moved after ENABLE was cleared");
    require(decide_count == decides, "a block was decided after ENABLE was cleared");
    read_status(status);
    require(status[2:1] == PHASE_IDLE, "phase not idle while disabled");

    // Enable again, from acquisition
    enable_edge = edge_count + 4;
    blocks      = block_count;
    land_at(enable_edge, 1'b1, FR_CAL_CTRL, CTRL_ENABLE, item);
    read_status(status);
    require(status[23:16] == 0, "update count not restarted by ENABLE");
    wait_block_after(blocks, start);
    require(start == enable_edge + settings.settle + 2, $sformatf(
            "first block at %0d after ENABLE at %0d", start, enable_edge));
    require(!block_tracking, "first block after ENABLE not in acquisition");
    snapshot_counters(earlier);
    wait_updates(1);
    require(updates_now == 1, "first update after ENABLE not counted from 0");
    snapshot_counters(after);
    require(after[2] == earlier[2] + 1, "first update after ENABLE not an acquisition update");
    pass(900 * GROUPS, 30, 15);
  endtask

  // ==========================================================================
  // Code writes
  // ==========================================================================
  function int merged_code(int held, data_t data, strb_t strb);
    data_t merged;
    merged = (data_t'(held) & ~strobe_mask(strb)) | (data & strobe_mask(strb));
    return sign_extend(merged, CODE_W);
  endfunction

  task test_code_write();
    int    values[$];
    int    g;
    int    previous;
    data_t data;
    data_t value;
    strb_t strb;
    fr_cal_tb_apb_item item;
    quick_settings();
    live_start(0.1);
    bring_up();

    // Disabled, taken at the landing edge
    values = '{-256, 255, 0, -1, 1};
    for (int round = 0; round < 4 * GROUPS; round++) begin
      g         = round % GROUPS;
      data      = rng.next32();
      data[8:0] = round < values.size() * 2 ? 9'(values[round%values.size()]) : data[8:0];
      strb      = round < 2 * GROUPS ? 4'hF : 4'(rng.range(0, 15));
      previous  = codes_now[g];
      item      = post(1'b1, code_addr(g), data, strb);
      finish(item);
      require(!item.slverr, "code write refused while disabled");
      require(codes_now[g] == merged_code(previous, data, strb), $sformatf(
              "skew_code[%0d] %0d after a write of 0x%08h strobes %b over %0d",
              g,
              codes_now[g],
              data,
              strb,
              previous
              ));
      read(code_addr(g), value);
    end

    // Enabled, refused
    set_ctrl(CTRL_ENABLE);
    for (int round = 0; round < 3 * GROUPS; round++) begin
      int held[GROUPS];
      cycles(rng.range(0, settings.cycle_length(0)));
      g    = rng.range(0, GROUPS - 1);
      item = post(1'b1, code_addr(g), rng.next32(), 4'(rng.range(1, 15)));
      finish(item);
      held = codes_before;
      require(item.slverr, "code write taken while enabled");
      if (!decided_at(item.edge_landed)) begin
        require(codes_equal(codes_now, held), "a refused code write changed a code");
      end
    end

    // The first transfer after the clear of ENABLE
    set_ctrl(32'h0);
    g    = rng.range(0, GROUPS - 1);
    data = data_t'(rng.range(0, 511));
    item = post(1'b1, code_addr(g), data);
    finish(item);
    require(!item.slverr, "code write refused just after ENABLE was cleared");
    require(codes_now[g] == sign_extend(data, CODE_W), "code write just after the clear not taken");
    pass(700 * GROUPS, 80, 100);
  endtask

  // ==========================================================================
  // Interleave orders
  // ==========================================================================
  task run_order(int order[GROUPS]);
    int    earlier[COUNTERS];
    int    after[COUNTERS];
    data_t value;
    set_ctrl(32'h0);
    set_afe_order(order);
    write_order();
    read(FR_CAL_ORDER, value);
    require(value == order_word(afe_order), $sformatf("ORDER reads 0x%08h", value));
    set_ctrl(CTRL_ENABLE);
    snapshot_counters(earlier);
    wait_decides(4);
    snapshot_counters(after);
    require(after[1] == earlier[1], $sformatf("ORDER 0x%08h: a live line was skipped", value));
    require(after[2] + after[3] >= earlier[2] + earlier[3] + 3, $sformatf(
            "ORDER 0x%08h: fewer than three updates in four blocks", value));
  endtask

  task test_order();
    int    order[GROUPS];
    int    a;
    int    b;
    data_t current;
    data_t value;
    data_t attempt;
    quick_settings();
    live_start(0.05);
    bring_up();

    // The receiver's orders, then random ones
    for (int round = 0; round < 6; round++) begin
      case (round)
        0: for (int g = 0; g < GROUPS; g++) order[g] = g;
        1: for (int g = 0; g < GROUPS; g++) order[g] = GROUPS - 1 - g;
        2: for (int g = 0; g < GROUPS; g++) order[g] = (g + int'(seed)) % GROUPS;
        3: begin
          if (GROUPS == 8) order = '{3, 6, 1, 0, 7, 2, 5, 4};
          else rng.permutation(order);
        end
        default: rng.permutation(order);
      endcase
      run_order(order);
    end

    // Refused writes leave ORDER alone
    current = order_word(afe_order);
    for (int round = 0; round < 8; round++) begin
      a = rng.range(0, GROUPS - 1);
      b = (a + rng.range(1, GROUPS - 1)) % GROUPS;
      attempt = current;
      attempt[4*b+:3] = attempt[4*a+:3];
      if (round % 2 == 0) begin
        write_expect(FR_CAL_ORDER, attempt, 1'b1);
      end else begin
        strb_t strb;
        strb = '0;
        strb[b/2] = 1'b1;
        write_expect(FR_CAL_ORDER, attempt, 1'b1, strb);
      end
      read(FR_CAL_ORDER, value);
      require(value == current, $sformatf("ORDER 0x%08h after a refused write", value));
    end

    // A swap inside one byte is a permutation, and reserved bits are ignored
    set_ctrl(32'h0);
    a = 2 * rng.range(0, GROUPS / 2 - 1);
    order = afe_order;
    order[a] = afe_order[a+1];
    order[a+1] = afe_order[a];
    attempt = order_word(order) | 32'h8888_8888;
    write_expect(FR_CAL_ORDER, attempt, 1'b0, strb_t'(1 << (a / 2)));
    read(FR_CAL_ORDER, value);
    require(value == order_word(order), $sformatf("ORDER 0x%08h after a byte swap", value));
    set_afe_order(order);
    set_ctrl(CTRL_ENABLE);
    wait_decides(2);
    pass(1200 * GROUPS, 100, 40);
  endtask

  // ==========================================================================
  // Activity guard
  // ==========================================================================
  // The counts start with the first block to start after the line changed,
  // because a block that straddles the change can meet the guard
  task guard_case(string what, int held[GROUPS]);
    int earlier[COUNTERS];
    int after  [COUNTERS];
    int start;
    wait_block(start);
    snapshot_counters(earlier);
    wait_decides(3);
    snapshot_counters(after);
    require(after[0] - earlier[0] >= 3, $sformatf("%s: fewer than three blocks decided", what));
    require(after[1] - earlier[1] == after[0] - earlier[0], $sformatf(
            "%s: %0d of %0d blocks skipped", what, after[1] - earlier[1], after[0] - earlier[0]));
    require(codes_equal(codes_now, held), $sformatf("%s: codes moved", what));
    require(updates_now == 0, $sformatf("%s: update count %0d", what, updates_now));
  endtask

  task guard_start(output int held[GROUPS]);
    quick_settings();
    settings.acq_block_log2   = guard_block_log2();
    settings.track_block_log2 = guard_block_log2();
    settings.guard_low        = 144;
    settings.guard_high       = 240;
    live_start(0.05);
    bring_up();
    write_codes(-100, 100, held);
  endtask

  task test_guard_noise();
    int held[GROUPS];
    guard_start(held);
    channel_noise_only(3.0);
    set_ctrl(CTRL_ENABLE);
    guard_case("noise only", held);
    channel_noise_only(0.7);
    guard_case("weak noise only", held);
    pass(2 * 3 * settings.cycle_length(0) * GROUPS, 30, 8);
  endtask

  task test_guard_stuck();
    int held[GROUPS];
    guard_start(held);
    for (int position = 0; position < GROUPS; position++) begin
      stuck_group = group_at(position);
      case (position)
        0:       stuck_value = -32;
        1:       stuck_value = 31;
        default: stuck_value = rng.range(-20, 20);
      endcase
      if (position == 0) set_ctrl(CTRL_ENABLE);
      guard_case($sformatf(
                 "sub-ADC %0d stuck at %0d, time position %0d", stuck_group, stuck_value, position),
                 held);
    end
    pass(GROUPS * 3 * settings.cycle_length(0) * GROUPS, 12 * GROUPS, 4 * GROUPS);
  endtask

  task test_guard_period();
    int held[GROUPS];
    int periods[3] = '{4, 2, 8};
    guard_start(held);
    foreach (periods[p]) begin
      pattern.delete();
      for (int i = 0; i < periods[p]; i++) begin
        int magnitude;
        magnitude = rng.range(3, 20);
        pattern.push_back(i < periods[p] / 2 ? magnitude : -magnitude);
      end
      for (int r = rng.range(0, periods[p] - 1); r > 0; r--) pattern.push_back(pattern.pop_front());
      if (p == 0) set_ctrl(CTRL_ENABLE);
      guard_case($sformatf("period %0d", periods[p]), held);
    end
    pass(3 * 3 * settings.cycle_length(0) * GROUPS, 45, 12);
  endtask

  // A repeating word sequence of one cycle, in which neighbours in time
  // agree with a set probability. Every sample stays far from the thresholds,
  // so every block sees the same counts.
  function void build_replay(int words, int agree_percent);
    bit sign;
    replay.delete();
    for (int i = 0; i < words * SYMBOLS; i++) replay.push_back(0);
    sign = rng.chance(50);
    for (int w = 0; w < words; w++) begin
      for (int s = 0; s < SYMBOLS; s++) begin
        int g;
        int j;
        if (!rng.chance(agree_percent)) sign = !sign;
        g = group_at(s % GROUPS);
        j = s / GROUPS;
        replay[w*SYMBOLS+g*GROUP_SAMPLES+j] = sign ? rng.range(12, 20) : -rng.range(12, 20);
      end
    end
    replay_words = words;
  endfunction

  // Block k decides at first_decide + (k-1) * cycle. The guard of block k is
  // written two edges after the decide of block k-1, and a snapshot four
  // edges after each decide gives that block's outcome.
  task guard_edge_run(int pairs);
    int    block_log2;
    int    length;
    int    cycle;
    int    enable_edge;
    int    first_decide;
    int    decide;
    int    low_equal;
    int    high_equal;
    int    low_at[7];
    int    high_at[7];
    bit    skip_at[7];
    int    first_counts[GROUPS];
    int    counts[GROUPS];
    data_t value;
    int    earlier[COUNTERS];
    int    after[COUNTERS];
    fr_cal_tb_apb_item item;

    block_log2 = $clog2(pairs / GROUP_SAMPLES);
    length     = 1 << block_log2;
    set_ctrl(32'h0);
    settings.settle           = 32;
    settings.acq_block_log2   = block_log2;
    settings.track_block_log2 = block_log2;
    settings.acq_updates      = 255;
    settings.acq_step         = 1;
    settings.guard_low        = 144;
    settings.guard_high       = 240;
    program_settings(settings);
    cycle = settings.cycle_length(0);
    build_replay(cycle, 72);
    snapshot_counters(earlier);

    enable_edge   = edge_count + 6;
    replay_origin = enable_edge + settings.settle + 2;
    first_decide  = replay_origin + length - 1 + DECIDE_LATENCY;
    land_at(enable_edge, 1'b1, FR_CAL_CTRL, CTRL_ENABLE, item);
    for (int k = 1; k <= 6; k++) begin
      decide = first_decide + (k - 1) * cycle;
      wait_edge(decide - 3);

      // Guard of the next block
      if (k >= 2 && k < 6) begin
        item = post_at(decide + 2, 1'b1, FR_CAL_GUARD,
                       data_t'({16'h0, 8'(high_at[k+1]), 8'(low_at[k+1])}));
      end
      item = post_at(decide + 4, 1'b1, FR_CAL_CNT_CTRL, CNT_CTRL_SNAPSHOT);
      finish(item);
      require(decided_at(decide), $sformatf("block %0d not decided at %0d", k, decide));
      for (int p = 0; p < GROUPS; p++) counts[p] = int'(peek(snap_c_addr(p)));
      read_counters(after);
      for (int p = 0; p < GROUPS; p++) read(snap_c_addr(p), value);

      // Windows from the first block's counts
      if (k == 1) begin
        int low_count;
        int high_count;
        first_counts = counts;
        low_count    = counts[0];
        high_count   = counts[0];
        foreach (counts[p]) begin
          if (counts[p] < low_count) low_count = counts[p];
          if (counts[p] > high_count) high_count = counts[p];
        end
        low_equal  = low_count * 256 / pairs;
        high_equal = high_count * 256 / pairs;
        require(
            low_equal * pairs == low_count * 256 && high_equal * pairs == high_count * 256 &&
                low_equal >= 144 && high_equal <= 240,
            $sformatf(
            "counts %0d to %0d of %0d pairs leave no exact window", low_count, high_count, pairs));
        low_at  = '{0, 144, 144, low_equal, low_equal + 1, low_equal, low_equal};
        high_at = '{0, 240, 240, high_equal, high_equal, high_equal - 1, high_equal};
        skip_at = '{0, 0, 0, 0, 1, 1, 0};
        note($sformatf(
             "%0d pairs: counts %0d to %0d, window %0d to %0d",
             pairs,
             low_count,
             high_count,
             low_equal,
             high_equal
             ));
      end else begin
        require(counts == first_counts, $sformatf("block %0d counts differ from the first", k));
      end
      require(after[0] - earlier[0] == 1, $sformatf(
              "block %0d: %0d blocks decided", k, after[0] - earlier[0]));
      require(after[1] - earlier[1] == int'(skip_at[k]), $sformatf(
              "block %0d with window %0d to %0d: skipped %0d",
              k,
              low_at[k],
              high_at[k],
              after[1] - earlier[1]
              ));
      earlier = after;
    end
    replay_words = 0;
  endtask

  // Transfers without idle clocks, so that every read of a block ends ahead
  // of the next block's guard write
  task test_guard_edges();
    quick_settings();
    live_start(0.05);
    bring_up();
    apb_idle_max = 0;
    guard_edge_run(128);
    guard_edge_run(256);
    pass(2 * 6 * 48 * GROUPS, 180, 50);
  endtask

  // ==========================================================================
  // Saturation
  // ==========================================================================
  // One sub-ADC needs a little more than the range, so that the others can
  // still space themselves evenly about it. The common-mode hold can take
  // that code off the rail again, so STATUS.RAIL is checked against the codes
  // at each read. Blocks of 1024 pairs and a tracking step of 1 keep the noise
  // of the others' codes well below the spread they start from.
  task test_saturation();
    int    odd;
    int    rail;
    int    stop;
    int    reached;
    int    counters[COUNTERS];
    real   spread_start;
    real   spread_end;
    fr_cal_tb_apb_item item;
    quick_settings();
    settings.acq_block_log2   = guard_block_log2();
    settings.track_block_log2 = guard_block_log2();
    settings.acq_step         = 8;
    settings.acq_updates      = 40;
    live_start(0.15);
    odd  = rng.range(0, GROUPS - 1);
    rail = seed % 2 ? CODE_MIN : CODE_MAX;
    set_skew(odd, seed % 2 ? 0.35 : -0.35);
    bring_up();
    spread_start = others_spread(odd);
    set_ctrl(CTRL_ENABLE);
    stop = edge_count + 60 * settings.cycle_length(0);
    while (codes_now[odd] != rail && edge_count < stop) @(cycle_done);
    reached = edge_count;
    require(codes_now[odd] == rail, $sformatf(
            "skew_code[%0d] at %0d, not at the rail %0d", odd, codes_now[odd], rail));
    for (int round = 0; round < 12; round++) begin
      wait_updates(5);
      item = post(1'b0, FR_CAL_STATUS, '0);
      finish(item);
      for (int g = 0; g < GROUPS; g++) begin
        bit at_rail;
        at_rail = codes_before[g] == CODE_MIN || codes_before[g] == CODE_MAX;
        require(item.rdata[8+g] == at_rail, $sformatf(
                "STATUS.RAIL 0x%02h with codes%s", item.rdata[15:8], codes_text(codes_before)));
      end
      if (trace)
        note($sformatf("others spread %.4f UI, codes%s", others_spread(odd), codes_text(codes_now)
             ));
    end
    snapshot_counters(counters);
    require(counters[4] > 0, "no saturation counted");
    spread_end = others_spread(odd);
    note($sformatf(
         "sub-ADC %0d at the rail from edge %0d with %0d saturations", odd, reached, counters[4]));
    note($sformatf("the other sub-ADCs spread %.4f UI, then %.4f UI", spread_start, spread_end));
    require(spread_end < 0.6 * spread_start, "the other codes did not converge");
    pass(60 * settings.cycle_length(0) * GROUPS, 15, 13);
  endtask

  // RMS of the spacing errors between sub-ADCs other than one, about their
  // own mean
  function real others_spread(int left_out);
    real mean;
    real sum;
    mean = 0.0;
    sum  = 0.0;
    for (int g = 0; g < GROUPS; g++) if (g != left_out) mean += fr_afe_instant(channel, g);
    mean /= GROUPS - 1;
    for (int g = 0; g < GROUPS; g++) begin
      if (g != left_out) sum += (fr_afe_instant(channel, g) - mean) ** 2;
    end
    return $sqrt(sum / (GROUPS - 1));
  endfunction

  // ==========================================================================
  // Common-mode hold
  // ==========================================================================
  task test_common_mode();
    int start_codes[GROUPS];
    int last[GROUPS];
    int sum_before;
    int sum_after;
    int step;
    int inside_updates;
    int checked;
    int limit;
    quick_settings();
    settings.acq_step    = rng.range(1, STEP_MAX);
    settings.acq_updates = 255;
    step                 = settings.acq_step;
    live_start(0.05);
    bring_up();
    if (rng.chance(50)) write_codes(100, 170, start_codes);
    else write_codes(-170, -100, start_codes);
    limit = (int_abs(code_sum()) + 2 * step - 1) / (2 * step) + 2;
    last  = codes_now;
    set_ctrl(CTRL_ENABLE);
    inside_updates = 0;
    checked        = 0;
    while (inside_updates < 20) begin
      int q_found;
      wait_updates(1);
      checked++;
      sum_before = 0;
      sum_after  = 0;
      foreach (last[g]) sum_before += last[g];
      foreach (last[g]) sum_after += codes_now[g];

      // One common shift of at most STEP, over steps of -STEP, 0 or STEP
      q_found = 0;
      for (int q = -step; q <= step; q++) begin
        bit fits;
        fits = 1'b1;
        foreach (last[g]) begin
          int move;
          move = codes_now[g] - last[g] + q;
          if (move != -step && move != 0 && move != step) fits = 1'b0;
        end
        if (fits) q_found = 1;
      end
      require(
          q_found != 0, $sformatf(
          "update from%s to%s is no step and common shift", codes_text(last), codes_text(codes_now)
          ));
      if (int_abs(sum_before) > GROUPS / 2) begin
        require(int_abs(sum_after) < int_abs(sum_before) || int_abs(sum_after) <= GROUPS / 2,
                $sformatf("code sum from %0d to %0d", sum_before, sum_after));
        require(checked <= limit, $sformatf("code sum %0d after %0d updates", sum_after, checked));
      end else begin
        require(int_abs(sum_after) <= GROUPS / 2, $sformatf(
                "code sum left the bound, %0d to %0d", sum_before, sum_after));
      end
      if (int_abs(sum_after) <= GROUPS / 2) inside_updates++;
      last = codes_now;
      if (checked > limit + 100) begin
        fail("code sum not held inside the bound");
        break;
      end
    end
    note($sformatf(
         "step %0d: sum %0d back inside after %0d updates", step, start_codes.sum(), checked - 20));
    pass(800 * GROUPS, 12, 40);
  endtask

  // ==========================================================================
  // Snapshot
  // ==========================================================================
  task test_snapshot();
    int    start;
    int    kept_counts[GROUPS];
    int    counts[GROUPS];
    int    diffs[GROUPS];
    int    counters[COUNTERS];
    int    decides;
    int    order[$];
    data_t value;
    fr_cal_tb_apb_item item;
    quick_settings();
    live_start(0.1);
    bring_up();
    set_ctrl(CTRL_ENABLE);
    wait_decides(2);
    for (int round = 0; round < 6; round++) begin
      cycles(rng.range(0, settings.cycle_length(0)));
      snapshot();
      decides = decide_count;

      // Reads spread over more than one cycle, in random order
      order.delete();
      for (int i = 0; i < 2 * GROUPS + COUNTERS; i++) order.push_back(i);
      order.shuffle();
      foreach (order[i]) begin
        cycles(rng.range(0, 2 * settings.cycle_length(0) / order.size()));
        if (order[i] < GROUPS) begin
          read(snap_c_addr(order[i]), value);
          counts[order[i]] = int'(value);
        end else if (order[i] < 2 * GROUPS) begin
          read(snap_d_addr(order[i] - GROUPS), value);
          diffs[order[i]-GROUPS] = sign_extend(value, DIFF_W);
        end else begin
          read(counter_addr(order[i] - 2 * GROUPS), value);
          counters[order[i]-2*GROUPS] = int'(value);
        end
      end
      require(decide_count > decides, "no decide edge during the reads");
      for (int k = 0; k < GROUPS; k++) begin
        require(diffs[k] == counts[k] - counts[(k+GROUPS-1)%GROUPS], $sformatf(
                "SNAP_D[%0d] %0d, SNAP_C %0d and %0d",
                k,
                diffs[k],
                counts[k],
                counts[(k+GROUPS-1)%GROUPS]
                ));
      end
      require(counters[0] == counters[1] + counters[2] + counters[3], $sformatf(
              "blocks %0d, skipped %0d, updates %0d and %0d",
              counters[0],
              counters[1],
              counters[2],
              counters[3]
              ));
    end

    // A clear at a decide edge keeps the count of that edge
    wait_block(start);
    land_at(decide_predicted, 1'b1, FR_CAL_CNT_CTRL, CNT_CTRL_CLEAR | CNT_CTRL_SNAPSHOT, item);
    land_at(edge_count + 3, 1'b1, FR_CAL_CNT_CTRL, CNT_CTRL_SNAPSHOT, item);
    read_counters(counters);
    require(counters[0] == 1, $sformatf(
            "%0d blocks counted from a clear at a decide edge", counters[0]));

    // A clear empties the counters and keeps the last block's counts. The
    // engine is disabled first, so that no decide edge falls in between.
    set_ctrl(32'h0);
    decides = decide_count;
    snapshot();
    read_snap(counts, diffs);
    write(FR_CAL_CNT_CTRL, CNT_CTRL_CLEAR);
    snapshot_counters(counters);
    read_snap(kept_counts, diffs);
    require(decide_count == decides, "a decide edge fell inside the clear sequence");
    foreach (counters[i])
      require(counters[i] == 0, $sformatf("counter %0d at %0d after a clear", i, counters[i]));
    require(kept_counts == counts, "last block's counts changed by a clear");
    pass(1000 * GROUPS, 150, 60);
  endtask

  // ==========================================================================
  // Offsets, gain and drift
  // ==========================================================================
  task test_offsets();
    int clipped;
    real offset[GROUPS];
    real start_rms;
    real end_rms;
    data_t value;
    quick_settings();
    settings.acq_updates = 255;
    channel_live(1.0, rng.uniform(-0.0625, 0.0625));
    random_afe_order();
    random_skews(0.1);
    for (int g = 0; g < GROUPS; g++) begin
      offset[g] = rng.uniform(-10.0, 10.0);
      model_set($sformatf("adc_offset[%0d]", g), offset[g]);
      model_set($sformatf("adc_gain[%0d]", g), rng.uniform(0.8, 1.2));
    end
    bring_up();
    start_rms = residual_rms();
    set_ctrl(CTRL_ENABLE);
    cycles(SYMBOLS >= 128 ? 12_000 : 24_000);
    for (int g = 0; g < GROUPS; g++) begin
      real level;
      read(thresh_addr(g), value);
      level = sign_extend(value, THRESH_W) / 64.0;
      require(level > offset[g] - 1.0 && level < offset[g] + 1.0, $sformatf(
              "THRESH[%0d] at %.3f LSB for an offset of %.3f LSB", g, level, offset[g]));
    end
    end_rms = residual_rms();
    note($sformatf("residual RMS %.4f UI at the start, %.4f UI at the end", start_rms, end_rms));
    require(end_rms < start_rms / 2, "codes did not converge");

    // An offset past the ADC range clips most samples to -32, which holds
    // the threshold at its lower rail
    clipped = rng.range(0, GROUPS - 1);
    model_set($sformatf("adc_offset[%0d]", clipped), -45.0);
    cycles(3500);
    read(thresh_addr(clipped), value);
    require(sign_extend(value, THRESH_W) == THRESH_MIN, $sformatf(
            "THRESH[%0d] at %0d under clipped samples", clipped, sign_extend(value, THRESH_W)));
    pass(13_000 * GROUPS, 9, 10);
  endtask

  // Two sub-ADCs drift apart by 0.3 UI over the tracking run, a third of a
  // code a cycle against a capacity of one. Their codes must follow at least
  // half of it, and the residual of each must stay under two thirds of its
  // own drift.
  task test_drift();
    int  drifting[2];
    int  tracking_cycles;
    int  clocks;
    int    spread_start;
    int    spread_end;
    real   rate;
    real   peak;
    data_t status;
    quick_settings();
    settings.acq_block_log2   = 9 - GROUP_SAMPLES_LOG2;
    settings.track_block_log2 = 9 - GROUP_SAMPLES_LOG2;
    settings.acq_updates      = 12;
    live_start(0.05);
    tracking_cycles = 450;
    clocks          = tracking_cycles * settings.cycle_length(1);
    rate            = 0.15 * 1048576.0 / clocks;
    drifting[0]     = rng.range(0, GROUPS - 1);
    drifting[1]     = (drifting[0] + rng.range(1, GROUPS - 1)) % GROUPS;
    bring_up();
    set_ctrl(CTRL_ENABLE);
    wait_updates(settings.acq_updates + 20);
    model_set($sformatf("adc_drift[%0d]", drifting[0]), rate);
    model_set($sformatf("adc_drift[%0d]", drifting[1]), -rate);
    model_set($sformatf("adc_skew[%0d]", drifting[0]),
              skew[drifting[0]] - rate * edge_count / 1048576.0);
    model_set($sformatf("adc_skew[%0d]", drifting[1]),
              skew[drifting[1]] + rate * edge_count / 1048576.0);
    spread_start = codes_now[drifting[0]] - codes_now[drifting[1]];
    peak         = 0.0;
    for (int t = 0; t < clocks; t += 500) begin
      cycles(500);
      if (trace && t % 4000 == 0) begin
        string text;
        text = "";
        for (int g = 0; g < GROUPS; g++) text = {text, $sformatf(" %7.4f", residual(g))};
        note($sformatf("residuals%s, codes%s", text, codes_text(codes_now)));
      end
      if (t >= clocks / 4) begin
        foreach (drifting[i])
        if (real_abs(residual(drifting[i])) > peak) peak = real_abs(residual(drifting[i]));
      end
    end
    spread_end = codes_now[drifting[0]] - codes_now[drifting[1]];
    note($sformatf(
         "drift %.3f UI per 2^20 words, codes apart by %0d, then %0d, residual peak %.4f UI",
         rate,
         spread_start,
         spread_end,
         peak
         ));
    require(spread_start - spread_end > 0.15 * 1024, "codes did not follow the drift");
    require(peak < 0.1, "residual of a drifting sub-ADC too large");
    read_status(status);
    require(status[23:16] == 8'hFF, $sformatf(
            "update count %0d after more than 255 updates", status[23:16]));
    pass(clocks * GROUPS, 5, 3);
  endtask

  // ==========================================================================
  // Settings changed in mid-block
  // ==========================================================================
  function data_t random_setting(output addr_t addr);
    case (rng.range(
        0, 5
    ))
      0: begin
        addr = FR_CAL_SETTLE;
        return data_t'(rng.range(2, 20)) | (rng.next32() & 32'hFFFF_FF00);
      end
      1: begin
        addr = FR_CAL_ACQ;
        return data_t'({
          8'(rng.next32()),
          8'(rng.range(0, 12)),
          4'(rng.next32()),
          4'(rng.range(0, STEP_MAX)),
          4'(rng.next32()),
          4'(rng.chance(80) ? rng.range(3, 6) : rng.range(0, 2))
        });
      end
      2: begin
        addr = FR_CAL_TRACK;
        return data_t'({
          16'(rng.next32()),
          4'(rng.next32()),
          4'(rng.range(0, STEP_MAX)),
          4'(rng.next32()),
          4'(rng.chance(80) ? rng.range(3, 6) : rng.range(0, 2))
        });
      end
      3: begin
        addr = FR_CAL_DEADBAND;
        return data_t'({
          16'(rng.range(0, rng.chance(70) ? 40 : 65535)),
          16'(rng.range(0, rng.chance(70) ? 40 : 65535))
        });
      end
      4: begin
        int low;
        addr = FR_CAL_GUARD;
        low  = rng.range(0, 200);
        return data_t'({16'(rng.next32()), 8'(rng.range(low, 255)), 8'(low)});
      end
      default: begin
        int order[GROUPS];
        addr = FR_CAL_ORDER;
        if (rng.chance(50)) order = afe_order;
        else rng.permutation(order);
        return order_word(order);
      end
    endcase
  endfunction

  task test_settings();
    int    start;
    int    land;
    int    in_gather;
    int    at_starts;
    addr_t addr;
    data_t data;
    fr_cal_tb_apb_item item;
    quick_settings();
    live_start(0.1);
    bring_up();
    set_ctrl(CTRL_ENABLE);
    in_gather = 0;
    at_starts = 0;
    for (int round = 0; round < 200; round++) begin
      int next_start;
      int count;
      wait_block(start);
      count      = block_count;
      data       = random_setting(addr);
      next_start = start + block_length + DECIDE_LATENCY + int'(settle_after[7:0]);
      if (round % 2 == 0 && block_length >= 4) begin
        land = start + rng.range(3, block_length - 1);
      end else begin
        land = next_start - rng.range(0, 1);
        if (land <= edge_count + 2) land = -1;
      end
      if (land < 0) continue;
      item = post_at(land, 1'b1, addr, data);
      finish(item);
      if (land < next_start - 1) begin
        if (phase_before == PHASE_GATHER && phase_now == PHASE_GATHER) in_gather++;
      end else if (addr != FR_CAL_SETTLE) begin
        wait_block_after(count, start);
        require(start == next_start, $sformatf("block at %0d, not %0d", start, next_start));
        at_starts++;
      end
      if (rng.chance(20)) begin
        queue_read(addr);
        queue_read(FR_CAL_STATUS);
        finish_queued();
      end
    end
    require(in_gather >= 40, $sformatf("only %0d settings writes landed in mid-block", in_gather));
    require(at_starts >= 40, $sformatf(
            "only %0d settings writes landed next to a block start", at_starts));
    pass(10_000 * GROUPS, 220, 60);
  endtask

  // ==========================================================================
  // Resets in each phase of the cycle
  // ==========================================================================
  localparam int AT_IDLE = 0;
  localparam int AT_SETTLE = 1;
  localparam int AT_GATHER = 2;
  localparam int AT_DECIDE = 3;
  localparam int AT_DECIDE_EDGE = 4;

  function string phase_name(int target);
    case (target)
      AT_IDLE:   return "idle";
      AT_SETTLE: return "settle";
      AT_GATHER: return "gather";
      AT_DECIDE: return "decide";
      default:   return "the decide edge";
    endcase
  endfunction

  // An edge at which a transfer lands in the given phase, that is the phase
  // after the edge ahead of it, or the decide edge itself
  task pick_edge(int target, output int land);
    int start;
    int length;
    int decide;
    if (target == AT_IDLE) begin
      land = edge_count + rng.range(3, 6);
      return;
    end
    wait_block(start);
    length = block_length;
    decide = start + length - 1 + DECIDE_LATENCY;
    case (target)
      AT_SETTLE: land = decide + rng.range(1, int'(settle_after[7:0]) + 1);
      AT_GATHER: land = start + rng.range(3, length);
      AT_DECIDE: land = start + length + rng.range(1, DECIDE_LATENCY - 2);
      default:   land = decide;
    endcase
  endtask

  task test_dp_reset();
    int    target;
    int    land;
    int    release_edge;
    int    kept[GROUPS];
    data_t enable;
    data_t value;
    fr_cal_tb_apb_item item;
    fr_cal_tb_apb_item read_item;
    quick_settings();
    settings.acq_updates = 255;
    live_start(0.1);
    bring_up();
    for (int round = 0; round < 20; round++) begin
      target = round % 5;
      enable = target == AT_IDLE ? 32'h0 : CTRL_ENABLE;
      set_ctrl(enable);
      if (target != AT_IDLE) wait_updates(1);
      pick_edge(target, land);
      item = post_at(land, 1'b1, FR_CAL_CTRL, enable | CTRL_DP_RESET);
      read_item = post_at(land + 2, 1'b0, FR_CAL_STATUS, '0);
      finish(item);
      kept = codes_now;

      // In reset, the codes kept and the thresholds at 0
      item = read_item;
      finish(item);
      require(item.rdata[0] && item.rdata[2:1] == PHASE_IDLE && item.rdata[23:16] == 0, $sformatf(
              "%s: STATUS 0x%08h in datapath reset", phase_name(target), item.rdata));
      read(thresh_addr(rng.range(0, GROUPS - 1)), value);
      require(value == 0, "threshold not 0 in datapath reset");
      cycles(rng.range(2, 20));
      require(codes_equal(codes_now, kept), $sformatf(
              "%s: codes moved in datapath reset", phase_name(target)));

      // Release, with STATUS read two and three edges on
      release_edge = edge_count + 4;
      item = post_at(release_edge, 1'b1, FR_CAL_CTRL, enable);
      read_item = post_at(release_edge + 2 + round % 10 / 5, 1'b0, FR_CAL_STATUS, '0);
      finish(read_item);
      require(read_item.rdata[0] == (round % 10 < 5), $sformatf(
              "STATUS 0x%08h %0d edges after the release", read_item.rdata, 2 + round % 10 / 5));
      require(codes_equal(codes_now, kept), "codes not kept through datapath reset");
      if (target != AT_IDLE) begin
        wait_updates(1);
        require(updates_now == 1, "update count not restarted by the release");
      end
    end
    pass(2000 * GROUPS, 100, 100);
  endtask

  task test_rst_n();
    int    target;
    int    land;
    int    low_cycles;
    int    written[GROUPS];
    data_t value;
    fr_cal_tb_apb_item item;
    quick_settings();
    live_start(0.1);
    bring_up();
    for (int round = 0; round < 20; round++) begin
      target = round % 5;
      if (target == AT_IDLE) begin
        write_codes(-200, 200, written);
      end else begin
        set_ctrl(CTRL_ENABLE);
        wait_updates(1);
      end

      // rst_n low from the edge picked, which is then the first edge to see it
      pick_edge(target, land);
      wait_edge(land - 2);
      rst_request = 1'b0;
      cycles(1);
      require(rst_low_edge == land - 1, $sformatf(
              "rst_n fell after edge %0d, not %0d", rst_low_edge, land - 1));
      item = post(1'b0, code_addr(rng.range(0, GROUPS - 1)), '0);
      low_cycles = rng.range(1, 6);
      cycles(low_cycles);
      foreach (codes_now[g])
      require(codes_now[g] == 0, $sformatf(
              "%s: skew_code[%0d] %0d under rst_n", phase_name(target), g, codes_now[g]));
      require(!item.done, "a transfer completed under rst_n");
      rst_request = 1'b1;
      finish(item);
      require(item.edge_landed == rst_high_edge + 2, $sformatf(
              "first transfer after rst_n landed at %0d, rst_n seen high from %0d",
              item.edge_landed,
              rst_high_edge
              ));
      forget_cycle();
      check_reset_values();
      program_settings(settings);
      write_order();
    end
    pass(2500 * GROUPS, 500, 500);
  endtask

  // ==========================================================================
  // Random register traffic
  // ==========================================================================
  task test_random();
    addr_t mapped[$];
    addr_t addr;
    data_t data;
    strb_t strb;
    int    resets;
    fr_cal_tb_apb_item item;
    quick_settings();
    live_start(0.1);
    reset_block();
    check_reset_values();
    program_settings(settings);
    write_order();
    mapped_addresses(mapped);
    resets = 0;
    for (int round = 0; round < 3000; round++) begin
      bit write;
      write = rng.chance(50);
      strb  = rng.chance(70) ? 4'hF : 4'(rng.range(0, 15));
      if (rng.chance(85)) addr = mapped[rng.range(0, mapped.size()-1)];
      else addr = addr_t'(rng.range(0, (1 << APB_ADDR_W) - 1));
      addr[1:0] = 2'(rng.range(0, 3));
      data = rng.next32();
      case ({
        addr[APB_ADDR_W-1:2], 2'b00
      })
        FR_CAL_CTRL: begin
          data[0] = rng.chance(75);
          data[2] = rng.chance(10);
        end
        FR_CAL_ACQ, FR_CAL_TRACK: data[3:0] = 4'(rng.range(0, 7));
        FR_CAL_SETTLE: data[7:0] = 8'(rng.range(0, 24));
        FR_CAL_ORDER: begin
          if (rng.chance(70)) begin
            int order[GROUPS];
            rng.permutation(order);
            data = order_word(order);
          end
        end
        default: ;
      endcase
      if (write) item = post(1'b1, addr, data, strb);
      else item = post(1'b0, addr, '0);
      if (rng.chance(30)) finish(item);
      if (rng.chance(5)) cycles(rng.range(1, 80));
      if (round % 1000 == 500) begin
        finish(item);
        rst_request = 1'b0;
        cycles(rng.range(1, 4));
        rst_request = 1'b1;
        resets++;
        cycles(3);
      end
    end
    finish(item);
    pass(10_000 * GROUPS, 2800, 14);
  endtask

  // ==========================================================================
  // Requests that meet at one edge
  // ==========================================================================
  task meet_settings();
    int start;
    int decide;
    int length;
    int earlier[COUNTERS];
    int after[COUNTERS];
    fr_cal_tb_apb_item item;

    // Block length written at b-1 and at b
    for (int offset = -1; offset <= 0; offset++) begin
      next_block_start(start);
      length = block_length;
      settings.acq_block_log2 = settings.acq_block_log2 == 5 ? 4 : 5;
      land_at(start + offset, 1'b1, FR_CAL_ACQ, settings.acq_word(), item);
      wait_edge(start);
      require(block_start == start, $sformatf("block at %0d, not %0d", block_start, start));
      require(block_length == (offset < 0 ? 1 << settings.acq_block_log2 : length), $sformatf(
              "ACQ written at b%0d: block of %0d words", offset, block_length));
    end

    // A guard that no block meets, written at b-1 and at b and taken back
    // two edges after that block's decide edge, ahead of the next start. The
    // counts cover the running block and the one at b.
    for (int offset = -1; offset <= 0; offset++) begin
      next_block_start(start);
      snapshot_counters(earlier);
      land_at(start + offset, 1'b1, FR_CAL_GUARD, 32'h0000_FFFF, item);
      decide = start + (1 << settings.acq_block_log2) - 1 + DECIDE_LATENCY;
      land_at(decide + 2, 1'b1, FR_CAL_GUARD, settings.guard_word(), item);
      snapshot_counters(after);
      require(after[0] - earlier[0] == 2, $sformatf("%0d blocks decided", after[0] - earlier[0]));
      require(after[1] - earlier[1] == (offset < 0 ? 1 : 0), $sformatf(
              "GUARD written at b%0d: %0d blocks skipped", offset, after[1] - earlier[1]));
    end
  endtask

  task meet_enable();
    int start;
    int decide;
    int held[GROUPS];
    fr_cal_tb_apb_item item;
    for (int offset = -1; offset <= 0; offset++) begin
      wait_block(start);
      decide = decide_predicted;
      held   = codes_now;
      land_at(decide + offset, 1'b1, FR_CAL_CTRL, 32'h0, item);
      cycles(3);
      if (offset < 0) begin
        require(!decided_at(decide), "ENABLE cleared at u-1 let the block decide");
        require(codes_equal(codes_now, held), "ENABLE cleared at u-1 let the codes move");
      end else begin
        require(decided_at(decide), "ENABLE cleared at u dropped the decide edge");
      end
      set_ctrl(CTRL_ENABLE);
      wait_updates(1);
    end
  endtask

  task meet_freeze();
    int start;
    int decide;
    int held[GROUPS];
    int updates_held;
    fr_cal_tb_apb_item item;
    for (int offset = -1; offset <= 0; offset++) begin
      wait_block(start);
      decide       = decide_predicted;
      held         = codes_now;
      updates_held = updates_now;
      land_at(decide + offset, 1'b1, FR_CAL_CTRL, CTRL_ENABLE | CTRL_FREEZE, item);
      cycles(2);
      require(decided_at(decide), "frozen block not decided");
      if (offset < 0) begin
        require(codes_equal(codes_now, held), "FREEZE set at u-1 let the codes move");
        require(updates_now == updates_held, "FREEZE set at u-1 counted an update");
      end else begin
        require(updated_at(decide), "FREEZE set at u held the update");
      end

      // Cleared at u-1 of a frozen block
      wait_block(start);
      decide = decide_predicted;
      land_at(decide - 1, 1'b1, FR_CAL_CTRL, CTRL_ENABLE, item);
      cycles(2);
      require(updated_at(decide), "FREEZE cleared at u-1 held the update");
    end
  endtask

  task meet_snapshot();
    int start;
    int decide;
    int base[COUNTERS];
    int values[COUNTERS];
    fr_cal_tb_apb_item item;
    for (int offset = -1; offset <= 1; offset++) begin
      wait_block(start);
      decide = decide_predicted;
      snapshot_counters(base);
      land_at(decide + offset, 1'b1, FR_CAL_CNT_CTRL, CNT_CTRL_SNAPSHOT, item);
      read_counters(values);
      require(values[0] == base[0] + (offset > 0 ? 1 : 0), $sformatf(
              "snapshot at u plus %0d: %0d blocks over %0d", offset, values[0], base[0]));
    end
  endtask

  task meet_code_writes();
    int start;
    int decide;
    int land;
    int held[GROUPS];
    int g;
    fr_cal_tb_apb_item item;
    for (int target = AT_SETTLE; target <= AT_DECIDE_EDGE; target++) begin
      pick_edge(target, land);
      g    = rng.range(0, GROUPS - 1);
      item = post_at(land, 1'b1, code_addr(g), data_t'(rng.range(0, 511)));
      finish(item);
      held = codes_before;
      require(item.slverr, $sformatf("code write in %s taken while enabled", phase_name(target)));
      if (target != AT_DECIDE_EDGE) begin
        require(codes_equal(codes_now, held), $sformatf(
                "code write in %s moved a code", phase_name(target)));
      end
    end
  endtask

  task test_meet();
    quick_settings();
    settings.acq_updates = 255;
    live_start(0.1);
    bring_up();
    set_ctrl(CTRL_ENABLE);
    wait_updates(1);
    for (int round = 0; round < 3; round++) begin
      meet_settings();
      meet_enable();
      meet_freeze();
      meet_snapshot();
      meet_code_writes();
    end
    pass(3000 * GROUPS, 200, 100);
  endtask

  // ==========================================================================
  // Decide rules at their boundaries
  // ==========================================================================
  // Every sub-ADC has as many samples above as below zero in every word, so
  // no threshold moves and every block of the repeating line has the same
  // counts. The codes after each decide are also computed here from the
  // rules of the decide, beside the model's.
  function void build_balanced_replay(int words);
    replay.delete();
    for (int i = 0; i < words * SYMBOLS; i++) replay.push_back(0);
    for (int w = 0; w < words; w++) begin
      for (int g = 0; g < GROUPS; g++) begin
        int signs[$];
        for (int j = 0; j < GROUP_SAMPLES; j++) signs.push_back(j < GROUP_SAMPLES / 2 ? 1 : -1);
        signs.shuffle();
        for (int j = 0; j < GROUP_SAMPLES; j++) begin
          replay[w*SYMBOLS+g*GROUP_SAMPLES+j] = signs[j] * rng.range(12, 20);
        end
      end
    end
    replay_words = words;
  endfunction

  function int floor_divide(int value, int divisor);
    if (value >= 0) return value / divisor;
    return -((-value + divisor - 1) / divisor);
  endfunction

  function int step_of(int diff, int deadband, int step);
    if (diff > deadband) return -step;
    if (diff < -deadband) return step;
    return 0;
  endfunction

  function void decide_rule(int codes[GROUPS], int diffs[GROUPS], int deadband, int step,
                            output int next[GROUPS], output int saturated);
    int stepped[GROUPS];
    int sum;
    int q;
    sum = 0;
    for (int g = 0; g < GROUPS; g++) begin
      stepped[g] = codes[g] + step_of(diffs[afe_order[g]], deadband, step);
      sum += stepped[g];
    end
    q = floor_divide(sum + GROUPS / 2, GROUPS);
    if (q > step) q = step;
    if (q < -step) q = -step;
    saturated = 0;
    for (int g = 0; g < GROUPS; g++) begin
      next[g] = stepped[g] - q;
      if (next[g] < CODE_MIN || next[g] > CODE_MAX) saturated++;
      if (next[g] < CODE_MIN) next[g] = CODE_MIN;
      if (next[g] > CODE_MAX) next[g] = CODE_MAX;
    end
  endfunction

  // One block from codes written while disabled. Returns the block's D(k)
  // as the model holds them after the snapshot.
  task decide_round(string what, int codes[GROUPS], int deadband, int step, bit check,
                    int diffs[GROUPS], output int seen[GROUPS]);
    int    enable_edge;
    int    decide;
    int    expected[GROUPS];
    int    saturated;
    int    earlier[COUNTERS];
    int    after[COUNTERS];
    data_t value;
    fr_cal_tb_apb_item item;
    set_ctrl(32'h0);
    settings.acq_step     = step;
    settings.acq_deadband = deadband;
    write(FR_CAL_ACQ, settings.acq_word());
    write(FR_CAL_DEADBAND, settings.deadband_word());
    for (int g = 0; g < GROUPS; g++) write_expect(code_addr(g), data_t'(codes[g]) & 32'h1FF, 1'b0);
    snapshot_counters(earlier);
    enable_edge   = edge_count + 6;
    replay_origin = enable_edge + settings.settle + 2;
    decide        = replay_origin + (1 << settings.acq_block_log2) - 1 + DECIDE_LATENCY;
    land_at(enable_edge, 1'b1, FR_CAL_CTRL, CTRL_ENABLE, item);
    wait_edge(decide);
    require(decided_at(decide), $sformatf("%s: no decide edge at %0d", what, decide));
    write(FR_CAL_CTRL, 32'h0);
    snapshot_counters(after);
    for (int k = 0; k < GROUPS; k++) begin
      read(snap_d_addr(k), value);
      seen[k] = sign_extend(peek(snap_d_addr(k)), DIFF_W);
    end
    if (!check) return;
    decide_rule(codes, diffs, deadband, step, expected, saturated);
    require(seen == diffs, $sformatf("%s: counts differ from the first block", what));
    require(codes_equal(codes_now, expected), $sformatf(
            "%s: codes%s from%s, the decide rules give%s",
            what,
            codes_text(
                codes_now
            ),
            codes_text(
                codes
            ),
            codes_text(
                expected
            )
            ));
    require(after[4] - earlier[4] == saturated, $sformatf(
            "%s: %0d saturations counted, %0d expected", what, after[4] - earlier[4], saturated));
    if (trace) note($sformatf("%s: codes%s to%s", what, codes_text(codes), codes_text(codes_now)));
  endtask

  // Small random codes whose sum after the steps is the target
  function void codes_for_sum(int target, int diffs[GROUPS], int deadband, int step,
                              output int codes[GROUPS]);
    int sum;
    sum = 0;
    for (int g = 0; g < GROUPS; g++) begin
      codes[g] = rng.range(-20, 20);
      sum += codes[g] + step_of(diffs[afe_order[g]], deadband, step);
    end
    codes[rng.range(0, GROUPS-1)] += target - sum;
  endfunction

  task test_decide_edges();
    int diffs[GROUPS];
    int seen[GROUPS];
    int codes[GROUPS];
    int largest;
    int position;
    int step;
    int target;
    int g;
    quick_settings();
    settings.settle           = 8;
    settings.acq_block_log2   = $clog2(128 / GROUP_SAMPLES);
    settings.track_block_log2 = settings.acq_block_log2;
    settings.acq_updates      = 255;
    settings.guard_low        = 0;
    settings.guard_high       = 255;
    live_start(0.05);
    bring_up();
    build_balanced_replay(settings.cycle_length(0));

    // The counts of every block
    foreach (codes[i]) codes[i] = 0;
    decide_round("first block", codes, 0, 4, 1'b0, codes, seen);
    diffs    = seen;
    largest  = 0;
    position = 0;
    for (int k = 0; k < GROUPS; k++) begin
      if (int_abs(diffs[k]) > largest) begin
        largest  = int_abs(diffs[k]);
        position = k;
      end
    end
    require(largest >= 2, "no D(k) large enough for the dead band cases");
    note($sformatf("D(k) of every block:%s", codes_text(diffs)));

    // Dead band at and next to the largest error
    for (int offset = -1; offset <= 1; offset++) begin
      step = rng.range(1, STEP_MAX);
      codes_for_sum(0, diffs, largest + offset, step, codes);
      decide_round($sformatf("dead band %0d", largest + offset), codes, largest + offset, step,
                   1'b1, diffs, seen);
    end

    // Rounding of the common-mode hold at both ends of the bound
    foreach (codes[i]) codes[i] = 0;
    for (int round = 0; round < 8; round++) begin
      step   = 4;
      target = (round % 4 < 2 ? GROUPS / 2 : -GROUPS / 2) - round % 2 + GROUPS * rng.range(-2, 2);
      codes_for_sum(target, diffs, 0, step, codes);
      decide_round($sformatf("stepped sum %0d", target), codes, 0, step, 1'b1, diffs, seen);
    end

    // The shift held to the step
    for (int round = 0; round < 4; round++) begin
      step   = rng.range(1, 6);
      target = (round % 2 ? 1 : -1) * (GROUPS * step + GROUPS / 2 + rng.range(0, 20));
      codes_for_sum(target, diffs, 0, step, codes);
      decide_round($sformatf("stepped sum %0d, step %0d", target, step), codes, 0, step, 1'b1,
                   diffs, seen);
    end

    // Codes that step onto a rail and one past it
    for (int round = 0; round < 8; round++) begin
      int wanted;
      step   = rng.range(1, STEP_MAX);
      wanted = round % 4 < 2 ? -step : step;
      g      = -1;
      for (int h = 0; h < GROUPS; h++) begin
        if (g < 0 && step_of(diffs[afe_order[h]], 0, step) == wanted) g = h;
      end
      if (g < 0) continue;
      foreach (codes[h]) codes[h] = 0;
      codes[g] = wanted < 0 ? CODE_MIN + step - round % 2 : CODE_MAX - step + round % 2;
      target   = 0;
      for (int h = 0; h < GROUPS; h++) target += codes[h] + step_of(diffs[afe_order[h]], 0, step);
      for (int h = 0; h < GROUPS; h++) begin
        if (h == g) continue;
        codes[h] = -target / (GROUPS - 1);
      end
      target = 0;
      for (int h = 0; h < GROUPS; h++) target += codes[h] + step_of(diffs[afe_order[h]], 0, step);
      codes[(g+1)%GROUPS] -= target;
      decide_round($sformatf("sub-ADC %0d from %0d", g, codes[g]), codes, 0, step, 1'b1, diffs,
                   seen);
    end

    // Held codes on both rails pushed past them by the hold, several at once
    for (int round = 0; round < 2; round++) begin
      int remaining;
      codes[0] = CODE_MIN;
      codes[1] = CODE_MIN;
      codes[2] = CODE_MAX;
      target = round == 0 ? GROUPS / 2 + rng.range(0, GROUPS - 1) :
          -GROUPS / 2 - 1 - rng.range(0, GROUPS - 1);
      remaining = target - (codes[0] + codes[1] + codes[2]);
      for (int h = 3; h < GROUPS; h++) codes[h] = remaining / (GROUPS - 3);
      codes[3] += remaining - (GROUPS - 3) * (remaining / (GROUPS - 3));
      decide_round($sformatf("rails with the sum at %0d", target), codes, 65535, 4, 1'b1, diffs,
                   seen);
    end
    replay_words = 0;
    pass(3000 * GROUPS, 250, 60);
  endtask

  // ==========================================================================
  // Longest block
  // ==========================================================================
  task test_long_block();
    int counts[GROUPS];
    int diffs [GROUPS];
    int sum;
    settings.reset_values();
    settings.acq_block_log2   = BLOCK_LOG2_MAX;
    settings.track_block_log2 = BLOCK_LOG2_MAX;
    settings.acq_updates      = 1;
    live_start(0.1);
    bring_up();
    set_ctrl(CTRL_ENABLE);
    for (int block = 0; block < 2; block++) begin
      wait_decides(1, 3 << BLOCK_LOG2_MAX);
      snapshot();
      read_snap(counts, diffs);
      sum = 0;
      for (int k = 0; k < GROUPS; k++) begin
        sum += diffs[k];
        require(counts[k] <= GROUP_SAMPLES << BLOCK_LOG2_MAX, "count above the pairs of a block");
        require(diffs[k] == counts[k] - counts[(k+GROUPS-1)%GROUPS], "D(k) not C(k) - C(k-1)");
      end
      require(sum == 0, $sformatf("D(k) sum to %0d", sum));
      note($sformatf("block %0d counts%s", block, codes_text(counts)));
    end
    pass((2 << BLOCK_LOG2_MAX) * GROUPS, 30, 34);
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  task run();
    case (test_name)
      "cal_smoke":        test_smoke();
      "cal_bitexact":     test_bitexact();
      "cal_enable":       test_enable();
      "cal_code_write":   test_code_write();
      "cal_order":        test_order();
      "cal_guard_noise":  test_guard_noise();
      "cal_guard_stuck":  test_guard_stuck();
      "cal_guard_period": test_guard_period();
      "cal_guard_edges":  test_guard_edges();
      "cal_saturation":   test_saturation();
      "cal_common_mode":  test_common_mode();
      "cal_snapshot":     test_snapshot();
      "cal_offsets":      test_offsets();
      "cal_drift":        test_drift();
      "cal_settings":     test_settings();
      "cal_dp_reset":     test_dp_reset();
      "cal_rst_n":        test_rst_n();
      "cal_random":       test_random();
      "cal_meet":         test_meet();
      "cal_decide_edges": test_decide_edges();
      "cal_long_block":   test_long_block();
      default: begin
        fail($sformatf("unknown test %s", test_name));
        pass(0, 0);
      end
    endcase
  endtask
endclass
