// ============================================================================
// fr_ingress_trim.sv
// Per-group offset and gain trim with AGC
// ============================================================================

module fr_ingress_trim
  import fr_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  fr_dp_cfg_t                                               cfg_dp,
    input  gain_t                                                    agc_gain,
    input  adc_word_t                                                adc_sample,
    output logic                                                     out_valid,
    output logic       [GROUPS-1:0][GROUP_SAMPLES-1:0][SAMPLE_W-1:0] out_data,
    output fr_dp_cfg_t                                               out_cfg
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int GAIN_FRAC_BITS = 2 * GAIN_FRAC;
  localparam int GROUP_GAIN_W = 2 * GAIN_W;
  localparam int BIAS_W = SAMPLE_W + GROUP_GAIN_W + 1;
  localparam int ACC_W = BIAS_W + 1;
  localparam int SHIFTED_W = ACC_W - GAIN_FRAC_BITS;
  localparam int ROUND_HALF = 1 << (GAIN_FRAC_BITS - 1);

  typedef logic [GROUP_GAIN_W-1:0] group_gain_t;
  typedef logic signed [BIAS_W-1:0] bias_t;
  typedef logic [ACC_W-1:0] row_t;
  typedef logic [SHIFTED_W-1:0] upper_t;

  typedef struct packed {
    row_t sum_row;
    row_t carry_row;
  } redundant_t;

  // --------------------------------------------------------------------------
  // Side registers
  // --------------------------------------------------------------------------
  // These stages load on every clock, in reset too, so the first word after a
  // release already sees the set that stood three edges before its capture.
  fr_dp_cfg_t               gain_cfg;
  group_gain_t [GROUPS-1:0] gain_product;

  fr_dp_cfg_t               bias_cfg;
  group_gain_t [GROUPS-1:0] bias_gain;
  row_t        [GROUPS-1:0] offset_row;
  row_t        [GROUPS-1:0] sign_row;

  always_ff @(posedge clk) begin
    gain_cfg <= cfg_dp;
    for (int group = 0; group < GROUPS; group++) begin
      gain_product[group] <= cfg_dp.trim_gain[group] * agc_gain;
    end
  end

  // The offset row is half an output step less the offset times gain, and the
  // sign row is the weight of the sample sign bit (-32 times 4G).
  always_ff @(posedge clk) begin
    bias_cfg  <= gain_cfg;
    bias_gain <= gain_product;
    for (int group = 0; group < GROUPS; group++) begin
      bias_t offset_product;
      offset_product = $signed(gain_cfg.trim_offset[group]) * $signed({1'b0, gain_product[group]});
      offset_row[group] <= row_t'(ROUND_HALF) - row_t'(offset_product);
      sign_row[group]   <= '0 - (row_t'(gain_product[group]) << (ADC_W + 1));
    end
  end

  // --------------------------------------------------------------------------
  // Capture: product-sum in carry-save form
  // --------------------------------------------------------------------------
  // The ADC word arrives late in the cycle, so the multiply-add is left as a
  // sum and a carry row. Only the carry out of the fraction bits is resolved
  // before the registers, and the short upper add follows them.
  function automatic redundant_t compress(input row_t first, input row_t second, input row_t third);
    compress.sum_row   = first ^ second ^ third;
    compress.carry_row = ((first & second) | (first & third) | (second & third)) << 1;
  endfunction

  upper_t [GROUPS-1:0][GROUP_SAMPLES-1:0] upper_sum_next;
  upper_t [GROUPS-1:0][GROUP_SAMPLES-1:0] upper_carry_next;
  logic   [GROUPS-1:0][GROUP_SAMPLES-1:0] fraction_carry_next;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int index = 0; index < GROUP_SAMPLES; index++) begin
        row_t       [         ADC_W:0] row;
        redundant_t                    first_low;
        redundant_t                    first_high;
        redundant_t                    second;
        redundant_t                    third;
        redundant_t                    result;
        logic       [GAIN_FRAC_BITS:0] fraction;

        // Partial products of x times 4G, then the offset row
        for (int bit_index = 0; bit_index < ADC_W - 1; bit_index++) begin
          row[bit_index] = adc_sample[group][index][bit_index] ?
              row_t'(bias_gain[group]) << (bit_index + 2) : '0;
        end
        row[ADC_W-1] = adc_sample[group][index][ADC_W-1] ? sign_row[group] : '0;
        row[ADC_W] = offset_row[group];

        // Seven rows to two
        first_low = compress(row[0], row[1], row[2]);
        first_high = compress(row[3], row[4], row[5]);
        second = compress(first_low.sum_row, first_low.carry_row, first_high.sum_row);
        third = compress(second.sum_row, second.carry_row, first_high.carry_row);
        result = compress(third.sum_row, third.carry_row, row[ADC_W]);

        fraction = {1'b0, result.sum_row[GAIN_FRAC_BITS-1:0]} + {1'b0, result.carry_row[GAIN_FRAC_BITS-1:0]};

        upper_sum_next[group][index] = result.sum_row[ACC_W-1:GAIN_FRAC_BITS];
        upper_carry_next[group][index] = result.carry_row[ACC_W-1:GAIN_FRAC_BITS];
        fraction_carry_next[group][index] = fraction[GAIN_FRAC_BITS];
      end
    end
  end

  upper_t [GROUPS-1:0][GROUP_SAMPLES-1:0] upper_sum;
  upper_t [GROUPS-1:0][GROUP_SAMPLES-1:0] upper_carry;
  logic   [GROUPS-1:0][GROUP_SAMPLES-1:0] fraction_carry;

  always_ff @(posedge clk) begin
    upper_sum      <= upper_sum_next;
    upper_carry    <= upper_carry_next;
    fraction_carry <= fraction_carry_next;
    out_cfg        <= bias_cfg;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Final add and saturation
  // --------------------------------------------------------------------------
  // This logic runs after the capture registers, in the cycle of the
  // alignment stage, whose order selection and rotation have room for it.
  // Overflow follows the two's-complement rule on the bits dropped above the
  // new sign bit.
  function automatic logic [SAMPLE_W-1:0] saturate(input upper_t value);
    logic [SHIFTED_W-SAMPLE_W:0] upper;
    upper = value[SHIFTED_W-1:SAMPLE_W-1];
    if (&upper || !(|upper)) begin
      saturate = value[SAMPLE_W-1:0];
    end else if (value[SHIFTED_W-1]) begin
      saturate = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
    end else begin
      saturate = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    end
  endfunction

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int index = 0; index < GROUP_SAMPLES; index++) begin
        upper_t shifted;
        shifted = upper_sum[group][index] + upper_carry[group][index] +
            upper_t'(fraction_carry[group][index]);
        out_data[group][index] = saturate(shifted);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !out_valid);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  // The AGC gain comes on its own port and must keep the timing of the set.
  gain_t agc_at_gain;
  gain_t agc_at_bias;

  always_ff @(posedge clk) begin
    agc_at_gain <= agc_gain;
    agc_at_bias <= agc_at_gain;
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_gain_check
    a_gain_matches_set :
    assert property (@(posedge clk) disable iff (!rst_n)
        bias_gain[group] == bias_cfg.trim_gain[group] * agc_at_bias);
  end

  // Each trimmed sample equals the direct formula on the captured sample
  function automatic logic [GROUPS-1:0][GROUP_SAMPLES-1:0][SAMPLE_W-1:0] reference_word(
      input adc_word_t sample, input logic [GROUPS-1:0][SAMPLE_W-1:0] offset,
      input group_gain_t [GROUPS-1:0] gain);
    for (int group = 0; group < GROUPS; group++) begin
      for (int index = 0; index < GROUP_SAMPLES; index++) begin
        longint value;
        value = (4 * longint'($signed(sample[group][index])) - longint'($signed(offset[group]))) *
            longint'(gain[group]);
        value = (value + longint'(ROUND_HALF)) >>> GAIN_FRAC_BITS;
        if (value > 127) begin
          value = 127;
        end else if (value < -128) begin
          value = -128;
        end
        reference_word[group][index] = value[SAMPLE_W-1:0];
      end
    end
  endfunction

  adc_word_t                captured_sample;
  group_gain_t [GROUPS-1:0] captured_gain;

  always_ff @(posedge clk) begin
    captured_sample <= adc_sample;
    captured_gain   <= bias_gain;
  end

  logic [GROUPS-1:0][GROUP_SAMPLES-1:0][SAMPLE_W-1:0] reference_data;

  assign reference_data = reference_word(captured_sample, out_cfg.trim_offset, captured_gain);

  a_trim_exact :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == reference_data);
`endif

endmodule
