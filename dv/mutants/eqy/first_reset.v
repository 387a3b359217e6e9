// ============================================================================
// first_reset.v
// Reset asserted at the first step of a proof
// ============================================================================

module first_reset (
    input clk,
    input rst_n
);
  always @* if ($initstate) assume (!rst_n);

  // The constraints of the first step leave the run open
  always @(posedge clk) cover (rst_n);
endmodule
