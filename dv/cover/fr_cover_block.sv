// ============================================================================
// fr_cover_block.sv
// Cover points of exact ties in the final-state compare
// ============================================================================

module fr_cover_block
  import fr_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 in_valid,
    input logic                                 in_final_nrz,
    input logic [MLSE_STATES-1:0][METRIC_W-1:0] final_metric
);

  // Block of this instance, read from its own path, because every block
  // shares one module and Verilator merges the points of all its instances
  int block;

  initial begin
    string path;
    path  = $sformatf("%m");
    block = -1;
    for (int i = 0; i + 8 <= path.len(); i++) begin
      if (path.substr(i, i + 7) == "g_block[") block = path.substr(i + 8, path.len() - 1).atoi();
    end
  end

  // In NRZ only the pair of states 0 and 3 is compared
  function automatic logic tie(input int at, input int first, input int second);
    return rst_n && in_valid && block == at && (!in_final_nrz || (first == 3 && second == 0)) &&
        final_metric[first] == final_metric[second];
  endfunction

  // verilog_format: off
  if (MLSE_BLOCKS > 0) begin : g_block_0
    c_final_tie_0_10 : cover property (@(posedge clk) tie(0, 1, 0));
    c_final_tie_0_20 : cover property (@(posedge clk) tie(0, 2, 0));
    c_final_tie_0_30 : cover property (@(posedge clk) tie(0, 3, 0));
    c_final_tie_0_21 : cover property (@(posedge clk) tie(0, 2, 1));
    c_final_tie_0_31 : cover property (@(posedge clk) tie(0, 3, 1));
    c_final_tie_0_32 : cover property (@(posedge clk) tie(0, 3, 2));
  end
  if (MLSE_BLOCKS > 1) begin : g_block_1
    c_final_tie_1_10 : cover property (@(posedge clk) tie(1, 1, 0));
    c_final_tie_1_20 : cover property (@(posedge clk) tie(1, 2, 0));
    c_final_tie_1_30 : cover property (@(posedge clk) tie(1, 3, 0));
    c_final_tie_1_21 : cover property (@(posedge clk) tie(1, 2, 1));
    c_final_tie_1_31 : cover property (@(posedge clk) tie(1, 3, 1));
    c_final_tie_1_32 : cover property (@(posedge clk) tie(1, 3, 2));
  end
  if (MLSE_BLOCKS > 2) begin : g_block_2
    c_final_tie_2_10 : cover property (@(posedge clk) tie(2, 1, 0));
    c_final_tie_2_20 : cover property (@(posedge clk) tie(2, 2, 0));
    c_final_tie_2_30 : cover property (@(posedge clk) tie(2, 3, 0));
    c_final_tie_2_21 : cover property (@(posedge clk) tie(2, 2, 1));
    c_final_tie_2_31 : cover property (@(posedge clk) tie(2, 3, 1));
    c_final_tie_2_32 : cover property (@(posedge clk) tie(2, 3, 2));
  end
  if (MLSE_BLOCKS > 3) begin : g_block_3
    c_final_tie_3_10 : cover property (@(posedge clk) tie(3, 1, 0));
    c_final_tie_3_20 : cover property (@(posedge clk) tie(3, 2, 0));
    c_final_tie_3_30 : cover property (@(posedge clk) tie(3, 3, 0));
    c_final_tie_3_21 : cover property (@(posedge clk) tie(3, 2, 1));
    c_final_tie_3_31 : cover property (@(posedge clk) tie(3, 3, 1));
    c_final_tie_3_32 : cover property (@(posedge clk) tie(3, 3, 2));
  end
  if (MLSE_BLOCKS > 4) begin : g_block_4
    c_final_tie_4_10 : cover property (@(posedge clk) tie(4, 1, 0));
    c_final_tie_4_20 : cover property (@(posedge clk) tie(4, 2, 0));
    c_final_tie_4_30 : cover property (@(posedge clk) tie(4, 3, 0));
    c_final_tie_4_21 : cover property (@(posedge clk) tie(4, 2, 1));
    c_final_tie_4_31 : cover property (@(posedge clk) tie(4, 3, 1));
    c_final_tie_4_32 : cover property (@(posedge clk) tie(4, 3, 2));
  end
  if (MLSE_BLOCKS > 5) begin : g_block_5
    c_final_tie_5_10 : cover property (@(posedge clk) tie(5, 1, 0));
    c_final_tie_5_20 : cover property (@(posedge clk) tie(5, 2, 0));
    c_final_tie_5_30 : cover property (@(posedge clk) tie(5, 3, 0));
    c_final_tie_5_21 : cover property (@(posedge clk) tie(5, 2, 1));
    c_final_tie_5_31 : cover property (@(posedge clk) tie(5, 3, 1));
    c_final_tie_5_32 : cover property (@(posedge clk) tie(5, 3, 2));
  end
  if (MLSE_BLOCKS > 6) begin : g_block_6
    c_final_tie_6_10 : cover property (@(posedge clk) tie(6, 1, 0));
    c_final_tie_6_20 : cover property (@(posedge clk) tie(6, 2, 0));
    c_final_tie_6_30 : cover property (@(posedge clk) tie(6, 3, 0));
    c_final_tie_6_21 : cover property (@(posedge clk) tie(6, 2, 1));
    c_final_tie_6_31 : cover property (@(posedge clk) tie(6, 3, 1));
    c_final_tie_6_32 : cover property (@(posedge clk) tie(6, 3, 2));
  end
  if (MLSE_BLOCKS > 7) begin : g_block_7
    c_final_tie_7_10 : cover property (@(posedge clk) tie(7, 1, 0));
    c_final_tie_7_20 : cover property (@(posedge clk) tie(7, 2, 0));
    c_final_tie_7_30 : cover property (@(posedge clk) tie(7, 3, 0));
    c_final_tie_7_21 : cover property (@(posedge clk) tie(7, 2, 1));
    c_final_tie_7_31 : cover property (@(posedge clk) tie(7, 3, 1));
    c_final_tie_7_32 : cover property (@(posedge clk) tie(7, 3, 2));
  end
  // verilog_format: on

endmodule
