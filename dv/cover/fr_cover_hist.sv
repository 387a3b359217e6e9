// ============================================================================
// fr_cover_hist.sv
// Cover points of the histogram hazards and clear
// ============================================================================

module fr_cover_hist
  import fr_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      run,
    input logic                      clear,
    input logic                      entry_valid,
    input logic                      update_valid,
    input logic [HIST_BIN_IDX_W-1:0] update_bin,
    input logic [    HIST_BIN_W-1:0] current_count,
    input logic                      clear_running
);

  // Bins of the last two updates. A bin is {level, word, half}, so the RAM
  // word is the bin without its lowest bit.
  logic [1:0]                     earlier_valid;
  logic [1:0][HIST_BIN_IDX_W-1:0] earlier_bin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      earlier_valid <= '0;
      earlier_bin   <= '0;
    end else begin
      earlier_valid <= {earlier_valid[0], update_valid};
      earlier_bin   <= {earlier_bin[0], update_bin};
    end
  end

  function automatic logic same_word(input logic [HIST_BIN_IDX_W-1:0] first,
                                     input logic [HIST_BIN_IDX_W-1:0] second);
    return first[HIST_BIN_IDX_W-1:1] == second[HIST_BIN_IDX_W-1:1];
  endfunction

  // X,X on one bin and on the two bins of one RAM word
  c_hist_same_bin :
  cover property (@(posedge clk) disable iff (!rst_n)
      update_valid && earlier_valid[0] && update_bin == earlier_bin[0]);

  c_hist_same_word_other_bin :
  cover property (@(posedge clk) disable iff (!rst_n) update_valid && earlier_valid[0] && same_word(
      update_bin, earlier_bin[0]
  ) && update_bin != earlier_bin[0]);

  // X,Y,X on one RAM word, with Y on another word
  c_hist_word_between :
  cover property (@(posedge clk) disable iff (!rst_n) update_valid && &earlier_valid && same_word(
      update_bin, earlier_bin[1]
  ) && !same_word(
      update_bin, earlier_bin[0]
  ));

  // CLEAR while samples are in flight, and the walk with RUN held at 1
  c_hist_clear_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) clear && (entry_valid || update_valid));

  c_hist_clear_with_run :
  cover property (@(posedge clk) disable iff (!rst_n) clear_running && run);

  c_hist_saturate :
  cover property (@(posedge clk) disable iff (!rst_n) update_valid && current_count == '1);

endmodule
