// ============================================================================
// fr_cover_mlse.sv
// Cover points of bubbles through the MLSE
// ============================================================================

module fr_cover_mlse (
    input logic clk,
    input logic rst_n,
    input logic in_valid
);

  // Valid words seen since reset, up to a full block window
  localparam int FILLED = 4;

  int words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words <= 0;
    end else if (in_valid && words < FILLED) begin
      words <= words + 1;
    end
  end

  // A bubble between two valid words, with every block window on real words
  c_mlse_bubble :
  cover property (@(posedge clk) disable iff (!rst_n) words == FILLED && in_valid ##1 !in_valid
      ##1 in_valid);

endmodule
