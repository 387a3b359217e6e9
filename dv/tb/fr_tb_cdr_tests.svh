// ============================================================================
// fr_tb_cdr_tests.svh
// Clock recovery and slip tests of fr_tb
// ============================================================================

localparam real LOCK_BOUND = 1.0 / 16.0;
localparam real RMS_BOUND = 1.0 / 32.0;
localparam int LOCK_HOLD_FROM = 3000;
localparam int LOCK_RMS_FROM = 4000;
localparam int LOCK_CLOCKS = 12000;

// Loop update of the last edge in the model, fields as fr_loop_trace
import "DPI-C" function int fr_rx_loop_trace(
  input chandle model,
  input int     field
);

typedef enum int {
  TRACE_UPDATE,
  TRACE_VALID,
  TRACE_NRZ,
  TRACE_OPEN,
  TRACE_HELD,
  TRACE_ENDED,
  TRACE_RUN,
  TRACE_SIGN,
  TRACE_VOTE,
  TRACE_SWITCH
} loop_trace_field_t;

class fr_tb_cdr_tests extends fr_tb_tests;

  // verilog_format: off
  string base_name;
  int    ppm;
  real   start_phase;
  int    takeover_edge;
  int    locked_edge;
  // verilog_format: on

  function new(string test_name, int unsigned seed, string cases_dir);
    super.new(test_name, seed, cases_dir);
    base_name     = test_name;
    ppm           = 0;
    start_phase   = 0.0;
    takeover_edge = 0;
    locked_edge   = 0;
  endfunction

  // ==========================================================================
  // Channel and settings of the loop
  // ==========================================================================
  // Pulse 0.5, 5.0, 2.25, 0.75 LSB with noise of 1 LSB RMS, equalized by the
  // taps 1 -8 80 1 -13 6 -1 -1 at shift 6 and cursor 2 with h1 of 58
  function void lock_channel(int ppm_offset, bit random_phase);
    start("tb_lock.scn");
    ppm = ppm_offset;
    model_set("ppm", ppm);
    if (random_phase) start_phase = rng.range(0, 999) / 1000.0;
    model_set("delay", start_phase);
    watchdog_limit = 40000;
  endfunction

  function fr_tb_config lock_config();
    fr_tb_config config_set;
    config_set        = new();
    config_set.order  = afe_order;
    config_set.tap    = '{1, -8, 80, 1, -13, 6, -1, -1};
    config_set.shift  = 6;
    config_set.cursor = 2;
    config_set.h1     = 58;
    return config_set;
  endfunction

  // The loop takes over at u = 64, the middle of the slip window
  task start_lock_link(int align = 5);
    reset_block(rng.range(2, 6));
    set_afe_latency();
    load_config(lock_config());
    start_phase_record();
    write(FR_ALIGN, align, 4'hF, 0);
    set_dp_reset(1'b0);
    cycles(10);
    set_manual_code(32);
    cycles(2);
    set_manual_code(64);
    cycles(10);
  endtask

  task set_loop(bit loop, data_t gains = cdr_ctrl_reset());
    fr_tb_apb_item item;
    item = post(1'b1, FR_CDR_CTRL, gains | (loop ? CDR_CTRL_LOOP : 0), 4'hF, 0);
    finish(item);
    if (loop) takeover_edge = item.edge_landed;
  endtask

  task set_manual_code(int code);
    write(FR_CDR_MANUAL, data_t'(code & 32'h7F), 4'hF, 0);
  endtask

  // AFE_LATENCY resets to 2 and is written only for the latency variants,
  // so the other tests keep their transfer sequence
  task set_afe_latency();
    if (afe_latency != 2) write(FR_AFE_LATENCY, afe_latency, 4'hF, 0);
  endtask

  // A name ending in _afeN runs its test with an AFE latency of N
  function void take_latency_suffix();
    int at;
    at = test_name.len() - 5;
    if (at <= 0 || test_name.substr(at, at + 3) != "_afe") return;
    base_name   = test_name.substr(0, at - 1);
    afe_latency = test_name.substr(at + 4, at + 4).atoi();
    if (afe_latency < 1 || afe_latency > 8) begin
      fail($sformatf("AFE latency %0d in %s", afe_latency, test_name));
    end
    case (base_name)
      "tb_lock_plus", "tb_lock_minus", "tb_loop_latency", "tb_wrap_full_scale",
          "tb_slip_after_dp_reset", "tb_slip_after_rst_n":
      ;
      default: fail($sformatf("%s has no AFE latency variant", base_name));
    endcase
  endfunction

  // ==========================================================================
  // Live loop registers
  // ==========================================================================
  // CDR_PHASE and CDR_FREQ read as they stood before the landing edge, so
  // PHASE[15:9] is the pi_code the block drove after the edge before it.
  // In manual mode PHASE is the manual code over zero fraction bits and FREQ
  // is 0.
  task read_live(bit manual = 1'b0, int manual_code = 0);
    fr_tb_apb_item phase;
    fr_tb_apb_item freq;
    int            code_before;
    phase = post(1'b0, FR_CDR_PHASE, 0, 0, 0, rng.range(0, 2));
    freq  = post(1'b0, FR_CDR_FREQ, 0, 0, 0, rng.range(0, 2));
    finish(freq);
    code_before = design_codes[phase.edge_landed-2];
    require(phase.rdata[31:16] == 0 && int'(phase.rdata[15:9]) == code_before, $sformatf(
            "edge %0d: CDR_PHASE 0x%08h, pi_code before the edge %0d",
            phase.edge_landed,
            phase.rdata,
            code_before
            ));
    require(
        freq.rdata[31:19] == '0 || freq.rdata[31:19] == '1, $sformatf(
        "edge %0d: CDR_FREQ 0x%08h is not sign-extended from bit 19", freq.edge_landed, freq.rdata
        ));
    if (manual) begin
      require(phase.rdata == data_t'(manual_code << 9) && freq.rdata == 0, $sformatf(
              "edge %0d: manual code %0d, CDR_PHASE 0x%08h CDR_FREQ 0x%08h",
              phase.edge_landed,
              manual_code,
              phase.rdata,
              freq.rdata
              ));
    end
  endtask

  // ==========================================================================
  // Tracking run with the lock figures
  // ==========================================================================
  // Runs the loop to takeover + clocks with STATUS and the live registers
  // read throughout, and notes the first read that shows CDR_LOCKED
  task track(int clocks);
    data_t status;
    while (edge_count < takeover_edge + clocks) begin
      if (rng.chance(20)) read_live();
      else begin
        fr_tb_apb_item item;
        item = post(1'b0, FR_STATUS, 0, 0, 0, rng.range(0, 30));
        finish(item);
        status = item.rdata;
        if ((status & STATUS_CDR_LOCKED) != 0 && locked_edge == 0) locked_edge = item.edge_landed;
      end
    end
  endtask

  function void lock_figures(int clocks, output real largest, output real rms);
    real dummy;
    int  settled;
    phase_figures(takeover_edge + LOCK_HOLD_FROM, takeover_edge + clocks, largest, dummy);
    phase_figures(takeover_edge + LOCK_RMS_FROM, takeover_edge + clocks, dummy, rms);
    settled = settle_edge(takeover_edge + 1, takeover_edge + clocks, LOCK_BOUND) - takeover_edge;
    $display(
        "tb: lock %0d symbols, %0d ppm, AFE latency %0d, start %.3f UI, true phase %.4f UI: within 1/16 UI from clock %0d, largest error %.4f UI from clock %0d, RMS %.4f UI from clock %0d to %0d, CDR_LOCKED read at clock %0d",
        SYMBOLS, ppm, afe_latency, start_phase, true_phase, settled, largest, LOCK_HOLD_FROM, rms,
        LOCK_RMS_FROM, clocks, locked_edge > 0 ? locked_edge - takeover_edge : -1);
    require(largest <= LOCK_BOUND, $sformatf(
            "phase error %.4f UI after clock %0d, the target is 1/16 UI", largest, LOCK_HOLD_FROM));
    require(rms <= RMS_BOUND, $sformatf(
            "RMS phase error %.4f UI from clock %0d, the target is 1/32 UI", rms, LOCK_RMS_FROM));
  endfunction


  // ==========================================================================
  // Lock target
  // ==========================================================================
  task test_lock();
    counts_t counts;
    real     largest;
    real     rms;
    data_t   status;
    start_lock_link();
    set_loop(1'b1);
    track(LOCK_CLOCKS);
    lock_figures(LOCK_CLOCKS, largest, rms);
    read(FR_STATUS, status, 0);
    require((status & STATUS_CDR_LOCKED) != 0, "CDR_LOCKED low at the end of a tracking run");
    check_snapshot(counts);
    drain();
    check_accounting(1'b0, takeover_edge + LOCK_HOLD_FROM);
    pass(LOCK_CLOCKS);
  endtask

  // ==========================================================================
  // Loop latency
  // ==========================================================================
  // Method: a second model runs the same channel, seed, settings and APB
  // transfers. It differs only in a phase step of a quarter UI, which the AFE
  // of the first model applies from AFE word STEP_WORD on (captured at edge
  // STEP_WORD + 1), and a quarter UI is the peak of the detector curve. Both
  // loops run with KP = 0 around the step, so any change of T moves PHASE by
  // T itself. The latency is counted from the edge after which the code that
  // sampled the stepped word appeared (STEP_WORD + 1 - AFE_LATENCY) to the
  // first edge after which PHASE differs between the two.
  //
  // A change of T rarely crosses a code, so the design's PHASE is read over
  // APB. Reads land every other edge at best, so odd seeds read it after
  // edges c + L - 1 and c + L + 1 and even seeds after c + L - 2 and c + L,
  // which brackets the latency to L from both sides. The PHASE of both models
  // is also taken at every edge, and the design follows the first model bit
  // for bit at every read and every pi_code.
  //
  // Seeds 1 and 2 use ALIGN 0, so the stepped samples reach the detector in
  // the aligned word of their own ADC word (L = AFE_LATENCY + 9, 11 at the
  // reset latency). Seeds 3 and 4 use ALIGN = S - 1 with the cursor at 2,
  // where the one stepped sample that is not held lies past the last FFE
  // input of that aligned word, so the step first reaches the loop through
  // the samples held one clock (L = AFE_LATENCY + 10).
  // A forward slip with the fill at 0 leaves S - 1 samples held, so L follows
  // from the fill at the step.
  localparam int STEP_WORD = 2999;

  // The start phase puts the true phase at u = 64, where the loop takes over,
  // so no slip moves the fill before the step
  function void latency_channel();
    lock_channel(0, 1'b0);
    start_phase = -0.5;
    model_set("delay", start_phase);
    twin = fr_model_new(SYMBOLS, GROUPS, int'(seed));
    if (twin == null) fail("second model did not start");
    if (fr_model_load(twin, {cases_dir, "/tb_lock.scn"}) != 0)
      fail("second model refused tb_lock.scn");
    for (int g = 0; g < GROUPS; g++) begin
      void'(fr_model_set(twin, $sformatf("afe_order[%0d]", g), afe_order[g]));
    end
    void'(fr_model_set(twin, "ppm", 0));
    if (fr_model_set(twin, "afe_latency", afe_latency) != 0) begin
      fail("second model refused afe_latency");
    end
    void'(fr_model_set(twin, "delay", start_phase));
    model_set("phase_step", 0.25);
    model_set("phase_step_word", STEP_WORD);
  endfunction

  // Design PHASE after two edges two apart, against the unstepped model, from
  // back-to-back reads
  task read_phase_after(int after_edge, output bit differs[2]);
    fr_tb_apb_item items[2];
    while (edge_count < after_edge - 2) cycles(1);
    foreach (items[i]) items[i] = post(1'b0, FR_CDR_PHASE, 0, 0, 0, 0);
    finish(items[1]);
    foreach (items[i]) begin
      require(items[i].edge_landed == after_edge + 1 + 2 * i, $sformatf(
              "PHASE read landed at edge %0d, not %0d", items[i].edge_landed, after_edge + 1 + 2 * i
              ));
      differs[i] = items[i].rdata != data_t'(items[i].twin_rdata);
      $display("tb: PHASE after edge %0d: design 0x%04h, unstepped model 0x%04h",
               items[i].edge_landed - 1, items[i].rdata[15:0], items[i].twin_rdata[15:0]);
    end
  endtask

  task test_loop_latency();
    bit held;
    int expected;
    int code_edge;
    int early;
    int late;
    int model_first;
    int code_first;
    bit differs[2];
    start_lock_link(seed > 2 ? SYMBOLS - 1 : 0);
    set_loop(1'b1);
    code_edge = STEP_WORD + 1 - afe_latency;
    while (edge_count < code_edge - 30) cycles(1);
    set_loop(1'b1, cdr_ctrl_word(1'b0, 0, cdr_ctrl_reset() >> 8 & 15));

    // Fill above S - 8 + cursor
    held     = loop_fill > SYMBOLS - FFE_TAPS + lock_config().cursor;
    expected = afe_latency + (held ? 10 : 9);
    require(held == (seed > 2), $sformatf("fill %0d at the step, not the one of the seed", loop_fill
            ));

    // Design, bracketed from both sides
    early = code_edge + expected - (seed % 2 == 1 ? 1 : 2);
    late  = early + 2;
    read_phase_after(early, differs);
    while (edge_count < code_edge + 60) cycles(1);

    // Both models at every edge, and the first pi_code difference
    model_first = 0;
    code_first  = 0;
    for (int at_edge = 1; at_edge <= edge_count; at_edge++) begin
      if (model_first == 0 && model_phases[at_edge-1] != twin_phases[at_edge-1])
        model_first = at_edge;
      if (code_first == 0 && design_codes[at_edge-1] != twin_codes[at_edge-1]) code_first = at_edge;
    end
    $display(
        "tb: loop latency %0d symbols, AFE latency %0d, fill %0d: code of edge %0d, design PHASE within %0d..%0d, model PHASE after edge %0d (latency %0d), first pi_code difference after edge %0d",
        SYMBOLS, afe_latency, loop_fill, code_edge, early + 1 - code_edge, late - code_edge,
        model_first, model_first - code_edge, code_first);
    require(!differs[0], $sformatf(
            "design PHASE moved by edge %0d, before a latency of %0d", early, expected));
    require(differs[1], $sformatf(
            "design PHASE unmoved after edge %0d, past a latency of %0d", late, expected));
    require(model_first - code_edge == expected, $sformatf(
            "model loop latency %0d clocks, the specification gives %0d",
            model_first - code_edge,
            expected
            ));
    require(code_first == 0 || code_first >= model_first, "pi_code moved before PHASE");
    drain();
    check_accounting(1'b1);
    pass(2500, 3);
  endtask

  // ==========================================================================
  // Wraps during full-scale symbols
  // ==========================================================================
  // Manual ramps that climb past both ends of the window, with the outer
  // levels at the ADC full scale and the FFE output in saturation
  // Moves the manual code by a distance in random steps, so the unwrapped
  // phase wraps at the window ends on the way
  task ramp_code_by(int distance, int largest_step);
    int step;
    while (distance != 0) begin
      step = rng.range(1, largest_step);
      if (step > (distance < 0 ? -distance : distance)) step = distance < 0 ? -distance : distance;
      if (distance < 0) step = -step;
      set_manual_code(int'(track_code) + step);
      distance -= step;
      cycles(rng.range(1, 3));
      if (rng.chance(10)) read_any();
    end
  endtask

  // Moves the manual code to an unwrapped phase inside the window
  task ramp_code(int target, int largest_step);
    ramp_code_by(target - track_unwrapped, largest_step);
  endtask

  function fr_tb_config full_scale_config(bit saturating);
    fr_tb_config config_set;
    config_set        = new();
    config_set.order  = afe_order;
    config_set.cursor = 1;
    foreach (config_set.tap[k]) config_set.tap[k] = 0;
    if (saturating) begin
      config_set.tap[1]    = 72;
      config_set.tap[2]    = -10;
      config_set.thresh[0] = -94;
      config_set.thresh[2] = 94;
    end else begin
      config_set.tap[1] = 37;
      config_set.tap[2] = -5;
    end
    return config_set;
  endfunction

  task test_wrap_full_scale();
    counts_t counts;
    reset_block(rng.range(2, 6));
    set_afe_latency();
    load_config(full_scale_config(1'b1));
    write(FR_ALIGN, rng.range(0, SYMBOLS - 1), 4'hF, 0);
    set_dp_reset(1'b0);
    clear_counters();
    cycles(20);

    // Up through two forward slips, down through three backward, and back
    for (int round = 0; round < 2; round++) begin
      ramp_code_by(300 + rng.range(0, 80), 40);
      ramp_code_by(-420 - rng.range(0, 80), 40);
      ramp_code_by(200, 63);
    end
    check_snapshot(counts);
    require(counts.slip_forward >= 2 && counts.slip_backward >= 2, $sformatf(
            "manual ramps made %0d forward and %0d backward slips",
            counts.slip_forward,
            counts.slip_backward
            ));
    require(counts.ffe_sat > 0, "no FFE saturation during the full-scale ramps");

    // Closed loop with the offset of the scenario, levels at the nominal scale
    load_config(full_scale_config(1'b0));
    cycles(10);
    set_loop(1'b1);
    cycles(5000);
    check_snapshot(counts);
    $display(
        "tb: full scale, %0d ppm, AFE latency %0d: %0d forward, %0d backward slips, %0d saturated outputs",
        ppm, afe_latency, counts.slip_forward, counts.slip_backward, counts.ffe_sat);
    drain();
    check_accounting(1'b1);
    pass(5000);
  endtask

  // ==========================================================================
  // Lock point parked on the 127/0 boundary
  // ==========================================================================
  // With the manual code at 0 the phase error of the AFE words gives the
  // delay that puts the true phase half a code below 0, so the loop settles
  // on the boundary and dithers across it
  int boundary_crossings;

  task park_on_boundary();
    real error;
    real delay;
    cycles(4);
    error = phase_at(edge_count + 1);
    delay = start_phase + 0.5 / 128.0 - error;
    model_set("delay", delay);
    cycles(4);
    $display(
        "tb: boundary park, phase error %.4f UI at code 0 moved by a delay of %.4f UI to %.4f UI",
        error, delay, phase_at(edge_count + 1));
    require(phase_at(edge_count + 1) < 0.012 && phase_at(edge_count + 1) > -0.004,
            "the delay did not move the true phase to the boundary");
  endtask

  task test_boundary_park();
    counts_t counts;
    data_t   value;
    int      parked;
    int      from_edge;
    reset_block(rng.range(2, 6));
    load_config(lock_config());
    start_phase_record();
    write(FR_ALIGN, 5, 4'hF, 0);
    park_on_boundary();
    if (test_name == "tb_boundary_park_jitter") begin
      model_set("sj_amp", 0.1);
      model_set("sj_freq", 1);
    end
    set_dp_reset(1'b0);
    clear_counters();
    cycles(20);

    // Odd seeds park at u = 0, even seeds at u = 128
    parked = seed % 2 == 0 ? 128 : 0;
    if (parked != 0) ramp_code(128, 8);
    cycles(20);
    from_edge = edge_count;
    set_loop(1'b1);
    boundary_crossings = 0;
    while (edge_count < takeover_edge + 8000) begin
      int earlier;
      earlier = design_codes[edge_count-1];
      cycles(1);
      if ((earlier == 127 && code_now == 0) || (earlier == 0 && code_now == 127))
        boundary_crossings++;
      if (rng.chance(2)) read_live();
    end
    check_snapshot(counts);
    read(FR_CNT_SLIP_FWD, value, 0);
    require(value == 0, $sformatf("%0d forward slips with the loop parked on 127/0", value));
    read(FR_CNT_SLIP_BWD, value, 0);
    require(value == 0, $sformatf("%0d backward slips with the loop parked on 127/0", value));
    if (test_name == "tb_boundary_park_jitter") begin
      $display("tb: boundary park at u = %0d with jitter: %0d crossings of 127/0", parked,
               boundary_crossings);
    end else begin
      $display("tb: boundary park at u = %0d without jitter: %0d crossings of 127/0", parked,
               boundary_crossings);
    end
    if (test_name == "tb_boundary_park_jitter") begin
      require(boundary_crossings > 0, "the code never crossed 127/0");
    end
    drain();
    check_accounting(1'b0, from_edge);
    require(forward_slips == 0 && backward_slips == 0,
            "the AFE slipped with the lock point parked");
    pass(7000);
  endtask

  // ==========================================================================
  // Manual steps across 127/0 and takeovers near it
  // ==========================================================================
  task test_manual_steps();
    counts_t counts;
    int      steps  [$];
    reset_block(rng.range(2, 6));
    $display("tb: AFE latency %0d", afe_latency);
    if (afe_latency != 2) write(FR_AFE_LATENCY, afe_latency, 4'hF, 0);
    load_config(lock_config());
    write(FR_ALIGN, rng.range(0, SYMBOLS - 1), 4'hF, 0);
    set_dp_reset(1'b0);
    clear_counters();
    cycles(20);
    read_live(1'b1, 0);

    // Dither and single steps across 127/0, then the largest steps each way
    steps = '{-1, 1, -1, -2, 3, -5, 5, -12, 12, 63, -63, 63, 63, 63, 2, -63, -63, -63, -3};
    foreach (steps[i]) begin
      set_manual_code(int'(track_code) + steps[i]);
      cycles(rng.range(1, 4));
      if (rng.chance(30)) read_live(1'b1, int'(track_code));
    end

    // Walks to both ends of the window and back across them
    ramp_code(191, 20);
    set_manual_code(int'(track_code) + 1);
    cycles(3);
    ramp_code(-64, 20);
    set_manual_code(int'(track_code) - 1);
    cycles(3);
    ramp_code(60, 20);
    ramp_code_by(-160, 30);
    ramp_code(0, 30);
    check_snapshot(counts);
    require(counts.slip_forward >= 1 && counts.slip_backward >= 1, $sformatf(
            "manual steps made %0d forward and %0d backward slips",
            counts.slip_forward,
            counts.slip_backward
            ));

    // A slip raised just before a datapath reset, on the first word after the
    // release, where it must not act
    if (afe_latency >= 6) begin
      for (int round = 0; round < 2; round++) begin
        fr_tb_apb_item items[3];
        ramp_code(round == 0 ? 188 : -60, 20);
        cycles(4);
        items[0] = post(
            1'b1,
            FR_CDR_MANUAL,
            data_t'((int'(track_code) + (round == 0 ? 6 : -6)) & 127),
            4'hF,
            0,
            0
        );
        items[1] = post_dp_reset(1'b1, 1'b0, 0);
        items[2] = post_dp_reset(1'b0, 1'b0, afe_latency - 6);
        note_dp_reset(items[1], 1'b1);
        note_dp_reset(items[2], 1'b0);
        require(items[2].edge_landed + RELEASE_LATENCY == items[0].edge_landed + 1 + afe_latency,
                "the slip missed the first word after the release");
        cycles(30);
      end
    end

    // Takeovers from a manual code near the boundary at both ends of u
    for (int round = 0; round < 6; round++) begin
      int code;
      code = rng.range(-3, 3);
      ramp_code(round % 2 == 0 ? code : code + 128, 40);
      cycles(4);
      read_live(1'b1, int'(track_code));
      set_loop(1'b1);
      cycles(rng.range(100, 700));
      read_live();
      set_loop(1'b0);
      cycles(3);
      read_live(1'b1, int'(track_code));
    end
    check_snapshot(counts);
    drain();
    check_accounting(1'b1);
    pass(1500);
  endtask

  // ==========================================================================
  // Steps of exactly half a UI
  // ==========================================================================
  // The short-way step of a change by 64 codes is -64, so from u = -10 a
  // change by +64 is a backward slip, and from u = 150 it is no slip
  task test_step_half_ui();
    counts_t counts;
    int      starts [$];
    reset_block(rng.range(2, 6));
    load_config(lock_config());
    write(FR_ALIGN, rng.range(0, SYMBOLS - 1), 4'hF, 0);
    set_dp_reset(1'b0);
    clear_counters();
    cycles(20);
    starts = '{-10, 150, -60, 100, 0, 191};
    foreach (starts[i]) begin
      ramp_code(starts[i], 30);
      cycles(4);
      set_manual_code(int'(track_code) + 64);
      cycles(6);
      read_live(1'b1, int'(track_code));
      check_snapshot(counts);
    end
    require(backward_slips >= 2, $sformatf(
            "%0d backward slips from the half-UI steps", backward_slips));
    drain();
    check_accounting(1'b1);
    pass(200);
  endtask

  // ==========================================================================
  // Symbols lost to backward slips at +200 ppm
  // ==========================================================================
  task drift_counts(int from_clock, int to_clock, output counts_t counts, output int symbols);
    while (edge_count < takeover_edge + from_clock) cycles(1);
    clear_counters();
    while (edge_count < takeover_edge + to_clock) begin
      if (rng.chance(5)) read_live();
      else cycles(1);
    end
    check_snapshot(counts);
    symbols = int'(counts.words) * SYMBOLS;
  endtask

  task test_drift_loss();
    counts_t counts;
    int      symbols;
    longint  expected;
    start_lock_link();
    set_loop(1'b1);
    drift_counts(LOCK_HOLD_FROM, LOCK_CLOCKS, counts, symbols);
    expected = longint'(symbols * 200e-6 + 0.5);
    $display(
        "tb: drift loss, %0d ppm, %0d symbols: %0d backward slips, %0d forward, %0d PRBS errors in %0d bits, %0d reseeds",
        ppm, symbols, counts.slip_backward, counts.slip_forward, counts.prbs_err, counts.prbs_bits,
        counts.prbs_reseed);
    require(counts.slip_forward == 0, "forward slip while tracking +200 ppm");
    require(counts.slip_backward >= expected - 2 && counts.slip_backward <= expected + 2, $sformatf(
            "%0d backward slips in %0d symbols at +200 ppm, about %0d expected",
            counts.slip_backward,
            symbols,
            expected
            ));
    require(counts.prbs_err > 0, "no PRBS error after a lost symbol");
    require(counts.prbs_reseed <= counts.slip_backward + 1, $sformatf(
            "%0d reseeds for %0d lost symbols", counts.prbs_reseed, counts.slip_backward));
    drain();
    check_accounting(1'b0, takeover_edge + LOCK_HOLD_FROM);
    pass(LOCK_CLOCKS - 200);
  endtask

  // ==========================================================================
  // Bubbles from forward slips
  // ==========================================================================
  task test_bubbles();
    counts_t counts;
    int      symbols;
    longint  expected;
    if (ppm != 0) begin
      // -200 ppm, clean channel: the slips drop duplicates only, so the
      // checker must stay locked through every bubble
      start_lock_link(0);
      set_loop(1'b1);
      drift_counts(LOCK_HOLD_FROM, LOCK_CLOCKS, counts, symbols);
      expected = longint'(symbols * 200e-6 + 0.5);
      $display(
          "tb: bubbles, %0d ppm, %0d symbols: %0d forward slips, %0d dropped clocks, %0d PRBS errors, %0d reseeds",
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
              "%0d PRBS errors and %0d reseeds across forward slips",
              counts.prbs_err,
              counts.prbs_reseed
              ));
      drain();
      check_accounting(1'b0, takeover_edge + LOCK_HOLD_FROM);
    end else begin
      // Manual ramp upwards, many slips in a row
      start_lock_link(rng.range(0, 3));
      clear_counters();
      ramp_code_by(128 * (SYMBOLS + 8), 63);
      cycles(20);
      check_snapshot(counts);
      $display("tb: bubbles, manual ramp: %0d forward slips, %0d dropped clocks",
               counts.slip_forward, counts.dropped);
      require(counts.dropped >= 2, $sformatf(
              "%0d dropped clocks in %0d forward slips", counts.dropped, counts.slip_forward));
      drain();
      check_accounting(1'b1);
    end
    require(valid_low_checked >= bubbles && bubbles > 0, "no valid-low clock was checked");
    pass(500);
  endtask

  // ==========================================================================
  // Resets while tracking
  // ==========================================================================
  task relock(int clocks);
    real largest;
    real rms;
    track(clocks);
    lock_figures(clocks, largest, rms);
  endtask

  task test_cdr_reset();
    data_t         phase_held;
    code_t         code_held;
    counts_t       counts;
    fr_tb_apb_item item;
    start_lock_link();
    set_loop(1'b1);
    cycles(2500);

    // Datapath reset: PHASE and pi_code hold, FREQ and the lock state clear
    set_dp_reset(1'b1);
    code_held = code_now;
    read(FR_CDR_PHASE, phase_held, 0);
    read_expect(FR_CDR_FREQ, 0);
    read_expect(FR_STATUS, STATUS_DP_IN_RESET, STATUS_DP_IN_RESET | STATUS_CDR_LOCKED);
    cycles(rng.range(5, 30));
    read_expect(FR_CDR_PHASE, phase_held);
    require(code_now == code_held, "pi_code moved in the datapath reset");
    require(int'(phase_held[15:9]) == int'(code_held), "CDR_PHASE does not hold pi_code");
    item = post(1'b1, FR_CTRL, 0, 4'hF, 0, 0);
    note_dp_reset(item, 1'b0);
    takeover_edge = item.edge_landed;
    locked_edge   = 0;
    relock(6000);
    check_snapshot(counts);

    // rst_n: everything back to reset, then a new takeover
    reset_block(rng.range(1, 5));
    count_from = edge_count;
    require(code_now == 0, "pi_code is not 0 after rst_n");
    read_expect(FR_CDR_PHASE, 0);
    read_expect(FR_CDR_FREQ, 0);
    read_expect(FR_CDR_CTRL, cdr_ctrl_reset());
    read_expect(FR_CNT_SLIP_BWD, 0);
    load_config(lock_config());
    start_phase_record();
    write(FR_ALIGN, 5, 4'hF, 0);
    set_dp_reset(1'b0);
    cycles(20);
    set_loop(1'b1);
    locked_edge = 0;
    relock(6000);
    check_snapshot(counts);

    // Datapath reset and release back to back, loop still on
    item = post_dp_reset(1'b1, 1'b0, 0);
    note_dp_reset(item, 1'b1);
    item = post_dp_reset(1'b0, 1'b0, 0);
    note_dp_reset(item, 1'b0);
    cycles(300);
    check_snapshot(counts);
    drain();
    check_accounting(1'b1);
    pass(10000);
  endtask

  // ==========================================================================
  // Loop registers under traffic
  // ==========================================================================
  task test_cdr_registers();
    data_t value;
    start_lock_link();
    read_live(1'b1, int'(track_code));
    for (int i = 0; i < 8; i++) begin
      set_manual_code(int'(track_code) + rng.range(-20, 20));
      cycles(2);
      read_live(1'b1, int'(track_code));
    end
    set_manual_code(64);
    cycles(2);

    // Every field changed under the loop
    set_loop(1'b1);
    for (int round = 0; round < 40; round++) begin
      for (int i = 0; i < 6; i++) read_live();
      case (rng.range(
          0, 5
      ))
        0:
        set_loop(1'b1, cdr_ctrl_word(1'b0, rng.range(0, 4), rng.range(1, 6)));
        1:
        write(FR_CDR_FD, {8'(cdr_fd_reset() >> 24), 8'(rng.range(0, SYMBOLS)), 16'(rng.next32())},
              4'hF, 0);
        2: write(FR_CDR_LOCK, {10'h0, 6'(rng.range(0, 40)), 6'h0, 10'(rng.range(0, 1023))}, 4'hF, 0);
        3, 4: begin
          set_loop(1'b0, cdr_ctrl_reset());
          set_manual_code(rng.range(0, 127));
          cycles(3);
          read_live(1'b1, int'(track_code));
          set_loop(1'b1);
        end
        default: begin
          write(FR_CDR_CTRL, cdr_ctrl_reset() | CDR_CTRL_LOOP, 4'hF, 0);
          write(FR_CDR_FD, cdr_fd_reset(), 4'hF, 0);
          write(FR_CDR_LOCK, cdr_lock_reset(), 4'hF, 0);
        end
      endcase
      cycles(rng.range(10, 200));
    end

    // AFE_LATENCY range while held in reset, entered from manual mode
    set_loop(1'b0);
    cycles(3);
    set_dp_reset(1'b1);
    write(FR_AFE_LATENCY, 8, 4'hF, 0);
    for (int latency = 0; latency < 16; latency++) begin
      write(FR_AFE_LATENCY, latency, 4'hF, latency >= 1 && latency <= 8 ? 0 : 1);
      read_expect(FR_AFE_LATENCY, latency >= 1 && latency <= 8 ? latency : 8);
      write(FR_AFE_LATENCY, 8, 4'hF, 0);
    end
    write(FR_AFE_LATENCY, 2, 4'hF, 0);
    read(FR_CDR_PHASE, value, 0);
    drain();
    check_accounting(1'b1);
    pass(1000, 200);
  endtask

  // ==========================================================================
  // Exit run of the rotation vote
  // ==========================================================================
  // Takeovers at -200 ppm with CLOSE_WORDS set in manual mode to four values
  // from seed - 1 on (0 acts as 1), then values lowered under a running exit
  // run
  task test_close_words();
    start_lock_link();
    for (int close_words = seed - 1; close_words < seed + 3; close_words++) begin
      set_loop(1'b0);
      write(FR_CDR_FD, {4'h0, 4'(close_words), 8'(3 * SYMBOLS / 4), 16'h8000}, 4'hF, 0);
      set_manual_code(64);
      cycles(4);
      set_loop(1'b1);
      cycles(1500);
    end
    write(FR_CDR_FD, cdr_fd_reset(), 4'hF, 0);
    cycles(300);
    for (int round = 0; round < 20; round++) begin
      write(FR_CDR_FD, {4'h0, 4'(rng.range(1, 3)), 8'(SYMBOLS), 16'h8000}, 4'hF, 0);
      cycles(rng.range(1, 10));
      write(FR_CDR_FD, cdr_fd_reset(), 4'hF, 0);
      cycles(rng.range(20, 100));
    end
    set_loop(1'b0);
    drain();
    check_accounting(1'b1);
    pass(6000);
  endtask

  // ==========================================================================
  // Random traffic around the loop
  // ==========================================================================
  // Takeovers, manual ramps across the window, gain and detector settings,
  // snapshots and releases at random. CDR_FD writes and datapath
  // resets are made in manual mode only, and CLOSE_WORDS stays at 2 or more,
  // because tb_close_words and tb_cdr_reset cover those cases.
  task test_random_cdr();
    fr_tb_config config_set;
    counts_t     counts;
    bit          loop;
    int          manual_code;
    reset_block(rng.range(2, 6));
    config_set = lock_config();
    foreach (config_set.tap[k]) config_set.tap[k] += rng.range(-2, 2);
    load_config(config_set);
    write(FR_ALIGN, rng.range(0, SYMBOLS - 1), 4'hF, 0);
    set_dp_reset(1'b0);
    clear_counters();
    loop        = 1'b0;
    manual_code = 0;

    for (int action = 0; action < 400; action++) begin
      case (rng.range(
          0, 11
      ))
        0, 1: begin
          loop = !loop;
          set_loop(loop);
        end
        2: begin
          if (!loop) begin
            ramp_code_by(rng.range(-300, 300), rng.range(1, 63));
            manual_code = int'(track_code);
          end
        end
        3:
        set_loop(loop, cdr_ctrl_word(1'b0, rng.range(0, 4), rng.range(0, 6)));
        4: begin
          if (!loop) begin
            write(FR_CDR_FD, {
                  2'h0, 2'(rng.range(0, 3)), 4'(rng.range(2, 15)), 8'(rng.range(0, SYMBOLS)),
                  16'(rng.next32())}, 4'hF,
                  0);
          end
        end
        5: write(FR_CDR_LOCK, rng.range(0, 1023), 4'hF, 0);
        6: if (!loop) write(FR_CDR_LOCK, {10'h0, 6'(rng.range(0, 40)), 16'(cdr_lock_reset())}, 4'hF, 0);
        7: begin
          if (!loop) begin
            set_dp_reset(1'b1, rng.chance(30));
            if (rng.chance(50)) write(FR_ALIGN, rng.range(0, SYMBOLS - 1), 4'hF, 0);
            cycles(rng.range(0, 10));
            set_dp_reset(1'b0, rng.chance(30));
          end
        end
        8: check_snapshot(counts, rng.chance(50));
        9: begin
          if (loop) read_live();
          else begin
            cycles(3);
            read_live(1'b1, manual_code);
          end
        end
        default: begin
          cycles(rng.range(1, 100));
          read_any();
        end
      endcase
    end
    if (loop) set_loop(1'b0);
    cycles(4);
    check_snapshot(counts);
    drain();
    check_accounting(1'b1);
    pass(2000);
  endtask

  // ==========================================================================
  // Forward slips after resets with u above 127
  // ==========================================================================
  // A datapath reset keeps u and rst_n sets it to 0 in the block and the AFE.
  // Both are taken at u = 150 (code 22), where u and the code differ by 128,
  // so a tracker that lost u or kept it through rst_n slips on another word
  // than the AFE. The true phase sits at code 64, so the eye is open where
  // u reaches 192 and the PRBS checker sees the one forward slip.
  localparam int HIGH_U = 150;
  localparam int SLIP_APPROACH = 188;

  function void slip_channel();
    lock_channel(0, 1'b0);
    start_phase = -0.5;
    model_set("delay", start_phase);
    model_set("noise_rms", 0);
  endfunction

  // Even seeds use ALIGN 0, so the forward slip finds the fill at 0 and
  // drops valid for a clock
  task bring_up_slip_link();
    set_afe_latency();
    load_config(lock_config());
    write(FR_ALIGN, seed % 2 == 0 ? 0 : rng.range(1, SYMBOLS - 1), 4'hF, 0);
    set_dp_reset(1'b0);
    cycles(20);
  endtask

  task reach_high_u();
    ramp_code(HIGH_U, 20);
    cycles(4);
    require(track_unwrapped == HIGH_U && int'(code_now) == HIGH_U - 128, $sformatf(
            "manual ramp ended at u = %0d, code %0d", track_unwrapped, code_now));
    require(forward_slips == 0 && backward_slips == 0, "slip on the way to u = 150");
  endtask

  // From u = 188 in single codes to 198, across the forward slip at 192
  task cross_forward_slip(int from_edge);
    counts_t counts;
    data_t   status;
    int      forward_before;
    string   after;
    after = base_name == "tb_slip_after_rst_n" ? "rst_n" : "a datapath reset";
    require(track_unwrapped == SLIP_APPROACH, $sformatf(
            "u = %0d before the slip, not %0d", track_unwrapped, SLIP_APPROACH));

    // The words sampled on the way up leave the detector delay first
    cycles(DETECT_WORDS);
    write(FR_PRBS_CTRL, PRBS_CTRL_RESEED | 32'h0004_0040, 4'hF, 0);
    cycles(8);
    clear_counters();
    forward_before = forward_slips;
    ramp_code_by(10, 1);
    cycles(40 + DETECT_WORDS);
    check_snapshot(counts);
    read(FR_STATUS, status, 0);
    $display(
        "tb: slip at u = 192 after %s, AFE latency %0d: %0d forward, %0d backward slips, %0d dropped clocks, %0d PRBS errors in %0d bits, %0d reseeds",
        after, afe_latency,
        counts.slip_forward, counts.slip_backward, counts.dropped, counts.prbs_err,
        counts.prbs_bits, counts.prbs_reseed);
    require(counts.dropped == (loop_align == 0 ? 1 : 0), $sformatf(
            "%0d dropped clocks with ALIGN %0d", counts.dropped, loop_align));
    require(counts.slip_forward == 1 && counts.slip_backward == 0, $sformatf(
            "%0d forward and %0d backward slips from u = 188 to 198",
            counts.slip_forward,
            counts.slip_backward
            ));
    require(forward_slips == forward_before + 1, "the AFE did not slip once at u = 192");
    require((status & STATUS_PRBS_LOCKED) != 0, "PRBS not locked after the forward slip");
    require(counts.prbs_err == 0 && counts.prbs_reseed == 0, $sformatf(
            "%0d PRBS errors and %0d reseeds across the forward slip",
            counts.prbs_err,
            counts.prbs_reseed
            ));
    require(counts.words > 0 && counts.prbs_bits == counts.words * bits_per_word(1'b0), $sformatf(
            "%0d PRBS bits checked in %0d words", counts.prbs_bits, counts.words));
    drain();
    check_accounting(1'b0, from_edge);
    require(rx_gaps_slip == 0 && backward_slips == 0, "symbol lost to a backward slip");
  endtask

  task test_slip_after_dp_reset();
    code_t held;
    int    from_edge;
    reset_block(rng.range(2, 6));
    bring_up_slip_link();
    reach_high_u();

    // Datapath reset with the code held
    set_dp_reset(1'b1);
    held = code_now;
    cycles(rng.range(3, 40));
    require(code_now == held, "pi_code moved in the datapath reset");
    set_dp_reset(1'b0);
    from_edge = edge_count;
    cycles(rng.range(4, 20));
    require(code_now == held, "pi_code moved at the release");

    ramp_code(SLIP_APPROACH, 4);
    cycles(4);
    cross_forward_slip(from_edge);
    pass(100);
  endtask

  task test_slip_after_rst_n();
    counts_t counts;
    int      from_edge;
    reset_block(rng.range(2, 6));
    bring_up_slip_link();
    reach_high_u();

    // Warm rst_n, then a ramp from u = 0 that passes code 64 at u = 64. The
    // ramp crosses the middle between two symbols at u = 128, so sampler
    // moves are counted from u = 150 on.
    reset_block(rng.range(1, 5));
    count_from = edge_count;
    require(code_now == 0, "pi_code not 0 after rst_n");
    read_expect(FR_CDR_PHASE, 0);
    read_expect(FR_CNT_SLIP_FWD, 0);
    bring_up_slip_link();
    reach_high_u();
    check_snapshot(counts);
    require(counts.slip_forward == 0 && counts.slip_backward == 0, $sformatf(
            "%0d forward and %0d backward slips from u = 0 to 150 after rst_n",
            counts.slip_forward,
            counts.slip_backward
            ));
    from_edge = edge_count;
    ramp_code(SLIP_APPROACH, 4);
    cycles(4);
    cross_forward_slip(from_edge);
    pass(100);
  endtask

  // ==========================================================================
  // Taps and h1 changed by one apply
  // ==========================================================================
  // On the 1 + 0.9D + 0.18D^2 channel one set inverts the whole channel with
  // h1 at 0, and the other inverts 1 + 0.3D only and leaves a post-cursor of
  // 0.6 to h1 = 77. A word that took the taps of one set and the h1 of the
  // other would err on most outer symbols, so the PRBS checker alone decides.
  localparam int FULL_TAPS[FFE_TAPS] = '{85, -77, 54, -35, 21, -13, 8, -5};
  localparam int POST_TAPS[FFE_TAPS] = '{85, -26, 8, -2, 1, 0, 0, 0};
  localparam int POST_H1 = 77;

  function fr_tb_config equalizer_config(bit with_h1);
    fr_tb_config config_set;
    config_set       = new();
    config_set.order = afe_order;
    foreach (config_set.tap[k]) config_set.tap[k] = with_h1 ? POST_TAPS[k] : FULL_TAPS[k];
    config_set.shift  = 6;
    config_set.cursor = 0;
    config_set.h1     = with_h1 ? POST_H1 : 0;
    return config_set;
  endfunction

  // Taps and h1 into the shadow in random order, then one apply
  task switch_equalizer(bit with_h1);
    fr_tb_config   config_set;
    fr_tb_apb_item item;
    addr_t         addrs      [$];
    data_t         values     [$];
    config_set = equalizer_config(with_h1);
    addrs      = '{FR_FFE_TAP_LO, FR_FFE_TAP_HI, FR_DFE};
    values     = '{config_set.tap_word(0), config_set.tap_word(1), data_t'(config_set.h1 & 8'hFF)};
    for (int i = addrs.size() - 1; i > 0; i--) begin
      int    j;
      addr_t addr;
      data_t value;
      j         = rng.range(0, i);
      addr      = addrs[i];
      value     = values[i];
      addrs[i]  = addrs[j];
      values[i] = values[j];
      addrs[j]  = addr;
      values[j] = value;
    end
    foreach (addrs[i]) write(addrs[i], values[i], 4'hF, 0);
    item = post(1'b1, FR_CTRL, CTRL_APPLY, 4'hF, 0, rng.chance(30) ? 0 : rng.range(0, 12));
    finish(item);
  endtask

  task test_apply_equalizer();
    counts_t counts;
    data_t   status;
    bit      with_h1;
    int      switches[2];
    reset_block(rng.range(2, 6));
    with_h1 = seed % 2 == 0;
    load_config(equalizer_config(with_h1));
    write(FR_ALIGN, rng.range(0, SYMBOLS - 1), 4'hF, 0);
    set_dp_reset(1'b0);
    cycles(20 + DETECT_WORDS);
    write(FR_PRBS_CTRL, PRBS_CTRL_RESEED | 32'h0004_0040, 4'hF, 0);
    cycles(8);
    clear_counters();

    switches = '{0, 0};
    for (int round = 0; round < 48; round++) begin
      with_h1 = !with_h1;
      switch_equalizer(with_h1);
      switches[with_h1]++;
      cycles(rng.range(1, 40));
      if (rng.chance(10)) read_any();
      if (round % 8 == 7) begin
        check_snapshot(counts);
        require(counts.prbs_err == 0, $sformatf(
                "%0d PRBS errors by apply %0d of taps and h1", counts.prbs_err, round + 1));
      end
    end
    cycles(20 + DETECT_WORDS);
    check_snapshot(counts);
    read(FR_STATUS, status, 0);
    $display(
        "tb: equalizer applies, %0d to the h1 set and %0d back: %0d words, %0d PRBS errors in %0d bits, %0d reseeds",
        switches[1], switches[0], counts.words, counts.prbs_err, counts.prbs_bits,
        counts.prbs_reseed);
    require((status & STATUS_PRBS_LOCKED) != 0, "PRBS not locked after the applies");
    require(counts.prbs_err == 0 && counts.prbs_reseed == 0, $sformatf(
            "%0d PRBS errors and %0d reseeds across the applies", counts.prbs_err,
            counts.prbs_reseed));
    require(counts.words > 1000 && counts.prbs_bits == counts.words * bits_per_word(1'b0),
            $sformatf("%0d PRBS bits checked in %0d words", counts.prbs_bits, counts.words));
    drain();
    check_accounting(1'b0);
    pass(1000);
  endtask

  // ==========================================================================
  // FREQ at both limits
  // ==========================================================================
  // NRZ decisions on PAM4 traffic, with h1 far from the post-cursor of the
  // lock channel (h1 of 58), bias T one way at every sampling phase: negative
  // with h1 = 127 and positive with h1 = -100. KI is 0 and KI_OPEN is 0,
  // because these words are never open, so FREQ runs into each limit while the
  // phase rotates through slips. Odd seeds turn the vote off and keep the
  // reset KP, even seeds vote with the largest FD_STEP at KP = 0.
  localparam int FREQ_LIMIT_HIGH = 2 ** 19 - 1;
  localparam int FREQ_LIMIT_LOW = -(2 ** 19);
  localparam int FREQ_REACH_CLOCKS = 6000;
  localparam int FREQ_HOLD_CLOCKS = 600;
  localparam int FREQ_HOLD_BAND = 4096;
  localparam int SATURATION_H1_HIGH = 127;
  localparam int SATURATION_H1_LOW = -100;

  function int model_freq();
    int value;
    void'(fr_rx_apb(model, 0, int'(FR_CDR_FREQ), 0, 0, value));
    return value;
  endfunction

  function int distance(int value, int limit);
    return value > limit ? value - limit : limit - value;
  endfunction

  // One CDR_FREQ read in flight at a time, each checked against the model
  // when it lands
  fr_tb_apb_item freq_read;

  task poll_freq(int limit, bit post_next, inout int reads, inout int reads_at_limit,
                 inout int farthest_read);
    int value;
    if (freq_read != null && freq_read.done) begin
      value = int'(signed'(freq_read.rdata));
      reads++;
      if (value == limit) reads_at_limit++;
      if (distance(value, limit) > farthest_read) farthest_read = distance(value, limit);
      freq_read = null;
    end
    if (freq_read == null && post_next)
      freq_read = post(1'b0, FR_CDR_FREQ, 0, 0, 0, rng.range(0, 3));
  endtask

  // Runs until the model's FREQ reaches the limit, then for the hold clocks,
  // with the design's CDR_FREQ read throughout
  task drive_freq_to(int limit, string side);
    int from_edge;
    int reached;
    int model_at_limit;
    int model_farthest;
    int reads;
    int reads_at_limit;
    int farthest_read;
    int value;
    int ignored[3];
    from_edge = edge_count;
    reached   = 0;
    freq_read = null;
    ignored   = '{0, 0, 0};
    while (edge_count < from_edge + FREQ_REACH_CLOCKS && model_freq() != limit) begin
      cycles(1);
      poll_freq(limit, 1'b1, ignored[0], ignored[1], ignored[2]);
    end
    require(model_freq() == limit, $sformatf(
            "model FREQ %0d after %0d clocks, short of the %s limit %0d",
            model_freq(),
            edge_count - from_edge,
            side,
            limit
            ));
    reached        = edge_count - from_edge;

    // Hold, from the first edge at the limit
    model_at_limit = 0;
    model_farthest = 0;
    reads          = 0;
    reads_at_limit = 0;
    farthest_read  = 0;
    if (freq_read != null) finish(freq_read);
    freq_read = null;
    for (int clock = 0; clock < FREQ_HOLD_CLOCKS; clock++) begin
      value = model_freq();
      if (value == limit) model_at_limit++;
      if (distance(value, limit) > model_farthest) model_farthest = distance(value, limit);
      poll_freq(limit, 1'b1, reads, reads_at_limit, farthest_read);
      cycles(1);
    end
    if (freq_read != null) finish(freq_read);
    poll_freq(limit, 1'b0, reads, reads_at_limit, farthest_read);
    $display(
        "tb: FREQ %s limit %0d reached after %0d clocks, then at it on %0d of %0d clocks and at most %0d away, CDR_FREQ at it on %0d of %0d reads and at most %0d away",
        side, limit, reached, model_at_limit, FREQ_HOLD_CLOCKS, model_farthest, reads_at_limit,
        reads, farthest_read);
    require(model_at_limit * 3 >= FREQ_HOLD_CLOCKS * 2 && model_farthest <= FREQ_HOLD_BAND,
            $sformatf(
            "model FREQ left the %s limit, at it on %0d of %0d clocks, %0d away at most",
            side,
            model_at_limit,
            FREQ_HOLD_CLOCKS,
            model_farthest
            ));
    require(
        reads >= FREQ_HOLD_CLOCKS / 8 && reads_at_limit * 2 >= reads &&
                farthest_read <= FREQ_HOLD_BAND,
        $sformatf(
        "CDR_FREQ at the %s limit on %0d of %0d reads, %0d away at most",
        side,
        reads_at_limit,
        reads,
        farthest_read
        ));
  endtask

  task test_freq_saturation();
    fr_tb_config config_set;
    counts_t     counts;
    data_t       fd;
    int          kp;
    reset_block(rng.range(2, 6));
    config_set     = lock_config();
    config_set.nrz = 1'b1;
    config_set.h1  = SATURATION_H1_HIGH;
    load_config(config_set);
    write(FR_ALIGN, rng.range(0, SYMBOLS - 1), 4'hF, 0);
    set_dp_reset(1'b0);
    clear_counters();
    cycles(10);
    set_manual_code(32);
    cycles(2);
    set_manual_code(64);
    cycles(10);

    // Vote off or at the largest step, integral on every word
    fd = cdr_fd_reset() & ~data_t'(32'h1000_FFFF);
    if (seed % 2 == 0) fd |= 32'h0000_FFFF;
    kp = seed % 2 == 0 ? 0 : int'(cdr_ctrl_reset() >> 4 & 15);
    write(FR_CDR_FD, fd, 4'hF, 0);
    set_loop(1'b1, cdr_ctrl_word(1'b0, kp, 0));
    drive_freq_to(FREQ_LIMIT_LOW, "lower");
    check_snapshot(counts);
    require(counts.slip_backward > 0, "no backward slip on the way to the lower limit");

    // h1 far below the post-cursor, applied under the running loop
    write(FR_DFE, data_t'(8'(SATURATION_H1_LOW)), 4'hF, 0);
    apply();
    drive_freq_to(FREQ_LIMIT_HIGH, "upper");
    check_snapshot(counts);
    $display(
        "tb: FREQ saturation, KP %0d, CDR_FD 0x%08h: %0d forward, %0d backward slips, %0d dropped clocks",
        kp, fd, counts.slip_forward, counts.slip_backward, counts.dropped);
    require(counts.slip_forward > 0, "no forward slip on the way to the upper limit");

    // Manual mode clears FREQ
    set_loop(1'b0);
    cycles(3);
    read_expect(FR_CDR_FREQ, 0);
    drain();
    check_accounting(1'b1);
    pass(1500);
  endtask

  // ==========================================================================
  // Line-code switches under the running loop
  // ==========================================================================
  // The loop tracks the lock channel at +-200 ppm while APPLY switches the
  // line code both ways, with the transmitter switched a few clocks before or
  // after. Before that, a datapath reset lands with an APPLY (odd seeds) or
  // the release does (even seeds), and the loop locks in NRZ with PAM4_ONLY
  // at its reset value. tb_cdr_line_code keeps that value through the
  // switches, and tb_cdr_line_code_toggle writes the other one before the
  // first switch.
  //
  // At every closed-loop update the testbench takes the switch hold from the
  // APPLY edges that changed the line code, the word's line code from the
  // APPLY edges (the set of the ADC word captured LOOP_LATENCY edges before)
  // and the guards from CDR_FD and CDR_LOCK as they stood before the edge,
  // and checks the hold, the held integral and the vote of the model's
  // update. The design follows the model bit for bit through pi_code and the
  // CDR_FREQ and CDR_PHASE reads. Every word of a replaced line code falls in
  // a hold, so the word's own line code and the active mode agree on every
  // other update.
  //
  // From the first read of CDR_LOCKED on, every slot must stay within the
  // lock bound and the sampler must not move. At 16 symbols 200 ppm is a
  // drift of 0.4 code a clock, which the phase path holds without a
  // rotation, so votes are only counted there.
  localparam int SWITCHES = 12;
  localparam int WORD_CODE_LAG = APPLY_LATENCY + LOOP_LATENCY;
  localparam data_t CDR_FD_PAM4_ONLY = 32'h2000_0000;
  localparam data_t CDR_FD_KI_OPEN = 32'h1000_0000;

  typedef struct {
    int held[2];
    int votes[2];
    int words[2];
    int old_words;
    int switch_updates;
  } guard_counts_t;

  // verilog_format: off
  fr_tb_apb_item mode_items     [$];
  bit            mode_item_nrz  [$];
  int            mode_edges     [$];
  bit            mode_nrz       [$];
  fr_tb_apb_item fd_items       [$];
  int            fd_edges       [$];
  data_t         fd_values      [$];
  guard_counts_t guard_counts   [2];
  bit            line_nrz;
  bit            line_tracking;
  int            line_locked_edge;
  int            switch_edge;
  int            switch_lead;
  // verilog_format: on

  // Landed APPLY and CDR_FD writes join the edge lists
  function void take_landings();
    while (mode_items.size() > 0 && mode_items[0].done) begin
      mode_edges.push_back(mode_items[0].edge_landed);
      mode_nrz.push_back(mode_item_nrz[0]);
      void'(mode_items.pop_front());
      void'(mode_item_nrz.pop_front());
    end
    while (fd_items.size() > 0 && fd_items[0].done) begin
      fd_edges.push_back(fd_items[0].edge_landed);
      fd_values.push_back(fd_items[0].wdata);
      void'(fd_items.pop_front());
    end
  endfunction

  function bit nrz_after(int at_edge);
    bit nrz = 1'b0;
    foreach (mode_edges[i]) if (mode_edges[i] <= at_edge) nrz = mode_nrz[i];
    return nrz;
  endfunction

  // An APPLY that changes the line code and lands at E holds the updates at
  // E + 1 to E + SWITCH_HOLD
  function bit switch_held(int at_edge);
    for (int i = 1; i < mode_edges.size(); i++) begin
      if (mode_nrz[i] != mode_nrz[i-1] && at_edge > mode_edges[i] &&
          at_edge <= mode_edges[i] + SWITCH_HOLD) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function data_t fd_after(int at_edge);
    data_t value = cdr_fd_reset();
    foreach (fd_edges[i]) if (fd_edges[i] <= at_edge) value = fd_values[i];
    return value;
  endfunction

  // Held integral and vote of one update under the guards of a line code
  function void judge(bit nrz, data_t fd, bit open, bit ended, int run, int sign, output bit held,
                      output int vote);
    bit guarded;
    int vote_words;
    int lock_words;
    guarded    = !((fd & CDR_FD_PAM4_ONLY) != 0 && nrz);
    vote_words = guarded ? int'(cdr_lock_reset() >> 16 & 32'h3F) : 0;
    lock_words = int'(cdr_lock_reset() & 32'h3FF);
    held       = !open && guarded && (fd & CDR_FD_KI_OPEN) != 0;
    vote       = ended && run >= vote_words && run < lock_words ? sign : 0;
  endfunction

  function void check_update();
    bit    own;
    bit    active;
    bit    switching;
    data_t fd;
    bit    open;
    bit    ended;
    int    run;
    int    sign;
    bit    held;
    int    vote;
    int    half;
    take_landings();
    if (fr_rx_loop_trace(model, TRACE_UPDATE) == 0) return;
    fd        = fd_after(edge_count - 1);
    half      = (fd & CDR_FD_PAM4_ONLY) != 0 ? 1 : 0;
    switching = switch_held(edge_count);
    require(fr_rx_loop_trace(model, TRACE_SWITCH) == int'(switching), $sformatf(
            "edge %0d: switch hold %0d, the APPLY edges give %0d",
            edge_count,
            fr_rx_loop_trace(model, TRACE_SWITCH),
            switching
            ));
    if (switching) begin
      require(fr_rx_loop_trace(model, TRACE_VALID) == 0 && fr_rx_loop_trace(model, TRACE_VOTE) == 0,
              $sformatf("edge %0d: an update in a switch hold took its word", edge_count));
      guard_counts[half].switch_updates++;
      return;
    end
    if (fr_rx_loop_trace(model, TRACE_VALID) == 0) return;
    own    = nrz_after(edge_count - WORD_CODE_LAG);
    active = nrz_after(edge_count - 1);
    open   = fr_rx_loop_trace(model, TRACE_OPEN) != 0;
    ended  = fr_rx_loop_trace(model, TRACE_ENDED) != 0;
    run    = fr_rx_loop_trace(model, TRACE_RUN);
    sign   = fr_rx_loop_trace(model, TRACE_SIGN);
    judge(own, fd, open, ended, run, sign, held, vote);
    require(fr_rx_loop_trace(model, TRACE_NRZ) == int'(own), $sformatf(
            "edge %0d: the word reaching the loop carries NRZ %0d, its set has %0d",
            edge_count,
            fr_rx_loop_trace(model, TRACE_NRZ),
            own
            ));
    require(fr_rx_loop_trace(model, TRACE_HELD) == int'(held) &&
                fr_rx_loop_trace(model, TRACE_VOTE) == vote, $sformatf(
            "edge %0d: %s word, open %0d, run %0d: held %0d vote %0d, its guards give %0d and %0d",
            edge_count,
            own ? "NRZ" : "PAM4",
            open,
            run,
            fr_rx_loop_trace(model, TRACE_HELD),
            fr_rx_loop_trace(model, TRACE_VOTE),
            held,
            vote
            ));
    guard_counts[half].words[own]++;
    if (held) guard_counts[half].held[own]++;
    if (vote != 0) guard_counts[half].votes[own]++;
    if (own != active) guard_counts[half].old_words++;
  endfunction

  task step(int count = 1);
    repeat (count) begin
      cycles(1);
      check_update();
    end
  endtask

  task wait_item(fr_tb_apb_item item);
    while (!item.done) step();
  endtask

  // Runs with CDR_FREQ, CDR_PHASE and STATUS read throughout, and notes the
  // first read after the takeover in NRZ that shows CDR_LOCKED
  task run_checked(int clocks);
    fr_tb_apb_item item;
    int            last_edge;
    addr_t         addr;
    last_edge = edge_count + clocks;
    while (edge_count < last_edge) begin
      case (rng.range(0, 3))
        0, 1:    addr = FR_CDR_FREQ;
        2:       addr = FR_CDR_PHASE;
        default: addr = FR_STATUS;
      endcase
      item = post(1'b0, addr, 0, 0, 0, rng.range(0, 6));
      wait_item(item);
      if (addr == FR_STATUS && line_tracking && line_locked_edge == 0 &&
          (item.rdata & STATUS_CDR_LOCKED) != 0) begin
        line_locked_edge = item.edge_landed;
      end
    end
  endtask

  function fr_tb_apb_item post_apply(bit nrz, data_t ctrl);
    fr_tb_apb_item item;
    void'(post(1'b1, FR_MODE, nrz ? MODE_NRZ : 0, 4'hF, 0, 0));
    item = post(1'b1, FR_CTRL, ctrl | CTRL_APPLY, 4'hF, 0, 0);
    mode_items.push_back(item);
    mode_item_nrz.push_back(nrz);
    return item;
  endfunction

  task write_fd(data_t value);
    fr_tb_apb_item item;
    item = post(1'b1, FR_CDR_FD, value, 4'hF, 0, 0);
    fd_items.push_back(item);
    wait_item(item);
  endtask

  // The transmitter leads the first word of the new set by lead clocks, or
  // follows it when lead is negative
  task switch_line_code(bit nrz, int lead);
    fr_tb_apb_item item;
    real           largest;
    real           rms;
    if (switch_edge > 0) begin
      phase_figures(switch_edge, edge_count - 1, largest, rms);
      $display("tb: switch to %s at edge %0d, transmitter lead %0d: largest error %.4f UI up to the next",
               line_nrz ? "NRZ" : "PAM4", switch_edge, switch_lead, largest);
    end
    if (lead > 0) begin
      set_transmitter(nrz, 1'b0, 1'b0);
      step(lead);
    end
    item = post_apply(nrz, 0);
    wait_item(item);
    switch_edge = item.edge_landed;
    switch_lead = lead;
    void'(fr_model_true_phase(model));
    if (lead <= 0) begin
      step(APPLY_LATENCY - lead);
      set_transmitter(nrz, 1'b0, 1'b0);
    end
    line_nrz = nrz;
  endtask

  task test_cdr_line_code(bit toggle);
    fr_tb_apb_item item;
    data_t         fd;
    data_t         status;
    real           true_phases[2];
    real           largest;
    real           rms;
    real           dummy;
    int            settled;
    int            half;
    start_lock_link();
    true_phases[0] = true_phase;
    fd             = cdr_fd_reset();
    mode_edges.push_back(0);
    mode_nrz.push_back(1'b0);
    line_nrz = 1'b0;
    write_fd(fd);
    set_loop(1'b1);
    run_checked(rng.range(200, 400));

    // Datapath reset with an APPLY to NRZ, released with a second APPLY on
    // even seeds
    set_transmitter(1'b1, 1'b0, 1'b0);
    if (seed % 2 == 1) begin
      item = post_apply(1'b1, CTRL_DP_RESET);
      wait_item(item);
      note_dp_reset(item, 1'b1);
      step(rng.range(2, 20));
      item = post_dp_reset(1'b0, 1'b0, 0);
    end else begin
      item = post_dp_reset(1'b1, 1'b0, 0);
      wait_item(item);
      note_dp_reset(item, 1'b1);
      step(rng.range(2, 20));
      item = post_apply(1'b1, 0);
    end
    wait_item(item);
    note_dp_reset(item, 1'b0);
    line_nrz       = 1'b1;
    line_tracking  = 1'b1;
    takeover_edge  = item.edge_landed;
    true_phases[1] = fr_model_true_phase(model);
    run_checked(LOCK_HOLD_FROM);
    require(line_locked_edge > 0, $sformatf(
            "CDR_LOCKED not read within %0d clocks of the takeover in NRZ", LOCK_HOLD_FROM));

    // Switches both ways
    if (toggle) fd ^= CDR_FD_PAM4_ONLY;
    half = (fd & CDR_FD_PAM4_ONLY) != 0 ? 1 : 0;
    write_fd(fd);
    for (int round = 0; round < SWITCHES; round++) begin
      if (line_nrz) switch_line_code(1'b0, rng.range(1, 6));
      else switch_line_code(1'b1, rng.range(-5, 5));
      run_checked(rng.range(150, 400));
    end
    run_checked(200);

    // Figures over the tracking run
    phase_figures(line_locked_edge, edge_count - 1, largest, dummy);
    phase_figures(takeover_edge + LOCK_RMS_FROM, edge_count - 1, dummy, rms);
    settled = settle_edge(takeover_edge + 1, edge_count - 1, LOCK_BOUND) - takeover_edge;
    $display(
        "tb: line-code switches, %0d symbols, %0d ppm, PAM4_ONLY %0d, true phase %.4f UI in PAM4 and %.4f UI in NRZ: CDR_LOCKED read at clock %0d, within 1/16 UI from clock %0d, largest error %.4f UI from the lock, RMS %.4f UI from clock %0d to %0d",
        SYMBOLS, ppm, half, true_phases[0], true_phases[1], line_locked_edge - takeover_edge,
        settled, largest, rms, LOCK_RMS_FROM, edge_count - 1 - takeover_edge);
    for (int index = 0; index < 2; index++) begin
      $display(
          "tb: PAM4_ONLY %0d: %0d PAM4 and %0d NRZ words, held %0d and %0d, votes %0d and %0d, %0d updates in switch holds, %0d words of a replaced line code outside them",
          index, guard_counts[index].words[0], guard_counts[index].words[1],
          guard_counts[index].held[0], guard_counts[index].held[1], guard_counts[index].votes[0],
          guard_counts[index].votes[1], guard_counts[index].switch_updates,
          guard_counts[index].old_words);
      require(guard_counts[index].old_words == 0, $sformatf(
              "PAM4_ONLY %0d: a word of a replaced line code reached the loop outside a switch hold",
              index));
    end
    require(guard_counts[half].words[0] > 0 && guard_counts[half].words[1] > 0, $sformatf(
            "PAM4_ONLY %0d saw no word of one line code", half));
    require(guard_counts[half].switch_updates >= SWITCHES * SWITCH_HOLD, $sformatf(
            "%0d updates in switch holds, %0d switches", guard_counts[half].switch_updates,
            SWITCHES));
    require(guard_counts[0].held[0] + guard_counts[0].held[1] + guard_counts[1].held[0] > 0,
            "no integral was held");
    if (SYMBOLS >= 32) begin
      require(guard_counts[0].votes[0] + guard_counts[0].votes[1] + guard_counts[1].votes[0] +
                  guard_counts[1].votes[1] > 0, "no vote");
    end
    require(largest <= LOCK_BOUND, $sformatf(
            "phase error %.4f UI after CDR_LOCKED was read at clock %0d, the bound is 1/16 UI",
            largest, line_locked_edge - takeover_edge));
    require(rms <= RMS_BOUND, $sformatf(
            "RMS phase error %.4f UI from clock %0d, the target is 1/32 UI", rms, LOCK_RMS_FROM));

    item = post(1'b0, FR_STATUS, 0, 0, 0, 0);
    wait_item(item);
    status = item.rdata;
    require((status & STATUS_CDR_LOCKED) != 0, "CDR_LOCKED low at the end of the switches");
    step(RX_LATENCY + DETECT_DELAY + COUNT_LATENCY + 8);
    check_accounting(1'b0, line_locked_edge);
    pass(4000);
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================
  function void setup();
    take_latency_suffix();
    case (base_name)
      "tb_lock_plus":                                lock_channel(200, 1'b1);
      "tb_lock_minus":                               lock_channel(-200, 1'b1);
      "tb_loop_latency":                             latency_channel();
      "tb_slip_after_dp_reset", "tb_slip_after_rst_n": slip_channel();
      "tb_apply_equalizer":                          start("tb_equalizer_switch.scn");
      "tb_wrap_full_scale": begin
        start("tb_full_scale.scn");
        ppm = seed % 2 == 0 ? -200 : 200;
        model_set("ppm", ppm);
        watchdog_limit = 40000;
      end
      "tb_boundary_park", "tb_boundary_park_jitter": lock_channel(0, 1'b0);
      "tb_manual_steps": begin
        lock_channel(0, 1'b1);
        if (seed % 2 == 0) begin
          afe_latency = seed % 4 == 2 ? 7 : 3;
          model_set("afe_latency", afe_latency);
        end
      end
      "tb_drift_loss":                               lock_channel(200, 1'b1);
      "tb_step_half_ui":                             lock_channel(0, 1'b1);
      "tb_bubbles": begin
        lock_channel(seed % 2 == 0 ? 0 : -200, 1'b1);
        model_set("noise_rms", 0);
      end
      "tb_cdr_reset":                                lock_channel(seed % 2 == 0 ? -200 : 200, 1'b1);
      "tb_cdr_registers":                            lock_channel(seed % 2 == 0 ? -200 : 200, 1'b1);
      "tb_close_words":                              lock_channel(-200, 1'b1);
      "tb_freq_saturation":                          lock_channel(0, 1'b1);
      "tb_cdr_line_code", "tb_cdr_line_code_toggle": lock_channel(seed % 2 == 0 ? -200 : 200, 1'b1);
      "tb_random_cdr": begin
        lock_channel(rng.range(-200, 200), 1'b1);
        set_mismatch();
        apb_idle_max     = rng.range(1, 8);
        apb_busy_percent = rng.range(10, 90);
      end
      default:                                       super.setup();
    endcase
    if (base_name != test_name) model_set("afe_latency", afe_latency);
  endfunction

  task run();
    case (base_name)
      "tb_lock_plus", "tb_lock_minus":               test_lock();
      "tb_loop_latency":                             test_loop_latency();
      "tb_slip_after_dp_reset":                      test_slip_after_dp_reset();
      "tb_slip_after_rst_n":                         test_slip_after_rst_n();
      "tb_apply_equalizer":                          test_apply_equalizer();
      "tb_wrap_full_scale":                          test_wrap_full_scale();
      "tb_boundary_park", "tb_boundary_park_jitter": test_boundary_park();
      "tb_manual_steps":                             test_manual_steps();
      "tb_step_half_ui":                             test_step_half_ui();
      "tb_drift_loss":                               test_drift_loss();
      "tb_bubbles":                                  test_bubbles();
      "tb_cdr_reset":                                test_cdr_reset();
      "tb_cdr_registers":                            test_cdr_registers();
      "tb_random_cdr":                               test_random_cdr();
      "tb_close_words":                              test_close_words();
      "tb_freq_saturation":                          test_freq_saturation();
      "tb_cdr_line_code":                            test_cdr_line_code(1'b0);
      "tb_cdr_line_code_toggle":                     test_cdr_line_code(1'b1);
      default:                                       super.run();
    endcase
  endtask

endclass
