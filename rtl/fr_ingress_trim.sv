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
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [SHIFTED_W-1:0] shifted_t;

  // --------------------------------------------------------------------------
  // Side registers
  // --------------------------------------------------------------------------
  // These stages load on every clock, in reset too, so the first word after a
  // release already sees the set that stood three edges before its capture.
  fr_dp_cfg_t               gain_cfg;
  group_gain_t [GROUPS-1:0] gain_product;

  fr_dp_cfg_t               bias_cfg;
  group_gain_t [GROUPS-1:0] bias_gain;
  bias_t       [GROUPS-1:0] bias;

  always_ff @(posedge clk) begin
    gain_cfg <= cfg_dp;
    for (int group = 0; group < GROUPS; group++) begin
      gain_product[group] <= cfg_dp.trim_gain[group] * agc_gain;
    end
  end

  // Offset times gain, less half an output step for the rounding
  always_ff @(posedge clk) begin
    bias_cfg  <= gain_cfg;
    bias_gain <= gain_product;
    for (int group = 0; group < GROUPS; group++) begin
      bias_t offset_product;
      offset_product = $signed(gain_cfg.trim_offset[group]) * $signed({1'b0, gain_product[group]});
      bias[group] <= offset_product - bias_t'(ROUND_HALF);
    end
  end

  // --------------------------------------------------------------------------
  // Per-sample multiply-add and saturation
  // --------------------------------------------------------------------------
  // Overflow follows the two's-complement rule on the bits dropped above the
  // new sign bit.
  function automatic logic [SAMPLE_W-1:0] saturate(input shifted_t value);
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

  logic [GROUPS-1:0][GROUP_SAMPLES-1:0][SAMPLE_W-1:0] trimmed;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int index = 0; index < GROUP_SAMPLES; index++) begin
        acc_t     product;
        acc_t     sum;
        shifted_t shifted;
        product = $signed(adc_sample[group][index]) * $signed({1'b0, bias_gain[group], 2'b00});
        sum = product - acc_t'(bias[group]);
        shifted = shifted_t'(sum >>> GAIN_FRAC_BITS);
        trimmed[group][index] = saturate(shifted);
      end
    end
  end

  always_ff @(posedge clk) begin
    out_data <= trimmed;
    out_cfg  <= bias_cfg;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= 1'b1;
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
`endif

endmodule
