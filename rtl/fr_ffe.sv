// ============================================================================
// fr_ffe.sv
// Parallel 8-tap feed-forward equalizer
// ============================================================================

module fr_ffe
  import fr_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  sample_word_t                   in_data,
    input  fr_dp_cfg_t                     in_cfg,
    output logic                           out_valid,
    output sample_word_t                   out_data,
    output fr_dp_cfg_t                     out_cfg,
    output fr_dp_cfg_t                     out_next_cfg,
    output logic         [BIT_COUNT_W-1:0] out_sat_count
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // The main tap sits 7 samples back and the cursor reaches 7 further, so the
  // oldest sample a word needs is 14 before its slot 0.
  localparam int REACH = FFE_TAPS - 1;
  localparam int HISTORY = 2 * REACH;
  localparam int SPAN = HISTORY + SYMBOLS;
  localparam int WINDOW = REACH + SYMBOLS;
  localparam int PRODUCT_W = SAMPLE_W + COEF_W;
  localparam int ACC_W = PRODUCT_W + $clog2(FFE_TAPS);

  typedef logic signed [ACC_W-1:0] acc_t;

  // Radix-4 digits of a tap, and the rows of one filter sum: a partial product
  // for every digit, the correction row and the constant row
  localparam int DIGITS = COEF_W / 2;
  localparam int LAST_DIGIT = DIGITS - 1;
  localparam int PRODUCT_ROWS = FFE_TAPS * DIGITS;
  localparam int CORRECTION_ROW = PRODUCT_ROWS;
  localparam int CONSTANT_ROW = PRODUCT_ROWS + 1;
  localparam int ROWS = CONSTANT_ROW + 1;
  localparam int TAP_COUNT_W = $clog2(FFE_TAPS + 1);

  typedef acc_t [ROWS-1:0] rows_t;

  // --------------------------------------------------------------------------
  // Carry-save tree
  // --------------------------------------------------------------------------
  // Every level passes its rows three at a time through full adders, and the
  // rows left over go down unchanged. Stage 1 takes the tree down to HELD_ROWS
  // rows, and stage 2 takes the last LATE_LEVELS levels ahead of its add. The
  // late levels leave stage 1 room for the cursor select, whose select lines
  // and samples fan out widely.
  function automatic int rows_after(input int levels);
    rows_after = ROWS;
    for (int level = 0; level < levels; level++) begin
      rows_after -= rows_after / 3;
    end
  endfunction

  function automatic int tree_levels();
    int count;
    count       = ROWS;
    tree_levels = 0;
    while (count > 2) begin
      count -= count / 3;
      tree_levels++;
    end
  endfunction

  localparam int TREE_LEVELS = tree_levels();
  localparam int LATE_LEVELS = 2;
  localparam int EARLY_LEVELS = TREE_LEVELS - LATE_LEVELS;
  localparam int HELD_ROWS = rows_after(EARLY_LEVELS);

  typedef acc_t [HELD_ROWS-1:0] held_rows_t;
  typedef acc_t [1:0] pair_t;

  function automatic rows_t compress(input rows_t rows, input int first_level, input int end_level);
    compress = rows;
    for (int level = first_level; level < end_level; level++) begin
      rows_t next_rows;
      int    count;
      int    groups;
      count     = rows_after(level);
      groups    = count / 3;
      next_rows = '0;
      for (int group = 0; group < groups; group++) begin
        acc_t first;
        acc_t second;
        acc_t third;
        first                = compress[3*group];
        second               = compress[3*group+1];
        third                = compress[3*group+2];
        next_rows[2*group]   = first ^ second ^ third;
        next_rows[2*group+1] = ((first & second) | (first & third) | (second & third)) << 1;
      end
      for (int row = 3 * groups; row < count; row++) begin
        next_rows[row-groups] = compress[row];
      end
      compress = next_rows;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Sample history
  // --------------------------------------------------------------------------
  logic [HISTORY-1:0][SAMPLE_W-1:0] history;
  logic [   SPAN-1:0][SAMPLE_W-1:0] span;

  assign span = {in_data, history};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else if (in_valid) begin
      history <= span[SPAN-1-:HISTORY];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: cursor select, products and the early tree levels
  // --------------------------------------------------------------------------
  // The cursor of the word moves the samples once, ahead of the products, so
  // the products are formed at SYMBOLS positions and stage 2 has no select.
  logic [WINDOW-1:0][SAMPLE_W-1:0] window;

  always_comb begin
    for (int index = 0; index < WINDOW; index++) begin
      window[index] = span[index+int'(in_cfg.ffe_cursor)];
    end
  end

  // Radix-4 digits of the taps
  // The taps are recoded, not the samples, so that a sample only selects
  // among ready multiples and no recoding sits on the data path.
  typedef struct packed {
    logic negative;
    logic one;
    logic two;
  } digit_t;

  digit_t [   FFE_TAPS-1:0][DIGITS-1:0] digit;
  logic   [   FFE_TAPS-1:0][DIGITS-1:0] below_negative;
  logic   [TAP_COUNT_W-1:0]             last_negatives;

  always_comb begin
    for (int tap = 0; tap < FFE_TAPS; tap++) begin
      logic [COEF_W:0] coef;
      coef = {in_cfg.ffe_tap[tap], 1'b0};
      for (int index = 0; index < DIGITS; index++) begin
        logic [2:0] triple;
        triple                     = coef[2*index+:3];
        digit[tap][index].negative = triple[2] && !(triple[1] && triple[0]);
        digit[tap][index].one      = triple[1] ^ triple[0];
        digit[tap][index].two      = (triple == 3'b011) || (triple == 3'b100);
      end
    end
  end

  // The +1 of a last digit has no free bit to ride in, so the correction row
  // holds the count of negative last digits.
  always_comb begin
    last_negatives = '0;
    for (int tap = 0; tap < FFE_TAPS; tap++) begin
      below_negative[tap][0] = 1'b0;
      for (int index = 1; index < DIGITS; index++) begin
        below_negative[tap][index] = digit[tap][index-1].negative;
      end
      last_negatives += TAP_COUNT_W'(digit[tap][LAST_DIGIT].negative);
    end
  end

  // Partial products
  // A negative digit takes the one's complement of its multiple, and its +1
  // rides in the free low bits of the next digit's row. The rows are not sign
  // extended. The sign bit is inverted instead, and the constant row takes
  // away its weight, which keeps a row to MULTIPLE_W bits.
  localparam int MULTIPLE_W = SAMPLE_W + 1;

  typedef logic [MULTIPLE_W-1:0] multiple_t;

  function automatic acc_t partial_product(input logic [SAMPLE_W-1:0] sample, input digit_t code,
                                           input logic below, input int index);
    multiple_t multiple;
    multiple = '0;
    if (code.one) begin
      multiple = {sample[SAMPLE_W-1], sample};
    end else if (code.two) begin
      multiple = {sample, 1'b0};
    end
    if (code.negative) begin
      multiple = ~multiple;
    end
    multiple[MULTIPLE_W-1] = !multiple[MULTIPLE_W-1];
    partial_product = acc_t'(multiple) << (2 * index);
    if (index > 0) begin
      partial_product[2*index-2] = below;
    end
  endfunction

  // Constant row
  // The rounding half and the sign weights depend on the shift alone, so the
  // row is read from a table and costs no add.
  localparam int SHIFTS = 2 ** FFE_SHIFT_W;

  typedef acc_t [SHIFTS-1:0] shift_table_t;

  function automatic shift_table_t constant_table();
    acc_t sign_weights;
    sign_weights = '0;
    for (int tap = 0; tap < FFE_TAPS; tap++) begin
      for (int index = 0; index < DIGITS; index++) begin
        sign_weights -= acc_t'(1) << (MULTIPLE_W - 1 + 2 * index);
      end
    end
    for (int shift_value = 0; shift_value < SHIFTS; shift_value++) begin
      constant_table[shift_value] = sign_weights;
      if (shift_value > 0) begin
        constant_table[shift_value] += acc_t'(1) << (shift_value - 1);
      end
    end
  endfunction

  localparam shift_table_t CONSTANTS = constant_table();

  held_rows_t [SYMBOLS-1:0] held_next;

  always_comb begin
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      rows_t rows;
      for (int tap = 0; tap < FFE_TAPS; tap++) begin
        for (int index = 0; index < DIGITS; index++) begin
          rows[tap*DIGITS+index] = partial_product(window[slot+REACH-tap], digit[tap][index],
                                                   below_negative[tap][index], index);
        end
      end
      rows[CORRECTION_ROW] = acc_t'(last_negatives) << (2 * LAST_DIGIT);
      rows[CONSTANT_ROW]   = CONSTANTS[in_cfg.ffe_shift];
      held_next[slot]      = held_rows_t'(compress(rows, 0, EARLY_LEVELS));
    end
  end

  logic                     acc_valid;
  fr_dp_cfg_t               acc_cfg;
  held_rows_t [SYMBOLS-1:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid <= 1'b0;
      acc_cfg   <= '0;
    end else begin
      acc_valid <= in_valid;
      acc_cfg   <= in_cfg;
    end
  end

  // The DFE forms its thresholds from the settings of the word in stage 2
  assign out_next_cfg = acc_cfg;

  // The rows and output samples carry no reset, because a valid bit marks
  // every word they hold.
  always_ff @(posedge clk) begin
    held <= held_next;
  end

  // --------------------------------------------------------------------------
  // Stage 2: late tree levels, final add, shift and saturate
  // --------------------------------------------------------------------------
  // The last two rows are added by the parallel-prefix adder of the package.
  // Saturation is found on the sum under a mask of the shift, beside the shift
  // rather than behind it.
  logic         [FFE_SHIFT_W-1:0] shift;
  acc_t                           fit_mask;
  acc_t         [    SYMBOLS-1:0] acc;
  sample_word_t                   sample_next;
  logic         [    SYMBOLS-1:0] saturated;
  logic         [    SYMBOLS-1:0] sat_flags;
  logic         [BIT_COUNT_W-1:0] sat_count_next;

  assign shift    = acc_cfg.ffe_shift;
  assign fit_mask = {ACC_W{1'b1}} << (SAMPLE_W - 1 + int'(shift));

  always_comb begin
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      rows_t rows;
      pair_t pair;
      rows                = '0;
      rows[HELD_ROWS-1:0] = held[slot];
      pair                = pair_t'(compress(rows, EARLY_LEVELS, TREE_LEVELS));
      acc[slot]           = acc_t'(prefix_add(PREFIX_W'(pair[0]), PREFIX_W'(pair[1])));
    end
  end

  always_comb begin
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      logic [SAMPLE_W-1:0] rounded;
      logic                all_ones;
      logic                all_zeros;

      rounded         = SAMPLE_W'(acc[slot] >>> shift);

      // Fits when the bits from the new sign bit up all equal the sign
      all_ones        = &(acc[slot] | ~fit_mask);
      all_zeros       = !(|(acc[slot] & fit_mask));
      saturated[slot] = !all_ones && !all_zeros;

      if (!saturated[slot]) begin
        sample_next[slot] = rounded;
      end else if (acc[slot][ACC_W-1]) begin
        sample_next[slot] = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
      end else begin
        sample_next[slot] = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_cfg   <= '0;
      sat_flags <= '0;
    end else begin
      out_valid <= acc_valid;
      out_cfg   <= acc_cfg;
      sat_flags <= acc_valid ? saturated : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: saturation count
  // --------------------------------------------------------------------------
  // The count leaves one edge after its word, because the shift fans out to
  // every rounder and left no room for the popcount in stage 2.
  always_comb begin
    sat_count_next = '0;
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      sat_count_next += BIT_COUNT_W'(sat_flags[slot]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sat_count <= '0;
    end else begin
      out_sat_count <= sat_count_next;
    end
  end

  always_ff @(posedge clk) begin
    out_data <= sample_next;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Values at earlier edges, bit n from n edges before
  fr_dp_cfg_t [2:1] past_cfg;

  always_ff @(posedge clk) begin
    past_cfg <= {past_cfg[1], in_cfg};
  end

  // Checked conditions
  logic input_known;

  assign input_known = !$isunknown({in_data, in_cfg.ffe_tap, in_cfg.ffe_shift, in_cfg.ffe_cursor});

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  a_input_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> input_known);

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data));

  a_count_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_sat_count));

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> ##1 out_valid);

  a_hole_latency :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |=> ##1 !out_valid);

  a_cfg_travels :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> ##1 out_cfg == past_cfg[2]);

  a_history_held :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |=> $stable(history));

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_sat_count <= BIT_COUNT_W'(SYMBOLS));

  a_count_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |=> out_sat_count == '0);

  // The tree and the add give the plain filter sum plus the rounding half
  function automatic acc_t [SYMBOLS-1:0] reference_total(
      input logic [SPAN-1:0][SAMPLE_W-1:0] samples, input logic [FFE_TAPS-1:0][COEF_W-1:0] taps,
      input logic [FFE_SHIFT_W-1:0] shift_value, input logic [CURSOR_W-1:0] cursor);
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      reference_total[slot] = (shift_value == '0) ? '0 : acc_t'(1) << (shift_value - 1'b1);
      for (int tap = 0; tap < FFE_TAPS; tap++) begin
        reference_total[slot] +=
            ACC_W'($signed(taps[tap]) * $signed(samples[slot+int'(cursor)+REACH-tap]));
      end
    end
  endfunction

  logic [   SPAN-1:0][SAMPLE_W-1:0] span_at_sum;
  acc_t [SYMBOLS-1:0]               reference_acc;

  always_ff @(posedge clk) begin
    span_at_sum <= span;
  end

  always_comb begin
    reference_acc =
        reference_total(span_at_sum, acc_cfg.ffe_tap, acc_cfg.ffe_shift, acc_cfg.ffe_cursor);
  end

  a_sums_exact :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> acc == reference_acc);

  // The settings shown to the DFE lead those of its word by one clock
  a_next_cfg_leads :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> out_cfg == $past(out_next_cfg));
`endif

endmodule
