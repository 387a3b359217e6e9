// ============================================================================
// fr_cover_adapt.sv
// Cover points of resets during an adaptation update
// ============================================================================

module fr_cover_adapt (
    input logic clk,
    input logic rst_n,
    input logic dp_rst_n,
    input logic dp_reset_landing,
    input logic in_sample_valid,
    input logic window_valid,
    input logic in_ffe_valid,
    input logic filtered_valid,
    input logic in_dfe_valid,
    input logic picked_valid,
    input logic signed_valid,
    input logic pending_valid
);

  // A reset that falls in the clock after edge t clears what each stage took
  // at edge t, so each point pairs the fall with the stage input before it.
  // rst_n at every stage
  c_adapt_rst_n_window :
  cover property (@(posedge clk) $fell(rst_n) && $past(in_sample_valid));

  c_adapt_rst_n_paired :
  cover property (@(posedge clk) $fell(rst_n) && $past(window_valid));

  c_adapt_rst_n_filtered :
  cover property (@(posedge clk) $fell(rst_n) && $past(in_ffe_valid));

  c_adapt_rst_n_decided :
  cover property (@(posedge clk) $fell(rst_n) && $past(filtered_valid));

  c_adapt_rst_n_picked :
  cover property (@(posedge clk) $fell(rst_n) && $past(in_dfe_valid));

  c_adapt_rst_n_signed :
  cover property (@(posedge clk) $fell(rst_n) && $past(picked_valid));

  c_adapt_rst_n_pending :
  cover property (@(posedge clk) $fell(rst_n) && $past(signed_valid));

  // Datapath reset at every stage, and at the landing edge itself
  c_adapt_dp_reset_window :
  cover property (@(posedge clk) $fell(dp_rst_n) && rst_n && $past(in_sample_valid));

  c_adapt_dp_reset_paired :
  cover property (@(posedge clk) $fell(dp_rst_n) && rst_n && $past(window_valid));

  c_adapt_dp_reset_filtered :
  cover property (@(posedge clk) $fell(dp_rst_n) && rst_n && $past(in_ffe_valid));

  c_adapt_dp_reset_decided :
  cover property (@(posedge clk) $fell(dp_rst_n) && rst_n && $past(filtered_valid));

  c_adapt_dp_reset_picked :
  cover property (@(posedge clk) $fell(dp_rst_n) && rst_n && $past(in_dfe_valid));

  c_adapt_dp_reset_signed :
  cover property (@(posedge clk) $fell(dp_rst_n) && rst_n && $past(picked_valid));

  c_adapt_dp_reset_pending :
  cover property (@(posedge clk) $fell(dp_rst_n) && rst_n && $past(signed_valid));

  c_adapt_dp_reset_landing :
  cover property (@(posedge clk) rst_n && pending_valid && dp_reset_landing);

endmodule
