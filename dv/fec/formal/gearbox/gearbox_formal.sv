// ============================================================================
// gearbox_formal.sv
// Proof harness of the gearbox with one tracked unit
// ============================================================================

module gearbox_formal
  import fr_fec_pkg::*;
#(
    localparam int SLICE_BITS = SLICE_UNITS * UNIT_BITS,
    localparam int POSITION_W = $clog2(SLICE_BITS + LANE_BITS),
    localparam int UNIT_W = $clog2((SLICE_BITS + LANE_BITS) / UNIT_BITS),
    localparam int SLOT_W = $clog2(SLICE_UNITS)
) (
    input logic                          clk,
    input logic                          reset_request,
    input logic                          valid_request,
    input logic                          first_request,
    input logic                          end_request,
    input lane_words_t                   data_request,
    input logic        [AM_PERIOD_W-1:0] am_period_request,
    input logic                          pick_request,
    input logic        [     LANE_W-1:0] pick_lane,
    input logic        [     UNIT_W-1:0] pick_unit
);

  typedef logic [POSITION_W-1:0] position_t;
  typedef logic [WORD_INDEX_W-1:0] index_t;
  typedef logic [AM_PERIOD_W-1:0] pair_count_t;

  // --------------------------------------------------------------------------
  // Reset and settings
  // --------------------------------------------------------------------------
  // The first step is held in reset, and a reset can come at any later step.
  // The marker period holds while the gearbox gathers, as the settings are
  // taken only at a restart.
  logic        initialized = 1'b0;
  logic        rst_n;
  pair_count_t last_am_period;
  fr_fec_cfg_t cfg;

  always_ff @(posedge clk) begin
    initialized    <= 1'b1;
    last_am_period <= am_period_request;
  end

  assign rst_n = initialized && !reset_request;

  always_comb begin
    cfg           = CFG_RESET;
    cfg.am_period = am_period_request;
  end

  // --------------------------------------------------------------------------
  // Gearbox
  // --------------------------------------------------------------------------
  fr_fec_aligned_t in;
  fr_fec_word_t    word;
  logic            discard;

  assign in.valid = valid_request;
  assign in.first = first_request;
  assign in.data  = data_request;

  fr_fec_gearbox u_gearbox (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .in           (in),
      .end_alignment(end_request),
      .word         (word),
      .discard      (discard)
  );

  // --------------------------------------------------------------------------
  // Reference framing
  // --------------------------------------------------------------------------
  // A word leaves whenever every lane has a slice of bits in hand. The bits
  // in hand, the word index and the pair count restart with every first word
  // and are dropped at an end of alignment, which wins over a word.
  logic        gathering;
  position_t   in_hand;
  index_t      index;
  pair_count_t pair_count;

  logic        accept;
  logic        restart;
  position_t   in_hand_now;
  index_t      index_now;
  pair_count_t pair_now;
  position_t   gathered;
  logic        produce;

  assign accept      = valid_request && (gathering || first_request) && !end_request;
  assign restart     = accept && first_request;
  assign in_hand_now = restart ? '0 : in_hand;
  assign index_now   = restart ? '0 : index;
  assign pair_now    = restart ? '0 : pair_count;
  assign gathered    = in_hand_now + position_t'(LANE_BITS);
  assign produce     = accept && gathered >= position_t'(SLICE_BITS);

  fr_fec_word_t expected;
  logic         expected_discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gathering        <= 1'b0;
      in_hand          <= '0;
      index            <= '0;
      pair_count       <= '0;
      expected         <= '0;
      expected_discard <= 1'b0;
    end else begin
      expected         <= '0;
      expected_discard <= (end_request || restart) && index != '0;
      if (end_request) begin
        gathering  <= 1'b0;
        in_hand    <= '0;
        index      <= '0;
        pair_count <= '0;
      end else if (accept) begin
        gathering  <= 1'b1;
        in_hand    <= produce ? gathered - position_t'(SLICE_BITS) : gathered;
        index      <= index_now;
        pair_count <= pair_now;
        if (produce) begin
          expected.valid  <= 1'b1;
          expected.index  <= index_now;
          expected.start  <= index_now == '0;
          expected.last   <= int'(index_now) == PAIR_WORDS - 1;
          expected.marker <= index_now == '0 && pair_now == '0;
          if (int'(index_now) == PAIR_WORDS - 1) begin
            index      <= '0;
            pair_count <= (int'(pair_now) + 1 >= int'(am_period_request)) ? '0 : pair_now + 1'b1;
          end else begin
            index <= index_now + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (initialized && gathering) begin
      assume (am_period_request == last_am_period);
    end
    assume (am_period_request != '0);
  end

  a_word_valid :
  assert property (@(posedge clk) !rst_n || word.valid == expected.valid);

  a_framing :
  assert property (@(posedge clk) !rst_n || !expected.valid || (word.index == expected.index &&
      word.start == expected.start && word.last == expected.last &&
      word.marker == expected.marker));

  a_discard :
  assert property (@(posedge clk) !rst_n || discard == expected_discard);

  // --------------------------------------------------------------------------
  // Tracked unit
  // --------------------------------------------------------------------------
  // Any unit of any lane can be picked as it arrives, and may span two lane
  // words. Its place counts in units from the first bit in hand that no word
  // has taken yet. It must leave in the first word that takes its place, at
  // the slot of its lane, with its own bits.
  typedef enum logic [1:0] {
    TRACK_IDLE    = 2'd0,
    TRACK_PARTIAL = 2'd1,
    TRACK_HELD    = 2'd2,
    TRACK_OUT     = 2'd3
  } track_e;

  typedef logic [UNIT_W-1:0] unit_t;
  typedef logic [$clog2(UNIT_BITS+1)-1:0] arrived_t;

  track_e                    track;
  logic      [   LANE_W-1:0] track_lane;
  unit_t                     track_unit;
  arrived_t                  track_arrived;
  logic      [UNIT_BITS-1:0] track_value;
  logic      [   SLOT_W-1:0] track_slot;

  logic                      pick;
  position_t                 pick_position;
  position_t                 pick_offset;

  assign pick_position = position_t'(pick_unit) * position_t'(UNIT_BITS);
  assign pick_offset = pick_position - in_hand_now;
  assign pick = accept && pick_request && int'(pick_lane) < LANES &&
      (track == TRACK_IDLE || track == TRACK_OUT) && pick_position >= in_hand_now &&
      int'(pick_offset) < LANE_BITS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track <= TRACK_IDLE;
    end else begin
      track_e                   state;
      unit_t                    place;
      logic     [UNIT_BITS-1:0] value;
      arrived_t                 arrived;
      logic     [   LANE_W-1:0] lane;
      state   = (track == TRACK_OUT || end_request || restart) ? TRACK_IDLE : track;
      place   = track_unit;
      value   = track_value;
      arrived = track_arrived;
      lane    = track_lane;
      if (accept && state == TRACK_PARTIAL) begin
        for (int b = 0; b < UNIT_BITS; b++) begin
          if (b >= int'(arrived)) value[b] = data_request[lane][b-int'(arrived)];
        end
        arrived = arrived_t'(UNIT_BITS);
        state   = TRACK_HELD;
      end else if (pick) begin
        lane    = pick_lane;
        place   = pick_unit;
        arrived = '0;
        for (int b = 0; b < UNIT_BITS; b++) begin
          if (int'(pick_offset) + b < LANE_BITS) begin
            value[b] = data_request[lane][int'(pick_offset)+b];
            arrived  = arrived + 1'b1;
          end
        end
        state = (int'(arrived) == UNIT_BITS) ? TRACK_HELD : TRACK_PARTIAL;
      end
      if (produce && state != TRACK_IDLE) begin
        if (int'(place) < SLICE_UNITS) begin
          track_slot <= SLOT_W'(place);
          state = TRACK_OUT;
        end else begin
          place = place - unit_t'(SLICE_UNITS);
        end
      end
      track         <= state;
      track_unit    <= place;
      track_value   <= value;
      track_arrived <= arrived;
      track_lane    <= lane;
    end
  end

  a_unit_in_place :
  assert property (@(posedge clk) !rst_n || track != TRACK_OUT || (word.valid &&
      word.data[int'(track_slot)*LANES+int'(track_lane)] == track_value));

  // --------------------------------------------------------------------------
  // Induction invariants
  // --------------------------------------------------------------------------
  // The gearbox holds the reference's bits in hand, and the tracked unit sits
  // in its held bits at the place that the reference gives it.
  position_t track_position;
  logic      held_match;

  assign track_position = position_t'(track_unit) * position_t'(UNIT_BITS);

  always_comb begin
    held_match = 1'b1;
    for (int b = 0; b < UNIT_BITS; b++) begin
      if (b < int'(track_arrived)) begin
        held_match = held_match &&
            u_gearbox.held[track_lane][int'(track_position)+b] == track_value[b];
      end
    end
  end

  a_state_matches :
  assert property (@(posedge clk) !rst_n || (u_gearbox.gathering == gathering &&
      {u_gearbox.fill, 2'b00} == (POSITION_W + 2)'(in_hand) && u_gearbox.index == index &&
      u_gearbox.pair_count == pair_count));

  a_in_hand_range :
  assert property (@(posedge clk) !rst_n || (int'(in_hand) < SLICE_BITS &&
      (gathering || in_hand == '0) && int'(index) < PAIR_WORDS &&
      (!gathering || int'(pair_count) < int'(am_period_request))));

  a_track_lane :
  assert property (@(posedge clk) !rst_n || track == TRACK_IDLE || int'(track_lane) < LANES);

  a_track_partial :
  assert property (@(posedge clk) !rst_n || track != TRACK_PARTIAL || (gathering &&
      int'(track_arrived) < UNIT_BITS && track_arrived != '0 &&
      int'(track_position) + int'(track_arrived) == int'(in_hand) && held_match));

  a_track_held :
  assert property (@(posedge clk) !rst_n || track != TRACK_HELD || (gathering &&
      int'(track_arrived) == UNIT_BITS && int'(track_position) + UNIT_BITS <= int'(in_hand) &&
      held_match));

  a_track_slot :
  assert property (@(posedge clk) !rst_n || track != TRACK_OUT || int'(track_slot) < SLICE_UNITS);

  // --------------------------------------------------------------------------
  // Reach
  // --------------------------------------------------------------------------
  // A unit that spans two lane words, a marker pair after the first of an
  // alignment, and a discard
  logic       track_split;
  logic [1:0] pairs_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_split <= 1'b0;
      pairs_done  <= '0;
    end else begin
      if (pick) track_split <= int'(pick_offset) + UNIT_BITS > LANE_BITS;
      if (end_request || restart) begin
        pairs_done <= '0;
      end else if (word.valid && word.last && pairs_done != '1) begin
        pairs_done <= pairs_done + 1'b1;
      end
    end
  end

  c_split_unit_out :
  cover property (@(posedge clk) rst_n && track == TRACK_OUT && track_split);

  c_later_marker :
  cover property (@(posedge clk) rst_n && word.valid && word.marker && pairs_done == 2'd2);

  c_discard :
  cover property (@(posedge clk) rst_n && discard);

  c_unit_in_last_word :
  cover property (@(posedge clk) rst_n && track == TRACK_OUT && word.last && track_slot != '0);

endmodule
