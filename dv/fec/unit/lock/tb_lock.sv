// ============================================================================
// tb_lock.sv
// Marker lock against a reference of the marker rules
// ============================================================================

module tb_lock;
  import fr_fec_pkg::*;

  localparam int FIELD_BITS = 64;

  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
  fr_fec_cfg_t                         cfg = CFG_RESET;
  logic                                search = 1'b0;
  logic                                in_valid = 1'b0;
  logic                [LANE_BITS-1:0] in_data = '0;
  fr_fec_tag_t                         tag;
  fr_fec_lock_status_t                 status;

  always #5 clk = ~clk;

  fr_fec_lock u_lock (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .search  (search),
      .aligned (1'b0),
      .in_valid(in_valid),
      .in_data (in_data),
      .tag     (tag),
      .status  (status)
  );

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  // The lane's bit stream and a lock that follows the marker rules one window
  // at a time. A window is decided LOCK_TAG_LATENCY edges after the word that
  // completes it is accepted.
  typedef bit [MARKER_BITS-1:0] marker_bits_t;

  typedef struct {
    bit tag_valid;
    int tag_address;
    int tag_offset;
    int tag_count;
    int state;
    int lane_number;
    bit mismatch;
    bit lock_loss;
    bit slip;
  } outputs_t;

  typedef struct {
    longint word;
    longint edge_number;
  } pending_t;

  // The marker of the specification's table, bit 0 first in time
  function automatic marker_bits_t reference_marker(input int lane, input int marker_count);
    marker_bits_t marker;
    marker         = '0;
    marker[39:0]   = 40'hF252E6B438;
    marker[47:40]  = 8'(lane);
    marker[55:48]  = ~8'(lane);
    marker[59:56]  = 4'(marker_count);
    marker[63:60]  = ~4'(marker_count);
    marker[119:64] = ~marker[55:0];
    return marker;
  endfunction

  class lane_reference;
    bit                       stream          [$];
    longint                   period;
    int                       tolerance;
    int                       confirm;
    int                       loss;

    int                       state;
    int                       lane;
    int                       marker_count;
    int                       confirmed;
    int                       losses;
    longint                   next_place;
    pending_t                 pending         [$];
    outputs_t                 expected;
    longint                   edge_count;
    longint                   words_accepted;

    bit       [LANE_BITS-1:0] found_offsets;
    bit       [LANE_BITS-1:0] good_offsets;
    int                       count_found;
    int                       count_good;
    int                       count_tags;
    int                       count_mismatch;
    int                       count_lock_loss;
    int                       count_slip;
    int                       count_locked;

    // Stream
    function void append_random(input longint bits);
      for (longint b = 0; b < bits; b++) stream.push_back(1'($urandom));
    endfunction

    function void append_bits(input bit [127:0] bits, input int width);
      for (int b = 0; b < width; b++) stream.push_back(bits[b]);
    endfunction

    // A marker with the given number of bit errors at distinct places
    function void append_marker(input int marker_lane, input int count, input int errors);
      marker_bits_t marker;
      int           flips  [$];
      marker = reference_marker(marker_lane, count);
      while (flips.size() < errors) begin
        int place;
        bit taken;
        place = $urandom_range(0, MARKER_BITS - 1);
        taken = 1'b0;
        foreach (flips[i]) taken = taken || flips[i] == place;
        if (!taken) flips.push_back(place);
      end
      foreach (flips[i]) marker[flips[i]] = ~marker[flips[i]];
      append_bits(128'(marker), MARKER_BITS);
    endfunction

    // Markers one period apart after a lead of random bits. Marker i carries
    // errors[i] bit errors and starts shifts[i] bits later than one period
    // after the marker before it.
    function void build_lane(input longint lead, input int marker_lane, input int first_count,
                             input int errors[$], input int shifts[$]);
      stream.delete();
      append_random(lead);
      for (int i = 0; i < errors.size(); i++) begin
        if (i > 0) append_random(period - MARKER_BITS + shifts[i]);
        append_marker(marker_lane, first_count + i, errors[i]);
      end
      append_random(2 * LANE_BITS);
    endfunction

    function longint words();
      return (longint'(stream.size()) + LANE_BITS - 1) / LANE_BITS;
    endfunction

    function bit stream_bit(input longint position);
      if (position < 0 || position >= longint'(stream.size())) return 1'b0;
      return stream[position];
    endfunction

    function logic [LANE_BITS-1:0] stream_word(input longint word);
      logic [LANE_BITS-1:0] bits;
      for (int b = 0; b < LANE_BITS; b++) bits[b] = stream_bit(word * LANE_BITS + longint'(b));
      return bits;
    endfunction

    // Marker tests
    function bit [FIELD_BITS-1:0] fields_at(input longint position);
      bit [FIELD_BITS-1:0] fields;
      for (int b = 0; b < FIELD_BITS; b++) fields[b] = stream_bit(position + longint'(b));
      return fields;
    endfunction

    function bit sync_at(input longint position);
      bit [FIELD_BITS-1:0] fields;
      fields = fields_at(position);
      return fields[39:0] == 40'hF252E6B438;
    endfunction

    function bit consistent_at(input longint position);
      bit [FIELD_BITS-1:0] fields;
      fields = fields_at(position);
      return fields[39:0] == 40'hF252E6B438 && int'(fields[47:40]) < LANES &&
          fields[47:40] == ~fields[55:48] && fields[59:56] == ~fields[63:60];
    endfunction

    function int errors_at(input longint position, input int marker_lane, input int count);
      marker_bits_t marker;
      int           errors;
      marker = reference_marker(marker_lane, count);
      errors = 0;
      for (int b = 0; b < MARKER_BITS; b++) begin
        errors += int'(stream_bit(position + longint'(b)) != marker[b]);
      end
      return errors;
    endfunction

    // Lock
    function void reset();
      state          = 0;
      lane           = 0;
      marker_count   = 0;
      confirmed      = 0;
      losses         = 0;
      next_place     = 0;
      words_accepted = 0;
      edge_count     = 0;
      pending.delete();
    endfunction

    function void clear_counts();
      count_found     = 0;
      count_good      = 0;
      count_tags      = 0;
      count_mismatch  = 0;
      count_lock_loss = 0;
      count_slip      = 0;
      count_locked    = 0;
    endfunction

    function void to_search();
      state = 0;
      lane  = 0;
    endfunction

    // Decision of the window of one word
    function void decide(input longint word);
      longint start;
      start = word * LANE_BITS;
      if (state == 0) begin
        for (int offset = 0; offset < LANE_BITS; offset++) begin
          if (consistent_at(start + longint'(offset))) begin
            bit [FIELD_BITS-1:0] fields;
            fields                = fields_at(start + longint'(offset));
            state                 = 1;
            lane                  = int'(fields[47:40]);
            marker_count          = int'(fields[59:56]);
            confirmed             = 0;
            next_place            = start + longint'(offset) + period;
            found_offsets[offset] = 1'b1;
            count_found++;
            break;
          end
        end
      end else if (next_place >= start && next_place < start + LANE_BITS) begin
        int offset;
        bit good;
        offset = int'(next_place - start);
        good   = errors_at(next_place, lane, (marker_count + 1) % 16) <= tolerance;
        if (good) good_offsets[offset] = 1'b1;
        if (state == 1) begin
          if (good) begin
            marker_count = (marker_count + 1) % 16;
            confirmed++;
            next_place += period;
            count_good++;
            if (confirmed >= confirm) begin
              state  = 2;
              losses = 0;
              count_locked++;
            end
          end else begin
            expected.mismatch = 1'b1;
            to_search();
          end
        end else if (good) begin
          expected.tag_valid   = 1'b1;
          expected.tag_address = int'(word % FIFO_DEPTH);
          expected.tag_offset  = offset;
          expected.tag_count   = (marker_count + 1) % 16;
          marker_count         = (marker_count + 1) % 16;
          losses               = 0;
          next_place += period;
          count_good++;
        end else begin
          bit slipped;
          expected.mismatch = 1'b1;
          slipped           = 1'b0;
          for (int shift = 1; shift <= SLIP_BITS; shift++) begin
            slipped = slipped || sync_at(next_place - longint'(shift)) ||
                sync_at(next_place + longint'(shift));
          end
          losses++;
          if (slipped || losses >= loss) begin
            expected.slip      = slipped;
            expected.lock_loss = 1'b1;
            to_search();
          end else begin
            marker_count = (marker_count + 1) % 16;
            next_place += period;
          end
        end
      end
    endfunction

    // Inputs as sampled at one rising edge. A search request drops every
    // window whose word was accepted before it and is still undecided.
    function void edge_step(input bit search_request, input bit valid);
      expected = '{default: 0};
      if (search_request) begin
        to_search();
        while (pending.size() > 0 && pending[0].edge_number < edge_count + LOCK_TAG_LATENCY) begin
          void'(pending.pop_front());
        end
      end else if (pending.size() > 0 && pending[0].edge_number == edge_count) begin
        pending_t decided;
        decided = pending.pop_front();
        decide(decided.word);
      end
      if (valid) begin
        if (words_accepted > 0) begin
          pending.push_back('{word: words_accepted - 1, edge_number: edge_count + LOCK_TAG_LATENCY
                            });
        end
        words_accepted++;
      end
      expected.state       = state;
      expected.lane_number = lane;
      count_tags += int'(expected.tag_valid);
      count_mismatch += int'(expected.mismatch);
      count_lock_loss += int'(expected.lock_loss);
      count_slip += int'(expected.slip);
      edge_count++;
    endfunction
  endclass

  lane_reference lane_model;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  int    errors;
  int    failures;
  string test_name;

  function automatic void check();
    outputs_t expected;
    bit       differs;
    expected = lane_model.expected;
    differs = tag.valid !== expected.tag_valid || int'(status.state) != expected.state ||
        int'(status.lane_number) != expected.lane_number ||
        status.mismatch !== expected.mismatch || status.lock_loss !== expected.lock_loss ||
        status.slip !== expected.slip;
    if (expected.tag_valid) begin
      differs = differs || int'(tag.address) != expected.tag_address ||
          int'(tag.offset) != expected.tag_offset || int'(tag.count) != expected.tag_count;
    end
    if (differs) begin
      if (errors < 10) begin
        $display("tb_lock %s edge %0d: tag %b/%b address %0d/%0d offset %0d/%0d count %0d/%0d",
                 test_name, lane_model.edge_count, tag.valid, expected.tag_valid, tag.address,
                 expected.tag_address, tag.offset, expected.tag_offset, tag.count,
                 expected.tag_count);
        $display("  state %0d/%0d lane %0d/%0d mismatch %b/%b lock_loss %b/%b slip %b/%b",
                 status.state, expected.state, status.lane_number, expected.lane_number,
                 status.mismatch, expected.mismatch, status.lock_loss, expected.lock_loss,
                 status.slip, expected.slip);
      end
      errors++;
    end
  endfunction

  // A test fails on a mismatch with the reference, or when its stimulus did
  // not reach what it was written for
  function automatic void expect_that(input bit condition, input string what);
    $display(
        "tb_lock %s: %0d edges, found %0d, locked %0d, tags %0d, mismatches %0d, %0d losses, %0d slips",
        test_name, lane_model.edge_count, lane_model.count_found, lane_model.count_locked,
        lane_model.count_tags, lane_model.count_mismatch, lane_model.count_lock_loss,
        lane_model.count_slip);
    if (!condition) begin
      $display("tb_lock %s: %s", test_name, what);
      failures++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Drive
  // --------------------------------------------------------------------------
  task automatic step();
    @(posedge clk);
    lane_model.edge_step(search, in_valid);
    @(negedge clk);
    check();
  endtask

  task automatic apply_reset();
    rst_n    = 1'b0;
    in_valid = 1'b0;
    search   = 1'b0;
    lane_model.reset();
    lane_model.clear_counts();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic logic [LANE_BITS-1:0] random_word();
    logic [LANE_BITS-1:0] bits;
    for (int chunk = 0; chunk < LANE_BITS / 32; chunk++) bits[chunk*32+:32] = $urandom;
    return bits;
  endfunction

  // The stream's words with valid gaps, then idle clocks to drain. A search
  // request comes once at the given word, or at random clocks one in
  // search_rate.
  task automatic play(input int gap_percent, input longint search_word = -1,
                      input int search_rate = 0);
    longint word;
    bit     searched;
    word     = 0;
    searched = 1'b0;
    while (word < lane_model.words()) begin
      in_valid = $urandom_range(0, 99) >= gap_percent;
      search = (word == search_word && !searched) ||
          (search_rate > 0 && $urandom_range(1, search_rate) == 1);
      searched = searched || search;
      in_data = in_valid ? lane_model.stream_word(word) : random_word();
      step();
      if (in_valid) word++;
      search = 1'b0;
    end
    in_valid = 1'b0;
    repeat (LOCK_TAG_LATENCY + 2) step();
  endtask

  function automatic void set_cfg(input int am_period, input int tolerance, input int confirm,
                                  input int loss);
    cfg.am_period        = AM_PERIOD_W'(am_period);
    cfg.tolerance        = TOLERANCE_W'(tolerance);
    cfg.confirm          = CONFIRM_W'(confirm);
    cfg.loss             = LOSS_W'(loss);
    lane_model.period    = longint'(am_period) * LANE_PAIR_BITS;
    lane_model.tolerance = tolerance;
    lane_model.confirm   = confirm;
    lane_model.loss      = loss;
  endfunction

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  int errors_of[$];
  int shifts_of[$];

  function automatic void clean_run(input int markers);
    errors_of.delete();
    shifts_of.delete();
    repeat (markers) begin
      errors_of.push_back(0);
      shifts_of.push_back(0);
    end
  endfunction

  function automatic void no_shifts();
    shifts_of.delete();
    foreach (errors_of[i]) shifts_of.push_back(0);
  endfunction

  // Markers at every bit offset of a word, found in search and checked at
  // their expected place
  task automatic test_offsets();
    test_name = "offsets";
    set_cfg(AM_PERIOD_MIN, 3, 2, 3);
    lane_model.found_offsets = '0;
    lane_model.good_offsets  = '0;
    for (int offset = 0; offset < LANE_BITS; offset++) begin
      apply_reset();
      clean_run(5);
      lane_model.build_lane(longint'($urandom_range(1, 3)) * LANE_BITS + longint'(offset),
                            offset % LANES, $urandom_range(0, 15), errors_of, shifts_of);
      play(10);
      expect_that(
          lane_model.count_found == 1 && lane_model.count_locked == 1 && lane_model.count_tags == 2,
          $sformatf("offset %0d did not lock", offset));
    end
    expect_that(&lane_model.found_offsets, "a search offset was not reached");
    expect_that(&lane_model.good_offsets, "an expected offset was not reached");
  endtask

  // Sync fields in data whose other fields do not agree, then whole markers
  // in data with no marker one period later
  task automatic test_false_sync();
    bit [FIELD_BITS-1:0] fields;
    test_name = "false_sync";
    set_cfg(AM_PERIOD_MIN, 3, 2, 3);
    apply_reset();
    lane_model.stream.delete();
    for (int kind = 0; kind < 40; kind++) begin
      lane_model.append_random(longint'($urandom_range(300, 900)));
      fields = 64'(reference_marker(kind % LANES, kind % 16));
      unique case (kind % 4)
        0: fields[55:48] = fields[55:48] ^ 8'(1 << (kind % 8));
        1: fields[63:60] = fields[63:60] ^ 4'(1 << (kind % 4));
        2: begin
          fields[47:40] = 8'(LANES + kind % (256 - LANES));
          fields[55:48] = ~fields[47:40];
        end
        default: fields[59:56] = fields[59:56] ^ 4'(1 << (kind % 4));
      endcase
      lane_model.append_bits(128'(fields), FIELD_BITS);
    end
    lane_model.append_random(3 * LANE_BITS);
    play(10);
    expect_that(lane_model.count_found == 0 && lane_model.count_mismatch == 0,
                "an inconsistent sync field was taken");

    // A consistent marker in data, then a real marker behind an inconsistent
    // sync field early in the same word
    apply_reset();
    lane_model.stream.delete();
    lane_model.append_random(1000);
    lane_model.append_marker(1 % LANES, 5, 0);
    lane_model.append_random(lane_model.period + 3 * LANE_BITS);
    lane_model.append_random(
        longint'((LANE_BITS - lane_model.stream.size() % LANE_BITS) % LANE_BITS + 10));
    fields = 64'(reference_marker(0, 3));
    fields[55:48] = ~fields[55:48];
    lane_model.append_bits(128'(fields), FIELD_BITS);
    lane_model.append_random(40);
    for (int i = 0; i < 4; i++) begin
      if (i > 0) lane_model.append_random(lane_model.period - MARKER_BITS);
      lane_model.append_marker(0, 7 + i, 0);
    end
    lane_model.append_random(2 * LANE_BITS);
    play(10);
    expect_that(
        lane_model.count_found == 2 && lane_model.count_mismatch == 1 &&
                lane_model.count_locked == 1 && lane_model.count_tags == 1,
        "the marker in data or the marker behind the false sync field was mishandled");

    // Two consistent candidates in one word: the lower one, in data, is taken
    // and fails one period later, and the search then finds the next marker
    apply_reset();
    lane_model.stream.delete();
    lane_model.append_random(3 * LANE_BITS + 10);
    lane_model.append_marker(0, 1, 0);
    lane_model.append_random(20);
    for (int i = 0; i < 5; i++) begin
      if (i > 0) lane_model.append_random(lane_model.period - MARKER_BITS);
      lane_model.append_marker(LANES - 1, 4 + i, 0);
    end
    lane_model.append_random(2 * LANE_BITS);
    play(10);
    expect_that(
        lane_model.count_found == 2 && lane_model.count_mismatch == 1 &&
                lane_model.count_locked == 1 && lane_model.count_tags == 1,
        "the lowest of two consistent sync fields was not taken");
  endtask

  // TOLERANCE bit errors are good and TOLERANCE + 1 are bad, while locked
  // and in confirm
  task automatic test_tolerance();
    int tolerances[4] = '{0, 3, 7, 15};
    test_name = "tolerance";
    foreach (tolerances[t]) begin
      int tolerance;
      tolerance = tolerances[t];
      set_cfg(AM_PERIOD_MIN, tolerance, 2, 3);
      apply_reset();
      errors_of = '{
          0,
          tolerance,
          tolerance,
          tolerance,
          tolerance + 1,
          tolerance,
          tolerance + 1,
          tolerance + 1,
          tolerance + 1
      };
      no_shifts();
      lane_model.build_lane(777, 2 % LANES, 9, errors_of, shifts_of);
      play(10);
      expect_that(
          lane_model.count_locked == 1 && lane_model.count_tags == 2 &&
                  lane_model.count_mismatch == 4 && lane_model.count_lock_loss == 1,
          $sformatf("tolerance %0d while locked", tolerance));

      apply_reset();
      errors_of = '{0, tolerance + 1, 0, tolerance, tolerance, 0};
      no_shifts();
      lane_model.build_lane(1234, 3 % LANES, 0, errors_of, shifts_of);
      play(10);
      expect_that(
          lane_model.count_mismatch == 1 && lane_model.count_locked == 1 &&
                  lane_model.count_tags == 1,
          $sformatf("tolerance %0d in confirm", tolerance));
    end
  endtask

  // A lane that gains or loses bits before a marker while locked. Shifts up
  // to SLIP_BITS are slips, and a larger one is an ordinary bad marker.
  task automatic test_slip();
    int shifts[6] = '{2, -2, 1, -SLIP_BITS, SLIP_BITS, SLIP_BITS + 1};
    test_name = "slip";
    set_cfg(AM_PERIOD_MIN, 3, 2, 3);
    foreach (shifts[s]) begin
      apply_reset();
      clean_run(9);
      shifts_of[4] = shifts[s];
      lane_model.build_lane(longint'($urandom_range(300, 2000)), 1 % LANES, 14, errors_of,
                            shifts_of);
      play(10);
      if (shifts[s] <= SLIP_BITS && shifts[s] >= -SLIP_BITS) begin
        expect_that(
            lane_model.count_slip == 1 && lane_model.count_lock_loss == 1 &&
                    lane_model.count_locked == 2,
            $sformatf("slip of %0d bits", shifts[s]));
      end else begin
        expect_that(
            lane_model.count_slip == 0 && lane_model.count_mismatch == 3 &&
                    lane_model.count_lock_loss == 1,
            $sformatf("shift of %0d bits", shifts[s]));
      end
    end

    // Slips across the word boundary: a marker expected at offset 0 to 3
    // that comes early starts in the word before, and one expected at 252 to
    // 255 that comes late starts in the word after
    for (int edge_place = 0; edge_place < 10; edge_place++) begin
      int     edge_offsets    [10] = '{0, 0, 1, 2, 3, 252, 253, 254, 255, 255};
      int     edge_shifts     [10] = '{-4, -1, -2, -3, -4, 4, 3, 2, 1, 4};
      int     expected_offset;
      int     shift;
      longint lead;
      expected_offset = edge_offsets[edge_place];
      shift = edge_shifts[edge_place];
      lead = (longint'(expected_offset) - 4 * lane_model.period) % LANE_BITS;
      if (lead < 0) lead += LANE_BITS;
      lead += LANE_BITS;
      apply_reset();
      clean_run(9);
      shifts_of[4] = shift;
      lane_model.build_lane(lead, 0, 3, errors_of, shifts_of);
      play(10);
      expect_that(lane_model.count_slip == 1 && lane_model.count_lock_loss == 1, $sformatf(
                  "slip of %0d bits at offset %0d", shift, expected_offset));
    end
  endtask

  // CONFIRM good markers lock, and LOSS bad markers in a row unlock. The
  // lane confirms all but one, fails, confirms in full, takes LOSS - 1 bad
  // markers, a good one, and LOSS bad ones.
  task automatic test_confirm_loss();
    int settings[6][2] = '{'{1, 1}, '{1, 4}, '{3, 2}, '{5, 3}, '{2, 15}, '{15, 1}};
    test_name = "confirm_loss";
    foreach (settings[s]) begin
      int confirm;
      int loss;
      confirm = settings[s][0];
      loss    = settings[s][1];
      set_cfg(AM_PERIOD_MIN, 3, confirm, loss);
      apply_reset();
      errors_of.delete();
      errors_of.push_back(0);
      for (int i = 0; i < confirm - 1; i++) errors_of.push_back(0);
      errors_of.push_back(60);
      errors_of.push_back(0);
      for (int i = 0; i < confirm; i++) errors_of.push_back(0);
      for (int i = 0; i < loss - 1; i++) errors_of.push_back(60);
      errors_of.push_back(0);
      for (int i = 0; i < loss; i++) errors_of.push_back(60);
      no_shifts();
      lane_model.build_lane(3000, 0, 2, errors_of, shifts_of);
      play(5);
      expect_that(
          lane_model.count_locked == 1 && lane_model.count_lock_loss == 1 &&
                  lane_model.count_tags == 1 && lane_model.count_mismatch == 2 * loss,
          $sformatf("confirm %0d loss %0d", confirm, loss));
    end
  endtask

  // Long valid gaps
  task automatic test_gaps();
    test_name = "gaps";
    set_cfg(AM_PERIOD_MIN, 3, 2, 3);
    for (int run = 0; run < 4; run++) begin
      apply_reset();
      clean_run(6);
      lane_model.build_lane(longint'($urandom_range(0, 5000)), run % LANES, run, errors_of,
                            shifts_of);
      play(20 + 20 * run);
      expect_that(lane_model.count_locked == 1 && lane_model.count_tags == 3, $sformatf(
                  "gaps of %0d percent", 20 + 20 * run));
    end
  endtask

  // A search request while locked and while confirming, then at random
  // clocks, also next to decisions
  task automatic test_search();
    longint words;
    test_name = "search";
    set_cfg(AM_PERIOD_MIN, 3, 2, 3);
    words = lane_model.period / LANE_BITS;
    apply_reset();
    clean_run(10);
    lane_model.build_lane(500, LANES - 1, 11, errors_of, shifts_of);
    play(10, 5 * words + 17);
    expect_that(
        lane_model.count_locked == 2 && lane_model.count_lock_loss == 0 &&
                lane_model.count_tags == 4,
        "search request while locked");

    apply_reset();
    lane_model.build_lane(500, 0, 11, errors_of, shifts_of);
    play(10, words + 10);
    expect_that(lane_model.count_locked == 1 && lane_model.count_found == 2,
                "search request while confirming");

    for (int run = 0; run < 4; run++) begin
      apply_reset();
      clean_run(12);
      lane_model.build_lane(longint'($urandom_range(0, 3000)), run % LANES, run, errors_of,
                            shifts_of);
      play(10, -1, 500 + 500 * run);
      expect_that(lane_model.count_found > 0, "random search requests");
    end
  endtask

  // Longer marker periods, so that more bits of the period sum are used
  task automatic test_period();
    int periods[3] = '{AM_PERIOD_MIN + 1, 100, 255};
    test_name = "period";
    foreach (periods[p]) begin
      set_cfg(periods[p], 3, 2, 3);
      apply_reset();
      clean_run(4);
      lane_model.build_lane(longint'($urandom_range(0, 5000)), 1 % LANES, 15, errors_of, shifts_of);
      play(10);
      expect_that(lane_model.count_locked == 1 && lane_model.count_tags == 1, $sformatf(
                  "AM_PERIOD %0d", periods[p]));
    end
  endtask

  // Lane words are ignored in reset, so a marker that reaches the word
  // registers then is never found. The lane must stay in search after the
  // release and lock on the stream that follows.
  task automatic test_reset_words();
    test_name = "reset_words";
    set_cfg(AM_PERIOD_MIN, 3, 2, 3);
    for (int run = 0; run < 8; run++) begin
      lane_model.stream.delete();
      lane_model.append_random(longint'($urandom_range(0, LANE_BITS - 1)));
      lane_model.append_marker(run % LANES, run, 0);
      lane_model.append_random(2 * LANE_BITS);

      rst_n    = 1'b0;
      search   = 1'b0;
      in_valid = 1'b1;
      for (longint word = 0; word < 2; word++) begin
        in_data = lane_model.stream_word(word);
        @(negedge clk);
      end
      in_valid = 1'b0;
      lane_model.reset();
      lane_model.clear_counts();
      rst_n = 1'b1;
      repeat (LOCK_TAG_LATENCY + 4) step();
      expect_that(lane_model.count_found == 0 && errors == 0, $sformatf(
                  "run %0d: a marker given in reset was found", run));

      clean_run(5);
      lane_model.build_lane(longint'($urandom_range(LANE_BITS, 3 * LANE_BITS)), (run + 1) % LANES,
                            $urandom_range(0, 15), errors_of, shifts_of);
      play(10);
      expect_that(
          lane_model.count_found == 1 && lane_model.count_locked == 1 && lane_model.count_tags == 2,
          $sformatf("run %0d: no lock after a reset with markers", run));
    end
  endtask

  initial begin
    int    seed;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "all";
    void'($urandom(seed));
    errors     = 0;
    failures   = 0;
    lane_model = new();

    // The reference marker agrees with the package
    for (int lane = 0; lane < 256; lane++) begin
      for (int marker_count = 0; marker_count < 16; marker_count++) begin
        if (reference_marker(
                lane, marker_count
            ) != marker_bits_t'(marker_bits(
                8'(lane), 4'(marker_count)
            ))) begin
          $display("tb_lock: marker_bits differs for lane %0d count %0d", lane, marker_count);
          failures++;
        end
      end
    end

    force u_lock.rst_n = 1'b1;
    #1 release u_lock.rst_n;
    @(negedge clk);

    if (test == "all" || test == "offsets") test_offsets();
    if (test == "all" || test == "false_sync") test_false_sync();
    if (test == "all" || test == "tolerance") test_tolerance();
    if (test == "all" || test == "slip") test_slip();
    if (test == "all" || test == "confirm_loss") test_confirm_loss();
    if (test == "all" || test == "gaps") test_gaps();
    if (test == "all" || test == "search") test_search();
    if (test == "all" || test == "period") test_period();
    if (test == "all" || test == "reset_words") test_reset_words();

    if (errors == 0 && failures == 0) begin
      $display("PASS tb_lock %s %0d lanes seed %0d", test, LANES, seed);
    end else begin
      $display("FAIL tb_lock %s %0d lanes seed %0d: %0d mismatches, %0d failed checks", test,
               LANES, seed, errors, failures);
    end
    $finish;
  end

endmodule
