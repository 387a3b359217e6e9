// ============================================================================
// fr_fec_gearbox.sv
// Aligned lane words to decoder words with pair framing
// ============================================================================

module fr_fec_gearbox
  import fr_fec_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    // Only the marker period is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  fr_fec_cfg_t     cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fr_fec_aligned_t in,
    input  logic            end_alignment,
    output fr_fec_word_t    word,
    output logic            discard
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  function automatic int common_divisor(input int a, input int b);
    int x;
    int y;
    int r;
    x = a;
    y = b;
    while (y != 0) begin
      r = x % y;
      x = y;
      y = r;
    end
    return x;
  endfunction

  // Fill levels are multiples of the grain, so the shifter steps by grains
  localparam int SLICE_BITS = SLICE_UNITS * UNIT_BITS;
  localparam int GRAIN = common_divisor(LANE_BITS, SLICE_BITS);
  localparam int WORD_GRAINS = LANE_BITS / GRAIN;
  localparam int SLICE_GRAINS = SLICE_BITS / GRAIN;
  localparam int HELD_GRAINS = SLICE_GRAINS - 1;
  localparam int MERGED_GRAINS = HELD_GRAINS + WORD_GRAINS;
  localparam int HELD_BITS = HELD_GRAINS * GRAIN;
  localparam int MERGED_BITS = MERGED_GRAINS * GRAIN;
  localparam int REST_BITS = MERGED_BITS - SLICE_BITS;
  localparam int FILL_W = $clog2(MERGED_GRAINS + 1);
  localparam int SHIFT_LEVELS = $clog2(HELD_GRAINS + 1);
  localparam int PAIR_COUNT_W = AM_PERIOD_W;

  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [HELD_BITS-1:0] held_t;
  typedef logic [MERGED_BITS-1:0] merged_t;
  typedef logic [WORD_INDEX_W-1:0] index_t;
  typedef logic [PAIR_COUNT_W-1:0] pair_count_t;

  // --------------------------------------------------------------------------
  // Alignment state
  // --------------------------------------------------------------------------
  // An end of alignment wins over a word of the same clock. A first word
  // while gathering starts the framing again, like an end followed by a start.
  // The shifter and the held bits see only the first flag and the valid bit,
  // because the end of alignment arrives late and its fill of 0 masks what
  // they take.
  logic        gathering;
  logic        first_word;
  logic        accept;
  logic        restart;
  logic        pair_open;
  fill_t       fill;
  fill_t       fill_now;
  index_t      index;
  index_t      index_now;
  pair_count_t pair_count;
  pair_count_t pair_now;

  assign first_word = in.valid && in.first;
  assign accept     = in.valid && (gathering || in.first) && !end_alignment;
  assign restart    = accept && in.first;
  assign pair_open  = index != '0;

  assign fill_now   = first_word ? '0 : fill;
  assign index_now  = first_word ? '0 : index;
  assign pair_now   = first_word ? '0 : pair_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gathering <= 1'b0;
    end else if (end_alignment) begin
      gathering <= 1'b0;
    end else if (first_word) begin
      gathering <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Word shifter
  // --------------------------------------------------------------------------
  // Every lane shares the fill, so one set of select lines shifts all lanes.
  logic [LANES-1:0][SHIFT_LEVELS:0][MERGED_BITS-1:0] level;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_shift
    assign level[lane][0] = MERGED_BITS'(in.data[lane]);

    for (genvar stage = 0; stage < SHIFT_LEVELS; stage++) begin : g_level
      localparam int STEP = GRAIN << stage;

      assign level[lane][stage+1] = fill_now[stage] ?
          {level[lane][stage][MERGED_BITS-STEP-1:0], STEP'(0)} : level[lane][stage];
    end
  end

  // --------------------------------------------------------------------------
  // Merge and slice
  // --------------------------------------------------------------------------
  // The held bits below the fill come first, and the word follows them.
  fill_t                     total;
  logic                      slice_ready;
  fill_t                     fill_next;
  logic    [HELD_GRAINS-1:0] keep_held;
  held_t   [      LANES-1:0] held;
  merged_t [      LANES-1:0] merged;
  held_t   [      LANES-1:0] held_next;

  assign total       = fill_now + fill_t'(WORD_GRAINS);
  assign slice_ready = total >= fill_t'(SLICE_GRAINS);
  assign fill_next   = slice_ready ? total - fill_t'(SLICE_GRAINS) : total;

  always_comb begin
    for (int grain = 0; grain < HELD_GRAINS; grain++) begin
      keep_held[grain] = fill_t'(grain) < fill_now;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      merged[lane] = level[lane][SHIFT_LEVELS];
      for (int grain = 0; grain < HELD_GRAINS; grain++) begin
        if (keep_held[grain]) merged[lane][grain*GRAIN+:GRAIN] = held[lane][grain*GRAIN+:GRAIN];
      end
      held_next[lane] = slice_ready ? HELD_BITS'(merged[lane][MERGED_BITS-1-:REST_BITS]) :
          merged[lane][HELD_BITS-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (in.valid) held <= held_next;
  end

  // --------------------------------------------------------------------------
  // Framing
  // --------------------------------------------------------------------------
  // The first pair of an alignment is a marker pair, and so is every
  // AM_PERIOD-th pair after it.
  logic emit;
  logic pair_done;
  logic period_done;

  assign emit        = accept && slice_ready;
  assign pair_done   = index_now == index_t'(PAIR_WORDS - 1);
  assign period_done = pair_now >= cfg.am_period - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill       <= '0;
      index      <= '0;
      pair_count <= '0;
    end else if (end_alignment) begin
      fill       <= '0;
      index      <= '0;
      pair_count <= '0;
    end else if (accept) begin
      fill <= fill_next;
      if (!emit) begin
        index      <= index_now;
        pair_count <= pair_now;
      end else if (pair_done) begin
        index      <= '0;
        pair_count <= period_done ? '0 : pair_now + 1'b1;
      end else begin
        index      <= index_now + 1'b1;
        pair_count <= pair_now;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Decoder word
  // --------------------------------------------------------------------------
  // Unit u of the word is unit u div LANES of the slice of lane u mod LANES.
  decoder_data_t                    word_data;
  logic                             word_valid;
  logic                             word_start;
  logic                             word_last;
  logic                             word_marker;
  logic          [WORD_INDEX_W-1:0] word_index;

  always_ff @(posedge clk) begin
    if (in.valid && slice_ready) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        word_data[unit] <= merged[unit%LANES][(unit/LANES)*UNIT_BITS+:UNIT_BITS];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid  <= 1'b0;
      word_start  <= 1'b0;
      word_last   <= 1'b0;
      word_marker <= 1'b0;
      word_index  <= '0;
      discard     <= 1'b0;
    end else begin
      word_valid  <= emit;
      word_start  <= emit && index_now == '0;
      word_last   <= emit && pair_done;
      word_marker <= emit && index_now == '0 && pair_now == '0;
      word_index  <= emit ? index_now : '0;
      discard     <= (end_alignment || restart) && pair_open;
    end
  end

  assign word = '{
          valid: word_valid,
          start: word_start,
          last: word_last,
          marker: word_marker,
          index: word_index,
          data: word_data
      };

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Framing as the decoder sees it
  index_t      expected_index;
  pair_count_t expected_pair;
  logic        past_pair_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_index <= '0;
      expected_pair  <= '0;
      past_pair_open <= 1'b0;
    end else begin
      past_pair_open <= pair_open;
      if (end_alignment || restart) begin
        expected_index <= '0;
        expected_pair  <= '0;
      end else if (word.valid && word.last) begin
        expected_index <= '0;
        expected_pair  <= (int'(expected_pair) + 1 >= int'(cfg.am_period)) ? '0 :
            expected_pair + 1'b1;
      end else if (word.valid) begin
        expected_index <= expected_index + 1'b1;
      end
    end
  end

  a_no_word_unaligned :
  assert property (@(posedge clk) disable iff (!rst_n) word.valid |-> gathering);

  a_index_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) word.valid |-> word.index == expected_index);

  a_start_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      word.valid |-> word.start == (word.index == '0));

  a_pair_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      word.valid |-> word.last == (int'(word.index) == PAIR_WORDS - 1));

  a_marker_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      word.valid |-> word.marker == (word.start && expected_pair == '0));

  a_framing_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !word.valid |-> !word.start && !word.last && !word.marker);

  a_discard_open_pair :
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> past_pair_open);

  a_discard_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) discard |=> !discard);

  a_fill_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fill) < SLICE_GRAINS);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gathering |-> fill == '0 && index == '0 && pair_count == '0);

  // Unit order against a bit queue of each lane. Every unit of an alignment
  // leaves once, in the order of its lane and of the lanes within a word.
  bit            lane_queue     [LANES][$];
  decoder_data_t expected_data;
  logic          expected_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) lane_queue[lane].delete();
      expected_valid <= 1'b0;
    end else begin
      expected_valid <= 1'b0;
      if (end_alignment || restart) begin
        for (int lane = 0; lane < LANES; lane++) lane_queue[lane].delete();
      end
      if (accept) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int position = 0; position < LANE_BITS; position++) begin
            lane_queue[lane].push_back(in.data[lane][position]);
          end
        end
        if (lane_queue[0].size() >= SLICE_BITS) begin
          for (int slot = 0; slot < SLICE_UNITS; slot++) begin
            for (int lane = 0; lane < LANES; lane++) begin
              for (int position = 0; position < UNIT_BITS; position++) begin
                expected_data[slot*LANES+lane][position] <= lane_queue[lane].pop_front();
              end
            end
          end
          expected_valid <= 1'b1;
        end
      end
    end
  end

  a_word_when_slice_complete :
  assert property (@(posedge clk) disable iff (!rst_n) word.valid == expected_valid);

  a_units_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) word.valid |-> word.data == expected_data);

  a_bits_in_hand :
  assert property (@(posedge clk) disable iff (!rst_n) lane_queue[0].size() == int'(fill) * GRAIN);
`endif

endmodule
