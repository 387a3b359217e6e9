// ============================================================================
// fr_tb_adapt_tests.svh
// Adaptation and eye histogram tests of fr_tb
// ============================================================================

// verilog_format: off
localparam int ADAPT_CURSOR       = 2;
localparam int ADAPT_WORDS_COARSE = 3000;
localparam int ADAPT_WORDS_FINE   = 3000;
localparam int ADAPT_HOLD_CLOCKS  = 20000;
localparam int TAP_TOLERANCE      = 3;
localparam int H1_TOLERANCE       = 5;
localparam int AGC_TOLERANCE      = 5;
localparam int LEVEL_TOLERANCE    = 4;
localparam int UNITY_AGC          = 128;
localparam int POST_CURSOR_H1     = 77;
localparam real DRIFT_BOUND       = 1.0 / 64.0;
// verilog_format: on

// The active set as the LIVE_ registers show it, with the edges of the reads
typedef struct {
  int tap   [FFE_TAPS];
  int h1;
  int a;
  int thresh[THRESHOLDS];
  int level [LEVELS];
  int agc;
  data_t words[7];
  int first_edge;
  int last_edge;
} live_set_t;

class fr_tb_adapt_tests extends fr_tb_mode_tests;

  // verilog_format: off
  int    frozen_tap;
  int    frozen_value;
  int    group_z     [GROUPS];
  // verilog_format: on

  function new(string test_name, int unsigned seed, string cases_dir);
    super.new(test_name, seed, cases_dir);
    frozen_tap   = -1;
    frozen_value = 0;
  endfunction

  // ==========================================================================
  // Registers of the adaptation
  // ==========================================================================
  function data_t adapt_steps(int tap, int h1, int a, int level, int agc);
    return data_t'({12'h0, 4'(agc), 4'(level), 4'(a), 4'(h1), 4'(tap)});
  endfunction

  function data_t level_word(int e0, int e1, int e2, int e3);
    return {8'(e3), 8'(e2), 8'(e1), 8'(e0)};
  endfunction

  function data_t tap_enables(int cursor, bit with_post);
    data_t enables;
    enables = 32'hFF;
    enables[cursor] = 1'b0;
    if (!with_post && cursor < FFE_TAPS - 1) enables[cursor+1] = 1'b0;
    return enables;
  endfunction

  // Every LIVE_ register, read back to back. Where a tap is expected to stay
  // frozen, every read holds it to its value.
  task read_live_set(output live_set_t live);
    addr_t         addrs[7];
    fr_tb_apb_item items[7];
    addrs = '{FR_LIVE_TAP_LO, FR_LIVE_TAP_HI, FR_LIVE_DFE, FR_LIVE_MLSE, FR_LIVE_THRESH,
              FR_LIVE_LEVEL, FR_LIVE_AGC};
    foreach (addrs[i]) items[i] = post(1'b0, addrs[i], '0, '0, 0, i == 0 ? -1 : 0);
    finish(items[6]);
    foreach (items[i]) live.words[i] = items[i].rdata;
    decode_live(live);
    live.first_edge = items[0].edge_landed;
    live.last_edge  = items[6].edge_landed;
    require(live.words[2][31:8] == 0 && live.words[3][31:8] == 0 && live.words[4][31:24] == 0 &&
                live.words[6][31:8] == 0, $sformatf(
            "edge %0d: reserved LIVE_ bits set", live.last_edge));
    if (frozen_tap >= 0) begin
      require(live.tap[frozen_tap] == frozen_value, $sformatf(
              "edge %0d: tap %0d is %0d, frozen at %0d while the loop is closed",
              items[frozen_tap/4].edge_landed,
              frozen_tap,
              live.tap[frozen_tap],
              frozen_value
              ));
    end
  endtask

  function void decode_live(inout live_set_t live);
    for (int k = 0; k < FFE_TAPS; k++) live.tap[k] = byte_of(live.words[k/4], k % 4);
    live.h1 = byte_of(live.words[2], 0);
    live.a  = byte_of(live.words[3], 0);
    for (int j = 0; j < THRESHOLDS; j++) live.thresh[j] = byte_of(live.words[4], j);
    for (int j = 0; j < LEVELS; j++) live.level[j] = byte_of(live.words[5], j);
    live.agc = int'(live.words[6][7:0]);
  endfunction

  function bit same_live(live_set_t first, live_set_t second);
    foreach (first.words[i]) if (first.words[i] != second.words[i]) return 1'b0;
    return 1'b1;
  endfunction

  function string live_text(live_set_t live);
    return $sformatf(
        "taps %0d %0d %0d %0d %0d %0d %0d %0d, h1 %0d, a %0d, AGC %0d, levels %0d %0d %0d %0d, thresholds %0d %0d %0d",
        live.tap[0], live.tap[1], live.tap[2], live.tap[3], live.tap[4], live.tap[5], live.tap[6],
        live.tap[7], live.h1, live.a, live.agc, live.level[0], live.level[1], live.level[2],
        live.level[3], live.thresh[0], live.thresh[1], live.thresh[2]);
  endfunction

  // The threshold rule of the level estimates, on a set read while frozen
  function void check_threshold_rule(live_set_t live, bit nrz);
    int expected[THRESHOLDS];
    expected[0] = (live.level[0] + live.level[1]) >>> 1;
    expected[1] = nrz ? (live.level[0] + live.level[3]) >>> 1 : (live.level[1] + live.level[2]) >>> 1;
    expected[2] = (live.level[2] + live.level[3]) >>> 1;
    foreach (expected[j]) begin
      require(live.thresh[j] == expected[j], $sformatf(
              "threshold %0d is %0d, the level estimates give %0d (%s)",
              j,
              live.thresh[j],
              expected[j],
              live_text(
                  live
              )));
    end
  endfunction

  function void require_near(string what, int value, int target, int tolerance);
    require(value >= target - tolerance && value <= target + tolerance, $sformatf(
            "edge %0d: %s converged to %0d, expected %0d within %0d", edge_count, what, value, target,
            tolerance));
  endfunction

  // Random reads of LIVE_ and STATUS while the adaptation runs
  task run_reading(int clocks);
    live_set_t live;
    int        stop;
    stop = edge_count + clocks;
    while (edge_count < stop) begin
      if (rng.chance(10)) read_live_set(live);
      else begin
        fr_tb_apb_item item;
        item = post(1'b0, rng.chance(50) ? FR_STATUS : FR_LIVE_TAP_LO + addr_t'(4 * rng.range(
                    0, 6)), '0, '0, 0, rng.range(0, 40));
        finish(item);
      end
    end
  endtask

  // ==========================================================================
  // Convergence with the loop closed
  // ==========================================================================
  // The channel is a single main tap (or 1 + 0.6D for the MLSE) with a little
  // noise, so the converged set is known without the model: every adapted
  // tap 0, the AGC at unity, h1 and a at the post-cursor, the levels at their
  // nominal values. The start is mistuned in every value but tap p-1, which is
  // enabled and held at 0 by the closed loop. A frozen nonzero p-1 would move
  // the lock point and with it the post-cursor that h1 converges to. Tap p+1
  // is left to h1 and a.
  function fr_tb_config mistuned_config(bit nrz, bit mlse);
    fr_tb_config config_set;
    config_set        = new();
    config_set.order  = afe_order;
    config_set.nrz    = nrz;
    config_set.mlse   = mlse;
    config_set.cursor = ADAPT_CURSOR;
    config_set.tap    = '{-3, 0, 64, 0, 3, -2, 2, -1};
    config_set.shift  = 6;
    config_set.agc    = rng.chance(50) ? rng.range(140, 146) : rng.range(112, 116);
    config_set.h1     = mlse ? rng.range(58, 64) : rng.range(8, 12);
    config_set.mlse_a = mlse ? rng.range(45, 55) : 0;
    config_set.thresh = '{-40, 6, 40};
    return config_set;
  endfunction

  function data_t mistuned_levels(bit nrz);
    if (nrz) return level_word(-58, -24, 24, 88);
    return level_word(-61, -31, 17, 85);
  endfunction

  task start_adapt_link(fr_tb_config config_set, data_t levels, bit loop,
                        data_t vote = cdr_fd_reset());
    reset_block(rng.range(2, 6));
    load_config(config_set, 1'b0);
    write(FR_LEVEL, levels, 4'hF, 0);
    apply();
    write(FR_ALIGN, rng.range(0, SYMBOLS - 1), 4'hF, 0);
    set_dp_reset(1'b0);
    cycles(10);
    if (loop) begin
      set_manual_code(32);
      cycles(2);
      set_manual_code(64);
      cycles(10);
      if (vote != cdr_fd_reset()) write(FR_CDR_FD, vote, 4'hF, 0);
      set_loop(1'b1);
    end
  endtask

  task test_adapt_converge(bit nrz, bit mlse);
    fr_tb_config config_set;
    live_set_t   start_set;
    live_set_t   live;
    data_t       enables;
    int          ideal_h1;
    int          lock_edge;
    counts_t     counts;
    config_set = mistuned_config(nrz, mlse);

    // The clock recovery runs at its reset values. The channel has no ppm
    // offset, so any slip is a rotation that the closed eye of the mistuned
    // start set off.
    start_adapt_link(config_set, mistuned_levels(nrz), 1'b1);
    cycles(1500);
    lock_edge = edge_count;
    read_live_set(start_set);
    frozen_tap   = ADAPT_CURSOR - 1;
    frozen_value = start_set.tap[frozen_tap];

    // Coarse steps, then fine
    enables = tap_enables(ADAPT_CURSOR, 1'b0) | ADAPT_H1_EN | (mlse ? ADAPT_A_EN : 0) |
        ADAPT_LEVEL_EN | ADAPT_AGC_EN;
    write(FR_ADAPT_STEP, adapt_steps(1, 1, 1, 1, 1), 4'hF, 0);
    write(FR_ADAPT_CTRL, enables, 4'hF, 0);
    run_reading(ADAPT_WORDS_COARSE);
    write(FR_ADAPT_STEP, adapt_steps(3, 3, 3, 3, 4), 4'hF, 0);
    run_reading(ADAPT_WORDS_FINE);

    // Slips since reset, before the clean-link check clears the counters
    check_snapshot(counts);
    $display("tb: slips during convergence: %0d forward, %0d backward", counts.slip_forward,
             counts.slip_backward);
    require(counts.slip_forward == 0 && counts.slip_backward == 0, $sformatf(
            "%0d forward and %0d backward slips with no ppm offset", counts.slip_forward,
            counts.slip_backward));
    check_clean_link(nrz, 400);

    // Frozen, then held to the known answer
    write(FR_ADAPT_CTRL, 0, 4'hF, 0);
    read_live_set(live);
    $display("tb: start %s", live_text(start_set));
    $display("tb: converged %s", live_text(live));
    ideal_h1 = mlse ? POST_CURSOR_H1 : 0;
    for (int k = 0; k < FFE_TAPS; k++) begin
      if (k == ADAPT_CURSOR || k == ADAPT_CURSOR - 1 || k == ADAPT_CURSOR + 1) begin
        require(live.tap[k] == start_set.tap[k], $sformatf(
                "tap %0d moved from %0d to %0d", k, start_set.tap[k], live.tap[k]));
      end else require_near($sformatf("tap %0d", k), live.tap[k], 0, TAP_TOLERANCE);
    end
    require_near("h1", live.h1, ideal_h1, H1_TOLERANCE);
    if (mlse) require_near("a", live.a, POST_CURSOR_H1, H1_TOLERANCE);
    else require(live.a == start_set.a, "a moved with A_EN off");
    require_near("AGC", live.agc, UNITY_AGC, AGC_TOLERANCE);
    for (int j = 0; j < LEVELS; j++) begin
      if (nrz && (j == 1 || j == 2)) begin
        require(live.level[j] == start_set.level[j], $sformatf(
                "NRZ moved level estimate %0d from %0d to %0d", j, start_set.level[j], live.level[j]
                ));
      end else begin
        require_near($sformatf("level estimate %0d", j), live.level[j], (2 * j - 3) * LEVEL_UNIT,
                     LEVEL_TOLERANCE);
      end
    end
    check_threshold_rule(live, nrz);
    drain();
    check_accounting(1'b0, lock_edge);
    pass(ADAPT_WORDS_COARSE + ADAPT_WORDS_FINE);
  endtask

  // ==========================================================================
  // Lock with every value adapting
  // ==========================================================================
  // The loop takes over at its reset values from a random phase at a ppm
  // offset, with a mistuned set that adapts from the takeover on. The seed
  // picks the line code and detector. The loop must lock, every value must
  // converge, and from the first CDR_LOCKED on the symbols must run on with
  // the phase held to the true phase of the converged set.
  task test_adapt_lock();
    fr_tb_config config_set;
    live_set_t   start_set;
    live_set_t   live;
    bit          nrz;
    bit          mlse;
    int          first;
    int          last;
    real         largest;
    real         rms;
    data_t       enables;
    nrz        = seed % 4 >= 2;
    mlse       = seed % 2 == 1;
    config_set = mistuned_config(nrz, mlse);
    start_adapt_link(config_set, mistuned_levels(nrz), 1'b1);
    read_live_set(start_set);
    frozen_tap   = ADAPT_CURSOR - 1;
    frozen_value = start_set.tap[frozen_tap];
    enables = tap_enables(ADAPT_CURSOR, 1'b0) | ADAPT_H1_EN | (mlse ? ADAPT_A_EN : 0) |
        ADAPT_LEVEL_EN | ADAPT_AGC_EN;
    write(FR_ADAPT_STEP, adapt_steps(1, 1, 1, 1, 1), 4'hF, 0);
    write(FR_ADAPT_CTRL, enables, 4'hF, 0);
    track(ADAPT_WORDS_COARSE);
    write(FR_ADAPT_STEP, adapt_steps(3, 3, 3, 3, 4), 4'hF, 0);
    track(ADAPT_WORDS_COARSE + ADAPT_WORDS_FINE);
    write(FR_ADAPT_CTRL, 0, 4'hF, 0);
    read_live_set(live);
    $display("tb: adapted lock %0d ppm, nrz %0d, mlse %0d, start %.3f UI, CDR_LOCKED at clock %0d",
             ppm, nrz, mlse, start_phase, locked_edge > 0 ? locked_edge - takeover_edge : -1);
    $display("tb: start %s", live_text(start_set));
    $display("tb: converged %s", live_text(live));
    require(locked_edge > 0, "CDR_LOCKED never read high");
    for (int k = 0; k < FFE_TAPS; k++) begin
      if (k != ADAPT_CURSOR && k != ADAPT_CURSOR - 1 && k != ADAPT_CURSOR + 1) begin
        require_near($sformatf("tap %0d", k), live.tap[k], 0, TAP_TOLERANCE);
      end
    end
    require_near("h1", live.h1, mlse ? POST_CURSOR_H1 : 0, H1_TOLERANCE);
    if (mlse) require_near("a", live.a, POST_CURSOR_H1, H1_TOLERANCE);
    require_near("AGC", live.agc, UNITY_AGC, AGC_TOLERANCE);
    for (int j = 0; j < LEVELS; j++) begin
      if (!nrz || j == 0 || j == 3) begin
        require_near($sformatf("level estimate %0d", j), live.level[j], (2 * j - 3) * LEVEL_UNIT,
                     LEVEL_TOLERANCE);
      end
    end
    check_threshold_rule(live, nrz);

    // Phase against the true phase of the converged set, from the first word
    // built after the search
    start_phase_record();
    first = edge_count + 2;
    track(edge_count - takeover_edge + LOCK_CLOCKS / 4);
    last = edge_count;
    phase_figures(first, last, largest, rms);
    $display("tb: adapted lock held over %0d clocks: largest error %.4f UI, RMS %.4f UI",
             last - first + 1, largest, rms);
    require(largest <= LOCK_BOUND, $sformatf(
            "phase error %.4f UI after convergence, the target is 1/16 UI", largest));
    require(rms <= RMS_BOUND, $sformatf(
            "RMS phase error %.4f UI after convergence, the target is 1/32 UI", rms));
    drain();
    check_accounting(1'b0, locked_edge);
    pass(LOCK_CLOCKS / 4);
  endtask

  // ==========================================================================
  // NRZ thresholds from an offset start
  // ==========================================================================
  // Only the level estimates adapt, so t1 walks from the offset start to the
  // middle of the two NRZ levels, and t0 and t2 follow the estimates of
  // levels 1 and 2, which NRZ never decides
  task test_adapt_nrz_threshold();
    fr_tb_config config_set;
    live_set_t   start_set;
    live_set_t   live;
    int          offset;
    config_set = clean_config(1'b1, 1'b0, 1'b0);
    offset = rng.chance(50) ? rng.range(20, 30) : -rng.range(20, 30);
    start_adapt_link(config_set, level_word(-72 + offset, -20, 28, 72 + offset), 1'b0);
    cycles(100);
    read_live_set(start_set);
    write(FR_ADAPT_STEP, adapt_steps(6, 6, 6, 2, 6), 4'hF, 0);
    write(FR_ADAPT_CTRL, ADAPT_LEVEL_EN, 4'hF, 0);
    for (int round = 0; round < 6; round++) begin
      run_reading(300);
      write(FR_ADAPT_CTRL, 0, 4'hF, 0);
      read_live_set(live);
      check_threshold_rule(live, 1'b1);
      write(FR_ADAPT_CTRL, ADAPT_LEVEL_EN, 4'hF, 0);
    end
    write(FR_ADAPT_CTRL, 0, 4'hF, 0);
    read_live_set(live);
    $display("tb: NRZ offset %0d, start %s", offset, live_text(start_set));
    $display("tb: converged %s", live_text(live));
    require(live.level[1] == -20 && live.level[2] == 28, "NRZ moved the inner level estimates");
    require_near("t1", live.thresh[1], 0, 2);
    require_near("level estimate 0", live.level[0], -72, LEVEL_TOLERANCE);
    require_near("level estimate 3", live.level[3], 72, LEVEL_TOLERANCE);
    check_clean_link(1'b1, 200);
    drain();
    check_accounting(1'b0);
    pass(1500);
  endtask

  // ==========================================================================
  // Resets and disables at every stage of an update
  // ==========================================================================
  // The first word after a release is captured at R + 3 and its update lands
  // at R + 12. A reset or a disable landing at R + 3 + s hits that update at
  // stage s. A reset loses an update landing at its own edge, a disable still
  // takes it, so with s of 5 to 8 (9 for the reset) the set read afterwards
  // is the set prior the release.
  localparam int FIRST_STAGE = 5;
  localparam int LAST_STAGE = 10;

  task start_stage_link();
    fr_tb_config config_set;
    config_set = mistuned_config(1'b0, 1'b0);
    config_set.tap[ADAPT_CURSOR-1] = 0;
    start_adapt_link(config_set, mistuned_levels(1'b0), 1'b0);
    write(FR_ADAPT_STEP, adapt_steps(0, 0, 0, 0, 0), 4'hF, 0);
    write(FR_ADAPT_CTRL, tap_enables(ADAPT_CURSOR, 1'b1) | ADAPT_H1_EN | ADAPT_LEVEL_EN |
              ADAPT_AGC_EN, 4'hF, 0);
    cycles(200);
  endtask

  // Release, then the datapath reset landing at R + 3 + stage
  task reset_at_stage(int stage, output live_set_t prior, output live_set_t after);
    fr_tb_apb_item release_item;
    fr_tb_apb_item reset_item;
    set_dp_reset(1'b1);
    read_live_set(prior);
    release_item = post_dp_reset(1'b0);
    note_dp_reset(release_item, 1'b0);
    reset_item = post_dp_reset(1'b1, 1'b0, stage);
    note_dp_reset(reset_item, 1'b1);
    require(reset_item.edge_landed == release_item.edge_landed + RELEASE_LATENCY + stage,
            $sformatf("reset landed at edge %0d, %0d after the release", reset_item.edge_landed,
                      reset_item.edge_landed - release_item.edge_landed));
    read_live_set(after);
  endtask

  task test_adapt_dp_reset();
    live_set_t prior;
    live_set_t after;
    live_set_t later;
    start_stage_link();

    // Stages of the first update after a release
    for (int stage = FIRST_STAGE; stage <= LAST_STAGE; stage++) begin
      reset_at_stage(stage, prior, after);
      $display("tb: reset at stage %0d: %s", stage, live_text(after));
      if (stage <= ADAPT_LATENCY) begin
        require(same_live(prior, after), $sformatf(
                "reset at stage %0d of the first update: set moved from %s to %s",
                stage,
                live_text(
                    prior
                ),
                live_text(
                    after
                )));
      end else begin
        require(!same_live(prior, after), $sformatf(
                "reset at stage %0d: the first update, landed prior it, is missing", stage));
      end
    end

    // Under traffic, at random edges, with the set frozen through the reset
    for (int round = 0; round < 12; round++) begin
      set_dp_reset(1'b0, rng.chance(20));
      cycles(rng.range(20, 200));
      set_dp_reset(1'b1, 1'b0, rng.range(0, 3));
      read_live_set(after);
      cycles(rng.range(0, 20));
      read_live_set(later);
      require(same_live(after, later), $sformatf(
              "set moved in datapath reset from %s to %s", live_text(after), live_text(later)));
    end
    set_dp_reset(1'b0);
    run_reading(300);
    drain();
    check_accounting(1'b0);
    pass(400);
  endtask

  // rst_n at every stage of the updates in flight, then back to the reset set
  task test_adapt_rst_n();
    live_set_t     live;
    fr_tb_apb_item release_item;
    start_stage_link();
    for (int round = 0; round < 12; round++) begin
      int stage;
      stage = round < LAST_STAGE - FIRST_STAGE + 1 ? FIRST_STAGE + round : rng.range(0, 40);
      set_dp_reset(1'b1);
      release_item = post_dp_reset(1'b0);
      note_dp_reset(release_item, 1'b0);
      if (round >= LAST_STAGE - FIRST_STAGE + 1) cycles(rng.range(20, 200));
      else cycles(RELEASE_LATENCY + stage - 2);

      // rst_n acts at the second edge after the request
      rst_request = 1'b0;
      cycles(rng.range(1, 4));
      rst_request    = 1'b1;
      dp_reset_state = 1'b1;
      wait_ready();
      read_live_set(live);
      require(live.words[0] == 32'h40 && live.words[1] == 0 && live.words[2] == 0 &&
                  live.words[3] == 0 && live.words[4] == THRESH_RESET &&
                  live.words[5] == LEVEL_RESET && live.words[6] == 32'h80, $sformatf(
              "after rst_n in round %0d: %s", round, live_text(live)));
      read_expect(FR_ADAPT_CTRL, 0);
      read_expect(FR_ADAPT_STEP, 32'h0006_6666);

      // Back to adapting from the mistuned set
      load_config(mistuned_config(1'b0, 1'b0), 1'b0);
      write(FR_LEVEL, mistuned_levels(1'b0), 4'hF, 0);
      apply();
      write(FR_ADAPT_STEP, adapt_steps(0, 0, 0, 0, 0), 4'hF, 0);
      write(FR_ADAPT_CTRL, tap_enables(ADAPT_CURSOR, 1'b1) | ADAPT_H1_EN | ADAPT_LEVEL_EN |
                ADAPT_AGC_EN, 4'hF, 0);
      set_dp_reset(1'b0);
      cycles(rng.range(60, 120));
    end
    run_reading(200);
    drain();
    check_accounting(1'b0);
    pass(400);
  endtask

  // ADAPT_CTRL cleared at every stage of the first update, then cleared and
  // set under traffic. A disabled value stays where the last update left it.
  task test_adapt_disable();
    live_set_t     prior;
    live_set_t     after;
    live_set_t     later;
    fr_tb_apb_item release_item;
    fr_tb_apb_item disable_item;
    data_t         enables;
    enables = tap_enables(ADAPT_CURSOR, 1'b1) | ADAPT_H1_EN | ADAPT_LEVEL_EN | ADAPT_AGC_EN;
    start_stage_link();
    for (int stage = FIRST_STAGE; stage <= LAST_STAGE; stage++) begin
      set_dp_reset(1'b1);
      write(FR_ADAPT_CTRL, enables, 4'hF, 0);
      read_live_set(prior);
      release_item = post_dp_reset(1'b0);
      note_dp_reset(release_item, 1'b0);
      disable_item = post(1'b1, FR_ADAPT_CTRL, 0, 4'hF, 0, stage);
      finish(disable_item);
      require(disable_item.edge_landed == release_item.edge_landed + RELEASE_LATENCY + stage,
              "disable off its edge");
      read_live_set(after);
      cycles(rng.range(10, 30));
      read_live_set(later);
      $display("tb: disable at stage %0d: %s", stage, live_text(after));
      require(same_live(after, later), $sformatf(
              "disabled set moved from %s to %s", live_text(after), live_text(later)));
      if (stage < ADAPT_LATENCY) begin
        require(same_live(prior, after), $sformatf(
                "disable at stage %0d: set moved from %s to %s",
                stage,
                live_text(
                    prior
                ),
                live_text(
                    after
                )));
      end else begin
        require(!same_live(prior, after), $sformatf(
                "disable at stage %0d: the update landing at or prior it is missing", stage));
      end
    end

    // Partial disables under traffic, each field frozen on its own
    write(FR_ADAPT_CTRL, enables, 4'hF, 0);
    cycles(100);
    for (int round = 0; round < 16; round++) begin
      data_t kept;
      kept = enables & data_t'(rng.next32());
      write(FR_ADAPT_CTRL, kept, 4'hF, 0);
      read_live_set(after);
      cycles(rng.range(20, 60));
      read_live_set(later);
      for (int k = 0; k < FFE_TAPS; k++) begin
        if (!kept[k]) require(after.tap[k] == later.tap[k], $sformatf("disabled tap %0d moved", k));
      end
      if ((kept & ADAPT_H1_EN) == 0) require(after.h1 == later.h1, "disabled h1 moved");
      if ((kept & ADAPT_LEVEL_EN) == 0) begin
        require(after.words[4] == later.words[4] && after.words[5] == later.words[5],
                "disabled levels or thresholds moved");
      end
      if ((kept & ADAPT_AGC_EN) == 0) require(after.agc == later.agc, "disabled AGC moved");
      require(after.a == later.a, "a moved with A_EN off");
      write(FR_ADAPT_CTRL, enables, 4'hF, 0);
      cycles(rng.range(0, 40));
    end
    drain();
    check_accounting(1'b0);
    pass(400);
  endtask

  // ==========================================================================
  // APPLY with adapted values
  // ==========================================================================
  // Each update moves a value by at most one LSB at step 0, so a value that
  // an APPLY must leave alone can be told from the far shadow value
  function bit within_updates(int prior, int after, int edges);
    int distance;
    distance = after > prior ? after - prior : prior - after;
    return distance <= edges;
  endfunction

  function int far_value(int value);
    return value >= 0 ? value - 100 : value + 100;
  endfunction

  // LIVE_ reads with no idle clock, the APPLY between them
  task apply_between_reads(output live_set_t prior, output live_set_t after);
    addr_t         addrs[7];
    fr_tb_apb_item items[15];
    addrs = '{FR_LIVE_TAP_LO, FR_LIVE_TAP_HI, FR_LIVE_DFE, FR_LIVE_MLSE, FR_LIVE_THRESH,
              FR_LIVE_LEVEL, FR_LIVE_AGC};
    foreach (addrs[i]) items[i] = post(1'b0, addrs[i], '0, '0, 0, 0);
    items[7] = post(1'b1, FR_CTRL, (dp_reset_state ? CTRL_DP_RESET : 0) | CTRL_APPLY, 4'hF, 0, 0);
    foreach (addrs[i]) items[8+i] = post(1'b0, addrs[i], '0, '0, 0, 0);
    finish(items[14]);
    prior = live_from(items, 0);
    after  = live_from(items, 8);
  endtask

  function live_set_t live_from(fr_tb_apb_item items[15], int first);
    live_set_t live;
    foreach (live.words[i]) live.words[i] = items[first+i].rdata;
    decode_live(live);
    live.first_edge = items[first].edge_landed;
    live.last_edge  = items[first+6].edge_landed;
    return live;
  endfunction

  task test_adapt_apply();
    fr_tb_config config_set;
    live_set_t   prior;
    live_set_t   after;
    data_t       enables;
    int          written_h1;
    int          elapsed;
    config_set = mistuned_config(1'b0, 1'b0);
    config_set.tap[ADAPT_CURSOR-1] = 0;
    start_adapt_link(config_set, mistuned_levels(1'b0), 1'b0);
    write(FR_ADAPT_STEP, adapt_steps(0, 0, 0, 0, 0), 4'hF, 0);
    enables = 32'h0000_00F0 | ADAPT_H1_EN | ADAPT_LEVEL_EN | ADAPT_AGC_EN;
    write(FR_ADAPT_CTRL, enables, 4'hF, 0);
    cycles(300);

    // Adapting fields keep their live values while a trim changes beside them.
    // The LIVE_ reads just prior and after the APPLY are a few edges apart,
    // far fewer than the 100 LSB between a live value and its shadow.
    for (int round = 0; round < 4; round++) begin
      fr_tb_config shadow;
      read_live_set(prior);
      shadow = config_set.copy();
      foreach (shadow.tap[k]) shadow.tap[k] = far_value(prior.tap[k]);
      for (int k = 0; k < 4; k++) shadow.tap[k] = config_set.tap[k] + rng.range(-2, 2);
      shadow.tap[ADAPT_CURSOR] = 64;
      shadow.h1 = far_value(prior.h1);
      shadow.agc = prior.agc > 128 ? prior.agc - 100 : prior.agc + 100;
      foreach (shadow.thresh[j]) shadow.thresh[j] = far_value(prior.thresh[j]);
      shadow.trim_gain[rng.range(0, GROUPS - 1)] = rng.range(124, 132);
      load_config(shadow, 1'b0);
      write(FR_LEVEL, level_word(far_value(prior.level[0]), far_value(prior.level[1]), far_value(
            prior.level[2]), far_value(prior.level[3])), 4'hF, 0);
      apply_between_reads(prior, after);
      for (int k = 0; k < FFE_TAPS; k++) begin
        if (enables[k]) begin
          require(within_updates(prior.tap[k], after.tap[k], after.last_edge - prior.first_edge),
                  $sformatf("adapting tap %0d jumped from %0d to %0d through an APPLY", k,
                            prior.tap[k], after.tap[k]));
        end else begin
          require(after.tap[k] == shadow.tap[k], $sformatf(
                  "disabled tap %0d is %0d after an APPLY of %0d", k, after.tap[k], shadow.tap[k]));
        end
      end
      elapsed = after.last_edge - prior.first_edge;
      require(within_updates(prior.h1, after.h1, elapsed) && within_updates(
              prior.agc, after.agc, elapsed) && within_updates(
              prior.level[0], after.level[0], elapsed) && within_updates(
              prior.level[3], after.level[3], elapsed) && within_updates(
              prior.thresh[1], after.thresh[1], elapsed), $sformatf(
              "adapting values jumped through an APPLY: %s to %s",
              live_text(
                  prior
              ),
              live_text(
                  after
              )));
      config_set = shadow;
      foreach (config_set.tap[k]) if (enables[k]) config_set.tap[k] = after.tap[k];
      config_set.h1 = after.h1;
      config_set.agc = after.agc;
      config_set.thresh = after.thresh;
      cycles(rng.range(20, 80));
    end

    // Frozen h1 through an APPLY that changes only a trim
    write(FR_ADAPT_CTRL, enables & ~ADAPT_H1_EN, 4'hF, 0);
    read_live_set(prior);
    write(FR_TRIM + addr_t'(4 * rng.range(0, GROUPS - 1)), {16'h0, 8'(rng.range(124, 132)), 8'(0)},
          4'hF, 0);
    apply();
    cycles(20);
    read_live_set(after);
    require(after.h1 == prior.h1, $sformatf(
            "frozen h1 moved from %0d to %0d through an APPLY of a trim", prior.h1, after.h1));

    // Written on purpose while disabled
    written_h1 = prior.h1 + (prior.h1 > 0 ? -6 : 6);
    write(FR_DFE, data_t'(8'(written_h1)), 4'hF, 0);
    apply();
    read_live_set(after);
    require(after.h1 == written_h1, $sformatf(
            "h1 written as %0d while disabled reads %0d after APPLY", written_h1, after.h1));

    // Written while adapting, then disabled prior the APPLY
    write(FR_ADAPT_CTRL, enables, 4'hF, 0);
    written_h1 = after.h1 + (after.h1 > 0 ? -5 : 5);
    write(FR_DFE, data_t'(8'(written_h1)), 4'hF, 0);
    cycles(rng.range(30, 60));
    write(FR_ADAPT_CTRL, enables & ~ADAPT_H1_EN, 4'hF, 0);
    apply();
    read_live_set(after);
    require(after.h1 == written_h1, $sformatf(
            "h1 written while adapting and applied after the disable reads %0d, not %0d",
            after.h1,
            written_h1
            ));

    // A write of the value the shadow already holds still marks DFE
    write(FR_ADAPT_CTRL, enables, 4'hF, 0);
    cycles(rng.range(40, 80));
    write(FR_ADAPT_CTRL, enables & ~ADAPT_H1_EN, 4'hF, 0);
    apply();
    read_live_set(prior);
    write(FR_DFE, data_t'(8'(written_h1)), 4'hF, 0);
    apply();
    read_live_set(after);
    require(after.h1 == written_h1, $sformatf(
            "unchanged DFE write did not reach the active set: h1 %0d, written %0d", after.h1,
            written_h1));

    // Thresholds: kept while LEVEL_EN is 1, applied once it is 0
    write(FR_ADAPT_CTRL, enables & ~ADAPT_LEVEL_EN, 4'hF, 0);
    read_live_set(prior);
    check_threshold_rule(prior, 1'b0);
    write(FR_THRESH, {8'h0, 8'(48), 8'(0), 8'(-48)}, 4'hF, 0);
    apply();
    read_live_set(after);
    require(after.thresh[0] == -48 && after.thresh[1] == 0 && after.thresh[2] == 48 &&
                after.words[5] == prior.words[5], $sformatf(
            "THRESH applied with LEVEL_EN 0: %s", live_text(after)));
    write(FR_ADAPT_CTRL, enables, 4'hF, 0);
    cycles(rng.range(20, 40));
    write(FR_ADAPT_CTRL, enables & ~ADAPT_LEVEL_EN & ~ADAPT_AGC_EN, 4'hF, 0);
    read_live_set(after);
    check_threshold_rule(after, 1'b0);

    // AGC written while disabled
    write(FR_AGC, 32'd130, 4'hF, 0);
    apply();
    read_live_set(after);
    require(after.agc == 130, $sformatf("AGC written while disabled reads %0d", after.agc));
    write(FR_ADAPT_CTRL, enables, 4'hF, 0);
    run_reading(300);
    drain();
    check_accounting(1'b0);
    pass(800);
  endtask

  // ==========================================================================
  // Loop held with every value adapting
  // ==========================================================================
  // The lock channel at a ppm offset, locked first with the adaptation off.
  // Then everything adapts at the reset steps for 20,000 clocks while the
  // phase is held to the true phase of the set at the start. Tap p-1 is
  // enabled but must never move while the loop is closed.
  task test_adapt_loop();
    live_set_t live;
    real       largest;
    real       rms;
    real       early;
    real       late;
    real       moved;
    int        first;
    int        last;
    start_lock_link();
    set_loop(1'b1);
    track(LOCK_CLOCKS / 2);
    read_live_set(live);
    frozen_tap   = 1;
    frozen_value = live.tap[1];
    write(FR_ADAPT_CTRL, ADAPT_ALL_EN, 4'hF, 0);
    run_reading(2000);

    // The figures count against the true phase of the adapted set
    start_phase_record();
    first = edge_count + 1;
    run_reading(ADAPT_HOLD_CLOCKS);
    last = edge_count;
    phase_figures(first, last, largest, rms);
    early = 0.0;
    late  = 0.0;
    for (int i = 0; i < 2000; i++) begin
      early += phase_at(first + i) / 2000.0;
      late  += phase_at(last - i) / 2000.0;
    end
    read_live_set(live);
    moved = fr_model_true_phase(model) - true_phase;
    $display(
        "tb: adapted loop %0d symbols, %0d ppm over %0d clocks: largest error %.4f UI, RMS %.4f UI, mean %.4f UI first and %.4f UI last, true phase moved %.4f UI",
        SYMBOLS, ppm, last - first + 1, largest, rms, early, late, moved);
    $display("tb: adapted %s", live_text(live));
    require(largest <= LOCK_BOUND, $sformatf(
            "phase error %.4f UI with the adaptation on, the target is 1/16 UI", largest));
    require(rms <= RMS_BOUND, $sformatf(
            "RMS phase error %.4f UI with the adaptation on, the target is 1/32 UI", rms));
    require(late - early <= DRIFT_BOUND && early - late <= DRIFT_BOUND, $sformatf(
            "mean phase drifted from %.4f UI to %.4f UI", early, late));
    drain();
    check_accounting(1'b0, first);
    pass(ADAPT_HOLD_CLOCKS);
  endtask

  // ==========================================================================
  // Histogram reference
  // ==========================================================================
  // RUN as it stood prior an edge, from the HIST_CTRL writes since rst_n
  function bit run_before(int at_edge);
    bit run = 1'b0;
    foreach (hist_write_edges[i]) if (hist_write_edges[i] < at_edge) run = hist_write_run[i];
    return run;
  endfunction

  function bit has_entry(int at_edge, output int word);
    foreach (hist_entry_edges[i]) begin
      if (hist_entry_edges[i] == at_edge) begin
        word = hist_entry_words[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Closed windows, each from a CLEAR landing to the last edge of its clear.
  // A clear starts at the first edge after the CLEAR with no sample in
  // flight, which is one edge later when a sample entered just prior it.
  function void clear_windows(output int closed_from[$], output int closed_to[$]);
    int word;
    int start;
    closed_from.delete();
    closed_to.delete();
    closed_from.push_back(0);
    closed_to.push_back(ready_edge + HIST_CLEAR_EDGES - 1);
    foreach (hist_write_edges[i]) begin
      int clear_edge;
      bit entered;
      if (!hist_write_clear[i]) continue;
      clear_edge = hist_write_edges[i];
      entered = has_entry(clear_edge - 1, word) && run_before(clear_edge - 1) &&
          !in_windows(clear_edge - 1, closed_from, closed_to);
      start = clear_edge + 1 + (entered ? 1 : 0);
      closed_from.push_back(clear_edge);
      closed_to.push_back(start + HIST_CLEAR_EDGES - 1);
    end
  endfunction

  function bit in_windows(int at_edge, const ref int closed_from[$], const ref int closed_to[$]);
    foreach (closed_from[i]) if (at_edge >= closed_from[i] && at_edge <= closed_to[i]) return 1'b1;
    return 1'b0;
  endfunction

  // Aligned words whose samples are in the bins now: entered with RUN 1 and
  // no clear closed, and after the last CLEAR
  function void counted_words(output int words_counted[$]);
    int closed_from[$];
    int closed_to  [$];
    words_counted.delete();
    clear_windows(closed_from, closed_to);
    foreach (hist_entry_edges[i]) begin
      int at_edge;
      at_edge = hist_entry_edges[i];
      if (at_edge > edge_count - 2 || at_edge < closed_from[$]) continue;
      if (!run_before(at_edge) || in_windows(at_edge, closed_from, closed_to)) continue;
      words_counted.push_back(hist_entry_words[i]);
    end
  endfunction

  // Every bin, read with a random low address, from the read records
  task read_bins(output int unsigned counts_read[HIST_BIN_COUNT], output longint total);
    fr_tb_apb_item items[HIST_BIN_COUNT];
    wait_hist_idle();
    total = 0;
    for (int bin = 0; bin < HIST_BIN_COUNT; bin++) begin
      items[bin] = post(1'b0, hist_addr(bin) | addr_t'(rng.range(0, 3)), '0, '0, 0, rng.chance(70) ?
                        0 : rng.range(1, 3));
      if (bin % 32 == 31) finish(items[bin]);
    end
    foreach (items[bin]) begin
      require(items[bin].waits == 1, $sformatf(
              "edge %0d: served histogram read took %0d wait states", items[bin].edge_landed,
              items[bin].waits));
      counts_read[bin] = items[bin].rdata;
      total += counts_read[bin];
    end
  endtask

  task set_hist(bit run, bit clear, int idle = -1);
    fr_tb_apb_item item;
    item = post(1'b1, FR_HIST_CTRL, (run ? HIST_CTRL_RUN : 0) | (clear ? HIST_CTRL_CLEAR : 0), 4'hF,
                0, idle);
    finish(item);
  endtask

  // ==========================================================================
  // Histogram on constant samples
  // ==========================================================================
  // On the silent channel with a unity path every sample is -offset of its
  // sub-ADC, so slot q of aligned word j carries the offset of group
  // (j - 7) mod 8 (ORDER and ALIGN at reset), and the bin of every sample is
  // known. The offsets give the runs X X, X Y X across RAM words and X Y X
  // on the two bins of one RAM word.
  function void hazard_pattern();
    int pattern[GROUPS];
    pattern = '{10, 10, 40, 10, 11, 10, 11, -50};
    if (seed % 2 == 0) pattern = '{-30, -29, -30, -29, -29, 90, -29, 127};
    group_z = pattern;
  endfunction

  function int bin_of_word(int word);
    int z;
    int d;
    z = group_z[((word - 7) % GROUPS + GROUPS) % GROUPS];
    d = (z >= -48 ? 1 : 0) + (z >= 0 ? 1 : 0) + (z >= 48 ? 1 : 0);
    return 256 * d + z + 128;
  endfunction

  task start_silent_link();
    fr_tb_config config_set;
    reset_block(rng.range(2, 6));
    config_set = new();
    for (int g = 0; g < GROUPS; g++) config_set.trim_offset[g] = -group_z[g];
    load_config(config_set);
    set_dp_reset(1'b0);
    cycles(40);
  endtask

  task check_bins_exact(string what);
    int unsigned counts_read    [HIST_BIN_COUNT];
    int unsigned expected[HIST_BIN_COUNT];
    int          words   [$];
    longint      total;
    int          wrong;
    read_bins(counts_read, total);
    counted_words(words);
    foreach (expected[b]) expected[b] = 0;
    foreach (words[i]) expected[bin_of_word(words[i])]++;
    wrong = 0;
    foreach (counts_read[b]) begin
      if (counts_read[b] != expected[b]) begin
        if (wrong < 4) begin
          $display("tb: %s: bin %0d holds %0d, expected %0d", what, b, counts_read[b], expected[b]);
        end
        wrong++;
      end
    end
    $display("tb: %s: %0d samples in the bins, %0d expected", what, total, words.size());
    require(wrong == 0, $sformatf("%s: %0d bins differ from the constant samples", what, wrong));
    require(total == words.size(), $sformatf("%s: %0d samples, expected %0d", what, total, words.size
            ()));
  endtask

  task test_hist_hazard();
    start_silent_link();
    wait_hist_idle();

    // One long run, then RUN toggled at every spacing
    set_hist(1'b1, 1'b0);
    cycles(rng.range(100, 200));
    set_hist(1'b0, 1'b0);
    check_bins_exact("one run");
    for (int round = 0; round < 40; round++) begin
      set_hist(1'b1, 1'b0, rng.range(0, 2));
      cycles(rng.range(0, 12));
      set_hist(1'b0, 1'b0, rng.range(0, 2));
      if (rng.chance(30)) cycles(rng.range(0, 6));
    end
    check_bins_exact("RUN toggled");
    drain();
    pass(300);
  endtask

  // Clears against samples in flight, clears during clears, and the BUSY and
  // pslverr rules around them
  task poll_busy_end(int clear_start);
    fr_tb_apb_item item;
    int            last_busy;
    last_busy = 0;
    do begin
      item = post(1'b0, FR_HIST_STATUS, '0, '0, 0, 0);
      finish(item);
      if (item.rdata != 0) last_busy = item.edge_landed;
    end while (item.rdata != 0);
    require(last_busy < clear_start + HIST_CLEAR_EDGES && item.edge_landed >= clear_start +
                HIST_CLEAR_EDGES, $sformatf(
            "clear from edge %0d: BUSY last read 1 at edge %0d and 0 at edge %0d",
            clear_start,
            last_busy,
            item.edge_landed
            ));
  endtask

  task test_hist_clear();
    fr_tb_apb_item item;
    int            clear_edge;
    start_silent_link();
    wait_hist_idle();

    for (int round = 0; round < 6; round++) begin
      // Collect, with reads refused while RUN is 1
      set_hist(1'b1, 1'b0);
      cycles(rng.range(20, 60));
      for (int i = 0; i < 3; i++) hist_transfer(rng.chance(20), rng.range(0, HIST_BIN_COUNT - 1), 1);

      // CLEAR during collection, RUN kept, and maybe a second CLEAR while busy
      item = post(1'b1, FR_HIST_CTRL, HIST_CTRL_RUN | HIST_CTRL_CLEAR, 4'hF, 0, rng.range(0, 2));
      finish(item);
      clear_edge = item.edge_landed;
      if (rng.chance(50)) begin
        cycles(rng.range(0, 100));
        item = post(1'b1, FR_HIST_CTRL, HIST_CTRL_RUN | HIST_CTRL_CLEAR, 4'hF, 0, rng.range(0, 2));
        finish(item);
        clear_edge = item.edge_landed;
      end
      hist_transfer(1'b0, rng.range(0, HIST_BIN_COUNT - 1), 1);
      cycles(rng.range(130, 200));
      set_hist(1'b0, 1'b0);
      check_bins_exact($sformatf("clear %0d during collection", round));

      // CLEAR with RUN 0 and nothing in flight, BUSY to its last edge
      item = post(1'b1, FR_HIST_CTRL, HIST_CTRL_CLEAR, 4'hF, 0, rng.range(0, 2));
      finish(item);
      clear_edge = item.edge_landed;
      if (rng.chance(50)) begin
        cycles(rng.range(0, 60));
        item = post(1'b1, FR_HIST_CTRL, HIST_CTRL_CLEAR, 4'hF, 0, 0);
        finish(item);
        clear_edge = item.edge_landed;
      end
      hist_transfer(1'b0, rng.range(0, HIST_BIN_COUNT - 1), 1);
      poll_busy_end(clear_edge + 1);
      hist_transfer(1'b0, rng.range(0, HIST_BIN_COUNT - 1), 0);
    end
    check_bins_exact("after the last clear");
    drain();
    pass(300);
  endtask

  // ==========================================================================
  // Histogram under random traffic
  // ==========================================================================
  task test_hist_random();
    int unsigned counts_read[HIST_BIN_COUNT];
    longint      total;
    int          words[$];
    reset_block(rng.range(2, 6));
    random_traffic(600, 1'b1);

    // A clean window: CLEAR and RUN together, traffic without resets
    write(FR_HIST_CTRL, HIST_CTRL_RUN | HIST_CTRL_CLEAR, 4'hF, 0);
    for (int action = 0; action < 120; action++) begin
      case (rng.range(0, 5))
        0: move_code(8);
        1: write(FR_ADAPT_CTRL, rng.next32() & ADAPT_ALL_EN, 4'hF, 0);
        2: cycles(rng.range(1, 30));
        3: hist_transfer(1'b0, rng.range(0, HIST_BIN_COUNT - 1), 1'b1);
        default: read_any();
      endcase
    end
    write(FR_HIST_CTRL, 0, 4'hF, 0);
    read_bins(counts_read, total);
    counted_words(words);
    $display("tb: random histogram: %0d samples in the bins, %0d words counted", total, words.size());
    require(total == words.size(), $sformatf("histogram holds %0d samples, %0d words entered", total,
            words.size()));
    drain();
    pass(1000);
  endtask

  // ==========================================================================
  // Noise-free eye
  // ==========================================================================
  // On the clean channel every decided level sits in its own threshold
  // interval, so each count lies in the interval of its level and close to
  // the nominal level, checked from the bins and LIVE_THRESH alone
  task test_hist_eye();
    fr_tb_config config_set;
    int unsigned counts_read   [HIST_BIN_COUNT];
    longint      total;
    longint      counts [LEVELS];
    int          words  [$];
    live_set_t   live;
    config_set = clean_config(1'b0, 1'b0, 1'b0);
    reset_block(rng.range(2, 6));
    load_config(config_set);
    set_dp_reset(1'b0);
    cycles(100);
    write(FR_ADAPT_STEP, adapt_steps(6, 6, 6, 3, 5), 4'hF, 0);
    write(FR_ADAPT_CTRL, ADAPT_LEVEL_EN | ADAPT_AGC_EN, 4'hF, 0);
    write(FR_HIST_CTRL, HIST_CTRL_RUN | HIST_CTRL_CLEAR, 4'hF, 0);
    run_reading(1500);
    write(FR_HIST_CTRL, 0, 4'hF, 0);
    write(FR_ADAPT_CTRL, 0, 4'hF, 0);
    read_live_set(live);
    check_threshold_rule(live, 1'b0);
    read_bins(counts_read, total);
    counted_words(words);
    for (int d = 0; d < LEVELS; d++) begin
      int low;
      int high;
      counts[d] = 0;
      low  = d == 0 ? -1000 : live.thresh[d-1];
      high = d == LEVELS - 1 ? 1000 : live.thresh[d];
      for (int v = 0; v < 256; v++) begin
        int z;
        z = v - 128;
        if (counts_read[256*d+v] == 0) continue;
        counts[d] += counts_read[256*d+v];
        require(z >= low && z < high, $sformatf(
                "level %0d holds %0d counts at z = %0d, outside its interval %0d to %0d",
                d,
                counts_read[256*d+v],
                z,
                low,
                high
                ));
        require(z >= (2 * d - 3) * LEVEL_UNIT - 10 && z <= (2 * d - 3) * LEVEL_UNIT + 10, $sformatf(
                "level %0d holds %0d counts at z = %0d, far from its level", d, counts_read[256*d+v], z));
      end
      require(counts[d] > 0, $sformatf("no counts at level %0d", d));
    end
    $display("tb: eye: %0d %0d %0d %0d counts by level, %0d words counted, %s", counts[0],
             counts[1], counts[2], counts[3], words.size(), live_text(live));
    require(total == words.size(), $sformatf("eye holds %0d samples, %0d words entered", total,
                                             words.size()));
    drain();
    check_accounting(1'b0);
    pass(1500);
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================
  function void setup();
    case (test_name)
      // The loop takes over at u = 64, half a UI on, where these channels
      // then sample at their true phase
      "tb_adapt_pam4", "tb_adapt_nrz": begin
        start("tb_adapt.scn");
        model_set("delay", 0.5);
      end
      "tb_adapt_pam4_mlse", "tb_adapt_nrz_mlse": begin
        start("tb_adapt_mlse.scn");
        model_set("delay", 0.5);
      end
      "tb_adapt_nrz_threshold", "tb_hist_eye": start("tb_clean.scn");
      "tb_adapt_dp_reset", "tb_adapt_rst_n", "tb_adapt_disable", "tb_adapt_apply":
      start("tb_adapt.scn");
      "tb_adapt_loop": lock_channel(seed % 2 == 1 ? 200 : -200, 1'b1);
      "tb_adapt_lock_plus", "tb_adapt_lock_minus": begin
        start(seed % 2 == 1 ? "tb_adapt_mlse.scn" : "tb_adapt.scn");
        ppm = test_name == "tb_adapt_lock_plus" ? 200 : -200;
        model_set("ppm", ppm);
        start_phase = rng.range(0, 999) / 1000.0;
        model_set("delay", start_phase);
      end
      "tb_hist_hazard", "tb_hist_clear": begin
        start("tb_silent.scn");
        hazard_pattern();
      end
      "tb_hist_random": begin
        start("tb_isi.scn");
        set_mismatch();
        apb_idle_max     = 4;
        apb_busy_percent = 50;
        watchdog_limit   = 60000;
      end
      default: super.setup();
    endcase
    case (test_name)
      "tb_adapt_pam4", "tb_adapt_pam4_mlse": set_transmitter(1'b0, 1'b0, 1'b0);
      "tb_adapt_nrz", "tb_adapt_nrz_mlse", "tb_adapt_nrz_threshold":
      set_transmitter(1'b1, 1'b0, 1'b0);
      "tb_adapt_lock_plus", "tb_adapt_lock_minus": set_transmitter(seed % 4 >= 2, 1'b0, 1'b0);
      default: ;
    endcase
    if (test_name.substr(0, 8) == "tb_adapt_" || test_name.substr(0, 7) == "tb_hist_") begin
      watchdog_limit = 80000;
    end
  endfunction

  task run();
    case (test_name)
      "tb_adapt_pam4":          test_adapt_converge(1'b0, 1'b0);
      "tb_adapt_pam4_mlse":     test_adapt_converge(1'b0, 1'b1);
      "tb_adapt_nrz":           test_adapt_converge(1'b1, 1'b0);
      "tb_adapt_nrz_mlse":      test_adapt_converge(1'b1, 1'b1);
      "tb_adapt_nrz_threshold": test_adapt_nrz_threshold();
      "tb_adapt_dp_reset":      test_adapt_dp_reset();
      "tb_adapt_rst_n":         test_adapt_rst_n();
      "tb_adapt_disable":       test_adapt_disable();
      "tb_adapt_apply":         test_adapt_apply();
      "tb_adapt_loop":          test_adapt_loop();
      "tb_adapt_lock_plus", "tb_adapt_lock_minus": test_adapt_lock();
      "tb_hist_hazard":         test_hist_hazard();
      "tb_hist_clear":          test_hist_clear();
      "tb_hist_random":         test_hist_random();
      "tb_hist_eye":            test_hist_eye();
      default:                  super.run();
    endcase
  endtask

endclass
