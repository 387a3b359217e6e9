// ============================================================================
// fr_tb_cdr_spec.svh
// Clock recovery reference and its closed-loop tests
// ============================================================================

localparam int SPEC_PHASE_SPAN = 2 ** 16;
localparam int SPEC_FREQ_HIGH = 2 ** 19 - 1;
localparam int SPEC_FREQ_LOW = -(2 ** 19);
localparam int SPEC_FREQ_TO_PHASE = 7;
localparam int SPEC_OPEN_ERROR = 12;
localparam int SPEC_FFE_SPAN = 2 * (FFE_TAPS - 1);
localparam int SPEC_LOCK_CLOCKS = 4000;
localparam int SPEC_REACH_CLOCKS = 6000;
localparam int SPEC_HOLD_CLOCKS = 600;

// Detector sums of one aligned word as the loop update takes them
typedef struct {
  bit     valid;
  longint detector;
  int     open_count;
} spec_word_t;

class fr_tb_cdr_spec extends fr_tb_unit_tests;

  // verilog_format: off
  // Only the tests of this class run the reference
  bit          spec_on;

  // Registers as they stood after the last edge taken
  data_t       spec_image       [addr_t];
  data_t       spec_mask        [addr_t];
  bit          spec_dp_reset;
  int          spec_release_edge;
  int          spec_fill_align;
  int          spec_switch_edge;
  fr_tb_config spec_sets        [$];
  int          spec_set_edges   [$];

  // Datapath state carried from word to word
  int          spec_held        [$];
  int          spec_history     [$];
  int          spec_d_last;
  int          spec_z_last;
  spec_word_t  spec_pending     [int];

  // Loop registers and vote state
  int          spec_phase;
  int          spec_freq;
  bit          spec_inside;
  bit          spec_entry_neg;
  bit          spec_exit_neg;
  int          spec_open_run;
  int          spec_closed_run;

  // Figures of the run
  int          spec_updates;
  int          spec_words;
  int          spec_open_words;
  int          spec_integral_held;
  int          spec_fires;
  int          spec_fires_past;
  int          spec_votes_up;
  int          spec_votes_down;
  int          spec_votes_at_bound;
  int          spec_clamp_high;
  int          spec_clamp_low;
  int          spec_manual_edges;
  int          spec_reset_edges;
  int          spec_locked_edges;
  int          spec_reads;
  int          spec_codes;
  // verilog_format: on

  function new(string test_name, int unsigned seed, string cases_dir);
    reg_row_t rows[$];
    super.new(test_name, seed, cases_dir);
    spec_on = test_name.len() > 12 && test_name.substr(0, 11) == "tb_cdr_spec_";
    register_table(rows);
    foreach (rows[i]) if (!rows[i].read_only) spec_mask[rows[i].addr] = rows[i].writable;
    spec_updates        = 0;
    spec_words          = 0;
    spec_open_words     = 0;
    spec_integral_held  = 0;
    spec_fires          = 0;
    spec_fires_past     = 0;
    spec_votes_up       = 0;
    spec_votes_down     = 0;
    spec_votes_at_bound = 0;
    spec_clamp_high     = 0;
    spec_clamp_low      = 0;
    spec_manual_edges   = 0;
    spec_reset_edges    = 0;
    spec_locked_edges   = 0;
    spec_reads          = 0;
    spec_codes          = 0;
    spec_reset();
  endfunction

  // ==========================================================================
  // Register state
  // ==========================================================================
  function void spec_reset();
    reg_row_t    rows [$];
    fr_tb_config reset_set;
    register_table(rows);
    spec_image.delete();
    foreach (rows[i]) if (!rows[i].read_only) spec_image[rows[i].addr] = rows[i].reset;
    spec_dp_reset     = 1'b1;
    spec_release_edge = 0;
    spec_fill_align   = 0;
    spec_switch_edge  = -SWITCH_HOLD - 1;
    reset_set         = new();
    spec_sets.delete();
    spec_set_edges.delete();
    spec_sets.push_back(reset_set);
    spec_set_edges.push_back(0);
    spec_pending.delete();
    spec_phase = 0;
    spec_freq  = 0;
    spec_clear_vote();
  endfunction

  function void spec_clear_vote();
    spec_inside     = 1'b0;
    spec_entry_neg  = 1'b0;
    spec_exit_neg   = 1'b0;
    spec_open_run   = 0;
    spec_closed_run = 0;
  endfunction

  function int spec_field(addr_t addr, int low, int width);
    data_t value;
    value = spec_image[addr] >> low;
    return int'(value & ((32'h1 << width) - 1));
  endfunction

  function int spec_signed_byte(addr_t addr, int index);
    return int'(signed'(spec_image[addr][8*index+:8]));
  endfunction

  // The active set that an APPLY makes of the shadow. With every adaptation
  // disabled the active set equals the shadow after each APPLY.
  function fr_tb_config spec_set_of_shadow();
    fr_tb_config set;
    set     = new();
    set.nrz = spec_image[FR_MODE][0];
    set.agc = spec_field(FR_AGC, 0, 8);
    for (int g = 0; g < GROUPS; g++) begin
      set.order[g]       = spec_field(FR_ORDER, 4 * g, 3);
      set.trim_offset[g] = spec_signed_byte(FR_TRIM + addr_t'(4 * g), 0);
      set.trim_gain[g]   = spec_field(FR_TRIM + addr_t'(4 * g), 8, 8);
    end
    for (int k = 0; k < FFE_TAPS; k++) begin
      set.tap[k] = spec_signed_byte(k < 4 ? FR_FFE_TAP_LO : FR_FFE_TAP_HI, k % 4);
    end
    set.shift  = spec_field(FR_FFE_CTRL, 0, 4);
    set.cursor = spec_field(FR_FFE_CTRL, 8, 3);
    set.h1     = spec_signed_byte(FR_DFE, 0);
    for (int j = 0; j < THRESHOLDS; j++) set.thresh[j] = spec_signed_byte(FR_THRESH, j);
    return set;
  endfunction

  // The active set as it stood after an edge
  function fr_tb_config spec_set_after(int at_edge);
    fr_tb_config set;
    set = spec_sets[0];
    foreach (spec_set_edges[i]) if (spec_set_edges[i] <= at_edge) set = spec_sets[i];
    return set;
  endfunction

  function void spec_take_write(fr_tb_apb_item item, int at_edge);
    addr_t addr;
    data_t merged;
    addr = {item.addr[APB_ADDR_W-1:2], 2'b00};
    if (!spec_mask.exists(addr)) return;
    merged = merge_strobes(spec_image[addr], item.wdata, item.strb) & spec_mask[addr];
    case (addr)
      FR_CTRL: begin
        if (!item.strb[0]) return;
        if (item.wdata[1]) begin
          spec_sets.push_back(spec_set_of_shadow());
          spec_set_edges.push_back(at_edge);
          if (spec_sets[$].nrz != spec_sets[$-1].nrz) spec_switch_edge = at_edge;
        end
        if (item.wdata[0] && !spec_dp_reset) begin
          spec_dp_reset = 1'b1;
          spec_pending.delete();
        end else if (!item.wdata[0] && spec_dp_reset) begin
          spec_dp_reset     = 1'b0;
          spec_release_edge = at_edge;
        end
      end
      FR_ORDER: if (order_is_permutation(merged)) spec_image[addr] = merged;
      FR_ALIGN: if (int'(merged[6:0]) < SYMBOLS) spec_image[addr] = merged;
      FR_AFE_LATENCY: ;
      FR_ADAPT_CTRL: begin
        spec_image[addr] = merged;
        if (merged != 0) fail("the clock recovery reference runs with the adaptation disabled");
      end
      default: spec_image[addr] = merged;
    endcase
  endfunction

  // Reads land with the value as it stood before the edge
  function void spec_check_read(fr_tb_apb_item item, int at_edge);
    addr_t addr;
    data_t expected;
    data_t mask;
    string name;
    addr = {item.addr[APB_ADDR_W-1:2], 2'b00};
    mask = '1;
    case (addr)
      FR_CDR_PHASE: begin
        expected = data_t'(spec_phase);
        name     = "CDR_PHASE";
      end
      FR_CDR_FREQ: begin
        expected = data_t'(spec_freq);
        name     = "CDR_FREQ";
      end
      FR_STATUS: begin
        expected = spec_locked() ? STATUS_CDR_LOCKED : 0;
        mask     = STATUS_CDR_LOCKED;
        name     = "STATUS.CDR_LOCKED";
      end
      FR_CDR_MANUAL, FR_CDR_CTRL, FR_CDR_FD, FR_CDR_LOCK: begin
        expected = spec_image[addr];
        name     = $sformatf("register 0x%03h", addr);
      end
      default: return;
    endcase
    spec_reads++;
    if ((item.rdata & mask) !== (expected & mask)) begin
      fail($sformatf(
           "edge %0d: %s read 0x%08h, the clock recovery reference gives 0x%08h (%s)",
           at_edge,
           name,
           item.rdata & mask,
           expected & mask,
           spec_state()
           ));
    end
  endfunction

  function string spec_state();
    return $sformatf(
        "PHASE 0x%04h FREQ %0d, vote inside %0d entry %0d exit %0d open run %0d closed run %0d",
        spec_phase,
        spec_freq,
        spec_inside,
        spec_entry_neg,
        spec_exit_neg,
        spec_open_run,
        spec_closed_run
    );
  endfunction

  function bit spec_locked();
    return spec_inside && spec_open_run >= spec_field(FR_CDR_LOCK, 0, LOCK_WORDS_W);
  endfunction

  // ==========================================================================
  // Datapath of one accepted ADC word
  // ==========================================================================
  function int spec_mark(int d);
    return 2 * d - 3;
  endfunction

  // Trim, order, forward slip and alignment, then the FFE, the DFE and the
  // detector sums of the aligned word it completes, if any
  function void spec_take_word(adc_word_t samples, int at_edge);
    fr_tb_config trim_set;
    fr_tb_config set;
    int          ordered  [                SYMBOLS];
    int          aligned  [                SYMBOLS];
    int          window   [SYMBOLS + SPEC_FFE_SPAN];
    int          slip;
    spec_word_t  word;
    if (spec_dp_reset || spec_release_edge == 0) return;
    if (at_edge < spec_release_edge + RELEASE_LATENCY) return;

    // Release: zero history, ALIGN zero samples held
    slip = slip_of_word.exists(at_edge) ? slip_of_word[at_edge] : 0;
    if (at_edge == spec_release_edge + RELEASE_LATENCY) begin
      slip = 0;
      spec_held.delete();
      repeat (spec_fill_align) spec_held.push_back(0);
      spec_history.delete();
      repeat (SPEC_FFE_SPAN) spec_history.push_back(0);
      spec_d_last = 0;
      spec_z_last = 0;
    end

    // Trim with the set after edge t - 3, then order
    trim_set = spec_set_after(at_edge - APPLY_LATENCY);
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < GROUP_SAMPLES; j++) begin
        ordered[GROUPS*j+trim_set.order[g]] = trim_sample(
            int'(signed'(samples[g][j])),
            trim_set.trim_offset[g],
            trim_set.trim_gain[g],
            trim_set.agc
        );
      end
    end

    // Slip stage and alignment buffer
    for (int i = slip > 0 ? 1 : 0; i < SYMBOLS; i++) spec_held.push_back(ordered[i]);
    if (spec_held.size() < SYMBOLS) return;
    foreach (aligned[i]) aligned[i] = spec_held.pop_front();

    // FFE over the previous 14 aligned samples and this word
    set = trim_set;
    foreach (spec_history[k]) window[k] = spec_history[k];
    foreach (aligned[i]) window[SPEC_FFE_SPAN+i] = aligned[i];
    word.valid      = 1'b1;
    word.detector   = 0;
    word.open_count = 0;
    for (int i = 0; i < SYMBOLS; i++) begin
      longint acc;
      int     y;
      int     d;
      int     z;
      int     e;
      acc = 0;
      for (int k = 0; k < FFE_TAPS; k++) begin
        acc += longint'(set.tap[k]) * window[i+FFE_TAPS-1+set.cursor-k];
      end
      y = saturate8(round_shift(acc, set.shift));

      // DFE and detector
      d = slicer(set, y, spec_d_last);
      z = y - post_cursor(set, spec_d_last);
      e = z - level_of(d);
      word.detector += longint'(z * spec_mark(spec_d_last)) - longint'(spec_z_last * spec_mark(d));
      if (e > -SPEC_OPEN_ERROR && e < SPEC_OPEN_ERROR) word.open_count++;
      spec_d_last = d;
      spec_z_last = z;
    end
    for (int k = 0; k < SPEC_FFE_SPAN; k++) spec_history[k] = window[SYMBOLS+k];
    spec_pending[at_edge+LOOP_LATENCY] = word;
    spec_words++;
  endfunction

  // ==========================================================================
  // Loop update
  // ==========================================================================
  // Rotation vote on one valid word. A CLOSE_WORDS lowered under a running
  // exit run fires on the next closed word.
  function int spec_vote(bit open, bit neg, bit guarded);
    int lock_words;
    int close_words;
    int least;
    int vote;
    lock_words  = spec_field(FR_CDR_LOCK, 0, LOCK_WORDS_W);
    close_words = spec_field(FR_CDR_FD, 24, CLOSE_WORDS_W);
    if (close_words == 0) close_words = 1;
    least = guarded ? spec_field(FR_CDR_LOCK, 16, VOTE_WORDS_W) : 0;
    if (!spec_inside) begin
      if (open) begin
        spec_inside     = 1'b1;
        spec_entry_neg  = neg;
        spec_open_run   = 1;
        spec_closed_run = 0;
      end
      return 0;
    end
    if (open) begin
      spec_closed_run = 0;
      spec_open_run   = spec_open_run + 1 < lock_words ? spec_open_run + 1 : lock_words;
      return 0;
    end
    if (spec_closed_run == 0) spec_exit_neg = neg;
    spec_closed_run++;
    if (spec_closed_run < close_words) return 0;
    if (spec_closed_run > close_words) spec_fires_past++;
    vote = 0;
    if (least <= spec_open_run && spec_open_run < lock_words) begin
      if (spec_entry_neg && !spec_exit_neg) vote = 1;
      if (!spec_entry_neg && spec_exit_neg) vote = -1;
    end
    spec_fires++;
    if (vote != 0 && spec_open_run == least) spec_votes_at_bound++;
    if (vote > 0) spec_votes_up++;
    if (vote < 0) spec_votes_down++;
    spec_inside     = 1'b0;
    spec_open_run   = 0;
    spec_closed_run = 0;
    return vote;
  endfunction

  // The update of one edge, from the registers as they stood before it. The
  // loop runs at the edges whose state before them has DP_IN_RESET at 0,
  // which after a release landing at R is from edge R + 3 on.
  function void spec_update(int at_edge);
    spec_word_t word;
    bit         running;
    bit         guarded;
    bit         open;
    bit         integrate;
    int         vote;
    int         kp;
    int         ki;
    longint     phase_sum;
    longint     freq_sum;
    running = !spec_dp_reset && spec_release_edge > 0 &&
        at_edge >= spec_release_edge + RELEASE_LATENCY;
    if (!running) begin
      spec_freq = 0;
      spec_clear_vote();
      spec_reset_edges++;
      return;
    end
    if (!spec_image[FR_CDR_CTRL][0]) begin
      spec_phase = spec_field(FR_CDR_MANUAL, 0, CODE_W) << PHASE_FRAC;
      spec_freq  = 0;
      spec_clear_vote();
      spec_pending.delete(at_edge);
      spec_manual_edges++;
      return;
    end

    word = '{1'b0, 0, 0};
    if (spec_pending.exists(at_edge)) begin
      word = spec_pending[at_edge];
      spec_pending.delete(at_edge);
    end

    // An APPLY that changed the line code turns the next words into bubbles
    if (at_edge > spec_switch_edge && at_edge <= spec_switch_edge + SWITCH_HOLD) begin
      word = '{1'b0, 0, 0};
    end
    guarded = !(spec_image[FR_CDR_FD][29] && spec_sets[$].nrz);
    open    = word.open_count >= spec_field(FR_CDR_FD, 16, OPEN_MIN_W);
    vote    = word.valid ? spec_vote(open, word.detector < 0, guarded) : 0;
    if (word.valid && guarded && spec_image[FR_CDR_FD][28]) integrate = open;
    else integrate = word.valid;
    if (word.valid && open) spec_open_words++;
    if (word.valid && !integrate) spec_integral_held++;

    kp = spec_field(FR_CDR_CTRL, 4, SHIFT_W);
    ki = spec_field(FR_CDR_CTRL, 8, SHIFT_W);
    phase_sum = longint'(spec_phase) + (word.valid ? word.detector >>> kp : 0) +
        longint'(spec_freq >>> SPEC_FREQ_TO_PHASE);
    freq_sum = longint'(spec_freq) + (integrate ? word.detector >>> ki : 0) +
        longint'(vote) * spec_field(FR_CDR_FD, 0, FD_STEP_W);
    spec_phase = int'(((phase_sum % SPEC_PHASE_SPAN) + SPEC_PHASE_SPAN) % SPEC_PHASE_SPAN);
    if (freq_sum > SPEC_FREQ_HIGH) begin
      spec_freq = SPEC_FREQ_HIGH;
      spec_clamp_high++;
    end else if (freq_sum < SPEC_FREQ_LOW) begin
      spec_freq = SPEC_FREQ_LOW;
      spec_clamp_low++;
    end else begin
      spec_freq = int'(freq_sum);
    end
    spec_updates++;
  endfunction

  // Called by the cycle loop at every falling edge, after the slip tracker
  // has taken pi_code and before the testbench accepts the word
  function void cdr_spec_edge(adc_word_t samples, code_t code, fr_tb_apb_item item, bit in_reset);
    int at_edge;
    if (!spec_on) return;
    at_edge = edge_count;
    if (in_reset) begin
      spec_reset();
    end else begin
      if (item != null && !item.write) spec_check_read(item, at_edge);
      spec_update(at_edge);
      if (item != null && item.write) spec_take_write(item, at_edge);
      if (!spec_dp_reset && at_edge == spec_release_edge + 2) begin
        spec_fill_align = spec_field(FR_ALIGN, 0, ALIGN_W);
      end
    end
    if (code !== code_t'(spec_phase >> PHASE_FRAC)) begin
      fail($sformatf(
           "edge %0d: pi_code %0d, the clock recovery reference gives %0d (%s)",
           at_edge,
           code,
           spec_phase >> PHASE_FRAC,
           spec_state()
           ));
    end
    spec_codes++;
    if (spec_locked()) spec_locked_edges++;
    if (!in_reset) spec_take_word(samples, at_edge);
    while (spec_sets.size() > 1 && spec_set_edges[1] <= at_edge - APPLY_LATENCY - 1) begin
      void'(spec_sets.pop_front());
      void'(spec_set_edges.pop_front());
    end
  endfunction

  // ==========================================================================
  // Sequences
  // ==========================================================================
  task spec_bring_up(fr_tb_config set, int align);
    reset_block(rng.range(2, 6));
    set_afe_latency();
    load_config(set);
    write(FR_ALIGN, align, 4'hF, 0);
    set_dp_reset(1'b0);
    cycles(10);
    set_manual_code(32);
    cycles(2);
    set_manual_code(64);
    cycles(10);
  endtask

  // A manual step that keeps the unwrapped phase 32 codes inside the slip
  // window. After tracking, u can lie outside that band, and the step then
  // goes back toward it, because no random step would stay inside.
  task spec_move_code(int largest_step);
    int lowest;
    int highest;
    int step;
    lowest  = CODE_WINDOW_LOW + 32 - code_unwrapped;
    highest = CODE_WINDOW_HIGH - 33 - code_unwrapped;
    if (lowest < -largest_step) lowest = -largest_step;
    if (highest > largest_step) highest = largest_step;
    if (lowest > highest) step = code_unwrapped < 64 ? largest_step : -largest_step;
    else step = rng.range(lowest, highest);
    write(FR_CDR_MANUAL, data_t'((code_unwrapped + step) & 32'h7F), 4'hF, 0);
    cycles(2);
  endtask

  // Reads of the loop registers until an edge, each checked by the reference
  task spec_track(int until_edge, int idle_most = 8);
    data_t value;
    addr_t others[4];
    others = '{FR_CDR_MANUAL, FR_CDR_CTRL, FR_CDR_FD, FR_CDR_LOCK};
    while (edge_count < until_edge) begin
      case (rng.range(
          0, 9
      ))
        0, 1, 2: read(FR_CDR_PHASE | addr_t'(rng.range(0, 3)), value, 0);
        3, 4, 5: read(FR_CDR_FREQ, value, 0);
        6, 7:    read(FR_STATUS, value, 0);
        8:       read(others[rng.range(0, 3)], value, 0);
        default: cycles(rng.range(1, idle_most));
      endcase
    end
  endtask

  function data_t spec_fd_word(int fd_step, int open_min, int close_words, bit ki_open,
                               bit pam4_only);
    return data_t'({2'b00, pam4_only, ki_open, 4'(close_words), 8'(open_min), 16'(fd_step)});
  endfunction

  function data_t spec_lock_word(int lock_words, int vote_words);
    return data_t'({10'h0, 6'(vote_words), 6'h0, 10'(lock_words)});
  endfunction

  function void spec_summary(string what);
    $display(
        "tb: %s: %0d codes and %0d register reads against the clock recovery reference, %0d loop updates, %0d manual and %0d reset edges",
        what, spec_codes, spec_reads, spec_updates, spec_manual_edges, spec_reset_edges);
    $display(
        "tb: %s: %0d aligned words, %0d open, %0d with the integral held, %0d firings (%0d past a lowered CLOSE_WORDS), %0d votes up, %0d down (%0d at the VOTE_WORDS bound), FREQ clamped %0d high %0d low, %0d locked edges",
        what, spec_words, spec_open_words, spec_integral_held, spec_fires, spec_fires_past,
        spec_votes_up, spec_votes_down, spec_votes_at_bound, spec_clamp_high, spec_clamp_low,
        spec_locked_edges);
  endfunction

  function void spec_require_checked(int least_reads);
    require(spec_reads >= least_reads && spec_updates > 0, $sformatf(
            "%0d register reads and %0d loop updates checked", spec_reads, spec_updates));
  endfunction

  // ==========================================================================
  // Lock from a random phase
  // ==========================================================================
  task test_spec_lock(bit nrz);
    fr_tb_config set;
    set     = lock_config();
    set.nrz = nrz;
    spec_bring_up(set, rng.range(0, SYMBOLS - 1));
    set_loop(1'b1);
    spec_track(takeover_edge + SPEC_LOCK_CLOCKS);
    spec_summary(nrz ? "NRZ lock" : "PAM4 lock");
    require(spec_locked(), $sformatf("not locked %0d clocks after takeover", SPEC_LOCK_CLOCKS));
    spec_require_checked(SPEC_LOCK_CLOCKS / 8);
    drain();
    check_accounting(1'b1);
    pass(SPEC_LOCK_CLOCKS / 2);
  endtask

  // ==========================================================================
  // Integral and vote guards
  // ==========================================================================
  // The case of a seed: line code, KI_OPEN, VOTE_WORDS, PAM4_ONLY and
  // LOCK_WORDS at takeover, then other values under the running loop
  function bit guard_nrz();
    int spec_case;
    spec_case = (int'(seed) - 1) % 8;
    return spec_case == 4 || spec_case == 5;
  endfunction

  task test_spec_guards();
    fr_tb_config set;
    int          spec_case;
    int          fd_step;
    int          open_min;
    int          close_words;
    bit          ki_open;
    bit          pam4_only;
    int          lock_words;
    int          vote_words;
    int          change_edge;
    int          kp;
    int          ki;
    int          noise_edge;
    bit          noise_done;
    data_t       fd_reset;
    data_t       lock_reset;
    spec_case   = (int'(seed) - 1) % 8;
    fd_reset    = cdr_fd_reset();
    lock_reset  = cdr_lock_reset();
    fd_step     = int'(fd_reset[15:0]);
    open_min    = int'(fd_reset[23:16]);
    close_words = int'(fd_reset[27:24]);
    ki_open     = fd_reset[28];
    pam4_only   = fd_reset[29];
    lock_words  = int'(lock_reset[9:0]);
    vote_words  = int'(lock_reset[21:16]);
    case (spec_case)
      1: ki_open = 1'b0;
      2: vote_words = 0;
      3: begin
        vote_words = 4;
        ki_open    = 1'b0;
      end
      5: pam4_only = !pam4_only;
      6: begin
        vote_words = 40;
        lock_words = 32;
      end
      7: begin
        pam4_only  = 1'b1;
        vote_words = 12;
      end
      default: ;
    endcase
    set     = lock_config();
    set.nrz = guard_nrz();
    spec_bring_up(set, rng.range(0, SYMBOLS - 1));
    write(FR_CDR_FD, spec_fd_word(fd_step, open_min, close_words, ki_open, pam4_only), 4'hF, 0);
    write(FR_CDR_LOCK, spec_lock_word(lock_words, vote_words), 4'hF, 0);
    $display("tb: guards case %0d, %s: KI_OPEN %0d VOTE_WORDS %0d PAM4_ONLY %0d LOCK_WORDS %0d",
             spec_case, set.nrz ? "NRZ" : "PAM4", ki_open, vote_words, pam4_only, lock_words);

    // A proportional gain 8 times below the reset value cannot hold 200 ppm,
    // so the phase rotates and the pull-in runs through the vote
    kp = int'(cdr_ctrl_reset() >> 4 & 15);
    ki = int'(cdr_ctrl_reset() >> 8 & 15);
    set_loop(1'b1, cdr_ctrl_word(1'b0, kp + 3, ki));

    // Reset gains and other guard values under the loop
    change_edge = takeover_edge + rng.range(600, 1500);
    spec_track(change_edge);
    write(FR_CDR_CTRL, cdr_ctrl_word(1'b1, kp, ki), 4'hF, 0);
    if (spec_case == 6) begin
      lock_words = int'(lock_reset[9:0]);
    end else begin
      ki_open    = !ki_open;
      vote_words = rng.range(0, 40);
    end
    write(FR_CDR_FD, spec_fd_word(fd_step, open_min, close_words, ki_open, pam4_only), 4'hF, 0);
    write(FR_CDR_LOCK, spec_lock_word(lock_words, vote_words), 4'hF, 0);
    $display("tb: at clock %0d: KI_OPEN %0d VOTE_WORDS %0d LOCK_WORDS %0d",
             edge_count - takeover_edge, ki_open, vote_words, lock_words);

    // Cases 3 and 7 set VOTE_WORDS to the open run of each exit run under
    // moderate noise, so that passages fire at the VOTE_WORDS bound
    if (spec_case == 3 || spec_case == 7) spec_vote_bound(lock_words, 1000);

    // Case 7 changes the guards every few hundred clocks from then on, and a
    // noisy stretch closes the eye once
    noise_edge = edge_count + rng.range(300, 1200);
    noise_done = 1'b0;
    while (edge_count < takeover_edge + SPEC_LOCK_CLOCKS) begin
      spec_track(edge_count + rng.range(150, 600));
      if (!noise_done && edge_count >= noise_edge) begin
        model_set("noise_rms", 12.0);
        spec_track(edge_count + rng.range(60, 300));
        model_set("noise_rms", 1.0);
        noise_done = 1'b1;
      end
      if (spec_case == 7) begin
        ki_open    = rng.chance(50);
        pam4_only  = rng.chance(50);
        vote_words = rng.range(0, 63);
        lock_words = rng.range(16, 700);
        write(FR_CDR_FD, spec_fd_word(
              fd_step, rng.range(SYMBOLS / 2, SYMBOLS), close_words, ki_open, pam4_only), 4'hF, 0);
        write(FR_CDR_LOCK, spec_lock_word(lock_words, vote_words), 4'hF, 0);
      end
    end
    spec_summary($sformatf("guards case %0d", spec_case));
    spec_require_checked(SPEC_LOCK_CLOCKS / 8);
    require(spec_fires > 0 && spec_open_words < spec_words, $sformatf(
            "%0d passages ended, %0d closed words", spec_fires, spec_words - spec_open_words));
    if (spec_case == 3 || spec_case == 7) begin
      require(spec_votes_at_bound > 0, "no vote fired with OPEN_RUN at VOTE_WORDS");
    end
    drain();
    check_accounting(1'b1);
    pass(SPEC_LOCK_CLOCKS / 2);
  endtask

  task spec_vote_bound(int lock_words, int clocks);
    fr_tb_apb_item item;
    int            until_edge;
    int            aimed;
    until_edge = edge_count + clocks;
    aimed      = -1;
    model_set("noise_rms", 3.0);
    while (edge_count < until_edge) begin
      if (spec_inside && spec_closed_run > 0 && spec_open_run < 64 && spec_open_run != aimed) begin
        aimed = spec_open_run;
        item = post(
            1'b1,
            FR_CDR_LOCK,
            spec_lock_word(
                lock_words, aimed + (rng.chance(25) ? 1 : 0)
            ),
            4'hF,
            0,
            0
        );
        finish(item);
      end else begin
        cycles(1);
      end
    end
    model_set("noise_rms", 1.0);
  endtask

  // ==========================================================================
  // Closed eye while tracking
  // ==========================================================================
  // Odd seeds raise the channel noise, even seeds apply an h1 far from the
  // post-cursor, for a stretch of a few hundred clocks after lock
  task test_spec_closed_eye();
    fr_tb_config set;
    int          open_before;
    int          words_before;
    int          held_before;
    int          stretch;
    set = lock_config();
    spec_bring_up(set, rng.range(0, SYMBOLS - 1));
    set_loop(1'b1);
    spec_track(takeover_edge + 2500);
    require(spec_locked(), "not locked before the closed stretch");
    open_before  = spec_open_words;
    words_before = spec_words;
    held_before  = spec_integral_held;
    stretch      = rng.range(150, 600);
    if (seed % 2 == 1) begin
      model_set("noise_rms", 12.0);
      spec_track(edge_count + stretch);
      model_set("noise_rms", 1.0);
    end else begin
      write(FR_DFE, data_t'(8'(-40)), 4'hF, 0);
      apply();
      spec_track(edge_count + stretch);
      write(FR_DFE, data_t'(8'(set.h1)), 4'hF, 0);
      apply();
    end
    $display("tb: closed stretch of %0d clocks: %0d of %0d words open, integral held on %0d",
             stretch, spec_open_words - open_before, spec_words - words_before,
             spec_integral_held - held_before);
    require((spec_words - words_before) - (spec_open_words - open_before) > stretch / 2, $sformatf(
            "the eye stayed open on %0d of %0d words",
            spec_open_words - open_before,
            spec_words - words_before
            ));
    spec_track(edge_count + 2500);
    spec_summary("closed eye");
    spec_require_checked(500);
    drain();
    check_accounting(1'b1);
    pass(2500);
  endtask

  // ==========================================================================
  // Manual mode and takeover
  // ==========================================================================
  task test_spec_manual();
    fr_tb_config set;
    set = lock_config();
    spec_bring_up(set, rng.range(0, SYMBOLS - 1));
    for (int i = 0; i < 12; i++) begin
      spec_move_code(30);
      spec_track(edge_count + rng.range(2, 12));
    end

    // Takeovers at random codes and gains, manual writes under the loop
    for (int round = 0; round < 6; round++) begin
      spec_move_code(40);
      cycles(rng.range(0, 4));
      if (rng.chance(50)) set_loop(1'b1);
      else set_loop(1'b1, cdr_ctrl_word(1'b0, rng.range(0, 6), rng.range(0, 7)));
      spec_track(edge_count + rng.range(200, 900));
      write(FR_CDR_MANUAL, data_t'(rng.range(0, 127)), 4'hF, 0);
      spec_track(edge_count + rng.range(20, 200));
      if (rng.chance(50)) begin
        write(FR_CDR_CTRL, cdr_ctrl_word(1'b1, rng.range(0, 6), rng.range(0, 7)), 4'hF, 0);
        spec_track(edge_count + rng.range(20, 200));
      end
      set_loop(1'b0);
      spec_track(edge_count + rng.range(2, 20));
      write(FR_CDR_MANUAL, data_t'((int'(code_now) + rng.range(-8, 8)) & 127), 4'hF, 0);
      spec_track(edge_count + rng.range(2, 20));
    end
    spec_summary("manual and takeover");
    spec_require_checked(200);
    require(spec_manual_edges > 100, "manual mode barely ran");
    drain();
    check_accounting(1'b1);
    pass(1500);
  endtask

  // ==========================================================================
  // Datapath reset while tracking
  // ==========================================================================
  task test_spec_dp_reset();
    fr_tb_config   set;
    fr_tb_apb_item item;
    set = lock_config();
    spec_bring_up(set, rng.range(0, SYMBOLS - 1));
    set_loop(1'b1);
    spec_track(takeover_edge + 1500);

    // Resets of random length, some with an APPLY or a new ALIGN
    for (int round = 0; round < 3; round++) begin
      set_dp_reset(1'b1, rng.chance(30));
      if (rng.chance(50)) write(FR_ALIGN, rng.range(0, SYMBOLS - 1), 4'hF, 0);
      spec_track(edge_count + rng.range(2, 40));
      set_dp_reset(1'b0, rng.chance(30));
      spec_track(edge_count + rng.range(600, 1500));
    end

    // Reset and release back to back
    item = post_dp_reset(1'b1, 1'b0, 0);
    note_dp_reset(item, 1'b1);
    item = post_dp_reset(1'b0, 1'b0, 0);
    note_dp_reset(item, 1'b0);
    spec_track(edge_count + 800);

    // rst_n under the loop, then a new bring-up
    reset_block(rng.range(1, 5));
    load_config(set);
    write(FR_ALIGN, rng.range(0, SYMBOLS - 1), 4'hF, 0);
    set_dp_reset(1'b0);
    cycles(10);
    set_manual_code(32);
    cycles(2);
    set_manual_code(64);
    cycles(10);
    set_loop(1'b1);
    spec_track(takeover_edge + 1500);
    spec_summary("datapath reset");
    spec_require_checked(500);
    drain();
    check_accounting(1'b1);
    pass(3000);
  endtask

  // ==========================================================================
  // FREQ at both limits
  // ==========================================================================
  // NRZ decisions on PAM4 traffic with h1 far from the post-cursor bias T
  // one way at every phase, as in tb_freq_saturation
  task spec_drive_to(int limit);
    int from_edge;
    int held;
    from_edge = edge_count;
    while (spec_freq != limit && edge_count < from_edge + SPEC_REACH_CLOCKS) begin
      spec_track(edge_count + 20);
    end
    require(spec_freq == limit, $sformatf(
            "FREQ %0d after %0d clocks, short of the limit %0d", spec_freq, SPEC_REACH_CLOCKS, limit
            ));
    $display("tb: FREQ at %0d after %0d clocks", limit, edge_count - from_edge);
    held = edge_count + SPEC_HOLD_CLOCKS;
    spec_track(held, 2);
  endtask

  task test_spec_freq_saturation();
    fr_tb_config set;
    data_t       fd;
    int          kp;
    set     = lock_config();
    set.nrz = 1'b1;
    set.h1  = SATURATION_H1_HIGH;
    spec_bring_up(set, rng.range(0, SYMBOLS - 1));
    fd = cdr_fd_reset() & ~data_t'(32'h1000_FFFF);
    if (seed % 2 == 0) fd |= 32'h0000_FFFF;
    kp = seed % 2 == 0 ? 0 : int'(cdr_ctrl_reset() >> 4 & 15);
    write(FR_CDR_FD, fd, 4'hF, 0);
    set_loop(1'b1, cdr_ctrl_word(1'b0, kp, 0));
    spec_drive_to(SPEC_FREQ_LOW);
    write(FR_DFE, data_t'(8'(SATURATION_H1_LOW)), 4'hF, 0);
    apply();
    spec_drive_to(SPEC_FREQ_HIGH);
    set_loop(1'b0);
    spec_track(edge_count + 20);
    spec_summary("FREQ saturation");
    require(spec_clamp_low > 0 && spec_clamp_high > 0, $sformatf(
            "FREQ clamped %0d times high and %0d low", spec_clamp_high, spec_clamp_low));
    spec_require_checked(500);
    drain();
    check_accounting(1'b1);
    pass(1500);
  endtask

  // ==========================================================================
  // Rules the specification leaves open
  // ==========================================================================
  // CLOSE_WORDS of 1 (odd seeds) or a written 0 (even seeds), so every exit
  // sign comes from the word that fires
  task test_spec_exit_sign();
    fr_tb_config set;
    data_t       fd;
    set = lock_config();
    spec_bring_up(set, rng.range(0, SYMBOLS - 1));
    fd = cdr_fd_reset();
    fd[27:24] = seed % 2 == 1 ? 4'd1 : 4'd0;
    write(FR_CDR_FD, fd, 4'hF, 0);
    set_loop(1'b1);
    spec_track(takeover_edge + SPEC_LOCK_CLOCKS);
    spec_summary("CLOSE_WORDS 1");
    require(spec_fires > 0, "no passage ended");
    spec_require_checked(SPEC_LOCK_CLOCKS / 8);
    drain();
    check_accounting(1'b1);
    pass(SPEC_LOCK_CLOCKS / 2);
  endtask

  // CLOSE_WORDS dropped under running exit runs for a few clocks at a time
  task test_spec_close_lowered();
    fr_tb_config   set;
    fr_tb_apb_item item;
    data_t         fd;
    data_t         lowered;
    int            noise_edge;
    bit            noisy;
    set = lock_config();
    spec_bring_up(set, rng.range(0, SYMBOLS - 1));
    fd = cdr_fd_reset();
    fd[27:24] = 4'd12;
    write(FR_CDR_FD, fd, 4'hF, 0);
    set_loop(1'b1);
    noisy      = 1'b0;
    noise_edge = edge_count + rng.range(100, 400);
    while (edge_count < takeover_edge + SPEC_LOCK_CLOCKS) begin
      if (spec_closed_run >= 3) begin
        lowered = fd;
        lowered[27:24] = 4'(rng.range(1, 2));
        item = post(1'b1, FR_CDR_FD, lowered, 4'hF, 0, 0);
        finish(item);
        cycles(rng.range(1, 6));
        write(FR_CDR_FD, fd, 4'hF, 0);
      end
      spec_track(edge_count + rng.range(1, 6));

      // Noisy stretches give long exit runs
      if (edge_count >= noise_edge) begin
        noisy = !noisy;
        model_set("noise_rms", noisy ? 12.0 : 1.0);
        noise_edge = edge_count + (noisy ? rng.range(40, 160) : rng.range(200, 400));
      end
    end
    model_set("noise_rms", 1.0);
    spec_summary("CLOSE_WORDS lowered");
    require(spec_fires_past > 0, "no exit run passed a lowered CLOSE_WORDS");
    spec_require_checked(SPEC_LOCK_CLOCKS / 8);
    drain();
    check_accounting(1'b1);
    pass(SPEC_LOCK_CLOCKS / 2);
  endtask

  // FD_STEP at 0: the vote state keeps running and CDR_LOCKED still shows
  task test_spec_vote_off();
    fr_tb_config set;
    data_t       fd;
    set = lock_config();
    spec_bring_up(set, rng.range(0, SYMBOLS - 1));
    fd = cdr_fd_reset() & ~data_t'(32'h0000_FFFF);
    write(FR_CDR_FD, fd, 4'hF, 0);
    set_loop(1'b1);
    spec_track(takeover_edge + SPEC_LOCK_CLOCKS);
    spec_summary("FD_STEP 0");
    require(spec_locked(), "not locked with the vote off");
    spec_require_checked(SPEC_LOCK_CLOCKS / 8);
    drain();
    check_accounting(1'b1);
    pass(SPEC_LOCK_CLOCKS / 2);
  endtask

  // A manual code written during a datapath reset, shown from the first
  // update after the release, and the registers read at the second edge
  // after DP_RESET is set under a locked loop
  task test_spec_release();
    fr_tb_config   set;
    fr_tb_apb_item items[3];
    set = lock_config();
    spec_bring_up(set, rng.range(0, SYMBOLS - 1));
    for (int round = 0; round < 4; round++) begin
      set_loop(1'b1);
      spec_track(edge_count + 1500);
      items[0] = post_dp_reset(1'b1, 1'b0, 0);
      items[1] = post(1'b0, round % 2 == 0 ? FR_CDR_FREQ : FR_STATUS, 0, 0, 0, 0);
      items[2] = post(1'b0, round % 2 == 0 ? FR_STATUS : FR_CDR_FREQ, 0, 0, 0, 0);
      note_dp_reset(items[0], 1'b1);
      finish(items[2]);
      set_loop(1'b0);
      spec_move_code(20);
      spec_track(edge_count + rng.range(2, 10));
      items[0] = post_dp_reset(1'b0, 1'b0, 0);
      note_dp_reset(items[0], 1'b0);
      spec_track(edge_count + 40);
    end
    spec_summary("release");
    spec_require_checked(200);
    drain();
    check_accounting(1'b1);
    pass(2000);
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================
  function void setup();
    int ppm_offset;
    ppm_offset = seed % 2 == 1 ? 200 : -200;
    case (test_name)
      "tb_cdr_spec_lock_pam4", "tb_cdr_spec_closed_eye", "tb_cdr_spec_manual",
          "tb_cdr_spec_dp_reset", "tb_cdr_spec_exit_sign", "tb_cdr_spec_close_lowered",
          "tb_cdr_spec_release":
      lock_channel(ppm_offset, 1'b1);
      "tb_cdr_spec_lock_nrz": begin
        lock_channel(ppm_offset, 1'b1);
        set_transmitter(1'b1, 1'b0, 1'b0);
      end
      "tb_cdr_spec_guards": begin
        lock_channel(ppm_offset, 1'b1);
        if (guard_nrz()) set_transmitter(1'b1, 1'b0, 1'b0);
      end
      "tb_cdr_spec_freq_saturation": lock_channel(0, 1'b1);
      "tb_cdr_spec_vote_off": lock_channel(0, 1'b1);
      default: super.setup();
    endcase
  endfunction

  task run();
    case (test_name)
      "tb_cdr_spec_lock_pam4":       test_spec_lock(1'b0);
      "tb_cdr_spec_lock_nrz":        test_spec_lock(1'b1);
      "tb_cdr_spec_guards":          test_spec_guards();
      "tb_cdr_spec_closed_eye":      test_spec_closed_eye();
      "tb_cdr_spec_manual":          test_spec_manual();
      "tb_cdr_spec_dp_reset":        test_spec_dp_reset();
      "tb_cdr_spec_freq_saturation": test_spec_freq_saturation();
      "tb_cdr_spec_exit_sign":       test_spec_exit_sign();
      "tb_cdr_spec_close_lowered":   test_spec_close_lowered();
      "tb_cdr_spec_vote_off":        test_spec_vote_off();
      "tb_cdr_spec_release":         test_spec_release();
      default:                       super.run();
    endcase
  endtask

endclass
