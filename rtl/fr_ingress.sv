// ============================================================================
// fr_ingress.sv
// Ingress trim, interleave order, alignment and slip stage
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
    input  logic                       slip_forward,
    input  logic                       slip_backward,
    output logic                       out_valid,
    output sample_word_t               out_data,
    output fr_dp_cfg_t                 out_cfg,
    output logic                       out_slip_forward,
    output logic                       out_slip_backward,
    output logic                       out_dropped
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
  // Slip events
  // --------------------------------------------------------------------------
  logic trim_slip_forward;
  logic trim_slip_backward;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_slip_forward  <= 1'b0;
      trim_slip_backward <= 1'b0;
    end else begin
      trim_slip_forward  <= slip_forward;
      trim_slip_backward <= slip_backward;
    end
  end

  // --------------------------------------------------------------------------
  // Order, alignment and slip stage
  // --------------------------------------------------------------------------
  fr_ingress_align u_align (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (trim_valid),
      .in_data          (trim_data),
      .in_cfg           (trim_cfg),
      .in_slip_forward  (trim_slip_forward),
      .in_slip_backward (trim_slip_backward),
      .align            (align),
      .out_valid        (out_valid),
      .out_data         (out_data),
      .out_cfg          (out_cfg),
      .out_slip_forward (out_slip_forward),
      .out_slip_backward(out_slip_backward),
      .out_dropped      (out_dropped)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Values at earlier edges, bit n from n edges before
  fr_dp_cfg_t [4:1] past_cfg;
  logic       [2:1] past_forward;
  logic       [2:1] past_backward;

  always_ff @(posedge clk) begin
    past_cfg      <= {past_cfg[3:1], cfg_dp};
    past_forward  <= {past_forward[1], slip_forward};
    past_backward <= {past_backward[1], slip_backward};
  end

  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !out_valid);

  a_word_carries_set :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_cfg == past_cfg[4]);

  a_no_slip_in_reset :
  assert property (@(posedge clk) !rst_n |=> !slip_forward && !slip_backward);

  a_one_slip :
  assert property (@(posedge clk) disable iff (!rst_n) !(slip_forward && slip_backward));

  a_drop_is_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_dropped |-> out_slip_forward && !out_valid);

  a_slip_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##2 out_slip_forward == past_forward[2] && out_slip_backward == past_backward[2]);
`endif

endmodule
