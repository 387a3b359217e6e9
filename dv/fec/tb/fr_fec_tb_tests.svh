// ============================================================================
// fr_fec_tb_tests.svh
// FEC top-level tests
// ============================================================================

class fr_fec_tb_tests extends fr_fec_tb_env;
  int physical[LANES];
  int none    [$];

  function new(string test_name, int unsigned seed);
    super.new(test_name, seed);
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function int marker_pair(int index);
    return 3 + settings.am_period * index;
  endfunction

  // Clocks between pair starts at full rate, rounded up
  function int pair_spacing();
    return (PAIR_BITS + LANES * LANE_BITS - 1) / (LANES * LANE_BITS);
  endfunction

  function int period_words();
    return settings.am_period * LANE_PAIR_BITS / LANE_BITS;
  endfunction

  // Skews in whole words and bits, by physical lane
  function void set_skew(int p, int words, int bits);
    skew_bits[p] = words * LANE_BITS + bits;
    model_set("skew_bits", p, skew_bits[p]);
  endfunction

  // One lane behind every other by at least the gap in words, so that its
  // own events never meet another lane's marker inside the guard
  function int lagging_lanes(int lag_words, int spread_words, int gap_words = 2);
    int lag;
    random_lanes(0, physical);
    lag = rng.range(0, LANES - 1);
    for (int p = 0; p < LANES; p++) begin
      if (p == lag) set_skew(p, lag_words, rng.range(0, LANE_BITS - 1));
      else begin
        set_skew(p, rng.range(
                 lag_words > spread_words ? lag_words - spread_words : 0, lag_words - gap_words),
                 rng.range(0, LANE_BITS - 1));
      end
    end
    return lag;
  endfunction

  task start(fr_fec_tb_settings_t s);
    model_set("am_period", 0, s.am_period);
    bring_up(s);
  endtask

  task align_and_pairs(int pairs_wanted);
    wait_aligned(8 * period_words() + 400);
    wait_pairs(board.pairs + pairs_wanted, pairs_wanted * 2 * PAIR_WORDS * 2 + 600);
  endtask

  // The output settles while the registers are read, so that every pair
  // whole before the checks has been presented or found overdue at the end
  task final_checks();
    int settled_edge;
    settled_edge = edge_count + SETTLE_CLOCKS;
    check_status();
    check_counters();
    while (edge_count < settled_edge) @(cycle_done);
  endtask

  // Position within the pair presented at an edge, or -1 between pairs
  function int position_at(int edge_at);
    for (int i = board.first_edges.size() - 1; i >= 0; i--) begin
      if (board.first_edges[i] <= edge_at) begin
        if (edge_at - board.first_edges[i] < PAIR_WORDS) return edge_at - board.first_edges[i];
        return -1;
      end
    end
    return -1;
  endfunction

  function void require_positions(int hits[PAIR_WORDS], string what);
    string missing;
    missing = "";
    for (int w = 0; w < PAIR_WORDS; w++) begin
      if (hits[w] == 0) missing = {missing, $sformatf(" %0d", w)};
    end
    require(missing == "", $sformatf("%s never met word%s of a pair", what, missing));
  endfunction

  // ==========================================================================
  // Traffic and decoding
  // ==========================================================================
  task test_smoke();
    random_lanes(SKEW_WORDS - 1, physical);
    start(settings);
    align_and_pairs(30);
    final_checks();
    pass(30);
  endtask

  task test_random_errors();
    random_lanes(SKEW_WORDS - 1, physical);
    model_set("errors_min", 0, 0);
    model_set("errors_max", 0, T);
    start(settings);
    align_and_pairs(60);
    check_counters();
    wait_pairs(board.pairs + 20, 1000);
    final_checks();
    require(
        board.flagged[0] == 0 && board.flagged[1] == 0, $sformatf(
        "%0d and %0d codewords flagged with at most 15 errors", board.flagged[0], board.flagged[1]
        ));
    pass(80);
  endtask

  task test_many_errors();
    fr_fec_tb_settings_t s;
    s = settings;
    s.run = 0;
    random_lanes(SKEW_WORDS - 1, physical);
    model_set("errors_min", 0, 16);
    model_set("errors_max", 0, 40);
    for (int n = 0; n < 400; n += 5) begin
      model_add("symbols", n, 0, 15);
      model_add("symbols", n + 1, 1, 16);
    end
    start(s);
    align_and_pairs(60);
    final_checks();
    require(board.flagged[0] > 0 && board.flagged[1] > 0,
            "no codeword flagged with 16 to 40 errors");
    pass(60);
  endtask

  // Kinds by pair: 15 whole units, 16 whole units, 291 bits and 292 bits,
  // each of the bit bursts from the last bit of a symbol
  function int burst_kind(int tx);
    if (tx < 0) return -1;
    if ((tx - 3) % settings.am_period == 0) return -1;
    return tx % 4;
  endfunction

  task test_burst();
    int kind_count[4];
    random_lanes(SKEW_WORDS - 1, physical);
    for (int n = 0; n < 600; n++) begin
      int lane;
      int kind;
      kind = burst_kind(n);
      lane = rng.range(0, LANES - 1);
      case (kind)
        0: model_add("burst_units", n, lane, rng.range(0, 544 / LANES - 15), 15);
        1: model_add("burst_units", n, lane, rng.range(0, 544 / LANES - 16), 16);
        2:
        model_add("burst_bits", n, lane, 10 * rng.range(0, (LANE_PAIR_BITS - 300) / 10) + 9, 291);
        3:
        model_add("burst_bits", n, lane, 10 * rng.range(0, (LANE_PAIR_BITS - 300) / 10) + 9, 292);
        default: ;
      endcase
    end
    start(settings);
    align_and_pairs(48);
    final_checks();
    kind_count = '{0, 0, 0, 0};
    foreach (board.tx_seen[i]) begin
      int kind;
      logic [1:0] flags;
      kind  = burst_kind(board.tx_seen[i]);
      flags = board.flags_list[i];
      if (kind < 0) continue;
      kind_count[kind]++;
      case (kind)
        0, 2:
        require(flags == 2'b00, $sformatf(
                "pair %0d, burst kind %0d, flagged %b", board.tx_seen[i], kind, flags));
        1:
        require(flags == 2'b11, $sformatf("pair %0d, 16 units, flags %b", board.tx_seen[i], flags));
        default:
        require(flags == 2'b01 || flags == 2'b10, $sformatf(
                "pair %0d, 292 bits, flags %b", board.tx_seen[i], flags));
      endcase
    end
    foreach (kind_count[k])
      require(kind_count[k] >= 5, $sformatf("burst kind %0d on %0d pairs", k, kind_count[k]));
    pass(48);
  endtask

  task test_syndrome_degree();
    random_lanes(SKEW_WORDS - 1, physical);
    for (int n = 0; n < 500; n++) if (n % 3) model_add("syndrome", n, n % 3 - 1, 0);
    start(settings);
    align_and_pairs(40);
    final_checks();
    require(board.flagged[0] > 5 && board.flagged[1] > 5, "too few codewords flagged");
    pass(40);
  endtask

  // ==========================================================================
  // Mode changes under traffic
  // ==========================================================================
  task test_mode_switch();
    fr_fec_tb_settings_t s;
    int boundary[3];
    s = settings;
    s.run = 0;
    random_lanes(SKEW_WORDS - 1, physical);
    model_set("errors_min", 0, 0);
    model_set("errors_max", 0, 22);
    start(s);
    wait_aligned(8 * period_words() + 400);
    wait_pairs(board.pairs + 2, 400);
    repeat (60) begin
      ctrl_mode(rng.chance(50), rng.chance(50));
      cycles(rng.range(0, 12));
    end
    ctrl_mode(1'b1, 1'b1);
    final_checks();
    for (int m = 0; m < 4; m++)
      require(board.modes_seen[m] >= 2, $sformatf("mode %0d on %0d pairs", m, board.modes_seen[m]));
    boundary = '{0, 0, 0};
    foreach (ctrl_landings[i]) begin
      foreach (board.first_edges[j]) begin
        int lead;
        lead = board.first_edges[j] - ctrl_landings[i];
        if (lead >= 1 && lead <= 3) boundary[lead-1]++;
      end
    end
    require(boundary[0] > 0 && boundary[1] > 0 && boundary[2] > 0, $sformatf(
            "pairs started 1, 2 and 3 edges after a write: %0d, %0d, %0d",
            boundary[0],
            boundary[1],
            boundary[2]
            ));
    pass(40);
  endtask

  // ==========================================================================
  // Registers and counters
  // ==========================================================================
  task test_registers();
    addr_t list[$];
    addr_t unmapped[$];

    reset_block();
    mapped_addresses(list);
    foreach (list[i]) queue_read(list[i]);

    // Read-write fields with strobes
    repeat (40) begin
      addr_t target;
      target = list[rng.range(0, 5)];
      if (target == CTRL) begin
        queue_write(CTRL, rng.next32() & ~(CTRL_DP_RESET | CTRL_RESTART),
                    strb_t'(rng.range(0, 15)));
      end else begin
        queue_write(target, rng.next32(), strb_t'(rng.range(0, 15)));
      end
      queue_read(target);
    end
    queue_write(AM_PERIOD, AM_PERIOD_MIN - 1);
    queue_write(AM_PERIOD, 0);
    queue_write(AM_PERIOD, AM_PERIOD_MIN);
    queue_write(AM_PERIOD, 32'hFFFF_F000 | AM_PERIOD_MAX);
    queue_write(AM_PERIOD, 0, 4'b0010);
    queue_write(AM_PERIOD, 0, 4'b0001);
    queue_write(AM_PERIOD, 32'h0000_0100, 4'b0010);
    queue_write(AM_PERIOD, 0, 4'b0001);
    queue_read(AM_PERIOD);
    queue_write(MARKER, 32'h0003_0003);
    queue_write(MARKER, 32'h0000_0203);
    queue_write(MARKER, 32'h0001_010F);
    queue_write(MARKER, 32'h0000_0000, 4'b0100);
    queue_write(MARKER, 32'h0000_0000, 4'b0010);
    queue_write(MARKER, 32'hFFFF_FFFF);
    queue_read(MARKER);
    queue_write(CNT_CTRL, 32'hFFFF_FFFF);
    queue_read(CNT_CTRL);
    queue_write(CTRL, CTRL_RESTART | CTRL_CORRECT | CTRL_INDICATE);
    queue_read(CTRL);

    // Read-only and unmapped addresses, and ignored low address bits
    foreach (list[i]) begin
      if (i >= 4 && list[i] != CNT_CTRL) queue_write(list[i], rng.next32());
      queue_read(list[i] | addr_t'(rng.range(1, 3)));
    end
    unmapped = '{13'h018, 13'h01C, 13'h0FC, 13'h1C4, 13'h1FFC, 13'h0800, 13'h1000, 13'h0400};
    for (int p = LANES; p < 8; p++) begin
      unmapped.push_back(LANE_STATUS + addr_t'(4 * p));
      unmapped.push_back(CNT_LANE_SYMBOLS + addr_t'(4 * p));
      unmapped.push_back(CNT_MISMATCH + addr_t'(4 * p));
      unmapped.push_back(CNT_LOCK_LOSS + addr_t'(4 * p));
    end
    repeat (30) begin
      addr_t a;
      a = addr_t'(rng.range(0, 8191));
      if (!is_mapped(a)) unmapped.push_back(a);
    end
    foreach (unmapped[i]) begin
      if (is_mapped(unmapped[i])) continue;
      queue_write(unmapped[i], rng.next32());
      queue_read(unmapped[i]);
    end
    finish_queued();

    // Snapshot and clear under traffic
    random_lanes(SKEW_WORDS - 1, physical);
    model_set("errors_min", 0, 0);
    model_set("errors_max", 0, 20);
    settings.run = 0;
    apply_settings(settings);
    model_set("am_period", 0, settings.am_period);
    restart();
    fec_model_start_lanes(model);
    align_and_pairs(10);
    check_counters();
    cycles(rng.range(20, 60));
    foreach (list[i]) if (i >= 6) queue_read(list[i]);
    queue_write(CNT_CTRL, CNT_CTRL_CLEAR);
    finish_queued();
    cycles(rng.range(5, 40));
    check_counters();
    check_counters(1'b1);
    cycles(rng.range(5, 40));
    check_counters();
    final_checks();
    pass(10, 200);
  endtask

  task test_counters();
    fr_fec_tb_settings_t s;
    s = settings;
    s.run = 0;
    random_lanes(SKEW_WORDS - 1, physical);
    model_set("errors_min", 0, 0);
    model_set("errors_max", 0, 18);
    for (int i = 7; i < 40; i += 3)
      model_add("marker_bits", marker_pair(i), rng.range(0, LANES - 1), 4 + rng.range(0, 6));
    start(s);
    align_and_pairs(4);
    repeat (10) begin
      cycles(rng.range(0, 120));
      case (rng.range(
          0, 3
      ))
        0: write(CNT_CTRL, CNT_CTRL_CLEAR);
        1: check_counters(1'b1);
        default: check_counters();
      endcase
    end
    final_checks();
    pass(40);
  endtask

  // Snapshots land 2 to 13 edges after a pair's first word, so the count of
  // each pair is seen both before and after it lands
  task test_count_timing();
    data_t value;
    random_lanes(SKEW_WORDS - 1, physical);
    model_set("errors_max", 0, 8);
    start(settings);
    align_and_pairs(4);
    for (int lead = COUNT_LATENCY; lead < COUNT_LATENCY + 12; lead++) begin
      int first;
      int landed_count;
      fr_fec_tb_apb_item item;
      wait_start(400, first);
      item = post_at(first + lead, CNT_CTRL, CNT_CTRL_SNAPSHOT);
      finish(item);
      read(CNT_PAIRS, value);
      landed_count = 0;
      foreach (board.first_edges[i])
      if (board.first_edges[i] + COUNT_LATENCY < item.edge_landed) landed_count++;
      note($sformatf(
           "snapshot %0d edges after a first word: CNT_PAIRS %0d, %0d pairs landed by the rule",
           lead,
           value,
           landed_count
           ));
    end
    final_checks();
    pass(20);
  endtask

  // Counters narrowed at build time reach their maximum
  task test_saturation();
    fr_fec_tb_settings_t s;
    data_t value;
    s = settings;
    s.run = 0;
    random_lanes(SKEW_WORDS - 1, physical);
    model_set("errors_min", 0, 8);
    model_set("errors_max", 0, 18);
    start(s);
    align_and_pairs(8);
    check_counters();
    wait_pairs(board.pairs + (1 << COUNTER_W) + 20, (1 << COUNTER_W) * 2 * PAIR_WORDS * 2 + 2000);
    check_counters();
    read(CNT_PAIRS, value);
    require(COUNTER_W < 32 && value == data_t'((1 << COUNTER_W) - 1), $sformatf(
            "CNT_PAIRS reads %0d at a width of %0d", value, COUNTER_W));
    final_checks();
    pass(100);
  endtask

  // Settings written under traffic wait for RESTART. A period that the
  // lanes do not carry then keeps every lane from locking until the right
  // one is taken again.
  task test_settings();
    fr_fec_tb_settings_t s;
    random_lanes(SKEW_WORDS - 1, physical);
    start(settings);
    align_and_pairs(6);
    s           = settings;
    s.am_period = settings.am_period + 1 + rng.range(0, 20);
    s.tolerance = rng.range(0, 2);
    s.confirm   = rng.range(1, 4);
    s.loss      = rng.range(1, 4);
    s.run       = rng.range(1, 3);
    write(AM_PERIOD, data_t'(s.am_period));
    write(MARKER, data_t'({12'h0, 4'(s.loss), 4'h0, 4'(s.confirm), 4'h0, 4'(s.tolerance)}));
    write(ALIGN, data_t'(s.run));
    run_for(3 * period_words());
    require(model_get("alignments") == 1 && model_get("align_losses") == 0,
            "a settings write acted without RESTART");
    check_status();
    quiet_restart();
    run_for(4 * period_words());
    check_status();
    require(model_get("alignments") == 1, "aligned at a period the lanes do not carry");
    write(AM_PERIOD, data_t'(settings.am_period));
    quiet_restart();
    align_and_pairs(10);
    final_checks();
    pass(16);
  endtask

  // ==========================================================================
  // Resets and restart with pairs inside
  // ==========================================================================
  task test_rst_n();
    int hits[PAIR_WORDS];
    void'(lagging_lanes(40, 40));
    settings.confirm = 1;
    start(settings);
    align_and_pairs(4);
    for (int offset = 0; offset <= pair_spacing(); offset++) begin
      int first;
      int reset_edge;
      wait_start(400, first);
      while (edge_count < first - 1 + offset) @(cycle_done);
      reset_edge  = edge_count + 2;
      rst_request = 1'b0;
      cycles(3);
      if (position_at(reset_edge - 1) >= 0) hits[position_at(reset_edge-1)]++;
      cycles(rng.range(0, 4));
      wait_quiet(RESTART_GUARD + 8, 2000);
      rst_request = 1'b1;
      wait_ready();

      // Snapshot at release, read back while the lanes search
      write(CNT_CTRL, CNT_CTRL_SNAPSHOT);
      apply_settings(settings);
      quiet_restart();
      read_snapshot();
      align_and_pairs(4);
    end
    require_positions(hits, "rst_n");
    final_checks();
    pass(40);
  endtask

  task test_dp_reset();
    int hits[PAIR_WORDS];
    void'(lagging_lanes(40, 40));
    settings.confirm = 1;
    start(settings);
    align_and_pairs(4);
    for (int offset = 2; offset <= pair_spacing() + 2; offset++) begin
      int first;
      fr_fec_tb_apb_item item;
      wait_start(400, first);
      item = post_at(first + offset, CTRL, ctrl_shadow | CTRL_DP_RESET);
      finish(item);
      cycles(2);
      if (position_at(item.edge_landed) >= 0) hits[position_at(item.edge_landed)]++;
      cycles(rng.range(0, 6));
      if (offset % 3 == 0) check_counters();
      wait_quiet(RESTART_GUARD + 12, 2000);
      write(CTRL, ctrl_shadow & ~CTRL_DP_RESET);
      align_and_pairs(4);
    end
    require_positions(hits, "datapath reset");
    final_checks();
    pass(40);
  endtask

  // Restarts land at every word of a pair, each at a clock with no marker
  // near, so the pairs already inside must leave whole
  task test_restart();
    int hits[PAIR_WORDS];
    void'(lagging_lanes(40, 40));
    settings.confirm = 1;
    start(settings);
    align_and_pairs(4);
    for (int offset = 2; offset <= pair_spacing() + 2; offset++) begin
      int first;
      fr_fec_tb_apb_item item;
      first = -1;
      while (first < 0) begin
        wait_start(400, first);
        if (fec_model_quiet(model, offset + RESTART_GUARD + 6) == 0) first = -1;
        if (failures > 0) break;
      end
      item = post_at(first + offset, CTRL, ctrl_shadow | CTRL_RESTART);
      finish(item);
      if (position_at(item.edge_landed) >= 0) hits[position_at(item.edge_landed)]++;
      align_and_pairs(4);
    end
    require_positions(hits, "RESTART");
    require(model_get("align_losses") == 0, "an alignment loss without cause");
    final_checks();
    pass(40);
  endtask

  // ==========================================================================
  // Alignment loss at every word of a pair
  // ==========================================================================
  // Decoder words of the next pair in hand the given clocks after pair index
  // of an alignment left the gearbox, with a lane word read every clock, or
  // -1 where a whole pair would be in hand
  function int words_in_hand(int index, int clocks);
    int bits;
    bits = ((index + 1) * LANE_PAIR_BITS + LANE_BITS - 1) / LANE_BITS * LANE_BITS -
        (index + 1) * LANE_PAIR_BITS + clocks * LANE_BITS;
    if (clocks < 0 || bits >= LANE_PAIR_BITS) return -1;
    return bits / (SLICE_UNITS * UNIT_BITS);
  endfunction

  // A slip of two bits just before the given marker, or bad markers at it
  // and at the one before
  function void end_fault(int lane, int marker, bit slip, int sign, int tolerance);
    if (slip) begin
      model_add("slip", lane, marker_pair(marker) - 1, rng.range(1, LANE_PAIR_BITS / UNIT_BITS - 1),
                2 * sign);
    end else begin
      model_add("marker_bits", marker_pair(marker - 1), logical_of(lane),
                tolerance + 1 + rng.range(0, 3));
      model_add("marker_bits", marker_pair(marker), logical_of(lane),
                tolerance + 1 + rng.range(0, 3));
    end
  endfunction

  // One lane leads the others by more than the tag limit and ends every
  // alignment, by a bit slip on odd seeds and by LOSS bad markers on even
  // ones. It stalls for a clock after each end, so that the next end falls
  // a clock later against the gearbox and the ends sweep a whole pair. The
  // lane locks a marker after the others, so every realignment follows one
  // skew error.
  //
  // The block's own end is placed from its outputs. The last pair kept left
  // the gearbox DECODE_LATENCY clocks before its last word, and the first
  // pair dropped would have left the model's pair spacing later. The end
  // lies between the two, within a clock of the tag limit after the lane
  // event, and one latency must fit every end.
  task test_align_loss_words();
    fr_fec_tb_settings_t s;
    int words       [LANES];
    int hits        [PAIR_WORDS];
    int block_hits  [PAIR_WORDS];
    int end_edges   [$];
    int last_gearbox[$];
    int last_index  [$];
    int tx_base     [$];
    int ends;
    int lane;
    int lead;
    int marker;
    int spacing;
    int lowest;
    int highest;
    int bits;
    bit slip;

    // The markers from one end to the next span whole lane words, so that
    // every end meets its marker at one bit offset and each stall moves the
    // next end by exactly one clock. The other lanes keep their offsets well
    // away from the leading lane's, so that its two-bit slips never move its
    // marker checks against them.
    slip    = seed % 2 == 1;
    spacing = slip ? 4 : 5;
    settings.am_period = AM_PERIOD_MIN;
    while (spacing * settings.am_period * LANE_PAIR_BITS % LANE_BITS != 0) settings.am_period++;
    s         = settings;
    s.confirm = 1;
    s.loss    = 2;
    ends      = pair_spacing() + 1;
    lead      = TAG_LIMIT + 8 + ends;
    lane      = rng.range(0, LANES - 1);
    bits      = rng.range(0, 7) * 32 + rng.range(4, 27);
    for (int p = 0; p < LANES; p++) words[p] = p == lane ? 0 : lead + rng.range(0, 16);
    place_lanes(words, 1'b0);
    for (int p = 0; p < LANES; p++) begin
      if (p == lane) set_skew(p, 0, bits);
      else set_skew(p, words[p], (bits + rng.range(64, 192)) % LANE_BITS);
    end
    marker = slip ? 3 : 4;
    end_fault(lane, marker, slip, -1, s.tolerance);
    start(s);
    wait_aligned(8 * period_words() + 400);
    tx_base.push_back(model_get("tx_base"));
    lowest  = -(1 << 20);
    highest = 1 << 20;

    for (int i = 0; i < ends && failures == 0; i++) begin
      int end_edge;
      int newest;
      int position;
      int last;
      int gearbox;
      int model_last;
      int model_next;
      int in_decoder;
      int waited;

      // End in the model, and the word of the pair in its gearbox
      require(model_get("align_losses") == i, $sformatf("end %0d came before it was awaited", i));
      waited = 0;
      while (model_get("align_losses") == i) begin
        @(cycle_done);
        if (++waited > 6 * period_words()) break;
      end
      if (model_get("align_losses") != i + 1) begin
        fail($sformatf("end %0d: %0d alignment losses in the model", i, model_get("align_losses")));
        break;
      end
      end_edge = edge_count;
      newest   = -1;
      for (int k = 0; k < fec_model_pairs(model); k++)
      if (fec_model_pair_info(model, k, "edge") <= end_edge) newest = k;
      position = newest < 0 ? -1 : words_in_hand(fec_model_pair_info(model, newest, "index"),
                                                 end_edge - fec_model_pair_info(model, newest, "edge"));
      require(position >= 0, $sformatf("end %0d: no pair in the model's gearbox", i));
      if (position >= 0) hits[position]++;
      model_add("stall", lane, edge_count + 2 - model_get("start_edge"), 1);

      // Pairs of the alignment that ended, each one due by now
      cycles(LANE_GUARD + SETTLE_CLOCKS);
      last       = -1;
      in_decoder = 0;
      foreach (board.alignments[k]) begin
        if (board.alignments[k] != i + 1) continue;
        last = k;
        if (board.first_edges[k] + PAIR_WORDS - 1 > end_edge &&
            board.first_edges[k] + PAIR_WORDS - 1 - DECODE_LATENCY <= end_edge)
          in_decoder++;
      end
      if (last < 0 || board.latency.size() != board.first_edges.size()) begin
        fail($sformatf("end %0d: the alignment presented no whole pair", i));
        break;
      end
      gearbox    = board.first_edges[last] + PAIR_WORDS - 1 - DECODE_LATENCY;
      model_last = board.first_edges[last] + PAIR_WORDS - 1 - board.latency[last];
      model_next = model_last + (1 << 20);
      for (int k = fec_model_pairs(model) - 1; k >= 0; k--)
      if (fec_model_pair_info(model, k, "alignment") == i + 1)
        model_next = fec_model_pair_info(model, k, "edge");
      require(in_decoder > 0, $sformatf("end %0d: no whole pair inside the decoder", i));
      require(gearbox - end_edge <= TAG_LIMIT + 1, $sformatf(
              "end %0d: a pair kept that left the gearbox %0d clocks after the lane event", i,
              gearbox - end_edge));
      require(gearbox + model_next - model_last > end_edge, $sformatf(
              "end %0d: a pair dropped that left the gearbox %0d clocks before the lane event", i,
              end_edge - gearbox - model_next + model_last));
      if (gearbox - end_edge > lowest) lowest = gearbox - end_edge;
      if (gearbox + model_next - model_last - 1 - end_edge < highest)
        highest = gearbox + model_next - model_last - 1 - end_edge;
      end_edges.push_back(end_edge);
      last_gearbox.push_back(gearbox);
      last_index.push_back(board.tx_seen[last] - tx_base[i]);
      note($sformatf(
           "end %0d at edge %0d: model at word %0d, block ends %0d to %0d clocks after, %0d pairs in the decoder",
           i, end_edge, position, gearbox - end_edge,
           gearbox + model_next - model_last - 1 - end_edge, in_decoder));
      check_counters();
      require_counter(CNT_ALIGN_LOSS, i + 1, "CNT_ALIGN_LOSS");
      marker += spacing;
      if (i + 1 < ends) end_fault(lane, marker, slip, i % 2 == 0 ? 1 : -1, s.tolerance);

      // Realignment
      waited = 0;
      while (model_get("alignments") < i + 2) begin
        @(cycle_done);
        if (++waited > 5 * period_words()) break;
      end
      require(model_get("alignments") == i + 2, $sformatf("end %0d: no alignment after it", i));
      tx_base.push_back(model_get("tx_base"));
    end
    wait_pairs(board.pairs + 10, 2000);
    require(board.alignments.size() > 0 && board.alignments[$] == ends + 1,
            "no pair presented after the last end");
    if (lowest <= highest) begin
      foreach (end_edges[i]) begin
        int position;
        position = words_in_hand(last_index[i], end_edges[i] + lowest - last_gearbox[i]);
        if (position >= 0) block_hits[position]++;
      end
    end
    require(lowest <= highest, $sformatf(
            "no one latency fits every end, from %0d to %0d clocks", lowest, highest));
    note($sformatf("%0d ends, each %0d to %0d clocks after its lane event", ends, lowest, highest));
    require_positions(hits, "the model's end");
    require_positions(block_hits, "the block's end");
    final_checks();
    require(model_get("align_losses") == ends && model_get("alignments") == ends + 1, $sformatf(
            "model has %0d alignment losses and %0d alignments", model_get("align_losses"),
            model_get("alignments")));
    require_counter(CNT_ALIGN_LOSS, ends, "CNT_ALIGN_LOSS");
    require_counter(CNT_LOCK_LOSS + addr_t'(4 * lane), ends, "CNT_LOCK_LOSS of the lane");
    require_counter(CNT_MISMATCH + addr_t'(4 * lane), slip ? ends : 2 * ends,
                    "CNT_MISMATCH of the lane");
    require_counter(CNT_SKEW_ERR, model_get("skew_errors"), "CNT_SKEW_ERR");
    pass(4 * ends);
  endtask

  // ==========================================================================
  // Skew
  // ==========================================================================
  function int pick_period(int seed_index);
    int choices[4];
    choices = '{AM_PERIOD_MIN, AM_PERIOD_MIN + 5, AM_PERIOD_MIN + 14, AM_PERIOD_MIN + 28};
    return choices[seed_index%4];
  endfunction

  task test_skew_random();
    random_lanes(SKEW_WORDS - 1, physical);
    start(settings);
    align_and_pairs(24);
    check_status();
    final_checks();
    pass(24);
  endtask

  // The last lane exactly the given clocks behind the first
  // Lanes between the two stay clear of the last one by a guard, and
  // beyond a period they stay clear of its markers a period later
  task skew_limit(int lag_clocks, int aligns);
    int middle_words;
    int lead;
    int lag;
    int bits;
    int order[$];
    settings.am_period = pick_period(int'(seed) - 1);
    for (int l = 0; l < LANES; l++) order.push_back(l);
    rng.shuffle(order);
    foreach (order[p]) begin
      model_set("perm", p, order[p]);
      physical[order[p]] = p;
    end
    lead = rng.range(0, LANES - 1);
    lag = (lead + 1 + rng.range(0, LANES - 2)) % LANES;
    bits = rng.range(0, LANE_BITS - 1);
    middle_words = lag_clocks > period_words() ? lag_clocks - period_words() - LANE_GUARD - 8 : lag_clocks - 1;
    for (int p = 0; p < LANES; p++) begin
      if (p == lead) set_skew(p, 0, bits);
      else if (p == lag) set_skew(p, lag_clocks, bits);
      else set_skew(p, rng.range(1, middle_words), rng.range(0, LANE_BITS - 1));
    end
    start(settings);
    if (aligns) begin
      align_and_pairs(20);
      require(model_get("skew", lag) == lag_clocks, $sformatf(
              "model gives lane %0d a skew of %0d clocks", lag, model_get("skew", lag)));
      check_status();
      final_checks();
      pass(20);
    end else begin
      run_for(6 * period_words());
      check_status();
      final_checks();
      require(model_get("skew_errors") >= 3, $sformatf("%0d skew errors", model_get("skew_errors")
              ));
      require(model_get("alignments") == 0 && board.pairs == 0,
              "aligned with the skew out of range");
      pass(0);
    end
  endtask

  task test_skew_period();
    settings.am_period = pick_period(int'(seed) - 1);
    skew_limit(period_words() + rng.range(LANE_GUARD + 16, SKEW_WORDS - 6), 0);
  endtask

  // ==========================================================================
  // Valid gaps and full rate
  // ==========================================================================
  task test_gaps(int period, int clocks);
    random_lanes(SKEW_WORDS - 4, physical);
    for (int p = 0; p < LANES; p++) begin
      model_set("gap_period", p, period < 0 ? rng.range(40, 300) : period);
      model_set("gap_phase", p, p * (period < 0 ? 13 : period / LANES) + rng.range(0, 20));
    end
    model_set("errors_max", 0, 6);
    start(settings);
    align_and_pairs(4);
    run_for(clocks);
    final_checks();
    require(model_get("align_losses") == 0 && model_get("alignments") == 1,
            "alignment lost under gaps");
    pass(clocks / (2 * PAIR_WORDS));
  endtask

  task test_latency();
    int  spacing_low;
    int  spacing_high;
    real average;
    int  n;
    random_lanes(SKEW_WORDS - 1, physical);
    start(settings);
    align_and_pairs(80);
    settle();
    n = board.latency.size();
    require(n >= 80, "too few pairs");
    foreach (board.latency[i]) begin
      require(board.latency[i] == board.latency[0], $sformatf(
              "pair %0d latency %0d, the first %0d", i, board.latency[i], board.latency[0]));
    end
    require(
        board.latency[0] > DECODE_LATENCY && board.latency[0] <= LATENCY_LIMIT, $sformatf(
        "latency %0d from the last lane word, DECODE_LATENCY %0d", board.latency[0], DECODE_LATENCY
        ));
    note($sformatf(
         "lane word to last output word %0d clocks, %0d of them before the decoder",
         board.latency[0],
         board.latency[0] - DECODE_LATENCY
         ));
    spacing_low  = LANE_PAIR_BITS * LANES / (LANES * LANE_BITS);
    spacing_high = spacing_low + 1;
    for (int i = 1; i < board.first_edges.size(); i++) begin
      int spacing;
      spacing = board.first_edges[i] - board.first_edges[i-1];
      require(spacing == spacing_low || spacing == spacing_high, $sformatf(
              "pairs %0d and %0d start %0d clocks apart", i - 1, i, spacing));
    end
    average = real'(board.first_edges[$] - board.first_edges[0]) / real'(board.first_edges.size() - 1);
    require(
        average > real'(PAIR_BITS) / real'(LANES * LANE_BITS) - 0.1 &&
            average < real'(PAIR_BITS) / real'(LANES * LANE_BITS) + 0.1,
        $sformatf("pairs every %.3f clocks", average));
    final_checks();
    pass(80);
  endtask

  // ==========================================================================
  // Markers
  // ==========================================================================
  // Lane p of seed s keeps its markers at offsets of residue 4 (s - 1) + p
  // modulo 32, and the period moves them through all eight
  task test_marker_offsets();
    random_lanes(0, physical);
    for (int p = 0; p < LANES; p++) begin
      int residue;
      residue = (4 * (int'(seed) - 1) + p) % 32;
      set_skew(p, rng.range(0, 60), residue + 32 * rng.range(0, 7));
    end
    start(settings);
    align_and_pairs(4);
    run_for(10 * period_words());
    for (int p = 0; p < LANES; p++) begin
      require(model_get("offsets", p) == LANE_BITS / 32, $sformatf(
              "lane %0d checked at %0d offsets", p, model_get("offsets", p)));
    end
    final_checks();
    pass(60);
  endtask

  // The lane with the planted marker locks a period after the others, so it
  // leads them by more than the guard
  task test_sync_in_data();
    int first_lane;
    int other_lane;
    random_lanes(0, physical);
    first_lane = rng.range(0, LANES - 1);
    other_lane = (first_lane + 1) % LANES;
    for (int p = 0; p < LANES; p++) begin
      if (p == physical[first_lane]) set_skew(p, rng.range(0, 4), rng.range(0, LANE_BITS - 1));
      else set_skew(p, rng.range(LANE_GUARD + 6, SKEW_WORDS - 1), rng.range(0, LANE_BITS - 1));
    end
    model_add("plant", 1, first_lane, 10, rng.range(0, LANES - 1) + 256 * rng.range(0, 15));
    model_add("plant", 1, other_lane, 20, -1);
    model_add("plant", marker_pair(6) + 4, rng.range(0, LANES - 1), 30, rng.range(0, LANES - 1));
    start(settings);
    align_and_pairs(30);
    final_checks();
    pass(30);
  endtask

  task test_marker_errors();
    fr_fec_tb_settings_t s;
    int lane;
    int base;
    s = settings;
    s.tolerance = (int'(seed) - 1) % 5;
    lane = lagging_lanes(50 + rng.range(0, 40), 50, LANE_GUARD + 2);
    base = 6;
    begin
      int logical;
      logical = -1;
      for (int l = 0; l < LANES; l++) if (physical[l] == lane) logical = l;
      model_add("marker_bits", marker_pair(base), logical, s.tolerance);
      model_add("marker_bits", marker_pair(base + 1), logical, s.tolerance + 1);
      model_add("marker_bits", marker_pair(base + 2), logical, s.tolerance);
      for (int i = base + 3; i < base + 3 + s.loss; i++)
      model_add("marker_bits", marker_pair(i), logical, s.tolerance + 1);
      model_add("marker_bits", marker_pair(base + 5 + s.loss), logical, s.tolerance + 1 + rng.range(
                0, 3));
    end
    start(s);
    align_and_pairs(4);
    while (model_get(
        "alignments"
    ) < 2) begin
      @(cycle_done);
      if (edge_count > 40 * period_words() + 2000) break;
    end
    require(model_get("alignments") >= 2, "no second alignment after the lock loss");
    wait_pairs(board.pairs + 20, 2000);
    final_checks();
    pass(40);
  endtask

  // A physical lane loses or gains two bits between markers
  task test_bit_slip();
    fr_fec_tb_settings_t s;
    int lane;
    int slip_lead;
    int bits;
    int lag_words;
    s = settings;
    s.run = int'(seed) % 2 ? 8 : 0;
    slip_lead = int'(seed) % 2 ? 3 : 12;
    bits = ((int'(seed) - 1) / 2) % 2 ? 2 : -2;
    lag_words = 40 + rng.range(0, 40);
    lane = lagging_lanes(lag_words, 40);
    set_skew(lane, lag_words, rng.range(0, 7) * 32 + rng.range(4, 27));
    model_add("slip", lane, marker_pair(6) - slip_lead, rng.range(1, 100), bits);
    start(s);
    align_and_pairs(4);
    while (model_get(
        "alignments"
    ) < 2) begin
      @(cycle_done);
      if (edge_count > 40 * period_words() + 2000) break;
    end
    require(model_get("alignments") >= 2, "no second alignment after the slip");
    require(model_get("align_losses") == 1, $sformatf(
            "%0d alignment losses", model_get("align_losses")));
    wait_pairs(board.pairs + 20, 2000);
    final_checks();
    pass(40);
  endtask

  task lane_fault(int run_setting, int first, int last);
    fr_fec_tb_settings_t s;
    int lane;
    int logical;
    s = settings;
    s.run = run_setting;
    lane = lagging_lanes(20 + rng.range(0, 20), 20);
    for (int l = 0; l < LANES; l++) if (physical[l] == lane) logical = l;
    model_add("corrupt", logical, first, last);
    start(s);
    align_and_pairs(4);
    while (model_get(
        "alignments"
    ) < 2) begin
      @(cycle_done);
      if (edge_count > 40 * period_words() + 2000) break;
    end
    require(model_get("alignments") >= 2, "no second alignment after the lane fault");
    require(model_get("align_losses") == 1, $sformatf(
            "%0d alignment losses", model_get("align_losses")));
    wait_pairs(board.pairs + 20, 2000);
    final_checks();
    pass(40);
  endtask

  // With the run check off, the corrupted lane loses lock after LOSS bad
  // markers
  task test_lane_unlock();
    lane_fault(0, marker_pair(6) - 1, marker_pair(6 + settings.loss - 1) + 2);
  endtask

  // The run of pairs with both codewords uncorrectable completes three
  // pairs after a marker pair
  task test_uncorrectable_run();
    int runs[4];
    int run_setting;
    runs = '{1, 2, 5, 8};
    run_setting = runs[(int'(seed)-1)%4];
    lane_fault(run_setting, marker_pair(6) + 2 - run_setting + 1, marker_pair(6) + 4);
  endtask

  // Markers carry a wrong lane number until a later pair
  task test_lane_map();
    int fixed;
    int logical;
    int order[$];
    for (int l = 0; l < LANES; l++) order.push_back(l);
    rng.shuffle(order);
    foreach (order[p]) begin
      model_set("perm", p, order[p]);
      physical[order[p]] = p;
    end
    logical = rng.range(0, LANES - 1);
    fixed   = physical[logical];
    for (int p = 0; p < LANES; p++) begin
      if (p == fixed) set_skew(p, rng.range(0, 5), rng.range(0, LANE_BITS - 1));
      else set_skew(p, rng.range(36, SKEW_WORDS - 1), rng.range(0, LANE_BITS - 1));
    end
    if (seed % 2) model_add("label", logical, LANES + rng.range(0, 200), marker_pair(8));
    else
      model_add("label", logical, (logical + 1 + rng.range(0, LANES - 2)) % LANES, marker_pair(8));
    start(settings);
    run_for(5 * period_words());
    wait_quiet(4, 1000);
    check_status();
    check_counters();
    require(model_get("alignments") == 0 && board.pairs == 0, "aligned with a wrong lane map");
    wait_aligned(14 * period_words());
    wait_pairs(board.pairs + 20, 1200);
    final_checks();
    pass(20);
  endtask

  // The lagging lane stalls right after a marker until the FIFO of the
  // leading lane overflows, then the other lanes stall as long
  task test_overflow();
    int lane;
    int held;
    int stall;
    int since;
    int relative;
    lane = lagging_lanes(30 + rng.range(0, 30), 30);
    start(settings);
    align_and_pairs(6);
    since = model_get("marked_edge", lane);
    while (model_get("marked_edge", lane) == since) @(cycle_done);
    held = 0;
    for (int p = 0; p < LANES; p++) if (model_get("held", p) > held) held = model_get("held", p);
    stall = FIFO_DEPTH - held + 12;
    relative = edge_count + 2 - model_get("start_edge");
    model_add("stall", lane, relative, stall);
    cycles(stall + 2 * LANE_GUARD);
    require(model_get("align_losses") == 1, $sformatf(
            "%0d alignment losses", model_get("align_losses")));
    relative = edge_count + 2 - model_get("start_edge");
    for (int p = 0; p < LANES; p++) if (p != lane) model_add("stall", p, relative, stall);
    while (model_get(
        "alignments"
    ) < 2) begin
      @(cycle_done);
      if (edge_count > 40 * period_words() + 2000) break;
    end
    require(model_get("alignments") >= 2, "no second alignment after the overflow");
    wait_pairs(board.pairs + 20, 2000);
    final_checks();
    pass(30);
  endtask

  // ==========================================================================
  // Alignment protocol cases
  // ==========================================================================
  function int logical_of(int p);
    for (int l = 0; l < LANES; l++) if (physical[l] == p) return l;
    return -1;
  endfunction

  // Random lane order with the given skews in words. With common_bits every
  // lane has the same bit offset, so the skews in clocks are exactly those
  // in words.
  function void place_lanes(int words[LANES], bit common_bits);
    int order[$];
    int bits;
    for (int l = 0; l < LANES; l++) order.push_back(l);
    rng.shuffle(order);
    bits = rng.range(0, LANE_BITS - 1);
    foreach (order[p]) begin
      model_set("perm", p, order[p]);
      physical[order[p]] = p;
      set_skew(p, words[p], common_bits ? bits : rng.range(0, LANE_BITS - 1));
    end
  endfunction

  // The first lane at 0 words and the last at the given words, the others
  // drawn from [low, high] outside every listed window [c, c + width]
  function void spread_lanes(int lead, int last, int last_words, int low, int high,
                             int avoid[$], int width, bit common_bits);
    int words[LANES];
    for (int p = 0; p < LANES; p++) begin
      if (p == lead) words[p] = 0;
      else if (p == last) words[p] = last_words;
      else begin
        bit clear;
        do begin
          words[p] = rng.range(low, high);
          clear = 1'b1;
          foreach (avoid[i]) if (words[p] >= avoid[i] && words[p] <= avoid[i] + width) clear = 1'b0;
        end while (!clear);
      end
    end
    place_lanes(words, common_bits);
  endfunction

  function void pick_two(output int lead, output int last);
    lead = rng.range(0, LANES - 1);
    last = (lead + 1 + rng.range(0, LANES - 2)) % LANES;
  endfunction

  // Waits until the model has every lane locked and no attempt open, and
  // gives the edges of the next marker checks of the first and last lanes
  task wait_locked(output int first_check, output int last_check);
    int waited;
    waited      = 0;
    first_check = -1;
    last_check  = -1;
    forever begin
      bit locked;
      locked = 1'b1;
      for (int p = 0; p < LANES; p++) if (model_get("state", p) != 2) locked = 1'b0;
      if (locked && model_get("align_state") == 1) break;
      @(cycle_done);
      if (++waited > 8 * period_words() + 400) begin
        fail($sformatf("lanes not locked after %0d clocks", waited));
        return;
      end
    end
    first_check = 1 << 30;
    last_check  = 0;
    for (int p = 0; p < LANES; p++) begin
      int check;
      check = model_get("next_check", p);
      if (check < first_check) first_check = check;
      if (check > last_check) last_check = check;
    end
  endtask

  // Pairs presented from the given one on follow the transmitted stream
  // from the marker pair of the given instance
  function void require_stream(int first, int marker_index);
    checks++;
    for (int i = first; i < board.tx_seen.size(); i++) begin
      if (board.tx_seen[i] != marker_pair(marker_index) + i - first) begin
        fail($sformatf("pair %0d presented carries transmitted pair %0d, expected %0d", i,
                       board.tx_seen[i], marker_pair(marker_index) + i - first));
        return;
      end
    end
  endfunction

  task require_counter(addr_t addr, int expected, string name);
    data_t value;
    read_counter(addr, value);
    require(value == data_t'(expected), $sformatf("%s reads %0d, expected %0d", name, value,
                                                  expected));
  endtask

  // The leading lane sends no valid lane number in its first marker, so it
  // locks a period after the others. The others' tags then open an attempt
  // that ends in one skew error, and the leading lane's next marker aligns.
  task test_late_leader();
    int lead;
    int last;
    pick_two(lead, last);
    spread_lanes(lead, last, rng.range(LANE_GUARD + 8, SKEW_WORDS - 1), LANE_GUARD + 8,
                 SKEW_WORDS - 1, none, 0, 1'b0);
    model_add("label", logical_of(lead), LANES + rng.range(0, 200), marker_pair(1));
    start(settings);
    align_and_pairs(30);
    final_checks();
    require(model_get("skew_errors") == 1 && model_get("alignments") == 1, $sformatf(
            "model has %0d skew errors and %0d alignments", model_get("skew_errors"),
            model_get("alignments")));
    require_counter(CNT_SKEW_ERR, 1, "CNT_SKEW_ERR");
    require_counter(CNT_ALIGN_LOSS, 0, "CNT_ALIGN_LOSS");
    require_stream(0, 4);
    pass(30);
  endtask

  // Restarts land a few clocks after the last lane's marker check of an
  // attempt, while the block can still have every tag on its way. None of
  // those tags may be used after the restart.
  task test_stale_tags();
    int leads[3];
    int words[LANES];
    if (seed % 2) leads = '{1, 4, 9};
    else leads = '{2, 6, 14};
    for (int p = 0; p < LANES; p++) words[p] = rng.range(0, 5);
    place_lanes(words, 1'b0);
    start(settings);
    foreach (leads[i]) begin
      int first_check;
      int last_check;
      fr_fec_tb_apb_item item;
      wait_locked(first_check, last_check);
      if (failures > 0) break;
      item = post_at(last_check + leads[i], CTRL, (ctrl_shadow & ~CTRL_DP_RESET) | CTRL_RESTART);
      finish(item);
      require(model_get("aligned_edge") == last_check && model_get("aligned") == 0, $sformatf(
              "RESTART at edge %0d: model aligned at %0d, last marker checked at %0d",
              item.edge_landed, model_get("aligned_edge"), last_check));
    end
    align_and_pairs(20);
    final_checks();
    require(model_get("skew_errors") == 0 && model_get("align_losses") == 0, $sformatf(
            "model has %0d skew errors and %0d alignment losses", model_get("skew_errors"),
            model_get("align_losses")));
    require_counter(CNT_SKEW_ERR, 0, "CNT_SKEW_ERR");
    require_counter(CNT_ALIGN_LOSS, 0, "CNT_ALIGN_LOSS");
    pass(20);
  endtask

  // The last lane is a marker period less or more the given clocks behind
  // the first, so its tag meets the first lane's tag of the next marker,
  // which carries another count. Every attempt fails and none aligns.
  task test_skew_near_marker();
    int lead;
    int last;
    int distance;
    distance = LANE_GUARD + 12;
    pick_two(lead, last);
    spread_lanes(lead, last, period_words() + (seed % 2 ? -distance : distance), 0, 5, none, 0,
                 1'b0);
    start(settings);
    run_for(7 * period_words());
    check_status();
    final_checks();
    require(model_get("skew_errors") >= 4, $sformatf("%0d skew errors", model_get("skew_errors")));
    require(model_get("alignments") == 0 && board.pairs == 0, "aligned across a marker period");
    pass(0);
  endtask

  // The last lane exactly SKEW_WORDS behind the first. The other lanes stall
  // together and the last lane then stalls as long, so no lane ever falls
  // more than SKEW_WORDS behind another.
  task test_fifo_bound();
    int lead;
    int last;
    pick_two(lead, last);
    spread_lanes(lead, last, SKEW_WORDS, 1, SKEW_WORDS - 1, none, 0, 1'b1);
    start(settings);
    align_and_pairs(4);
    require(model_get("skew", last) == SKEW_WORDS, $sformatf("model gives the last lane a skew of %0d",
                                                             model_get("skew", last)));
    check_status();
    repeat (6) begin
      int stall;
      int relative;
      stall    = rng.range(1, 20);
      relative = edge_count + 2 - model_get("start_edge");
      for (int p = 0; p < LANES; p++) if (p != last) model_add("stall", p, relative, stall);
      cycles(stall + rng.range(4, 40));
      relative = edge_count + 2 - model_get("start_edge");
      model_add("stall", last, relative, stall);
      cycles(stall + rng.range(4, 40));
    end
    wait_pairs(board.pairs + 20, 2000);
    final_checks();
    require(model_get("align_losses") == 0 && model_get("alignments") == 1,
            "alignment lost with every lane within SKEW_WORDS");
    require_counter(CNT_ALIGN_LOSS, 0, "CNT_ALIGN_LOSS");
    pass(30);
  endtask

  // The last lane, SKEW_WORDS behind, drops one word at a time until the
  // first lane's FIFO overflows. The last gaps are placed where no marker is
  // near, because the end of alignment may act anywhere in its guard, and
  // STATUS is read a guard after each of them, so that an overflow one gap
  // early or late is seen.
  task test_fifo_overflow();
    int lead;
    int last;
    int gaps;
    int relative;
    data_t value;
    pick_two(lead, last);
    spread_lanes(lead, last, SKEW_WORDS, 1, SKEW_WORDS - 1, none, 0, 1'b1);
    start(settings);
    align_and_pairs(4);
    gaps = 0;
    while (model_get("align_losses") == 0 && gaps < 64 && failures == 0) begin
      bit near;
      bit clear;
      int held;
      held = 0;
      for (int p = 0; p < LANES; p++) if (model_get("held", p) > held) held = model_get("held", p);
      near  = held >= FIFO_DEPTH - 8;
      clear = !near || fec_model_quiet(model, LANE_GUARD + 8) != 0;
      for (int p = 0; p < LANES; p++)
      if (near && edge_count - model_get("marked_edge", p) <= LANE_GUARD + 4) clear = 1'b0;
      if (!clear) begin
        @(cycle_done);
        continue;
      end
      relative = edge_count + 2 - model_get("start_edge");
      model_add("stall", last, relative, 1);
      gaps++;
      if (near) begin
        cycles(LANE_GUARD + 4);
        read(STATUS, value);
      end else begin
        cycles(6);
      end
    end
    note($sformatf("FIFO overflow after %0d gaps on the last lane", gaps));
    require(model_get("align_losses") == 1, $sformatf("%0d alignment losses after %0d gaps",
                                                      model_get("align_losses"), gaps));

    // The other lanes stall as long, which brings the skew back to SKEW_WORDS
    cycles(2 * LANE_GUARD);
    relative = edge_count + 2 - model_get("start_edge");
    for (int p = 0; p < LANES; p++) if (p != last) model_add("stall", p, relative, gaps);
    while (model_get("alignments") < 2) begin
      @(cycle_done);
      if (edge_count > 40 * period_words() + 2000) break;
    end
    require(model_get("alignments") >= 2, "no second alignment after the overflow");
    wait_pairs(board.pairs + 20, 2000);
    final_checks();
    require(model_get("align_losses") == 1, $sformatf("%0d alignment losses",
                                                      model_get("align_losses")));
    require_counter(CNT_ALIGN_LOSS, 1, "CNT_ALIGN_LOSS");
    pass(24);
  endtask

  // RESTART lands at several clocks of an open attempt, counted from its
  // first tag. The first lane leads the others, which are bunched at the end
  // of the window, so no marker falls in the guard after a restart. A restart
  // that leaves the first lane's marker behind it makes that lane lock a
  // period after the others, and its next attempt then ends in a skew error
  // unless the next restart drops it.
  task test_attempt_restart();
    int clocks[4];
    int avoid[$];
    int lead;
    int last;
    if (seed % 2) clocks = '{0, 12, 40, 75};
    else clocks = '{3, 25, 58, 82};
    foreach (clocks[i]) avoid.push_back(clocks[i] + 1);
    pick_two(lead, last);
    spread_lanes(lead, last, SKEW_WORDS - 1, SKEW_WORDS - 4, SKEW_WORDS - 1, avoid, 8, 1'b1);
    start(settings);
    foreach (clocks[i]) begin
      int first_check;
      int last_check;
      int drops_before;
      fr_fec_tb_apb_item item;
      wait_locked(first_check, last_check);
      if (failures > 0) break;
      drops_before = model_get("attempt_drops");
      item = post_at(first_check + clocks[i], CTRL, (ctrl_shadow & ~CTRL_DP_RESET) | CTRL_RESTART);
      finish(item);
      if (clocks[i] > 0) begin
        require(model_get("attempt_drops") == drops_before + 1 &&
                    model_get("drop_clock") == clocks[i], $sformatf(
                "RESTART at clock %0d: model dropped %0d attempts, at clock %0d", clocks[i],
                model_get("attempt_drops") - drops_before, model_get("drop_clock")));
      end
    end
    align_and_pairs(20);
    final_checks();
    require(model_get("alignments") == 1 && model_get("align_losses") == 0, $sformatf(
            "model has %0d alignments and %0d alignment losses", model_get("alignments"),
            model_get("align_losses")));
    note($sformatf("%0d skew errors after %0d restarts", model_get("skew_errors"), $size(clocks)));
    require_counter(CNT_SKEW_ERR, model_get("skew_errors"), "CNT_SKEW_ERR");
    require_counter(CNT_ALIGN_LOSS, 0, "CNT_ALIGN_LOSS");
    pass(20);
  endtask

  // With LOSS at 1 the last lane's marker of the first attempt is bad, so it
  // leaves lock at the given clock of that attempt. It locks again three
  // markers later and the attempt after that aligns.
  task test_attempt_unlock();
    fr_fec_tb_settings_t s;
    int lead;
    int last;
    int clock;
    s      = settings;
    s.loss = 1;
    clock  = seed % 2 ? LANE_GUARD + 6 : SKEW_WORDS - TAG_LIMIT - 2;
    pick_two(lead, last);
    spread_lanes(lead, last, clock, 0, clock - LANE_GUARD - 6, none, 0, 1'b1);
    model_add("marker_bits", marker_pair(3), logical_of(last), s.tolerance + 1 + rng.range(0, 8));
    start(s);
    align_and_pairs(20);
    final_checks();
    require(model_get("attempt_drops") == 1 && model_get("drop_clock") == clock, $sformatf(
            "model dropped %0d attempts, the last at clock %0d", model_get("attempt_drops"),
            model_get("drop_clock")));
    require(model_get("skew_errors") == 0 && model_get("alignments") == 1, $sformatf(
            "model has %0d skew errors and %0d alignments", model_get("skew_errors"),
            model_get("alignments")));
    require_counter(CNT_SKEW_ERR, 0, "CNT_SKEW_ERR");
    require_counter(CNT_LOCK_LOSS + addr_t'(4 * last), 1, "CNT_LOCK_LOSS of the last lane");
    require_stream(0, 7);
    pass(20);
  endtask

  // STATUS read every other edge around an alignment. A tag comes at most
  // 30 clocks after the word that completes its marker window, so ALIGNED
  // reads 0 up to the last lane's check and 1 from 31 edges after it.
  task check_alignment_time(string what);
    fr_fec_tb_apb_item items[$];
    int first_check;
    int last_check;
    int aligned_edge;
    int first_seen;
    wait_locked(first_check, last_check);
    if (failures > 0) return;
    for (int e = first_check - 4; e <= last_check + TAG_LIMIT + 8; e += 2)
    items.push_back(post(1'b0, STATUS, '0, 4'hF, e));
    foreach (items[i]) finish(items[i]);
    aligned_edge = model_get("aligned_edge");
    require(model_get("aligned") == 1 && aligned_edge == last_check, $sformatf(
            "%s: model aligned at edge %0d, last lane checked at %0d", what, aligned_edge,
            last_check));
    first_seen = -1;
    foreach (items[i]) begin
      bit aligned;
      aligned = items[i].rdata[0];
      if (aligned && first_seen < 0) first_seen = items[i].edge_landed;
      if (items[i].edge_landed <= aligned_edge && aligned)
        fail($sformatf("%s: STATUS.ALIGNED read 1 at edge %0d, the last marker checked at %0d",
                       what, items[i].edge_landed, aligned_edge));
      if (items[i].edge_landed > aligned_edge + TAG_LIMIT && !aligned)
        fail($sformatf("%s: STATUS.ALIGNED read 0 at edge %0d, the last marker checked at %0d",
                       what, items[i].edge_landed, aligned_edge));
      checks++;
    end
    note($sformatf("%s: ALIGNED first read 1 at %0d edges after the last marker check", what,
                   first_seen - aligned_edge));
  endtask

  // After a search command every lane shows search within the tag limit.
  // The restart lands after every lane's marker of one round and well before
  // the next, so that every lane finds the same marker in search and the
  // next attempt aligns.
  task check_search_time();
    fr_fec_tb_apb_item lanes_read[LANES];
    fr_fec_tb_apb_item status_read;
    fr_fec_tb_apb_item item;
    int restart_edge;
    int waited;
    waited = 0;
    forever begin
      int first_check;
      int last_check;
      first_check = 1 << 30;
      last_check  = 0;
      for (int p = 0; p < LANES; p++) begin
        int check;
        check = model_get("next_check", p);
        if (check < first_check) first_check = check;
        if (check > last_check) last_check = check;
      end
      if (first_check > edge_count + TAG_LIMIT + 2 * LANES + 16 &&
          last_check - first_check <= SKEW_WORDS)
        break;
      @(cycle_done);
      if (++waited > 2 * period_words()) begin
        fail("no clock between two rounds of markers for RESTART");
        return;
      end
    end
    restart_edge = edge_count + 4;
    item = post_at(restart_edge, CTRL, (ctrl_shadow & ~CTRL_DP_RESET) | CTRL_RESTART);
    for (int p = 0; p < LANES; p++)
    lanes_read[p] = post(1'b0, LANE_STATUS + addr_t'(4 * p), '0, 4'hF,
                         restart_edge + TAG_LIMIT + 1 + 2 * p);
    status_read = post(1'b0, STATUS, '0, 4'hF, restart_edge + TAG_LIMIT + 1 + 2 * LANES);
    finish(status_read);
    for (int p = 0; p < LANES; p++) begin
      require(lanes_read[p].rdata[1:0] == 2'd0, $sformatf(
              "LANE_STATUS[%0d] shows state %0d %0d edges after RESTART", p,
              lanes_read[p].rdata[1:0], lanes_read[p].edge_landed - restart_edge));
    end
    require(status_read.rdata[0] == 1'b0, "STATUS.ALIGNED still 1 after RESTART");
  endtask

  task test_lock_latency();
    int words[LANES];
    for (int p = 0; p < LANES; p++) words[p] = rng.range(0, SKEW_WORDS - 1);
    place_lanes(words, 1'b0);
    start(settings);
    check_alignment_time("first alignment");
    wait_pairs(board.pairs + 4, 1000);
    check_search_time();
    check_alignment_time("after RESTART");
    wait_pairs(board.pairs + 10, 1000);
    final_checks();
    pass(14);
  endtask

  // ==========================================================================
  // Lane event count edges
  // ==========================================================================
  // Edge at which physical lane p accepts the word that completes the window
  // of the marker of the given instance, with the lanes at full rate and the
  // lane's stream moved by the slips sent before the previous marker
  function int window_edge(int p, int marker_index, int slipped_bits);
    longint position;
    position = longint'(skew_bits[p]) + longint'(marker_pair(marker_index)) * LANE_PAIR_BITS +
               longint'(slipped_bits);
    return model_get("start_edge") + int'(position / longint'(LANE_BITS)) + 1;
  endfunction

  // Lane events whose counts a snapshot that lands at the given edge holds
  function int counts_in(int window_edges[$], int snapshot_edge);
    int count;
    count = 0;
    foreach (window_edges[i]) if (window_edges[i] + LANE_COUNT_LATENCY < snapshot_edge) count++;
    return count;
  endfunction

  // A snapshot lands the given edges after the window edge of a marker of
  // lane p, and every counter is read back. The lane's own two counters are
  // also checked against the events that the stimulus has sent.
  task snapshot_after(string what, int p, int window, int lead, int mismatches[$],
                      int losses[$]);
    fr_fec_tb_apb_item snapshot;
    fr_fec_tb_apb_item mismatch_read;
    fr_fec_tb_apb_item loss_read;
    addr_t             list         [$];
    int                expected_mismatches;
    int                expected_losses;
    while (edge_count < window - 16) @(cycle_done);
    require(model_get("next_check", p) == window, $sformatf(
            "%s: the model checks lane %0d at edge %0d, the stimulus completes the window at %0d",
            what, p, model_get("next_check", p), window));
    snapshot      = post_at(window + lead, CNT_CTRL, CNT_CTRL_SNAPSHOT);
    mismatch_read = post(1'b0, CNT_MISMATCH + addr_t'(4 * p), '0);
    loss_read     = post(1'b0, CNT_LOCK_LOSS + addr_t'(4 * p), '0);
    counter_addresses(list);
    foreach (list[i]) queue_read(list[i]);
    finish(snapshot);
    finish_queued();
    expected_mismatches = counts_in(mismatches, snapshot.edge_landed);
    expected_losses     = counts_in(losses, snapshot.edge_landed);
    require(mismatch_read.rdata == data_t'(expected_mismatches), $sformatf(
            "%s, snapshot at A + %0d: CNT_MISMATCH[%0d] reads %0d, expected %0d", what,
            snapshot.edge_landed - window, p, mismatch_read.rdata, expected_mismatches));
    require(loss_read.rdata == data_t'(expected_losses), $sformatf(
            "%s, snapshot at A + %0d: CNT_LOCK_LOSS[%0d] reads %0d, expected %0d", what,
            snapshot.edge_landed - window, p, loss_read.rdata, expected_losses));
    note($sformatf("%s on lane %0d, window at edge %0d, snapshot at A + %0d: mismatches %0d, lock losses %0d",
                   what, p, window, snapshot.edge_landed - window, mismatch_read.rdata,
                   loss_read.rdata));
  endtask

  // Three bad markers, three lock losses after LOSS bad markers and three
  // slips on the lagging lane, each kind with a snapshot one edge before, at
  // and one edge after the edge at which its count lands. The lane's markers
  // sit at bit offsets that a slip of two bits keeps inside their word.
  task test_count_edge();
    fr_fec_tb_settings_t s;
    int lane;
    int logical;
    int lag_words;
    int lane_units;
    int slipped;
    int leads[$];
    int mismatches[$];
    int losses[$];
    s         = settings;
    s.confirm = 1;
    s.loss    = 2;
    s.run     = 0;
    lag_words = 50 + rng.range(0, 40);
    lane      = lagging_lanes(lag_words, 50, LANE_GUARD + 2);
    set_skew(lane, lag_words, 32 * rng.range(0, 7) + rng.range(6, 27));
    logical    = logical_of(lane);
    lane_units = LANE_PAIR_BITS / UNIT_BITS;

    // Bad markers 3, 5 and 7, pairs of bad markers from 9, 14 and 19, and
    // slips shown by markers 24, 28 and 32
    for (int k = 0; k < 3; k++) begin
      model_add("marker_bits", marker_pair(3 + 2 * k), logical, s.tolerance + 1 + rng.range(0, 8));
      model_add("marker_bits", marker_pair(9 + 5 * k), logical, s.tolerance + 1 + rng.range(0, 8));
      model_add("marker_bits", marker_pair(10 + 5 * k), logical, s.tolerance + 1 + rng.range(0, 8));
      model_add("slip", lane, marker_pair(24 + 4 * k) - 1, rng.range(1, lane_units - 1),
                (k % 2) != 0 ? 2 : -2);
    end
    start(s);
    leads = '{LANE_COUNT_LATENCY - 1, LANE_COUNT_LATENCY, LANE_COUNT_LATENCY + 1};

    rng.shuffle(leads);
    for (int k = 0; k < 3; k++) begin
      int window;
      window = window_edge(lane, 3 + 2 * k, 0);
      mismatches.push_back(window);
      snapshot_after("bad marker", lane, window, leads[k], mismatches, losses);
    end

    rng.shuffle(leads);
    for (int k = 0; k < 3; k++) begin
      int window;
      mismatches.push_back(window_edge(lane, 9 + 5 * k, 0));
      window = window_edge(lane, 10 + 5 * k, 0);
      mismatches.push_back(window);
      losses.push_back(window);
      snapshot_after("lock loss", lane, window, leads[k], mismatches, losses);
    end

    // The check stands where the marker was expected, in the same word as
    // the slipped marker
    rng.shuffle(leads);
    slipped = 0;
    for (int k = 0; k < 3; k++) begin
      int window;
      window = window_edge(lane, 24 + 4 * k, slipped);
      mismatches.push_back(window);
      losses.push_back(window);
      snapshot_after("slip", lane, window, leads[k], mismatches, losses);
      slipped += (k % 2) != 0 ? 2 : -2;
    end

    wait_aligned(4 * period_words());
    wait_pairs(board.pairs + 8, 1000);
    final_checks();
    require(model_get("align_losses") == 6 && model_get("alignments") == 7, $sformatf(
            "model has %0d alignment losses and %0d alignments", model_get("align_losses"),
            model_get("alignments")));
    pass(40);
  endtask

  // ==========================================================================
  // Skew near 16 marker periods
  // ==========================================================================
  // The last lane is 16 marker periods and some clocks behind the first, or
  // as many clocks short of that, so its markers carry the counts of the
  // others'. Alignment is declared on markers 16 instances apart, every pair
  // is uncorrectable and the run ends the alignment. With the run check off
  // the alignment stands. The clocks keep the lane map's completion and the
  // end of the run clear of the guards around them.
  task test_skew_16_periods();
    fr_fec_tb_settings_t s;
    int lead;
    int last;
    int clocks;
    int middle_max;
    int bits;
    int order[$];
    int losses;
    int unflagged;
    s          = settings;
    s.run      = 3;
    clocks     = rng.range(LANE_GUARD + 8, 60);
    if (seed % 2 == 0) clocks = -clocks;
    middle_max = clocks > 0 ? clocks - LANE_GUARD - 8 : 60 + clocks;
    for (int l = 0; l < LANES; l++) order.push_back(l);
    rng.shuffle(order);
    foreach (order[p]) begin
      model_set("perm", p, order[p]);
      physical[order[p]] = p;
    end
    pick_two(lead, last);
    bits = rng.range(0, LANE_BITS - 1);
    for (int p = 0; p < LANES; p++) begin
      if (p == lead) set_skew(p, 0, bits);
      else if (p == last) set_skew(p, clocks, bits + 16 * s.am_period * LANE_PAIR_BITS);
      else set_skew(p, rng.range(0, middle_max), bits);
    end
    start(s);

    // The run ends the alignment
    while (model_get("align_losses") == 0) begin
      @(cycle_done);
      if (edge_count > 24 * period_words() + 2000 || failures > 0) break;
    end
    require(model_get("alignments") >= 1 && model_get("align_losses") >= 1, $sformatf(
            "model has %0d alignments and %0d alignment losses", model_get("alignments"),
            model_get("align_losses")));
    require(model_get("aligned_pair", lead) - model_get("aligned_pair", last) == 16 * s.am_period,
            $sformatf("aligned on pairs %0d and %0d", model_get("aligned_pair", lead),
                      model_get("aligned_pair", last)));
    if (clocks > 0) require(model_get("skew", last) == clocks, $sformatf(
                            "model gives the last lane a skew of %0d", model_get("skew", last)));
    else require(model_get("skew", lead) == -clocks, $sformatf(
                 "model gives the first lane a skew of %0d", model_get("skew", lead)));
    check_status();
    check_counters();

    // With the run check off the alignment stands
    s.run = 0;
    settings = s;
    write(ALIGN, 0);
    quiet_restart();
    wait_aligned(6 * period_words());
    losses = model_get("align_losses");
    wait_pairs(board.pairs + 24, 24 * 2 * PAIR_WORDS * 2 + 600);
    check_status();
    final_checks();
    require(model_get("aligned") == 1 && model_get("align_losses") == losses,
            "alignment ended with the run check off");
    unflagged = 0;
    foreach (board.flags_list[i]) if (board.flags_list[i] != 2'b11) unflagged++;
    require(unflagged == 0, $sformatf("%0d of %0d pairs not flagged uncorrectable in both codewords",
                                      unflagged, board.flags_list.size()));
    pass(27);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task run();
    case (test_name)
      "fec_smoke":             test_smoke();
      "fec_random_errors":     test_random_errors();
      "fec_many_errors":       test_many_errors();
      "fec_burst":             test_burst();
      "fec_syndrome_degree":   test_syndrome_degree();
      "fec_mode_switch":       test_mode_switch();
      "fec_registers":         test_registers();
      "fec_counters":          test_counters();
      "fec_saturation":        test_saturation();
      "fec_count_timing":      test_count_timing();
      "fec_settings":          test_settings();
      "fec_rst_n":             test_rst_n();
      "fec_dp_reset":          test_dp_reset();
      "fec_restart":           test_restart();
      "fec_align_loss_words":  test_align_loss_words();
      "fec_skew_random":       test_skew_random();
      "fec_skew_max":          skew_limit(SKEW_WORDS, 1);
      "fec_skew_over":         skew_limit(SKEW_WORDS + 1, 0);
      "fec_skew_period":       test_skew_period();
      "fec_gaps_long":         test_gaps(5000, 24000);
      "fec_gaps_dense":        test_gaps(-1, 4000);
      "fec_latency":           test_latency();
      "fec_marker_offsets":    test_marker_offsets();
      "fec_sync_in_data":      test_sync_in_data();
      "fec_marker_errors":     test_marker_errors();
      "fec_bit_slip":          test_bit_slip();
      "fec_lane_unlock":       test_lane_unlock();
      "fec_uncorrectable_run": test_uncorrectable_run();
      "fec_lane_map":          test_lane_map();
      "fec_overflow":          test_overflow();
      "fec_late_leader":       test_late_leader();
      "fec_stale_tags":        test_stale_tags();
      "fec_skew_near_marker":  test_skew_near_marker();
      "fec_fifo_bound":        test_fifo_bound();
      "fec_fifo_overflow":     test_fifo_overflow();
      "fec_attempt_restart":   test_attempt_restart();
      "fec_attempt_unlock":    test_attempt_unlock();
      "fec_lock_latency":      test_lock_latency();
      "fec_count_edge":        test_count_edge();
      "fec_skew_16_periods":   test_skew_16_periods();
      default: begin
        fail($sformatf("unknown test %s", test_name));
        pass(0);
      end
    endcase
  endtask
endclass
