// ============================================================================
// fr_fec_lock.sv
// Alignment marker search, confirmation and tracking of one lane
// ============================================================================

module fr_fec_lock
  import fr_fec_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // The marker period and the tolerance, confirm and loss counts are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  fr_fec_cfg_t                         cfg,
    // The marker rules do not depend on whether the block is aligned
    input  logic                                aligned,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                search,
    input  logic                                in_valid,
    input  logic                [LANE_BITS-1:0] in_data,
    output fr_fec_tag_t                         tag,
    output fr_fec_lock_status_t                 status
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // A window holds the last SLIP_BITS bits of the word before, the word in
  // which a marker may begin, and the start of the word after it. Window bit
  // SLIP_BITS + o is bit o of the middle word.
  localparam int FIELD_BITS = SYNC_BITS + 2 * LANE_NUMBER_W + 2 * MARKER_COUNT_W;
  localparam int HEAD_BITS = MARKER_BITS - 1;
  localparam int WINDOW_BITS = SLIP_BITS + LANE_BITS + HEAD_BITS;
  localparam int SEGMENT_BITS = SLIP_BITS + MARKER_BITS;
  localparam int GROUPS = 16;
  localparam int GROUP_OFFSETS = LANE_BITS / GROUPS;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int PICK_W = $clog2(GROUP_OFFSETS);
  localparam int PARTS = 8;
  localparam int PART_BITS = MARKER_BITS / PARTS;
  localparam int PART_W = $clog2(PART_BITS + 1);
  localparam int MISMATCH_W = $clog2(MARKER_BITS + 1);
  localparam int SEQUENCE_W = 3;
  localparam int DISTANCE_W = PERIOD_BITS_W;
  localparam int WORD_SHIFT = OFFSET_W;

  typedef logic [WINDOW_BITS-1:0] window_t;
  typedef logic [DISTANCE_W-1:0] distance_t;
  typedef logic [SEQUENCE_W-1:0] sequence_t;
  typedef logic [LANE_NUMBER_W-1:0] lane_number_t;
  typedef logic [MARKER_COUNT_W-1:0] count_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [FIFO_ADDR_W-1:0] address_t;

  // Period in bits from shifted copies of AM_PERIOD, one for each set bit of
  // the lane's bits a pair
  function automatic distance_t period_bits(input logic [AM_PERIOD_W-1:0] am_period);
    distance_t sum;
    sum = '0;
    for (int b = 0; b < DISTANCE_W; b++) begin
      if (((LANE_PAIR_BITS >> b) & 1) != 0) sum += distance_t'(am_period) << b;
    end
    return sum;
  endfunction

  // --------------------------------------------------------------------------
  // Period
  // --------------------------------------------------------------------------
  // The period is taken once out of reset and then at each search command,
  // because a RESTART changes the settings some edges before its command
  // reaches the lane, and a marker found in between must keep the period it
  // was found with.
  distance_t period;
  distance_t period_less_word;
  logic      period_taken;
  logic      armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period           <= '0;
      period_less_word <= '0;
      period_taken     <= 1'b0;
    end else if (search || !period_taken) begin
      period           <= period_bits(cfg.am_period);
      period_less_word <= period_bits(cfg.am_period) - distance_t'(LANE_BITS);
      period_taken     <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Lock state
  // --------------------------------------------------------------------------
  fr_fec_lock_state_e                 state;
  lane_number_t                       lane_number;
  count_t                             count;
  logic                               reload;
  logic                               to_search;
  distance_t                          reload_distance;

  // --------------------------------------------------------------------------
  // Window
  // --------------------------------------------------------------------------
  // The window of a word forms when the next valid word is accepted.
  logic               [LANE_BITS-1:0] word_new;
  logic               [LANE_BITS-1:0] word_old;
  logic               [SLIP_BITS-1:0] word_tail;
  logic                               primed;
  logic                               forms;
  address_t                           word_count;
  sequence_t                          window_sequence;
  window_t                            window;

  assign forms  = in_valid && primed;
  assign window = {word_new[HEAD_BITS-1:0], word_old, word_tail};

  always_ff @(posedge clk) begin
    if (in_valid) begin
      word_new  <= in_data;
      word_old  <= word_new;
      word_tail <= word_old[LANE_BITS-1-:SLIP_BITS];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed          <= 1'b0;
      word_count      <= '0;
      window_sequence <= '0;
    end else begin
      primed          <= primed || in_valid;
      word_count      <= word_count + address_t'(in_valid);
      window_sequence <= window_sequence + sequence_t'(forms);
    end
  end

  // --------------------------------------------------------------------------
  // Expected place
  // --------------------------------------------------------------------------
  // The distance counts bits from the start of the next window to form to
  // the expected marker. It is armed by a marker found in search and counts
  // down one word a window. Marks made before a reload or a return to search
  // are cleared in every stage, because they belong to an earlier count.
  distance_t distance;
  logic      clear_marks;
  logic      marks;

  assign clear_marks = reload || to_search;
  assign marks = armed && !clear_marks && distance[DISTANCE_W-1:WORD_SHIFT] == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed    <= 1'b0;
      distance <= '0;
    end else if (reload) begin
      armed    <= 1'b1;
      distance <= reload_distance;
    end else if (to_search) begin
      armed <= 1'b0;
    end else if (forms && armed) begin
      distance <= distance + (marks ? period_less_word : -distance_t'(LANE_BITS));
    end
  end

  // --------------------------------------------------------------------------
  // Stage 0: window formed
  // --------------------------------------------------------------------------
  logic      s0_valid;
  logic      s0_expected;
  offset_t   s0_offset;
  address_t  s0_address;
  sequence_t s0_sequence;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid    <= 1'b0;
      s0_expected <= 1'b0;
      s0_offset   <= '0;
      s0_address  <= '0;
      s0_sequence <= '0;
    end else begin
      s0_valid    <= forms;
      s0_expected <= forms && marks;
      if (forms) begin
        s0_offset   <= distance[OFFSET_W-1:0];
        s0_address  <= word_count - 1'b1;
        s0_sequence <= window_sequence;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: sync compare and expected marker difference
  // --------------------------------------------------------------------------
  // Every offset of the word is tested for the sync field with consistent
  // lane and count fields. Bit o of field_bit[k] is bit k of the field that
  // begins at offset o, so each test is one bitwise step across all offsets.
  // The sync field differs from itself at every shift of 1 to 39 bits, so two
  // exact matches lie at least 40 bits apart. A group of 16 offsets then holds
  // at most one, and only the groups need a priority.
  localparam int LANE_AT = SYNC_BITS;
  localparam int LANE_NOT_AT = SYNC_BITS + LANE_NUMBER_W;
  localparam int COUNT_AT = SYNC_BITS + 2 * LANE_NUMBER_W;
  localparam int COUNT_NOT_AT = COUNT_AT + MARKER_COUNT_W;

  logic [FIELD_BITS-1:0][LANE_BITS-1:0] field_bit;
  logic [ LANE_BITS-1:0]                consistent;

  always_comb begin
    for (int k = 0; k < FIELD_BITS; k++) begin
      field_bit[k] = window[SLIP_BITS+k+:LANE_BITS];
    end
  end

  always_comb begin
    consistent = '1;
    for (int k = 0; k < SYNC_BITS; k++) begin
      consistent &= SYNC[k] ? field_bit[k] : ~field_bit[k];
    end
    for (int k = 0; k < LANE_NUMBER_W; k++) begin
      consistent &= field_bit[LANE_AT+k] ^ field_bit[LANE_NOT_AT+k];
      if (((LANES - 1) >> k) == 0) consistent &= ~field_bit[LANE_AT+k];
    end
    for (int k = 0; k < MARKER_COUNT_W; k++) begin
      consistent &= field_bit[COUNT_AT+k] ^ field_bit[COUNT_NOT_AT+k];
    end
  end

  logic         [GROUPS-1:0]             group_found;
  logic         [GROUPS-1:0][PICK_W-1:0] group_pick;
  lane_number_t [GROUPS-1:0]             group_lane;
  count_t       [GROUPS-1:0]             group_count;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      logic [GROUP_OFFSETS-1:0] members;
      members            = consistent[group*GROUP_OFFSETS+:GROUP_OFFSETS];
      group_found[group] = members != '0;
      group_pick[group]  = '0;
      for (int member = 0; member < GROUP_OFFSETS; member++) begin
        if (members[member]) group_pick[group] |= PICK_W'(member);
      end
      for (int k = 0; k < LANE_NUMBER_W; k++) begin
        group_lane[group][k] =
            |(members & field_bit[LANE_AT+k][group*GROUP_OFFSETS+:GROUP_OFFSETS]);
      end
      for (int k = 0; k < MARKER_COUNT_W; k++) begin
        group_count[group][k] =
            |(members & field_bit[COUNT_AT+k][group*GROUP_OFFSETS+:GROUP_OFFSETS]);
      end
    end
  end

  // The segment starts SLIP_BITS bits before the expected place, so it also
  // holds the sync fields of a slip in either direction.
  logic    [SEGMENT_BITS-1:0] segment;
  marker_t                    difference;
  logic                       near;

  assign segment    = SEGMENT_BITS'(window >> s0_offset);
  assign difference = segment[SLIP_BITS+:MARKER_BITS] ^ marker_bits(lane_number, count + 1'b1);

  always_comb begin
    near = 1'b0;
    for (int shift = 1; shift <= SLIP_BITS; shift++) begin
      near = near || segment[SLIP_BITS-shift+:SYNC_BITS] == SYNC ||
          segment[SLIP_BITS+shift+:SYNC_BITS] == SYNC;
    end
  end

  logic                                  s1_valid;
  logic                                  s1_expected;
  offset_t                               s1_offset;
  address_t                              s1_address;
  sequence_t                             s1_sequence;
  logic         [GROUPS-1:0]             s1_group_found;
  logic         [GROUPS-1:0][PICK_W-1:0] s1_group_pick;
  lane_number_t [GROUPS-1:0]             s1_group_lane;
  count_t       [GROUPS-1:0]             s1_group_count;
  marker_t                               s1_difference;
  logic                                  s1_near;

  // A search request drops the windows in flight, so the search starts with
  // the window that forms at its own edge. A period taken at the same edge is
  // then in place before the first marker is found.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid    <= 1'b0;
      s1_expected <= 1'b0;
    end else begin
      s1_valid    <= s0_valid && !search;
      s1_expected <= s0_expected && !clear_marks;
    end
  end

  always_ff @(posedge clk) begin
    s1_offset      <= s0_offset;
    s1_address     <= s0_address;
    s1_sequence    <= s0_sequence;
    s1_group_found <= group_found;
    s1_group_pick  <= group_pick;
    s1_group_lane  <= group_lane;
    s1_group_count <= group_count;
    s1_difference  <= difference;
    s1_near        <= near;
  end

  // --------------------------------------------------------------------------
  // Stage 2: lowest offset and partial mismatch counts
  // --------------------------------------------------------------------------
  logic                                 found;
  offset_t                              found_offset;
  lane_number_t                         found_lane;
  count_t                               found_count;
  logic         [PARTS-1:0][PART_W-1:0] part_count;

  always_comb begin
    logic seen;
    seen         = 1'b0;
    found_offset = '0;
    found_lane   = '0;
    found_count  = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (s1_group_found[group] && !seen) begin
        found_offset |= {GROUP_W'(group), s1_group_pick[group]};
        found_lane |= s1_group_lane[group];
        found_count |= s1_group_count[group];
      end
      seen = seen || s1_group_found[group];
    end
    found = seen;
  end

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      part_count[part] = PART_W'($countones(s1_difference[part*PART_BITS+:PART_BITS]));
    end
  end

  logic                                 s2_valid;
  logic                                 s2_expected;
  offset_t                              s2_offset;
  address_t                             s2_address;
  sequence_t                            s2_sequence;
  logic                                 s2_found;
  offset_t                              s2_found_offset;
  lane_number_t                         s2_found_lane;
  count_t                               s2_found_count;
  logic         [PARTS-1:0][PART_W-1:0] s2_part_count;
  logic                                 s2_near;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid    <= 1'b0;
      s2_expected <= 1'b0;
    end else begin
      s2_valid    <= s1_valid && !search;
      s2_expected <= s1_expected && !clear_marks;
    end
  end

  always_ff @(posedge clk) begin
    s2_offset       <= s1_offset;
    s2_address      <= s1_address;
    s2_sequence     <= s1_sequence;
    s2_found        <= found;
    s2_found_offset <= found_offset;
    s2_found_lane   <= found_lane;
    s2_found_count  <= found_count;
    s2_part_count   <= part_count;
    s2_near         <= s1_near;
  end

  // --------------------------------------------------------------------------
  // Stage 3: tolerance and reload distance
  // --------------------------------------------------------------------------
  logic [MISMATCH_W-1:0] mismatches;

  always_comb begin
    mismatches = '0;
    for (int part = 0; part < PARTS; part++) begin
      mismatches += MISMATCH_W'(s2_part_count[part]);
    end
  end

  logic         s3_valid;
  logic         s3_expected;
  offset_t      s3_offset;
  address_t     s3_address;
  sequence_t    s3_sequence;
  logic         s3_found;
  lane_number_t s3_found_lane;
  count_t       s3_found_count;
  logic         s3_good;
  logic         s3_near;
  distance_t    s3_reload_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid    <= 1'b0;
      s3_expected <= 1'b0;
    end else begin
      s3_valid    <= s2_valid && !search;
      s3_expected <= s2_expected && !clear_marks;
    end
  end

  always_ff @(posedge clk) begin
    s3_offset      <= s2_offset;
    s3_address     <= s2_address;
    s3_sequence    <= s2_sequence;
    s3_found       <= s2_found;
    s3_found_lane  <= s2_found_lane;
    s3_found_count <= s2_found_count;
    s3_good        <= mismatches <= MISMATCH_W'(cfg.tolerance);
    s3_near        <= s2_near;
    s3_reload_base <= period + distance_t'(s2_found_offset);
  end

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------
  // The windows formed since the found one have already passed the counter,
  // one word each, and so has a window that forms in this clock.
  sequence_t                             windows_since;
  logic      [DISTANCE_W-WORD_SHIFT-1:0] words_back;

  assign windows_since = window_sequence - s3_sequence;
  assign words_back = (DISTANCE_W - WORD_SHIFT)'(windows_since) + (DISTANCE_W - WORD_SHIFT)'(forms);
  assign reload_distance = {
    s3_reload_base[DISTANCE_W-1:WORD_SHIFT] - words_back, s3_reload_base[WORD_SHIFT-1:0]
  };

  // A search request wins over the window decided in the same clock.
  fr_fec_lock_state_e               state_next;
  lane_number_t                     lane_number_next;
  count_t                           count_next;
  logic               [CONFIRM_W:0] confirmed;
  logic               [CONFIRM_W:0] confirmed_next;
  logic               [   LOSS_W:0] losses;
  logic               [   LOSS_W:0] losses_next;
  logic                             tag_next;
  logic                             mismatch_next;
  logic                             lock_loss_next;
  logic                             slip_next;

  always_comb begin
    state_next       = state;
    lane_number_next = lane_number;
    count_next       = count;
    confirmed_next   = confirmed;
    losses_next      = losses;
    tag_next         = 1'b0;
    mismatch_next    = 1'b0;
    lock_loss_next   = 1'b0;
    slip_next        = 1'b0;
    reload           = 1'b0;
    to_search        = 1'b0;

    if (search) begin
      to_search = 1'b1;
    end else if (s3_valid) begin
      unique case (state)
        LOCK_SEARCH: begin
          if (s3_found) begin
            state_next       = LOCK_CONFIRM;
            lane_number_next = s3_found_lane;
            count_next       = s3_found_count;
            confirmed_next   = '0;
            reload           = 1'b1;
          end
        end

        LOCK_CONFIRM: begin
          if (s3_expected && s3_good) begin
            count_next     = count + 1'b1;
            confirmed_next = confirmed + 1'b1;
            if (confirmed + 1'b1 >= (CONFIRM_W + 1)'(cfg.confirm)) begin
              state_next  = LOCK_LOCKED;
              losses_next = '0;
            end
          end else if (s3_expected) begin
            mismatch_next = 1'b1;
            to_search     = 1'b1;
          end
        end

        LOCK_LOCKED: begin
          if (s3_expected && s3_good) begin
            tag_next    = 1'b1;
            count_next  = count + 1'b1;
            losses_next = '0;
          end else if (s3_expected) begin
            mismatch_next = 1'b1;
            if (s3_near) begin
              slip_next      = 1'b1;
              lock_loss_next = 1'b1;
              to_search      = 1'b1;
            end else if (losses + 1'b1 >= (LOSS_W + 1)'(cfg.loss)) begin
              lock_loss_next = 1'b1;
              to_search      = 1'b1;
            end else begin
              count_next  = count + 1'b1;
              losses_next = losses + 1'b1;
            end
          end
        end

        default: begin
          to_search = 1'b1;
        end
      endcase
    end

    if (to_search) begin
      state_next       = LOCK_SEARCH;
      lane_number_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= LOCK_SEARCH;
      lane_number <= '0;
      count       <= '0;
      confirmed   <= '0;
      losses      <= '0;
    end else begin
      state       <= state_next;
      lane_number <= lane_number_next;
      count       <= count_next;
      confirmed   <= confirmed_next;
      losses      <= losses_next;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  logic     tag_valid;
  address_t tag_address;
  offset_t  tag_offset;
  count_t   tag_count;
  logic     mismatch;
  logic     lock_loss;
  logic     slip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid   <= 1'b0;
      tag_address <= '0;
      tag_offset  <= '0;
      tag_count   <= '0;
      mismatch    <= 1'b0;
      lock_loss   <= 1'b0;
      slip        <= 1'b0;
    end else begin
      tag_valid <= tag_next;
      if (tag_next) begin
        tag_address <= s3_address;
        tag_offset  <= s3_offset;
        tag_count   <= count + 1'b1;
      end
      mismatch  <= mismatch_next;
      lock_loss <= lock_loss_next;
      slip      <= slip_next;
    end
  end

  assign tag = '{valid: tag_valid, address: tag_address, offset: tag_offset, count: tag_count};

  assign status = '{
          state: state,
          lane_number: lane_number,
          mismatch: mismatch,
          lock_loss: lock_loss,
          slip: slip
      };

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Every window in flight must lie inside one period of the found marker
  localparam int STAGES = 4;

  a_period_above_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed |-> int'(period) > (STAGES + 1) * LANE_BITS);

  // At most one sync match in a group of offsets
  function automatic logic one_match_a_group(input logic [LANE_BITS-1:0] candidates);
    for (int group = 0; group < GROUPS; group++) begin
      if (!$onehot0(candidates[group*GROUP_OFFSETS+:GROUP_OFFSETS])) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_one_match_a_group :
  assert property (@(posedge clk) disable iff (!rst_n) s0_valid |-> one_match_a_group(consistent));

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      state inside {LOCK_SEARCH, LOCK_CONFIRM, LOCK_LOCKED});

  a_lane_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == LOCK_SEARCH ? lane_number == '0 : int'(lane_number) < LANES);

  a_armed_with_lane :
  assert property (@(posedge clk) disable iff (!rst_n) armed == (state != LOCK_SEARCH));

  a_distance_in_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed |-> distance < period + distance_t'(LANE_BITS));

  a_mismatch_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) mismatch |=> !mismatch);

  a_lock_loss_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) lock_loss |=> !lock_loss);

  a_slip_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) slip |=> !slip);

  a_tag_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) tag.valid |=> !tag.valid);

  a_slip_loses_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      slip |-> lock_loss && mismatch && state == LOCK_SEARCH);

  a_loss_to_search :
  assert property (@(posedge clk) disable iff (!rst_n) lock_loss |-> state == LOCK_SEARCH);

  a_tag_while_locked :
  assert property (@(posedge clk) disable iff (!rst_n) tag.valid |-> state == LOCK_LOCKED);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({tag.valid, status}));

  // Word number of each window in the pipeline, and of the tag
  longint words_total;
  longint window_word [STAGES];
  longint tag_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_total <= 0;
    end else begin
      words_total <= words_total + longint'(in_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (forms) window_word[0] <= words_total - 1;
    for (int stage = 1; stage < STAGES; stage++) window_word[stage] <= window_word[stage-1];
    tag_word <= window_word[STAGES-1];
  end

  // Tags of one locked run are a whole number of periods apart, and their
  // counts step once a period. Each mismatch in between stands for a period.
  longint tag_position;
  logic   have_tag;
  longint last_position;
  count_t last_count;
  int     periods;

  assign tag_position = tag_word * LANE_BITS + longint'(tag.offset);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_tag <= 1'b0;
      periods  <= 1;
    end else if (state != LOCK_LOCKED) begin
      have_tag <= 1'b0;
      periods  <= 1;
    end else if (tag.valid) begin
      have_tag      <= 1'b1;
      last_position <= tag_position;
      last_count    <= tag.count;
      periods       <= 1;
    end else if (mismatch) begin
      periods <= periods + 1;
    end
  end

  a_tags_one_period_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag.valid && have_tag && state == LOCK_LOCKED |->
      tag_position - last_position == longint'(period) * periods &&
      tag.count == last_count + count_t'(periods));

  a_tag_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag.valid |-> tag.address == address_t'(tag_word));
`endif

endmodule
