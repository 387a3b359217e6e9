// ============================================================================
// ingress_formal.sv
// Proof harness of the ingress slip flags
// ============================================================================

module ingress_formal
  import fr_pkg::*;
(
    input logic                     clk,
    input logic                     reset_request,
    input fr_dp_cfg_t               cfg_dp,
    input gain_t                    agc_gain,
    input logic       [ALIGN_W-1:0] align,
    input adc_word_t                adc_sample,
    input logic                     forward_request,
    input logic                     backward_request
);

  // --------------------------------------------------------------------------
  // Reset and slips
  // --------------------------------------------------------------------------
  // The harness's own start flag holds the first step in reset. A reset can
  // come again at any later step. Slips follow the input rules of the
  // ingress: never both at once, and none in the clock after a reset clock.
  logic initialized = 1'b0;
  logic rst_n;
  logic last_in_reset;
  logic slip_forward;
  logic slip_backward;

  always_ff @(posedge clk) begin
    initialized   <= 1'b1;
    last_in_reset <= !rst_n;
  end

  assign rst_n         = initialized && !reset_request;
  assign slip_forward  = forward_request && !last_in_reset;
  assign slip_backward = backward_request && !forward_request && !last_in_reset;

  // --------------------------------------------------------------------------
  // Ingress and reference
  // --------------------------------------------------------------------------
  logic                            out_valid;
  sample_word_t                    out_data;
  fr_dp_cfg_t                      out_cfg;
  logic                            out_slip_forward;
  logic                            out_slip_backward;
  logic                            out_dropped;
  logic                            released;
  logic                            word_valid;
  logic                            word_forward;
  logic                            word_backward;
  logic         [SYMBOL_IDX_W-1:0] fill;

  fr_ingress u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_dp           (cfg_dp),
      .agc_gain         (agc_gain),
      .align            (align),
      .adc_sample       (adc_sample),
      .slip_forward     (slip_forward),
      .slip_backward    (slip_backward),
      .out_valid        (out_valid),
      .out_data         (out_data),
      .out_cfg          (out_cfg),
      .out_slip_forward (out_slip_forward),
      .out_slip_backward(out_slip_backward),
      .out_dropped      (out_dropped)
  );

  ingress_checker u_checker (
      .clk              (clk),
      .rst_n            (rst_n),
      .align            (align),
      .slip_forward     (slip_forward),
      .slip_backward    (slip_backward),
      .out_valid        (out_valid),
      .out_slip_forward (out_slip_forward),
      .out_slip_backward(out_slip_backward),
      .out_dropped      (out_dropped),
      .released         (released),
      .word_valid       (word_valid),
      .word_forward     (word_forward),
      .word_backward    (word_backward),
      .fill             (fill)
  );

  // ALIGN is read at the release edge
  always_comb begin
    if (!released) begin
      assume (int'(align) < SYMBOLS);
    end
  end

  // --------------------------------------------------------------------------
  // Induction invariants
  // --------------------------------------------------------------------------
  a_stage_matches :
  assert property (@(posedge clk) !rst_n || (u_ingress.trim_valid == word_valid &&
      u_ingress.trim_slip_forward == word_forward && u_ingress.trim_slip_backward == word_backward));

  a_fill_matches :
  assert property (@(posedge clk) !rst_n ||
      (u_ingress.u_align.started == released && (!released || u_ingress.u_align.fill_offset == fill)));

  // --------------------------------------------------------------------------
  // Reach
  // --------------------------------------------------------------------------
  // Sticky flags that are not reset show that every flag can be raised within
  // the depth, and that a drop comes again after the fill has wrapped.
  logic dropped_seen = 1'b0;
  logic traffic_seen = 1'b0;
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    dropped_seen <= dropped_seen || (rst_n && out_dropped);
    traffic_seen <= traffic_seen || (rst_n && out_valid);
    reset_seen   <= reset_seen || (traffic_seen && !rst_n);
  end

  c_forward_with_word :
  cover property (@(posedge clk) rst_n && out_valid && out_slip_forward);

  c_backward :
  cover property (@(posedge clk) rst_n && out_valid && out_slip_backward);

  c_second_drop :
  cover property (@(posedge clk) rst_n && out_dropped && dropped_seen);

  c_drop_after_reset :
  cover property (@(posedge clk) rst_n && out_dropped && reset_seen);

endmodule
