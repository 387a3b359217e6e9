// ============================================================================
// fr_cal_tb_env.svh
// Calibration test state, APB tasks and common sequences
// ============================================================================

class fr_cal_tb_env;

  // ==========================================================================
  // Run state
  // ==========================================================================
  // verilog_format: off
  string             test_name;
  int unsigned       seed;
  fr_cal_tb_random   rng;
  chandle            model;
  chandle            channel;
  bit                trace;

  // Requests to the cycle loop, taken at the next falling edge
  bit                rst_request;
  fr_cal_tb_apb_item apb_queue       [$];
  fr_cal_tb_apb_item queued          [$];
  int                apb_idle_max;
  int                watchdog_limit;

  // Filled in by the cycle loop at every falling edge, before cycle_done
  event              cycle_done;
  int                edge_count;
  int                codes_now       [GROUPS];
  int                codes_before    [GROUPS];
  int                afe_codes       [GROUPS];
  int                word            [GROUPS][GROUP_SAMPLES];
  int                rst_low_edge;
  int                rst_high_edge;

  // Controller as the model reports it after each edge
  int                phase_now;
  int                phase_before;
  int                updates_now;
  int                update_count;
  int                update_edges    [$];
  int                block_count;
  int                block_start;
  bit                block_tracking;
  int                block_length;
  int                decide_predicted;
  int                decide_count;
  int                decide_edges    [$];
  data_t             acq_after;
  data_t             track_after;
  data_t             settle_after;

  // AFE as the test has set it
  int                afe_order       [GROUPS];
  real               skew            [GROUPS];
  int                stuck_group;
  int                stuck_value;
  int                pattern         [$];
  int                replay          [$];
  int                replay_words;
  int                replay_origin;

  // Results
  int                failures;
  int                code_checks;
  int                apb_checks;
  int                spec_checks;
  int                transfers;
  // verilog_format: on

  function new(string test_name, int unsigned seed);
    this.test_name = test_name;
    this.seed      = seed;
    rng            = new(seed);
    model          = fr_cal_new(SYMBOLS, GROUPS);
    channel        = fr_model_new(SYMBOLS, GROUPS, int'(seed));
    rst_request    = 1'b0;
    apb_idle_max   = 2;
    watchdog_limit = 400_000;
    stuck_group    = -1;
    replay_words   = 0;
    rst_low_edge   = 0;
    rst_high_edge  = -1;
    for (int g = 0; g < GROUPS; g++) begin
      afe_order[g] = g;
      skew[g]      = 0.0;
      codes_now[g] = 0;
      afe_codes[g] = 0;
    end
    forget_cycle();
    if (model == null) fail("engine model did not start");
    if (channel == null) fail("channel model did not start");
  endfunction

  function void forget_cycle();
    phase_now        = PHASE_IDLE;
    phase_before     = PHASE_IDLE;
    updates_now      = 0;
    decide_predicted = -1;
  endfunction

  // ==========================================================================
  // Verdict
  // ==========================================================================
  function void fail(string reason);
    failures++;
    if (failures <= 30 || trace) $display("ERROR: edge %0d: %s", edge_count, reason);
    if (failures == 200) begin
      $display("tb: stopped after %0d errors", failures);
      finish_now();
    end
  endfunction

  function void require(bit condition, string reason);
    spec_checks++;
    if (!condition) fail(reason);
  endfunction

  function void note(string text);
    $display("tb: %s", text);
  endfunction

  function void summary();
    $display("tb: %0d edges, %0d code checks, %0d response checks, %0d spec checks, %0d transfers",
             edge_count, code_checks, apb_checks, spec_checks, transfers);
  endfunction

  function void finish_now();
    summary();
    $display("TEST FAILED %s %0d (%0d errors)", test_name, seed, failures);
    $finish;
  endfunction

  // A run passes when nothing failed and it compared at least as much as
  // the test states
  function void pass(int minimum_code_checks, int minimum_apb_checks, int minimum_spec_checks = 0);
    if (code_checks < minimum_code_checks) begin
      fail($sformatf("%0d code checks, fewer than the %0d stated", code_checks, minimum_code_checks
           ));
    end
    if (apb_checks < minimum_apb_checks) begin
      fail($sformatf(
           "%0d response checks, fewer than the %0d stated", apb_checks, minimum_apb_checks));
    end
    if (spec_checks < minimum_spec_checks) begin
      fail($sformatf("%0d spec checks, fewer than the %0d stated", spec_checks, minimum_spec_checks
           ));
    end
    summary();
    if (failures == 0) $display("TEST PASSED %s %0d", test_name, seed);
    else $display("TEST FAILED %s %0d (%0d errors)", test_name, seed, failures);
  endfunction

  // ==========================================================================
  // Cycle loop hooks
  // ==========================================================================
  function void check_codes(const ref int codes[GROUPS], input string where);
    for (int g = 0; g < GROUPS; g++) begin
      int expected;
      expected = fr_cal_code(model, g);
      code_checks++;
      if (codes[g] != expected) begin
        fail($sformatf("skew_code[%0d] %s: expected %0d, seen %0d", g, where, expected, codes[g]));
      end
    end
  endfunction

  function void check_response(fr_cal_tb_apb_item item, logic pready, data_t prdata, logic pslverr,
                               bit expected_pready, data_t expected_prdata, bit expected_pslverr);
    string what;
    what = item != null ? item.describe() : "access";
    apb_checks++;
    if (pready !== expected_pready) begin
      fail($sformatf("%s: pready expected %0d, seen %b", what, expected_pready, pready));
      return;
    end
    if (!expected_pready) return;
    if (pslverr !== expected_pslverr) begin
      fail($sformatf("%s: pslverr expected %0d, seen %b", what, expected_pslverr, pslverr));
    end
    if (prdata !== expected_prdata) begin
      fail($sformatf("%s: prdata expected 0x%08h, seen 0x%08h", what, expected_prdata, prdata));
    end
  endfunction

  function void rst_asserted();
    rst_low_edge = edge_count;
  endfunction

  // The next edge is the first with rst_n high
  function void rst_released();
    rst_high_edge = edge_count + 1;
  endfunction

  function void edge_taken(const ref int codes[GROUPS], input fr_cal_tb_apb_item item,
                           input data_t prdata, input logic pslverr);
    data_t events;
    check_codes(codes, "after the edge");
    codes_before = codes_now;
    codes_now    = codes;

    // Transfer that landed at this edge
    if (item != null) begin
      item.rdata       = prdata;
      item.slverr      = pslverr;
      item.edge_landed = edge_count;
      item.done        = 1'b1;
      transfers++;
      if (trace) begin
        $display("edge %0d: %s: pslverr %b prdata 0x%08h", edge_count, item.describe(), pslverr,
                 prdata);
      end
    end

    // Controller as the model reports it. A block starts where the phase
    // turns to gather, and its decide edge must fall where its length puts
    // it.
    phase_before = phase_now;
    phase_now    = fr_cal_phase(model);
    updates_now  = fr_cal_updates(model);
    events       = data_t'(fr_cal_event_bits(model));
    if (phase_now == PHASE_GATHER && phase_before != PHASE_GATHER) begin
      data_t status;
      status = data_t'(fr_cal_peek(model, int'(FR_CAL_STATUS)));
      block_count++;
      block_start      = edge_count;
      block_tracking   = status[3];
      block_length     = 1 << (block_tracking ? int'(track_after[3:0]) : int'(acq_after[3:0]));
      decide_predicted = block_start + block_length - 1 + DECIDE_LATENCY;
      if (trace) begin
        $display("edge %0d: block starts, %0d words, %s", edge_count, block_length,
                 block_tracking ? "tracking" : "acquisition");
      end
    end
    if (events[0]) begin
      decide_count++;
      decide_edges.push_back(edge_count);
      if (decide_edges.size() > 64) void'(decide_edges.pop_front());
      if (edge_count != decide_predicted) begin
        fail($sformatf(
             "decide edge at %0d, where the block from %0d of %0d words puts it at %0d",
             edge_count,
             block_start,
             block_length,
             decide_predicted
             ));
      end
      if (trace) begin
        string text;
        text = "decided";
        if (events[1]) text = {text, ", skipped"};
        if (events[2]) text = {text, ", frozen"};
        if (events[3]) text = {text, ", updated"};
        text = {text, ", counts"};
        for (int k = 0; k < GROUPS; k++) begin
          text = {text, $sformatf(" %0d", fr_cal_last_count(model, k))};
        end
        $display("edge %0d: %s", edge_count, text);
      end
    end
    if (events[3]) begin
      update_count++;
      update_edges.push_back(edge_count);
      if (update_edges.size() > 64) void'(update_edges.pop_front());
    end

    // Settings after this edge, which a block starting at the next one takes
    acq_after    = data_t'(fr_cal_peek(model, int'(FR_CAL_ACQ)));
    track_after  = data_t'(fr_cal_peek(model, int'(FR_CAL_TRACK)));
    settle_after = data_t'(fr_cal_peek(model, int'(FR_CAL_SETTLE)));
  endfunction

  // The word captured at the next edge, from the channel and the overrides.
  // The channel takes skew_code as it stood at the last edge, which it
  // applies after its own latency, as it does pi_code.
  function void next_word();
    int capture_edge;
    capture_edge = edge_count + 1;
    for (int g = 0; g < GROUPS; g++) fr_afe_skew_code(channel, g, afe_codes[g]);
    fr_afe_step(channel, 0);
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < GROUP_SAMPLES; j++) word[g][j] = fr_afe_sample(channel, g, j);
    end
    if (replay_words > 0) begin
      int base;
      base = (((capture_edge - replay_origin) % replay_words) + replay_words) % replay_words;
      base *= SYMBOLS;
      for (int g = 0; g < GROUPS; g++) begin
        for (int j = 0; j < GROUP_SAMPLES; j++) word[g][j] = replay[base+g*GROUP_SAMPLES+j];
      end
    end
    if (pattern.size() > 0) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int j = 0; j < GROUP_SAMPLES; j++) begin
          word[g][j] = pattern[(GROUPS*j+afe_order[g])%pattern.size()];
        end
      end
    end
    if (stuck_group >= 0) begin
      for (int j = 0; j < GROUP_SAMPLES; j++) word[stuck_group][j] = stuck_value;
    end
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < GROUP_SAMPLES; j++) fr_cal_sample(model, g, j, word[g][j]);
    end
  endfunction

  // ==========================================================================
  // Clock and APB
  // ==========================================================================
  task cycles(int count);
    repeat (count) @(cycle_done);
  endtask

  task wait_edge(int target);
    while (edge_count < target) @(cycle_done);
  endtask

  function fr_cal_tb_apb_item post(bit write, addr_t addr, data_t data, strb_t strb = 4'hF,
                                   int land_edge = 0);
    fr_cal_tb_apb_item item;
    logic [2:0] prot;
    prot = 3'(rng.range(0, 7));
    item = new(write, addr, data, strb, prot, land_edge);
    apb_queue.push_back(item);
    return item;
  endfunction

  task finish(fr_cal_tb_apb_item item);
    while (!item.done) @(cycle_done);
  endtask

  task write(addr_t addr, data_t data, strb_t strb = 4'hF);
    fr_cal_tb_apb_item item;
    item = post(1'b1, addr, data, strb);
    finish(item);
  endtask

  task read(addr_t addr, output data_t data);
    fr_cal_tb_apb_item item;
    item = post(1'b0, addr, '0);
    finish(item);
    data = item.rdata;
  endtask

  // A write that must be answered with or without PSLVERR
  task write_expect(addr_t addr, data_t data, bit slverr, strb_t strb = 4'hF);
    fr_cal_tb_apb_item item;
    item = post(1'b1, addr, data, strb);
    finish(item);
    require(item.slverr == slverr, $sformatf("%s answered pslverr %0d", item.describe(), item.slverr
            ));
  endtask

  function void queue_read(addr_t addr);
    queued.push_back(post(1'b0, addr, '0));
  endfunction

  task finish_queued();
    foreach (queued[i]) finish(queued[i]);
    queued.delete();
  endtask

  // A transfer that lands exactly at the given edge, three or more edges
  // after the one just taken
  function fr_cal_tb_apb_item post_at(int land_edge, bit write, addr_t addr, data_t data,
                                      strb_t strb = 4'hF);
    return post(write, addr, data, strb, land_edge);
  endfunction

  task land_at(int land_edge, bit write, addr_t addr, data_t data, output fr_cal_tb_apb_item item);
    item = post_at(land_edge, write, addr, data);
    finish(item);
    require(item.edge_landed == land_edge, $sformatf(
            "%s landed at %0d, not %0d", item.describe(), item.edge_landed, land_edge));
  endtask

  function data_t peek(addr_t addr);
    return data_t'(fr_cal_peek(model, int'(addr)));
  endfunction

  // ==========================================================================
  // Bring-up and settings
  // ==========================================================================
  task reset_block(int low_cycles = 4);
    rst_request = 1'b0;
    cycles(low_cycles);
    rst_request = 1'b1;
    cycles(4);
    forget_cycle();
  endtask

  task program_settings(fr_cal_tb_settings s);
    write(FR_CAL_SETTLE, data_t'(s.settle));
    write(FR_CAL_ACQ, s.acq_word());
    write(FR_CAL_TRACK, s.track_word());
    write(FR_CAL_DEADBAND, s.deadband_word());
    write(FR_CAL_GUARD, s.guard_word());
  endtask

  task set_ctrl(data_t value);
    write(FR_CAL_CTRL, value);
  endtask

  function data_t order_word(const ref int order[GROUPS]);
    data_t value;
    value = '0;
    for (int g = 0; g < GROUPS; g++) value[4*g+:4] = 4'(order[g]);
    return value;
  endfunction

  task write_order();
    write_expect(FR_CAL_ORDER, order_word(afe_order), 1'b0);
  endtask

  task snapshot();
    write(FR_CAL_CNT_CTRL, CNT_CTRL_SNAPSHOT);
  endtask

  task read_counters(output int values[COUNTERS]);
    fr_cal_tb_apb_item items[COUNTERS];
    for (int i = 0; i < COUNTERS; i++) items[i] = post(1'b0, counter_addr(i), '0);
    for (int i = 0; i < COUNTERS; i++) begin
      finish(items[i]);
      values[i] = int'(items[i].rdata);
    end
  endtask

  task snapshot_counters(output int values[COUNTERS]);
    snapshot();
    read_counters(values);
  endtask

  task read_snap(output int counts[GROUPS], output int diffs[GROUPS]);
    fr_cal_tb_apb_item c_items[GROUPS];
    fr_cal_tb_apb_item d_items[GROUPS];
    for (int k = 0; k < GROUPS; k++) c_items[k] = post(1'b0, snap_c_addr(k), '0);
    for (int k = 0; k < GROUPS; k++) d_items[k] = post(1'b0, snap_d_addr(k), '0);
    for (int k = 0; k < GROUPS; k++) begin
      finish(c_items[k]);
      finish(d_items[k]);
      counts[k] = int'(c_items[k].rdata);
      diffs[k]  = sign_extend(d_items[k].rdata, DIFF_W);
    end
  endtask

  task read_status(output data_t status);
    read(FR_CAL_STATUS, status);
  endtask

  // ==========================================================================
  // Channel
  // ==========================================================================
  function void model_set(string key, real value);
    if (fr_model_set(channel, key, value) != 0) fail($sformatf("channel refused key %s", key));
  endfunction

  // The ISI channel of the receiver's loss target with a little noise,
  // sampled at a phase near the main cursor
  function void channel_live(real noise_rms = 1.0, real delay = 0.0);
    model_set("pulse[0]", 0.5);
    model_set("pulse[1]", 5.0);
    model_set("pulse[2]", 2.5);
    model_set("pulse[3]", 1.0);
    model_set("pulse_main", 1);
    model_set("tx_random", 1);
    model_set("noise_rms", noise_rms);
    model_set("delay", delay);
  endfunction

  function void channel_noise_only(real noise_rms);
    for (int k = 0; k < 4; k++) model_set($sformatf("pulse[%0d]", k), 0.0);
    model_set("noise_rms", noise_rms);
  endfunction

  function void set_afe_order(const ref int order[GROUPS]);
    afe_order = order;
    for (int g = 0; g < GROUPS; g++) model_set($sformatf("afe_order[%0d]", g), order[g]);
  endfunction

  function void random_afe_order();
    int order[GROUPS];
    rng.permutation(order);
    set_afe_order(order);
  endfunction

  function void set_skew(int g, real value);
    skew[g] = value;
    model_set($sformatf("adc_skew[%0d]", g), value);
  endfunction

  function void random_skews(real limit);
    for (int g = 0; g < GROUPS; g++) set_skew(g, rng.uniform(-limit, limit));
  endfunction

  function void set_mismatch(real gain_spread, real offset_spread);
    for (int g = 0; g < GROUPS; g++) begin
      model_set($sformatf("adc_gain[%0d]", g), rng.uniform(1.0 - gain_spread, 1.0 + gain_spread));
      model_set($sformatf("adc_offset[%0d]", g), rng.uniform(-offset_spread, offset_spread));
    end
  endfunction

  function int group_at(int position);
    for (int g = 0; g < GROUPS; g++) if (afe_order[g] == position) return g;
    return -1;
  endfunction

  // Sampling instant of each sub-ADC against the mean of all, in UI, for the
  // word on adc_sample
  function real residual(int g);
    real mean;
    mean = 0.0;
    for (int h = 0; h < GROUPS; h++) mean += fr_afe_instant(channel, h);
    return fr_afe_instant(channel, g) - mean / GROUPS;
  endfunction

  function real residual_rms();
    real sum;
    sum = 0.0;
    for (int g = 0; g < GROUPS; g++) sum += residual(g) ** 2;
    return $sqrt(sum / GROUPS);
  endfunction

  function int code_sum();
    int sum;
    sum = 0;
    for (int g = 0; g < GROUPS; g++) sum += codes_now[g];
    return sum;
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================
  task wait_block(output int start, input int limit = 100_000);
    int count;
    int stop;
    count = block_count;
    stop  = edge_count + limit;
    while (block_count == count && edge_count < stop) @(cycle_done);
    if (block_count == count) fail($sformatf("no block started in %0d edges", limit));
    start = block_start;
  endtask

  task wait_decides(int count, int limit = 200_000);
    int target;
    int stop;
    target = decide_count + count;
    stop   = edge_count + limit;
    while (decide_count < target && edge_count < stop) @(cycle_done);
    if (decide_count < target) fail($sformatf("%0d decide edges missing", target - decide_count));
  endtask

  task wait_updates(int count, int limit = 200_000);
    int target;
    int stop;
    target = update_count + count;
    stop   = edge_count + limit;
    while (update_count < target && edge_count < stop) @(cycle_done);
    if (update_count < target) fail($sformatf("%0d updates missing", target - update_count));
  endtask

  function bit codes_equal(const ref int a[GROUPS], const ref int b[GROUPS]);
    foreach (a[g]) if (a[g] != b[g]) return 1'b0;
    return 1'b1;
  endfunction

  function string codes_text(const ref int codes[GROUPS]);
    string text;
    text = "";
    foreach (codes[g]) text = {text, $sformatf(" %0d", codes[g])};
    return text;
  endfunction
endclass
