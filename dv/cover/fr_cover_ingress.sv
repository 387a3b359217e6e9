// ============================================================================
// fr_cover_ingress.sv
// Cover points of slips at full-scale samples
// ============================================================================

module fr_cover_ingress
  import fr_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input adc_word_t adc_sample,
    input logic      slip_forward,
    input logic      slip_backward
);

  localparam adc_t ADC_MAX = adc_t'((1 << (ADC_W - 1)) - 1);
  localparam adc_t ADC_MIN = adc_t'(1 << (ADC_W - 1));

  logic clipped_high;
  logic clipped_low;

  always_comb begin
    clipped_high = 1'b0;
    clipped_low  = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < GROUP_SAMPLES; j++) begin
        if (adc_sample[g][j] == ADC_MAX) clipped_high = 1'b1;
        if (adc_sample[g][j] == ADC_MIN) clipped_low = 1'b1;
      end
    end
  end

  // A slip requested while the ADC word holds both full-scale codes
  c_slip_forward_full_scale :
  cover property (@(posedge clk) disable iff (!rst_n) slip_forward && clipped_high && clipped_low);

  c_slip_backward_full_scale :
  cover property (@(posedge clk) disable iff (!rst_n) slip_backward && clipped_high && clipped_low);

endmodule
