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
  // Stage 1: half sums at every cursor position
  // --------------------------------------------------------------------------
  // The sums are formed at all WINDOW positions, as two half sums of four taps
  // each, and stage 2 adds the halves and picks the cursor position. Eight
  // products, the cursor select and the final add did not fit in one cycle.
  localparam int HALF_TAPS = FFE_TAPS / 2;

  typedef struct packed {
    acc_t early;
    acc_t late;
  } half_sums_t;

  // Radix-4 digits of the taps
  // The taps are recoded, not the samples, so that a sample only selects
  // among ready multiples and no recoding sits on the data path.
  localparam int DIGITS = COEF_W / 2;

  typedef struct packed {
    logic negative;
    logic one;
    logic two;
  } digit_t;

  digit_t [FFE_TAPS-1:0][DIGITS-1:0] digit;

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

  // A negative digit takes the one's complement, and its +1 goes into the
  // constant row.
  function automatic acc_t partial_product(input logic [SAMPLE_W-1:0] sample, input digit_t code,
                                           input int index);
    acc_t magnitude;
    magnitude = '0;
    if (code.one) begin
      magnitude = acc_t'($signed(sample));
    end else if (code.two) begin
      magnitude = acc_t'($signed(sample)) << 1;
    end
    if (code.negative) begin
      magnitude = ~magnitude;
    end
    partial_product = magnitude << (2 * index);
  endfunction

  // Rounding half and digit corrections
  // The rounding half enters the first half sum, so stage 2 has no third
  // operand.
  acc_t constant_row;

  always_comb begin
    constant_row = (in_cfg.ffe_shift == '0) ? '0 : acc_t'(1) << (in_cfg.ffe_shift - 1'b1);
    for (int tap = 0; tap < FFE_TAPS; tap++) begin
      for (int index = 0; index < DIGITS; index++) begin
        constant_row += acc_t'(digit[tap][index].negative) << (2 * index);
      end
    end
  end

  half_sums_t [WINDOW-1:0] position_sum_next;

  always_comb begin
    for (int position = 0; position < WINDOW; position++) begin
      position_sum_next[position].early = constant_row;
      position_sum_next[position].late  = '0;
      for (int tap = 0; tap < HALF_TAPS; tap++) begin
        for (int index = 0; index < DIGITS; index++) begin
          position_sum_next[position].early += partial_product(
              span[position+REACH-tap], digit[tap][index], index
          );
          position_sum_next[position].late += partial_product(
              span[position+REACH-tap-HALF_TAPS], digit[tap+HALF_TAPS][index], index
          );
        end
      end
    end
  end

  logic                    acc_valid;
  fr_dp_cfg_t              acc_cfg;
  half_sums_t [WINDOW-1:0] position_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid <= 1'b0;
      acc_cfg   <= '0;
    end else begin
      acc_valid <= in_valid;
      acc_cfg   <= in_cfg;
    end
  end

  // The sums and output samples carry no reset, because a valid bit marks
  // every word they hold.
  always_ff @(posedge clk) begin
    position_sum <= position_sum_next;
  end

  // --------------------------------------------------------------------------
  // Stage 2: final add, cursor select, shift and saturate
  // --------------------------------------------------------------------------
  // The halves are added by the parallel-prefix adder of the package.

  logic         [FFE_SHIFT_W-1:0] shift;
  acc_t         [     WINDOW-1:0] position_total;
  acc_t         [    SYMBOLS-1:0] acc;
  sample_word_t                   sample_next;
  logic         [    SYMBOLS-1:0] saturated;
  logic         [    SYMBOLS-1:0] sat_flags;
  logic         [BIT_COUNT_W-1:0] sat_count_next;

  assign shift = acc_cfg.ffe_shift;

  always_comb begin
    for (int position = 0; position < WINDOW; position++) begin
      position_total[position] = acc_t'(prefix_add(PREFIX_W'(position_sum[position].early),
                                                   PREFIX_W'(position_sum[position].late)));
    end
  end

  always_comb begin
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      acc[slot] = position_total[slot+int'(acc_cfg.ffe_cursor)];
    end
  end

  always_comb begin
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      acc_t rounded;
      logic [ACC_W-SAMPLE_W:0] upper;

      rounded = acc[slot] >>> shift;

      // Fits when the dropped bits all equal the new sign bit
      upper = rounded[ACC_W-1:SAMPLE_W-1];
      saturated[slot] = (upper != '0) && (upper != '1);

      if (!saturated[slot]) begin
        sample_next[slot] = rounded[SAMPLE_W-1:0];
      end else if (rounded[ACC_W-1]) begin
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
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  a_input_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_data, in_cfg.ffe_tap, in_cfg.ffe_shift, in_cfg.ffe_cursor}
  ));

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data));

  a_count_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_sat_count));

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> ##1 out_valid);

  a_hole_latency :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |=> ##1 !out_valid);

  a_cfg_travels :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> ##1 out_cfg == $past(
      in_cfg, 2
  ));

  a_history_held :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |=> $stable(history));

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_sat_count <= BIT_COUNT_W'(SYMBOLS));

  a_count_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |=> out_sat_count == '0);

  // The recoded half sums add up to the plain filter sum plus the rounding half
  function automatic acc_t [WINDOW-1:0] reference_total(
      input logic [SPAN-1:0][SAMPLE_W-1:0] samples, input logic [FFE_TAPS-1:0][COEF_W-1:0] taps,
      input logic [FFE_SHIFT_W-1:0] shift_value);
    for (int position = 0; position < WINDOW; position++) begin
      reference_total[position] = (shift_value == '0) ? '0 : acc_t'(1) << (shift_value - 1'b1);
      for (int tap = 0; tap < FFE_TAPS; tap++) begin
        reference_total[position] +=
            ACC_W'($signed(taps[tap]) * $signed(samples[position+REACH-tap]));
      end
    end
  endfunction

  logic [SPAN-1:0][SAMPLE_W-1:0] span_at_sum;

  always_ff @(posedge clk) begin
    span_at_sum <= span;
  end

  a_sums_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_valid |-> position_total == reference_total(
      span_at_sum, acc_cfg.ffe_tap, acc_cfg.ffe_shift
  ));
`endif

endmodule
