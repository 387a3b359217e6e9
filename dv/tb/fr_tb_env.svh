// ============================================================================
// fr_tb_env.svh
// Test-side state, APB tasks and common sequences
// ============================================================================

localparam int CODE_WINDOW_LOW = -64;
localparam int CODE_WINDOW_HIGH = 192;

class fr_tb_env;

  // ==========================================================================
  // Run state
  // ==========================================================================
  // verilog_format: off
  string         test_name;
  int unsigned   seed;
  string         cases_dir;
  chandle        model;
  fr_tb_random   rng;
  bit            trace;

  // Requests to the cycle loop, taken at the next falling edge
  bit            rst_request;
  fr_tb_apb_item apb_queue       [$];
  int            apb_idle_max;
  int            apb_busy_percent;
  int            watchdog_limit;

  // Filled in by the cycle loop at every falling edge, before cycle_done
  event          cycle_done;
  int            edge_count;
  code_t         code_now;
  logic          pready_now;
  int            code_unwrapped;
  int            valid_edges     [$];
  int            words;
  int            transfers;
  int            checks;

  // Datapath state as the tests have set it
  bit            dp_reset_state;
  int            dp_release_edge;
  int            dp_set_edge;
  int            afe_order       [GROUPS];

  // Counter window of the testbench's own word count
  int            count_from;
  int            dropped_edges   [$];
  // verilog_format: on

  function new(string test_name, int unsigned seed, string cases_dir);
    this.test_name        = test_name;
    this.seed             = seed;
    this.cases_dir        = cases_dir;
    this.rng              = new(seed);
    this.trace            = 1'b0;
    this.rst_request      = 1'b0;
    this.apb_idle_max     = 4;
    this.apb_busy_percent = 40;
    this.watchdog_limit   = 12000;
    this.edge_count       = 0;
    this.code_now         = '0;
    this.pready_now       = 1'b0;
    this.code_unwrapped   = 0;
    this.words            = 0;
    this.transfers        = 0;
    this.checks           = 0;
    this.dp_reset_state   = 1'b1;
    this.dp_release_edge  = 0;
    this.dp_set_edge      = 0;
    this.count_from       = 0;
    this.model            = fr_model_new(SYMBOLS, GROUPS, int'(seed));
    if (this.model == null) fail("model did not start");
    rng.permutation(afe_order);
  endfunction

  // ==========================================================================
  // Verdict
  // ==========================================================================
  function void fail(string reason);
    $display("TEST FAILED %s %0d: %s", test_name, seed, reason);
    $fatal(1, "%s", reason);
  endfunction

  function void require(bit condition, string reason);
    checks++;
    if (!condition) fail(reason);
  endfunction

  function void pass(int minimum_words, int minimum_checks = 0);
    if (words < minimum_words) begin
      fail($sformatf("compared %0d words, fewer than the %0d expected", words, minimum_words));
    end
    if (checks < minimum_checks) begin
      fail($sformatf("made %0d checks, fewer than the %0d expected", checks, minimum_checks));
    end
    $display("tb: %0d edges, %0d words, %0d transfers, %0d checks", edge_count, words, transfers,
             checks);
    $display("TEST PASSED %s %0d", test_name, seed);
    $finish;
  endfunction

  // ==========================================================================
  // Model setup
  // ==========================================================================
  function void model_set(string key, real value);
    if (fr_model_set(model, key, value) != 0) fail($sformatf("model refused key %s", key));
  endfunction

  function void start(string scenario);
    string path;
    path = {cases_dir, "/", scenario};
    if (fr_model_load(model, path) != 0) fail($sformatf("model could not load %s", path));
    for (int g = 0; g < GROUPS; g++) model_set($sformatf("afe_order[%0d]", g), afe_order[g]);
  endfunction

  function void set_transmitter(bit nrz, bit gray, bit precode);
    model_set("tx_nrz", nrz);
    model_set("tx_gray", gray);
    model_set("tx_precode", precode);
  endfunction

  // Sub-ADC mismatch within what the trims can undo
  function void set_mismatch();
    for (int g = 0; g < GROUPS; g++) begin
      model_set($sformatf("adc_gain[%0d]", g), 0.95 + 0.1 * rng.range(0, 1000) / 1000.0);
      model_set($sformatf("adc_offset[%0d]", g), -1.0 + 2.0 * rng.range(0, 1000) / 1000.0);
    end
  endfunction

  // ==========================================================================
  // APB transfers
  // ==========================================================================
  task cycles(int count);
    repeat (count) @(cycle_done);
  endtask

  function int pick_idle();
    if (rng.chance(apb_busy_percent)) return 0;
    return rng.range(1, apb_idle_max);
  endfunction

  function fr_tb_apb_item post(bit write, addr_t addr, data_t data, strb_t strb = 4'hF,
                               int expect_error = UNCHECKED, int idle = -1);
    fr_tb_apb_item item;
    item              = new(write, addr, data, strb);
    item.idle         = idle < 0 ? pick_idle() : idle;
    item.prot         = 3'(rng.next32());
    item.expect_error = expect_error;
    apb_queue.push_back(item);
    return item;
  endfunction

  task finish(fr_tb_apb_item item);
    while (!item.done) @(cycle_done);
  endtask

  task write(addr_t addr, data_t data, strb_t strb = 4'hF, int expect_error = UNCHECKED);
    fr_tb_apb_item item;
    item = post(1'b1, addr, data, strb, expect_error);
    finish(item);
  endtask

  task read(addr_t addr, output data_t data, input int expect_error = UNCHECKED);
    fr_tb_apb_item item;
    item = post(1'b0, addr, '0, '0, expect_error);
    finish(item);
    data = item.rdata;
  endtask

  // Read and check against a value the testbench knows from the specification
  task read_expect(addr_t addr, data_t value, data_t mask = '1, int expect_error = 0);
    fr_tb_apb_item item;
    item             = post(1'b0, addr, '0, '0, expect_error);
    item.expect_data = value;
    item.expect_mask = mask;
    finish(item);
  endtask

  task read_any();
    data_t    data;
    reg_row_t rows[$];
    register_table(rows);
    read(rows[rng.range(0, rows.size()-1)].addr | addr_t'(rng.range(0, 3)), data);
  endtask

  // ==========================================================================
  // Reset and settings
  // ==========================================================================
  task wait_ready();
    while (pready_now !== 1'b1) @(cycle_done);
  endtask

  task reset_block(int low_cycles);
    rst_request = 1'b0;
    cycles(low_cycles);
    rst_request    = 1'b1;
    dp_reset_state = 1'b1;
    wait_ready();
  endtask

  task apply();
    write(FR_CTRL, (dp_reset_state ? CTRL_DP_RESET : 0) | CTRL_APPLY, 4'hF, 0);
  endtask

  task load_config(fr_tb_config config_set, bit apply_after = 1'b1);
    addr_t addrs [$];
    data_t values[$];
    config_set.shadow_writes(addrs, values);
    foreach (addrs[i]) write(addrs[i], values[i], 4'hF, 0);
    if (apply_after) apply();
  endtask

  function fr_tb_apb_item post_dp_reset(bit dp_reset, bit apply_too = 1'b0, int idle = -1);
    return post(1'b1, FR_CTRL, (dp_reset ? CTRL_DP_RESET : 0) | (apply_too ? CTRL_APPLY : 0), 4'hF,
                0, idle);
  endfunction

  // Words with r + COUNT_LATENCY past the landing edge are dropped from the
  // counters when the datapath enters reset
  task note_dp_reset(fr_tb_apb_item item, bit dp_reset);
    finish(item);
    if (dp_reset && !dp_reset_state) begin
      dp_set_edge = item.edge_landed;
      for (int r = item.edge_landed - COUNT_LATENCY + 1; r < item.edge_landed; r++) begin
        dropped_edges.push_back(r);
      end
    end
    if (!dp_reset && dp_reset_state) dp_release_edge = item.edge_landed;
    dp_reset_state = dp_reset;
  endtask

  task set_dp_reset(bit dp_reset, bit apply_too = 1'b0, int idle = -1);
    note_dp_reset(post_dp_reset(dp_reset, apply_too, idle), dp_reset);
  endtask

  // A code whose short-way step keeps the unwrapped phase inside the slip
  // window, with a margin for the jump to 0 that rst_n makes
  task move_code(int largest_step);
    int step;
    int target;
    do begin
      step   = rng.range(-largest_step, largest_step);
      target = code_unwrapped + step;
    end while (target < CODE_WINDOW_LOW + 32 || target >= CODE_WINDOW_HIGH - 32);
    write(FR_CDR_MANUAL, data_t'(target & 32'h7F), 4'hF, 0);
    cycles(2);
  endtask

  // Waits until every word in flight has been compared and counted
  task drain();
    cycles(RX_LATENCY + COUNT_LATENCY + 4);
  endtask

  // ==========================================================================
  // Counters
  // ==========================================================================
  task read_counters(output counts_t counts);
    data_t low;
    data_t high;
    read(FR_CNT_WORDS, low, 0);
    counts.words = longint'(low);
    read(FR_CNT_FFE_SAT, low, 0);
    counts.ffe_sat = longint'(low);
    read(FR_CNT_PRBS_ERR, low, 0);
    counts.prbs_err = longint'(low);
    read(FR_CNT_PRBS_BITS_LO, low, 0);
    read(FR_CNT_PRBS_BITS_HI, high, 0);
    counts.prbs_bits = longint'({high[15:0], low});
    read(FR_CNT_PRBS_RESEED, low, 0);
    counts.prbs_reseed = longint'(low);
  endtask

  task snapshot(bit clear = 1'b0);
    write(FR_CNT_CTRL, CNT_CTRL_SNAPSHOT | (clear ? CNT_CTRL_CLEAR : 0), 4'hF, 0);
  endtask

  // Valid words seen with r in first..last
  function int words_between(int first, int last);
    int count = 0;
    foreach (valid_edges[i]) if (valid_edges[i] >= first && valid_edges[i] <= last) count++;
    return count;
  endfunction

  function int expected_words(int snapshot_edge);
    int count;
    int last;
    last  = snapshot_edge - COUNT_LATENCY - 1;
    count = words_between(count_from, last);
    foreach (dropped_edges[i]) begin
      if (dropped_edges[i] >= count_from && dropped_edges[i] <= last) begin
        count -= words_between(dropped_edges[i], dropped_edges[i]);
      end
    end
    return count;
  endfunction

  task clear_counters(bit with_snapshot = 1'b1);
    fr_tb_apb_item item;
    item =
        post(1'b1, FR_CNT_CTRL, CNT_CTRL_CLEAR | (with_snapshot ? CNT_CTRL_SNAPSHOT : 0), 4'hF, 0);
    finish(item);
    count_from = item.edge_landed - COUNT_LATENCY;
  endtask

  // Snapshot, then check CNT_WORDS against the words the testbench saw
  task check_snapshot(output counts_t counts, input bit clear = 1'b0);
    fr_tb_apb_item item;
    int            expected;
    item = post(1'b1, FR_CNT_CTRL, CNT_CTRL_SNAPSHOT | (clear ? CNT_CTRL_CLEAR : 0), 4'hF, 0);
    finish(item);
    expected = expected_words(item.edge_landed);
    if (clear) count_from = item.edge_landed - COUNT_LATENCY;
    read_counters(counts);
    require(counts.words == longint'(expected), $sformatf(
            "snapshot at edge %0d: CNT_WORDS %0d, the testbench saw %0d words",
            item.edge_landed,
            counts.words,
            expected
            ));
  endtask

endclass
