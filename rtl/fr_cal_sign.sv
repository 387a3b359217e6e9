// ============================================================================
// fr_cal_sign.sv
// Sign thresholds, sign bits and time reorder
// ============================================================================

module fr_cal_sign
  import fr_cal_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  fr_pkg::adc_word_t adc_sample,
    input  order_t            order,
    output sign_word_t        sign_word,
    output logic              sign_carry,
    output thresh_set_t       thresh
);

  localparam int MAJORITY = GROUP_SAMPLES / 2;

  typedef logic [GROUP_SAMPLES-1:0] group_bits_t;
  typedef group_bits_t [GROUPS-1:0] group_sign_t;

  // --------------------------------------------------------------------------
  // Functions
  // --------------------------------------------------------------------------
  // The scaled sample has THRESH_FRAC zero bits below the ADC bits
  function automatic logic above_threshold(input logic [ADC_W-1:0] sample, input thresh_t level);
    return $signed({sample, {THRESH_FRAC{1'b0}}}) > level;
  endfunction

  // --------------------------------------------------------------------------
  // Capture
  // --------------------------------------------------------------------------
  fr_pkg::adc_word_t sample_word;
  logic              sample_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_word  <= '0;
      sample_valid <= 1'b0;
    end else begin
      sample_word  <= adc_sample;
      sample_valid <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Compare and threshold step
  // --------------------------------------------------------------------------
  // A threshold can rise only while a sample lies above it, so it never
  // passes 64 times the largest sample (1984) and needs no upper limit. Both
  // neighbours are formed from the register alone, to keep the carry chains
  // off the path through the compare and the count.
  group_sign_t              above;
  logic        [GROUPS-1:0] raise;
  logic        [GROUPS-1:0] lower;
  thresh_set_t              thresh_up;
  thresh_set_t              thresh_down;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      pairs_t ones;
      for (int index = 0; index < GROUP_SAMPLES; index++) begin
        above[group][index] = above_threshold(sample_word[group][index], thresh[group]);
      end
      ones               = count_ones(above[group]);
      raise[group]       = ones > pairs_t'(MAJORITY);
      lower[group]       = ones < pairs_t'(MAJORITY) && thresh[group] != thresh_t'(THRESH_MIN);
      thresh_up[group]   = thresh[group] + thresh_t'(1);
      thresh_down[group] = thresh[group] - thresh_t'(1);
    end
  end

  group_sign_t group_sign;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_sign <= '0;
      thresh     <= '0;
    end else if (sample_valid) begin
      group_sign <= above;
      for (int group = 0; group < GROUPS; group++) begin
        if (raise[group]) begin
          thresh[group] <= thresh_up[group];
        end else if (lower[group]) begin
          thresh[group] <= thresh_down[group];
        end
      end
    end else begin
      group_sign <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Time order
  // --------------------------------------------------------------------------
  // Slot GROUPS*j + order[g] takes sample j of sub-ADC g. Every slot is an
  // AND-OR select over the groups, so an order that is not a permutation
  // still gives a defined word.
  sign_word_t time_sign;

  always_comb begin
    for (int index = 0; index < GROUP_SAMPLES; index++) begin
      for (int position = 0; position < GROUPS; position++) begin
        logic slot;
        slot = 1'b0;
        for (int group = 0; group < GROUPS; group++) begin
          slot = slot | (group_sign[group][index] & (order[group] == GROUP_IDX_W'(position)));
        end
        time_sign[GROUPS*index+position] = slot;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sign_word  <= '0;
      sign_carry <= 1'b0;
    end else begin
      sign_word  <= time_sign;
      sign_carry <= sign_word[SYMBOLS-1];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (ADC_W + THRESH_FRAC == THRESH_W && GROUP_SAMPLES >= 2 &&
        (1 << GROUP_SAMPLES_LOG2) == GROUP_SAMPLES)
    else $error("fr_cal_sign needs a 12-bit scaled sample and a power-of-two group size");
  end

  function automatic logic is_permutation(input order_t value);
    logic [GROUPS-1:0] seen;
    seen = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (int'(value[group]) < GROUPS) begin
        seen[value[group]] = 1'b1;
      end
    end
    return &seen;
  endfunction

  function automatic logic thresh_ceiling_met(input thresh_set_t levels);
    for (int group = 0; group < GROUPS; group++) begin
      if (int'(levels[group]) > 64 * ((1 << (ADC_W - 1)) - 1)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic thresh_t stepped_thresh(input thresh_t level, input group_bits_t signs);
    int balance;
    int stepped;
    balance = 2 * $countones(signs) - GROUP_SAMPLES;
    stepped = int'(level) + ((balance > 0) ? 1 : (balance < 0) ? -1 : 0);
    stepped = (stepped > THRESH_MAX) ? THRESH_MAX : (stepped < THRESH_MIN) ? THRESH_MIN : stepped;
    return thresh_t'(stepped);
  endfunction

  // Values at the edge before
  fr_pkg::adc_word_t past_sample_word;
  logic              past_sample_valid;
  thresh_set_t       past_thresh;
  group_sign_t       past_group_sign;
  order_t            past_order;
  logic              past_last_slot;
  logic              past_running;

  // The checks against the edge before hold from the second edge out of reset
  always_ff @(posedge clk) begin
    past_running      <= rst_n;
    past_sample_word  <= sample_word;
    past_sample_valid <= sample_valid;
    past_thresh       <= thresh;
    past_group_sign   <= group_sign;
    past_order        <= order;
    past_last_slot    <= sign_word[SYMBOLS-1];
  end

  // Expected values from the integer compare, the slot formula and the step
  // rule. The threshold steps by the signs taken at the same edge.
  group_sign_t expected_sign;
  sign_word_t  expected_word;
  thresh_set_t expected_thresh;
  logic        past_order_valid;

  always_comb begin
    expected_word = '0;
    for (int group = 0; group < GROUPS; group++) begin
      for (int index = 0; index < GROUP_SAMPLES; index++) begin
        expected_sign[group][index] = past_sample_valid &&
            64 * int'($signed(past_sample_word[group][index])) > int'(past_thresh[group]);
        expected_word[GROUPS*index+int'(past_order[group])] = past_group_sign[group][index];
      end
      expected_thresh[group] = past_sample_valid ?
          stepped_thresh(past_thresh[group], group_sign[group]) : past_thresh[group];
    end
    past_order_valid = past_running && is_permutation(past_order);
  end

  a_order_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) is_permutation(order));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({sign_word, sign_carry}));

  a_no_sign_in_reset :
  assert property (@(posedge clk) !rst_n |=> group_sign == '0 && thresh == '0);

  a_sign_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_running |-> group_sign == expected_sign);

  a_word_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_order_valid |-> sign_word == expected_word);

  a_carry_is_last_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_running |-> sign_carry == past_last_slot);

  a_thresh_below_top :
  assert property (@(posedge clk) disable iff (!rst_n) thresh_ceiling_met(thresh));

  a_thresh_exact :
  assert property (@(posedge clk) disable iff (!rst_n) past_running |-> thresh == expected_thresh);
`endif

endmodule
