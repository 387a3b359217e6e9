// ============================================================================
// fr_cover_align.sv
// Cover points of slips at the MLSE block edges
// ============================================================================

module fr_cover_align
  import fr_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic                    in_slip_forward,
    input logic                    in_slip_backward,
    input logic [SYMBOL_IDX_W-1:0] fill_offset
);

  // A slip moves the seam between held and new samples to the slot of the
  // fill offset. At a fill of 0 the seam is the word edge, and a forward slip
  // there drops valid for one clock.
  function automatic logic slip_at(input int slot);
    return in_valid && (in_slip_forward || in_slip_backward) && int'(fill_offset) == slot;
  endfunction

  c_slip_drop :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_slip_forward && fill_offset == '0);

  c_slip_backward_word_edge :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_slip_backward && fill_offset == '0);

  // One point a block edge, present only where the build has the block
  // verilog_format: off
  if (MLSE_BLOCKS > 0) begin : g_edge_0 c_slip_block_0 : cover property (@(posedge clk) disable iff (!rst_n) slip_at(0)); end
  if (MLSE_BLOCKS > 1) begin : g_edge_1 c_slip_block_1 : cover property (@(posedge clk) disable iff (!rst_n) slip_at(16)); end
  if (MLSE_BLOCKS > 2) begin : g_edge_2 c_slip_block_2 : cover property (@(posedge clk) disable iff (!rst_n) slip_at(32)); end
  if (MLSE_BLOCKS > 3) begin : g_edge_3 c_slip_block_3 : cover property (@(posedge clk) disable iff (!rst_n) slip_at(48)); end
  if (MLSE_BLOCKS > 4) begin : g_edge_4 c_slip_block_4 : cover property (@(posedge clk) disable iff (!rst_n) slip_at(64)); end
  if (MLSE_BLOCKS > 5) begin : g_edge_5 c_slip_block_5 : cover property (@(posedge clk) disable iff (!rst_n) slip_at(80)); end
  if (MLSE_BLOCKS > 6) begin : g_edge_6 c_slip_block_6 : cover property (@(posedge clk) disable iff (!rst_n) slip_at(96)); end
  if (MLSE_BLOCKS > 7) begin : g_edge_7 c_slip_block_7 : cover property (@(posedge clk) disable iff (!rst_n) slip_at(112)); end
  // verilog_format: on

endmodule
