// ============================================================================
// fr_fec_tb_env.svh
// FEC test state, APB tasks and common sequences
// ============================================================================

typedef struct {
  int am_period;
  int tolerance;
  int confirm;
  int loss;
  int run;
  bit correct;
  bit indicate;
} fr_fec_tb_settings_t;

class fr_fec_tb_env;
  string               test_name;
  int unsigned         seed;
  fr_fec_tb_random     rng;
  chandle              model;
  fr_fec_tb_scoreboard board;
  bit                  trace;

  // Cycle loop
  int                  edge_count;
  event                cycle_done;
  bit                  rst_request;
  fr_fec_tb_apb_item   apb_queue       [$];
  fr_fec_tb_apb_item   queued          [$];
  int                  watchdog_limit;

  // Results
  int                  failures;
  int                  checks;
  int                  transfers;
  string               notes           [$];

  // Register shadow and history
  data_t               ctrl_shadow;
  int                  ctrl_landings   [$];
  int                  restart_landings[$];
  fr_fec_tb_settings_t settings;
  int                  skew_bits       [LANES];

  function new(string test_name, int unsigned seed);
    this.test_name = test_name;
    this.seed      = seed;
    rng            = new(seed);
    model          = fec_model_new(LANES, SKEW_WORDS, DECODE_LATENCY, int'(seed));
    board          = new(model);
    rst_request    = 1'b0;
    watchdog_limit = 200_000;
    ctrl_shadow    = CTRL_CORRECT | CTRL_INDICATE;
    settings       = default_settings();
    void'(fec_model_set(model, "count_width", 0, COUNTER_W));
    void'(fec_model_set(model, "bits_width", 0, BITS_COUNTER_W));
  endfunction

  function fr_fec_tb_settings_t default_settings();
    fr_fec_tb_settings_t s;
    s.am_period = AM_PERIOD_MIN;
    s.tolerance = 3;
    s.confirm   = 2;
    s.loss      = 3;
    s.run       = 8;
    s.correct   = 1'b1;
    s.indicate  = 1'b1;
    return s;
  endfunction

  // ==========================================================================
  // Results
  // ==========================================================================
  function void fail(string reason);
    failures++;
    if (failures <= 40 || trace) $display("ERROR: edge %0d: %s", edge_count, reason);
  endfunction

  function void require(bit condition, string reason);
    checks++;
    if (!condition) fail(reason);
  endfunction

  function void note(string text);
    notes.push_back(text);
    $display("tb: %s", text);
  endfunction

  // Model findings and scoreboard errors, each a failure
  function void collect();
    string text;
    forever begin
      text = fec_model_message(model);
      if (text == "") break;
      fail({"model: ", text});
    end
    while (board.errors.size() > 0) fail({"scoreboard: ", board.errors.pop_front()});
  endfunction

  // ==========================================================================
  // Clock and APB
  // ==========================================================================
  task cycles(int count);
    repeat (count) @(cycle_done);
  endtask

  // Values are drawn inside their range before narrowing, because a cast
  // handed straight to an argument keeps its upper bits in this simulator
  function fr_fec_tb_apb_item post(bit write, addr_t addr, data_t data, strb_t strb = 4'hF,
                                   int land_edge = 0);
    fr_fec_tb_apb_item item;
    logic [2:0] prot;
    prot = 3'(rng.range(0, 7));
    item = new(write, addr, data, strb, prot, land_edge);
    apb_queue.push_back(item);
    return item;
  endfunction

  task finish(fr_fec_tb_apb_item item);
    while (!item.done) @(cycle_done);
  endtask

  task write(addr_t addr, data_t data, strb_t strb = 4'hF);
    fr_fec_tb_apb_item item;
    item = post(1'b1, addr, data, strb);
    finish(item);
  endtask

  task read(addr_t addr, output data_t data);
    fr_fec_tb_apb_item item;
    item = post(1'b0, addr, '0);
    finish(item);
    data = item.rdata;
  endtask

  // Queued transfers keep their order and their idle clocks, but lose the
  // clock that a test waiting on each one would add before the next
  function void queue_write(addr_t addr, data_t data, strb_t strb = 4'hF);
    queued.push_back(post(1'b1, addr, data, strb));
  endfunction

  function void queue_read(addr_t addr);
    queued.push_back(post(1'b0, addr, '0));
  endfunction

  task finish_queued();
    foreach (queued[i]) finish(queued[i]);
    queued.delete();
  endtask

  // A write that lands exactly at the given edge, at least three edges on
  function fr_fec_tb_apb_item post_at(int land_edge, addr_t addr, data_t data);
    return post(1'b1, addr, data, 4'hF, land_edge);
  endfunction

  // Called by the cycle loop when a transfer lands
  function void landed(fr_fec_tb_apb_item item, int at_edge, data_t prdata, logic pslverr);
    int error;
    item.rdata       = prdata;
    item.slverr      = pslverr;
    item.edge_landed = at_edge;
    item.done        = 1'b1;
    transfers++;
    checks++;
    error = fec_model_apb(
        model,
        int'(item.write),
        int'(item.addr),
        int'(item.wdata),
        int'(item.strb),
        int'(prdata),
        int'(pslverr)
    );
    if (pslverr === 1'bx || ^prdata === 1'bx)
      fail($sformatf("%s: unknown answer", item.describe()));
    if (trace)
      $display("edge %0d: %s: pslverr %b prdata 0x%08h", at_edge, item.describe(), pslverr, prdata);
    if (error != 0) return;
    if (item.write && pslverr === 1'b0 && {item.addr[APB_ADDR_W-1:2], 2'b00} == CTRL) begin
      data_t mask;
      data_t merged;
      mask = '0;
      for (int b = 0; b < 4; b++) if (item.strb[b]) mask[8*b+:8] = 8'hFF;
      merged = (ctrl_shadow & ~mask) | (item.wdata & mask);
      if (merged[0] && !ctrl_shadow[0]) board.reset_at(at_edge, DP_RESET_GUARD);
      if (item.strb[0] && item.wdata[1] && !merged[0]) restart_landings.push_back(at_edge);
      ctrl_shadow = merged & (CTRL_DP_RESET | CTRL_CORRECT | CTRL_INDICATE);
      ctrl_landings.push_back(at_edge);
    end
  endfunction

  // ==========================================================================
  // Bring-up
  // ==========================================================================
  task reset_block(int low_cycles = 4);
    rst_request = 1'b0;
    cycles(low_cycles);
    rst_request = 1'b1;
    wait_ready();
    ctrl_shadow = CTRL_CORRECT | CTRL_INDICATE;
  endtask

  task wait_ready();
    int waited;
    waited = 0;
    while (fec_model_pready(
        model
    ) == 0 || !rst_request) begin
      @(cycle_done);
      if (++waited > 100) begin
        fail("pready never rose after reset");
        return;
      end
    end
  endtask

  task apply_settings(fr_fec_tb_settings_t s);
    settings = s;
    write(AM_PERIOD, data_t'(s.am_period));
    write(MARKER, data_t'({12'h0, 4'(s.loss), 4'h0, 4'(s.confirm), 4'h0, 4'(s.tolerance)}));
    write(ALIGN, data_t'(s.run));
    ctrl_mode(s.correct, s.indicate);
  endtask

  task ctrl_mode(bit correct, bit indicate);
    data_t value;
    value = ctrl_shadow & CTRL_DP_RESET;
    if (correct) value |= CTRL_CORRECT;
    if (indicate) value |= CTRL_INDICATE;
    write(CTRL, value);
  endtask

  task restart();
    write(CTRL, (ctrl_shadow & ~CTRL_DP_RESET) | CTRL_RESTART);
  endtask

  // Restart at a clock with no marker near on any lane
  task quiet_restart();
    wait_quiet(RESTART_GUARD + 12, 2000);
    restart();
  endtask

  // Reset, settings, restart and the lanes started
  task bring_up(fr_fec_tb_settings_t s);
    reset_block();
    apply_settings(s);
    restart();
    fec_model_start_lanes(model);
  endtask

  // ==========================================================================
  // Waits
  // ==========================================================================
  task wait_aligned(int timeout);
    int waited;
    waited = 0;
    while (fec_model_get(
        model, "aligned", 0
    ) == 0) begin
      @(cycle_done);
      if (++waited > timeout) begin
        fail($sformatf("model not aligned after %0d clocks", timeout));
        return;
      end
    end
  endtask

  task wait_pairs(int count, int timeout);
    int waited;
    waited = 0;
    while (board.pairs < count) begin
      @(cycle_done);
      if (++waited > timeout) begin
        fail($sformatf("%0d of %0d pairs presented after %0d clocks", board.pairs, count, timeout));
        return;
      end
    end
  endtask

  task wait_quiet(int edges, int timeout);
    int waited;
    waited = 0;
    while (fec_model_quiet(
        model, edges
    ) == 0) begin
      @(cycle_done);
      if (++waited > timeout) begin
        fail("no quiet window on the lanes");
        return;
      end
    end
  endtask

  // A pair start presented at a later edge, returned
  task wait_start(int timeout, output int start_edge);
    int count;
    int waited;
    count = board.first_edges.size();
    waited = 0;
    start_edge = -1;
    while (board.first_edges.size() == count) begin
      @(cycle_done);
      if (++waited > timeout) begin
        fail("no pair presented");
        return;
      end
    end
    start_edge = board.first_edges[$];
  endtask

  // Traffic for the given clocks
  task run_for(int clocks);
    cycles(clocks);
  endtask

  // The block's output settles for a decode latency and more
  task settle();
    cycles(SETTLE_CLOCKS);
  endtask

  // ==========================================================================
  // Register checks
  // ==========================================================================
  task check_status();
    queue_read(STATUS);
    for (int p = 0; p < LANES; p++) queue_read(LANE_STATUS + addr_t'(4 * p));
    finish_queued();
  endtask

  // Snapshot, then every counter read back, all queued back to back
  task check_counters(bit clear = 1'b0);
    queue_write(CNT_CTRL, clear ? CNT_CTRL_SNAPSHOT | CNT_CTRL_CLEAR : CNT_CTRL_SNAPSHOT);
    read_snapshot();
  endtask

  task read_snapshot();
    addr_t list[$];
    counter_addresses(list);
    foreach (list[i]) queue_read(list[i]);
    finish_queued();
  endtask

  task read_counter(addr_t addr, output data_t value);
    write(CNT_CTRL, CNT_CTRL_SNAPSHOT);
    read(addr, value);
  endtask

  // ==========================================================================
  // Scenario
  // ==========================================================================
  function void model_set(string key, int index, int value);
    if (fec_model_set(model, key, index, value) != 0) fail($sformatf("model key %s refused", key));
  endfunction

  function void model_add(string kind, int a, int b, int c, int d = 0);
    if (fec_model_add(model, kind, a, b, c, d) != 0) fail($sformatf("model item %s refused", kind));
  endfunction

  function int model_get(string key, int index = 0);
    return fec_model_get(model, key, index);
  endfunction

  // Random lane order, and skews in words below the limit with random bit
  // offsets. Returns the physical lane carrying each logical lane.
  function void random_lanes(int max_words, ref int physical[LANES]);
    int order[$];
    for (int l = 0; l < LANES; l++) order.push_back(l);
    rng.shuffle(order);
    for (int p = 0; p < LANES; p++) begin
      model_set("perm", p, order[p]);
      physical[order[p]] = p;
      skew_bits[p] = rng.range(0, max_words * LANE_BITS + LANE_BITS - 1);
      model_set("skew_bits", p, skew_bits[p]);
    end
  endfunction

  function void identity_lanes(ref int physical[LANES]);
    for (int p = 0; p < LANES; p++) physical[p] = p;
  endfunction

  // ==========================================================================
  // End of a test
  // ==========================================================================
  function void pass(int minimum_pairs, int minimum_checks = 1);
    collect();
    if (fec_model_get(model, "undecidable", 0) != 0) fail("the model could not decide this run");
    require(board.pairs >= minimum_pairs, $sformatf(
            "%0d pairs presented, at least %0d expected", board.pairs, minimum_pairs));
    require(checks >= minimum_checks, $sformatf("%0d checks made", checks));
    $display(
        "tb: %0d pairs (%0d words, %0d cut, %0d left out), %0d transfers, %0d checks, %0d model pairs, %0d edges",
        board.pairs, board.words_seen, board.cut_pairs, board.skipped, transfers, checks,
        fec_model_get(model, "pairs_made", 0), edge_count);
    if (failures == 0) $display("TEST PASSED %s %0d", test_name, seed);
    else $display("TEST FAILED %s %0d (%0d errors)", test_name, seed, failures);
  endfunction
endclass
