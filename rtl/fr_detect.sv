// ============================================================================
// fr_detect.sv
// Detector delay and slicer or MLSE select
// ============================================================================

module fr_detect
  import fr_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             in_valid,
    input  decision_word_t                   in_dfe_decision,
    input  fr_dp_cfg_t                       in_cfg,
    input  logic           [BIT_COUNT_W-1:0] in_sat_count,
    input  decision_word_t                   in_mlse_decision,
    output logic                             out_valid,
    output decision_word_t                   out_decision,
    output fr_mode_t                         out_mode,
    output logic           [BIT_COUNT_W-1:0] out_sat_count
);

  // --------------------------------------------------------------------------
  // Detector delay
  // --------------------------------------------------------------------------
  // The MLSE decisions arrive already delayed by the MLSE itself, so only the
  // slicer decisions, the mode and the saturation count pass through here.
  typedef struct packed {
    decision_word_t         decision;
    fr_mode_t               mode;
    logic [BIT_COUNT_W-1:0] sat_count;
  } delayed_word_t;

  delayed_word_t word_in;
  delayed_word_t word_out;
  logic          delay_valid;

  always_comb begin
    word_in.decision  = in_dfe_decision;
    word_in.mode      = in_cfg.mode;
    word_in.sat_count = in_sat_count;
  end

  fr_word_delay #(
      .WIDTH($bits(delayed_word_t)),
      .DEPTH(DETECT_WORDS)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (word_in),
      .out_valid(delay_valid),
      .out_data (word_out)
  );

  // --------------------------------------------------------------------------
  // Select
  // --------------------------------------------------------------------------
  assign out_valid     = delay_valid;
  assign out_mode      = word_out.mode;
  assign out_decision  = word_out.mode.mlse ? in_mlse_decision : word_out.decision;
  assign out_sat_count = delay_valid ? word_out.sat_count : '0;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  int unsigned words_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_seen <= 0;
    end else if (in_valid && words_seen < DETECT_WORDS) begin
      words_seen <= words_seen + 1;
    end
  end

  a_first_words_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> in_valid
      && words_seen == DETECT_WORDS);

  a_later_words_leave :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid
      && words_seen == DETECT_WORDS |-> out_valid);

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_decision, out_mode}
  ));

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_sat_count <= BIT_COUNT_W'(SYMBOLS));

  // Both detectors decide only the outer levels of an NRZ word
  for (genvar symbol = 0; symbol < SYMBOLS; symbol++) begin : g_nrz_levels
    a_nrz_outer_levels :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_mode.nrz |->
        out_decision[symbol] == 2'd0 || out_decision[symbol] == 2'd3);
  end
`endif

endmodule
