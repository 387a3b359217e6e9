// ============================================================================
// fr_ingress.sv
// Ingress trim, interleave order and word alignment
// ============================================================================

module fr_ingress
  import fr_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  fr_dp_cfg_t                 cfg_dp,
    input  gain_t                      agc_gain,
    input  logic         [ALIGN_W-1:0] align,
    input  adc_word_t                  adc_sample,
    output logic                       out_valid,
    output sample_word_t               out_data,
    output fr_dp_cfg_t                 out_cfg
);

  // --------------------------------------------------------------------------
  // Trim
  // --------------------------------------------------------------------------
  logic                                                     trim_valid;
  logic       [GROUPS-1:0][GROUP_SAMPLES-1:0][SAMPLE_W-1:0] trim_data;
  fr_dp_cfg_t                                               trim_cfg;

  fr_ingress_trim u_trim (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_dp    (cfg_dp),
      .agc_gain  (agc_gain),
      .adc_sample(adc_sample),
      .out_valid (trim_valid),
      .out_data  (trim_data),
      .out_cfg   (trim_cfg)
  );

  // --------------------------------------------------------------------------
  // Order and alignment
  // --------------------------------------------------------------------------
  fr_ingress_align u_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (trim_valid),
      .in_data  (trim_data),
      .in_cfg   (trim_cfg),
      .align    (align),
      .out_valid(out_valid),
      .out_data (out_data),
      .out_cfg  (out_cfg)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !out_valid);

  a_word_carries_set :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_cfg == $past(cfg_dp, 4));
`endif

endmodule
