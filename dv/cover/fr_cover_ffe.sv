// ============================================================================
// fr_cover_ffe.sv
// Cover points of the FFE output saturation
// ============================================================================

module fr_cover_ffe
  import fr_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       acc_valid,
    input logic         [SYMBOLS-1:0] saturated,
    input sample_word_t               sample_next
);

  logic high;
  logic low;

  always_comb begin
    high = 1'b0;
    low  = 1'b0;
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      if (saturated[slot] && !sample_next[slot][SAMPLE_W-1]) high = 1'b1;
      if (saturated[slot] && sample_next[slot][SAMPLE_W-1]) low = 1'b1;
    end
  end

  c_ffe_saturate_high :
  cover property (@(posedge clk) disable iff (!rst_n) acc_valid && high);

  c_ffe_saturate_low :
  cover property (@(posedge clk) disable iff (!rst_n) acc_valid && low);

  c_ffe_saturate_both :
  cover property (@(posedge clk) disable iff (!rst_n) acc_valid && high && low);

endmodule
