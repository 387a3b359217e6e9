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
  int            wait_states;
  int            checks;

  // First edge at which a transfer can land after rst_n, where the
  // histogram clear after reset starts
  int            ready_edge;

  // Datapath state as the tests have set it
  bit            dp_reset_state;
  int            dp_release_edge;
  int            dp_set_edge;
  int            afe_order       [GROUPS];

  // Counter window of the testbench's own word count
  int            count_from;
  int            dropped_edges   [$];

  // AFE as the test has set it, and the second model of a comparison run
  int            afe_latency;
  chandle        twin;
  int            design_codes    [$];
  int            twin_codes      [$];
  int            model_phases    [$];
  int            twin_phases     [$];

  // Registers as the cycle loop sees them land
  bit            loop_dp_reset;
  int            loop_release_edge;
  int            loop_align;
  int            loop_fill;
  data_t         order_shadow;
  data_t         order_active;
  data_t         order_after_edge[int];

  // Slip tracker on pi_code, keyed by the capture edge of the word it hits
  int            track_unwrapped;
  code_t         track_code;
  int            slip_of_word    [int];
  int            step_of_word    [int];
  int            afe_settle_edge;

  // AFE words: symbols of the word on adc_sample, and of the one before
  longint        afe_next        [SYMBOLS];
  longint        afe_last_symbol;
  longint        afe_lost_count;
  bit            record_phase;
  real           true_phase;
  real           phase_error     [int];
  real           phase_square    [int];
  real           phase_peak      [int];

  // Expected rx stream and valid bits, from the slip stage rule and the
  // detector delay
  longint        rx_expected     [$];
  bit            rx_in_order     [$];
  bit            valid_expected  [int];
  bit            bubble_expected [int];
  longint        rx_last_symbol;
  int            aligned_index;
  int            output_index;

  // Settings tags: the count of APPLY commands, as each aligned word uses it
  int            apply_count;
  int            tag_after_edge  [int];
  int            aligned_tags    [$];
  bit            keep_outputs;
  output_record_t outputs        [$];

  // Slip events by the r edge of their word, for the counters
  int            forward_edges   [$];
  int            backward_edges  [$];
  int            bubble_edges    [$];

  // Accounting figures
  bit            lost_by_slip    [longint];
  bit            skipped_by_move [longint];
  bit            repeated_by_move[longint];
  int            move_edges      [$];
  int            forward_slips;
  int            backward_slips;
  int            bubbles;
  int            fill_at_slip    [int];
  longint        symbols_checked;
  int            rx_gaps_slip;
  int            rx_gaps_move;
  int            rx_repeats_move;
  int            valid_low_checked;

  // Histogram: HIST_CTRL writes as they landed, and the entry edge and
  // aligned word index of every sample since rst_n
  int            hist_write_edges[$];
  bit            hist_write_run  [$];
  bit            hist_write_clear[$];
  int            hist_entry_edges[$];
  int            hist_entry_words[$];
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
    this.wait_states      = 0;
    this.ready_edge       = 0;
    this.checks           = 0;
    this.dp_reset_state   = 1'b1;
    this.dp_release_edge  = 0;
    this.dp_set_edge      = 0;
    this.count_from       = 0;
    this.afe_latency      = 2;
    this.record_phase     = 1'b0;
    this.twin             = null;
    this.apply_count      = 0;
    this.keep_outputs     = 1'b0;
    this.model            = fr_model_new(SYMBOLS, GROUPS, int'(seed));
    if (this.model == null) fail("model did not start");
    rng.permutation(afe_order);
    forward_slips     = 0;
    backward_slips    = 0;
    bubbles           = 0;
    symbols_checked   = 0;
    rx_gaps_slip      = 0;
    rx_gaps_move      = 0;
    rx_repeats_move   = 0;
    valid_low_checked = 0;
    afe_last_symbol   = -1;
    afe_lost_count    = 0;
    note_rst_n(0);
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
    $display("tb: %0d edges, %0d words, %0d transfers, %0d wait states, %0d checks", edge_count,
             words, transfers, wait_states, checks);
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

    // No step can reach the window from a code this far out, and the loop below
    // would spin without time advancing, out of the watchdog's reach
    if (code_unwrapped + largest_step < CODE_WINDOW_LOW + 32 ||
        code_unwrapped - largest_step >= CODE_WINDOW_HIGH - 32)
      fail($sformatf("manual step from unwrapped code %0d cannot reach the slip window",
                     code_unwrapped));
    do begin
      step   = rng.range(-largest_step, largest_step);
      target = code_unwrapped + step;
    end while (target < CODE_WINDOW_LOW + 32 || target >= CODE_WINDOW_HIGH - 32);
    write(FR_CDR_MANUAL, data_t'(target & 32'h7F), 4'hF, 0);
    cycles(2);
  endtask

  // Waits until every word in flight has been compared and counted
  task drain();
    cycles(RX_LATENCY + DETECT_DELAY + COUNT_LATENCY + 8);
  endtask


  // ==========================================================================
  // Slip tracker and symbol accounting
  // ==========================================================================
  // These run in the cycle loop at every falling edge, in the order
  // note_landing, check_rx_word, track_pi_code, accept_word, afe_word_built.
  // They predict from the specification alone which edges carry a valid word
  // and which transmitted symbol every slot of it holds.
  function void note_rst_n(int at_edge);
    loop_dp_reset     = 1'b1;
    loop_release_edge = 0;
    loop_align        = 0;
    loop_fill         = 0;
    order_shadow      = 32'h7654_3210;
    order_active      = 32'h7654_3210;
    track_unwrapped   = 0;
    track_code        = '0;
    afe_settle_edge   = at_edge + afe_latency + 2;
    rx_last_symbol    = -1;
    aligned_index     = 0;
    output_index      = 0;
    rx_expected.delete();
    rx_in_order.delete();
    valid_expected.delete();
    bubble_expected.delete();
    aligned_tags.delete();
    slip_of_word.delete();
    step_of_word.delete();
    forward_edges.delete();
    backward_edges.delete();
    bubble_edges.delete();
    hist_write_edges.delete();
    hist_write_run.delete();
    hist_write_clear.delete();
    hist_entry_edges.delete();
    hist_entry_words.delete();
  endfunction

  // Words in flight are dropped, and so are the counts not yet landed
  function void drop_in_flight(int at_edge);
    foreach (valid_expected[r]) if (r >= at_edge) valid_expected.delete(r);
    foreach (bubble_expected[r]) if (r >= at_edge) bubble_expected.delete(r);
    rx_expected.delete();
    rx_in_order.delete();
    rx_last_symbol = -1;
    cancel_counts(forward_edges, at_edge);
    cancel_counts(backward_edges, at_edge);
    cancel_counts(bubble_edges, at_edge);
    while (hist_entry_edges.size() > 0 && hist_entry_edges[$] > at_edge) begin
      void'(hist_entry_edges.pop_back());
      void'(hist_entry_words.pop_back());
    end
  endfunction

  function void cancel_counts(ref int edges[$], input int at_edge);
    int kept[$];
    foreach (edges[i]) if (edges[i] + COUNT_LATENCY <= at_edge) kept.push_back(edges[i]);
    edges = kept;
  endfunction

  function data_t merge_strobes(data_t old_value, data_t value, strb_t strb);
    data_t merged = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = value[8*b+:8];
    return merged;
  endfunction

  function void note_landing(fr_tb_apb_item item, bit error, int at_edge);
    addr_t word_addr;
    data_t merged;
    if (!item.write || error) return;
    word_addr = {item.addr[APB_ADDR_W-1:2], 2'b00};
    case (word_addr)
      FR_CTRL: begin
        if (item.strb[0]) begin
          if (item.wdata[1]) begin
            order_active = order_shadow;
            apply_count++;
          end
          if (item.wdata[0] && !loop_dp_reset) begin
            loop_dp_reset = 1'b1;
            drop_in_flight(at_edge);
          end else if (!item.wdata[0] && loop_dp_reset) begin
            loop_dp_reset     = 1'b0;
            loop_release_edge = at_edge;
          end
        end
      end
      FR_ALIGN: if (item.strb[0]) loop_align = int'(item.wdata[6:0]);
      FR_HIST_CTRL: begin
        if (item.strb[0]) begin
          hist_write_edges.push_back(at_edge);
          hist_write_run.push_back(item.wdata[0]);
          hist_write_clear.push_back(item.wdata[1]);
        end
      end
      FR_ORDER: begin
        merged       = merge_strobes(order_shadow, item.wdata, item.strb);
        order_shadow = merged & 32'h7777_7777;
      end
      default:  ;
    endcase
  endfunction

  // Short-way step of the code and the window of the unwrapped phase
  function void track_pi_code(code_t code, int at_edge, bit in_reset);
    int step;
    if (in_reset) begin
      track_unwrapped = 0;
      track_code      = '0;
      return;
    end
    step = int'(code) - int'(track_code);
    if (step > 63) step -= 128;
    if (step < -64) step += 128;
    track_unwrapped += step;
    track_code = code;
    if (step != 0) step_of_word[at_edge+afe_latency] = step;
    if (track_unwrapped >= CODE_WINDOW_HIGH) begin
      track_unwrapped -= 128;
      slip_of_word[at_edge+afe_latency] = 1;
    end else if (track_unwrapped < CODE_WINDOW_LOW) begin
      track_unwrapped += 128;
      slip_of_word[at_edge+afe_latency] = -1;
    end
    if (trace && step != 0) begin
      $display("edge %0d: pi_code %0d, step %0d, u %0d%s", at_edge, code, step, track_unwrapped,
               slip_of_word.exists(at_edge + afe_latency) ? " with a slip" : "");
    end
    code_unwrapped = track_unwrapped;
  endfunction

  function bit accepts(int at_edge);
    return !loop_dp_reset && loop_release_edge > 0 && at_edge >= loop_release_edge + RELEASE_LATENCY;
  endfunction

  // The word captured at this edge, through the order and the slip stage
  function void accept_word(int at_edge);
    longint ordered[SYMBOLS];
    data_t  order;
    int     slip;
    int     first;
    bit     bubble;
    order_after_edge[at_edge] = order_active;
    if (order_after_edge.exists(at_edge - 4)) order_after_edge.delete(at_edge - 4);
    tag_after_edge[at_edge] = apply_count;
    if (tag_after_edge.exists(at_edge - 4)) tag_after_edge.delete(at_edge - 4);
    if (!loop_dp_reset && loop_release_edge > 0 && at_edge == loop_release_edge + 2) begin
      loop_fill = loop_align;
    end
    slip = slip_of_word.exists(at_edge) ? slip_of_word[at_edge] : 0;
    if (slip_of_word.exists(at_edge)) slip_of_word.delete(at_edge);
    if (step_of_word.exists(at_edge)) step_of_word.delete(at_edge);
    if (!accepts(at_edge)) return;

    // The first word after a release has no accepted word before it, so no
    // slip applies to it
    if (at_edge == loop_release_edge + RELEASE_LATENCY) begin
      slip = 0;
      rx_expected.delete();
      rx_in_order.delete();
      rx_last_symbol = -1;
      aligned_index  = 0;
      output_index   = 0;
      aligned_tags.delete();
      repeat (FFE_TAPS - 1 + loop_fill) begin
        rx_expected.push_back(-1);
        rx_in_order.push_back(1'b1);
      end
    end
    order = order_after_edge.exists(at_edge - 3) ? order_after_edge[at_edge-3] : 32'h7654_3210;
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < GROUP_SAMPLES; j++) begin
        ordered[GROUPS*j+int'(order[4*g+:3])] = afe_next[GROUPS*j+afe_order[g]];
      end
    end

    // The output of an aligned word carries the one DETECT_DELAY aligned
    // words before it, so the first DETECT_DELAY after a release give none
    first = 0;
    bubble = 1'b0;
    if (slip > 0) begin
      first = 1;
      forward_edges.push_back(at_edge + RX_LATENCY);
      if (fill_at_slip.exists(loop_fill)) fill_at_slip[loop_fill]++;
      else fill_at_slip[loop_fill] = 1;
      if (loop_fill == 0) begin
        bubble = 1'b1;
        bubble_expected[at_edge+RX_LATENCY] = 1'b1;
        bubble_edges.push_back(at_edge + RX_LATENCY);
        bubbles++;
        loop_fill = SYMBOLS - 1;
      end else begin
        loop_fill--;
      end
    end else if (slip < 0) begin
      backward_edges.push_back(at_edge + RX_LATENCY);
    end
    if (bubble) begin
      valid_expected[at_edge+RX_LATENCY] = 1'b0;
    end else begin
      valid_expected[at_edge+RX_LATENCY] = aligned_index >= DETECT_DELAY;
      hist_entry_edges.push_back(at_edge + HIST_ENTRY);
      hist_entry_words.push_back(aligned_index);
      aligned_tags.push_back(tag_after_edge.exists(at_edge - 3) ? tag_after_edge[at_edge-3] :
                                                                    apply_count);
      aligned_index++;
    end
    for (int i = first; i < SYMBOLS; i++) begin
      rx_expected.push_back(ordered[i]);
      rx_in_order.push_back(order == afe_order_word());
    end
  endfunction

  function data_t afe_order_word();
    data_t word = '0;
    for (int g = 0; g < GROUPS; g++) word[4*g+:4] = 4'(afe_order[g]);
    return word;
  endfunction

  // The AFE word just built, captured at the given edge
  function void afe_word_built(int at_edge);
    longint lost;
    longint step;
    int     slip;
    bit     settled;
    for (int i = 0; i < SYMBOLS; i++) afe_next[i] = fr_afe_symbol(model, i);
    if (record_phase) record_phases(at_edge);
    lost    = fr_afe_lost(model);
    slip    = slip_of_word.exists(at_edge) ? slip_of_word[at_edge] : 0;
    settled = at_edge > afe_settle_edge && afe_last_symbol >= 0;

    // Word boundary against the slip the tracker expects. The code step that
    // raises a slip also moves the instant by up to half a UI, so the nearest
    // symbol can move on by one more, which counts as a sampler move.
    if (settled) begin
      step = afe_next[0] - afe_last_symbol;
      if (slip > 0) begin
        forward_slips++;
        require(step == 0 || step == 1, $sformatf(
                "edge %0d: forward slip expected, AFE slot 0 holds symbol %0d after %0d",
                at_edge,
                afe_next[0],
                afe_last_symbol
                ));
        if (step == 1) begin
          skipped_by_move[afe_next[0]] = 1'b1;
          move_edges.push_back(at_edge);
        end
      end else if (slip < 0) begin
        backward_slips++;
        require(step == 1 || step == 2, $sformatf(
                "edge %0d: backward slip expected, AFE slot 0 holds symbol %0d after %0d",
                at_edge,
                afe_next[0],
                afe_last_symbol
                ));
        if (step == 2) lost_by_slip[afe_last_symbol+1] = 1'b1;
        else move_edges.push_back(at_edge);
      end else begin
        check_word_step(at_edge, step);
        note_sampler_step(at_edge, afe_last_symbol, afe_next[0]);
      end
      require(lost - afe_lost_count == (slip < 0 ? 1 : 0), $sformatf(
              "edge %0d: fr_afe_lost moved by %0d, the tracker expects %0d",
              at_edge,
              lost - afe_lost_count,
              slip < 0 ? 1 : 0
              ));
    end
    for (int i = 1; i < SYMBOLS; i++) note_sampler_step(at_edge, afe_next[i-1], afe_next[i]);
    afe_lost_count  = lost;
    afe_last_symbol = afe_next[SYMBOLS-1];
  endfunction

  // Without a slip the last slot and slot 0 lie 1 + step / 128 UI apart, and
  // the drift of the phase within a word adds less than 0.02 UI, so the
  // nearest symbols are the floor or the ceiling of that apart. Anything else
  // is a slip of the AFE that the slip rule did not raise.
  function void check_word_step(int at_edge, longint symbol_step);
    int  code_step;
    real apart;
    code_step = step_of_word.exists(at_edge) ? step_of_word[at_edge] : 0;
    apart     = 1.0 + code_step / 128.0;
    require(symbol_step >= longint'($floor(apart - 0.02)) && symbol_step <= longint'($ceil(
            apart + 0.02)), $sformatf(
            "edge %0d: AFE moved %0d symbols over a code step of %0d without a slip",
            at_edge,
            symbol_step,
            code_step
            ));
  endfunction

  // A step other than one symbol between two samples without a slip means
  // the sampling instant crossed the middle between two symbols
  function void note_sampler_step(int at_edge, longint earlier, longint later);
    if (later == earlier + 1) return;
    require(later == earlier || later == earlier + 2, $sformatf(
            "edge %0d: AFE samples symbol %0d after %0d", at_edge, later, earlier));
    if (later == earlier) repeated_by_move[later] = 1'b1;
    else skipped_by_move[earlier+1] = 1'b1;
    move_edges.push_back(at_edge);
  endfunction

  // A valid word against the stream, and the transmitted order across it
  function void check_rx_word(int at_edge, bit valid);
    longint expected;
    longint seen;
    bit     in_order;
    bit     predicted;
    predicted = valid_expected.exists(at_edge) ? valid_expected[at_edge] : 1'b0;
    if (valid_expected.exists(at_edge)) valid_expected.delete(at_edge);
    if (valid !== predicted) begin
      fail($sformatf(
           "edge %0d: rx_valid %b, the slip stage rule gives %0d", at_edge, valid, predicted));
    end
    if (!valid) begin
      if (bubble_expected.exists(at_edge)) begin
        valid_low_checked++;
        bubble_expected.delete(at_edge);
      end
      return;
    end
    if (keep_outputs) keep_output(at_edge);
    output_index++;
    for (int i = 0; i < SYMBOLS; i++) begin
      if (rx_expected.size() == 0)
        fail($sformatf("edge %0d: no symbol left for slot %0d", at_edge, i));
      expected = rx_expected.pop_front();
      in_order = rx_in_order.pop_front();
      seen     = fr_rx_symbol(model, i);
      if (seen != expected) begin
        fail($sformatf(
             "edge %0d: rx slot %0d carries symbol %0d, the slip stage rule gives %0d",
             at_edge,
             i,
             seen,
             expected
             ));
      end
      symbols_checked++;

      // A word ordered by another permutation than the AFE's breaks the
      // transmitted order, and the chain starts again after it
      if (!in_order) begin
        rx_last_symbol = -1;
        continue;
      end
      if (seen < 0) continue;
      if (rx_last_symbol >= 0) begin
        for (longint missing = rx_last_symbol + 1; missing < seen; missing++) begin
          if (lost_by_slip.exists(missing)) rx_gaps_slip++;
          else if (skipped_by_move.exists(missing)) rx_gaps_move++;
          else
            fail($sformatf("edge %0d: symbol %0d is missing from the rx stream", at_edge, missing));
        end
        if (seen <= rx_last_symbol) begin
          if (seen == rx_last_symbol && repeated_by_move.exists(seen)) rx_repeats_move++;
          else fail($sformatf("edge %0d: symbol %0d follows %0d", at_edge, seen, rx_last_symbol));
        end
      end
      rx_last_symbol = seen;
    end
  endfunction

  function int tag_of_aligned(int index);
    if (index < 0 || index >= aligned_tags.size()) return -1;
    return aligned_tags[index];
  endfunction

  // The model's word, which compare_outputs has just found equal to rx_data
  function void keep_output(int at_edge);
    output_record_t record;
    record.at_edge      = at_edge;
    record.index        = output_index;
    record.tag_before   = tag_of_aligned(output_index - 1);
    record.tag          = tag_of_aligned(output_index);
    record.tag_after    = tag_of_aligned(output_index + 1);
    record.first_symbol = fr_rx_symbol(model, 0);
    for (int c = 0; c < WORD_BITS / 32; c++) record.data[32*c+:32] = fr_rx_data(model, c);
    outputs.push_back(record);
  endfunction

  // PHASE of both models after the edge just taken. A register read in the
  // model has no side effect, so it can be taken at any edge.
  function void peek_phases();
    int phase;
    void'(fr_rx_apb(model, 0, int'(FR_CDR_PHASE), 0, 0, phase));
    model_phases.push_back(phase);
    void'(fr_rx_apb(twin, 0, int'(FR_CDR_PHASE), 0, 0, phase));
    twin_phases.push_back(phase);
  endfunction

  // ==========================================================================
  // Accounting checks for the tests
  // ==========================================================================
  function int moves_between(int first, int last);
    int count = 0;
    foreach (move_edges[i]) if (move_edges[i] >= first && move_edges[i] <= last) count++;
    return count;
  endfunction

  // Every run ends here: the stream matched, and nothing was lost that a
  // backward slip does not explain, unless the test allows sampler moves
  function void check_accounting(bit moves_allowed, int from_edge = 0);
    int moves;
    moves = moves_between(from_edge, edge_count);
    $display("tb: accounting %0d symbols, %0d forward and %0d backward slips, %0d bubbles",
             symbols_checked, forward_slips, backward_slips, bubbles);
    $display("tb: %0d lost to backward slips, %0d skipped and %0d repeated by sampler moves",
             rx_gaps_slip, rx_gaps_move, rx_repeats_move);
    require(symbols_checked >= longint'(words) * SYMBOLS, $sformatf(
            "accounted %0d symbols in %0d words", symbols_checked, words));
    if (!moves_allowed) begin
      require(moves == 0, $sformatf(
              "%0d sampler moves from edge %0d, where the phase must track", moves, from_edge));
    end
  endfunction

  // ==========================================================================
  // Phase figures
  // ==========================================================================
  // The word's mean phase error, and the mean square and peak over its slots,
  // which take in the drift of the phase within the word
  function void record_phases(int at_edge);
    real value;
    real square = 0.0;
    real peak = 0.0;
    for (int i = 0; i < SYMBOLS; i++) begin
      value = fr_afe_slot_phase_error(model, i);
      square += value * value;
      if (value < 0) value = -value;
      if (value > peak) peak = value;
    end
    phase_error[at_edge]  = fr_afe_phase_error(model);
    phase_square[at_edge] = square / SYMBOLS;
    phase_peak[at_edge]   = peak;
  endfunction

  // Phase error of the AFE word captured at an edge
  function real phase_at(int at_edge);
    if (!phase_error.exists(at_edge)) fail($sformatf("no phase error kept for edge %0d", at_edge));
    return phase_error[at_edge];
  endfunction

  // The true phase depends on the active set, so it is searched again once
  // the test's settings have been applied, and phase errors are kept from then
  function void start_phase_record();
    true_phase   = fr_model_true_phase(model);
    record_phase = 1'b1;
    $display("tb: true phase %.4f UI at edge %0d", true_phase, edge_count);
  endfunction

  function void phase_figures(int first, int last, output real largest, output real rms);
    real sum = 0.0;
    largest = 0.0;
    for (int at_edge = first; at_edge <= last; at_edge++) begin
      void'(phase_at(at_edge));
      if (phase_peak[at_edge] > largest) largest = phase_peak[at_edge];
      sum += phase_square[at_edge];
    end
    rms = last >= first ? $sqrt(sum / (last - first + 1)) : 0.0;
  endfunction

  // First edge from which every slot stayed within the bound
  function int settle_edge(int first, int last, real bound);
    int settled = first;
    for (int at_edge = first; at_edge <= last; at_edge++) begin
      void'(phase_at(at_edge));
      if (phase_peak[at_edge] > bound) settled = at_edge + 1;
    end
    return settled;
  endfunction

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
    read(FR_CNT_SLIP_FWD, low, 0);
    counts.slip_forward = longint'(low);
    read(FR_CNT_SLIP_BWD, low, 0);
    counts.slip_backward = longint'(low);
    read(FR_CNT_DROPPED, low, 0);
    counts.dropped = longint'(low);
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

  // Slip events of the words with r in the window of a snapshot
  function int expected_events(const ref int edges[$], input int snapshot_edge);
    int count = 0;
    foreach (edges[i]) begin
      if (edges[i] >= count_from && edges[i] <= snapshot_edge - COUNT_LATENCY - 1) count++;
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

  // Snapshot, then check CNT_WORDS against the words the testbench saw and
  // the slip counters against the slip rule
  task check_snapshot(output counts_t counts, input bit clear = 1'b0);
    fr_tb_apb_item item;
    int            expected;
    int            forward;
    int            backward;
    int            dropped;
    item = post(1'b1, FR_CNT_CTRL, CNT_CTRL_SNAPSHOT | (clear ? CNT_CTRL_CLEAR : 0), 4'hF, 0);
    finish(item);
    expected = expected_words(item.edge_landed);
    forward  = expected_events(forward_edges, item.edge_landed);
    backward = expected_events(backward_edges, item.edge_landed);
    dropped  = expected_events(bubble_edges, item.edge_landed);
    if (clear) count_from = item.edge_landed - COUNT_LATENCY;
    read_counters(counts);
    require(counts.words == longint'(expected), $sformatf(
            "snapshot at edge %0d: CNT_WORDS %0d, the testbench saw %0d words",
            item.edge_landed,
            counts.words,
            expected
            ));
    require(
        counts.slip_forward == longint'(forward) && counts.slip_backward == longint'(backward) &&
                counts.dropped == longint'(dropped),
        $sformatf(
        "snapshot at edge %0d: slips %0d forward %0d backward %0d dropped, the slip rule gives %0d %0d %0d",
        item.edge_landed,
        counts.slip_forward,
        counts.slip_backward,
        counts.dropped,
        forward,
        backward,
        dropped
        ));
  endtask


endclass
