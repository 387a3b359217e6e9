// ============================================================================
// fr_cover_acs.sv
// Cover points of exact ties in the add-compare-select
// ============================================================================

module fr_cover_acs
  import fr_pkg::*;
(
    input logic                clk,
    input logic                in_valid,
    input logic                in_previous_nrz,
    input logic [METRIC_W-1:0] candidate      [MLSE_STATES][MLSE_STATES]
);

  // Step of this instance, read from its own path, because every step shares
  // one module and Verilator merges the points of all its instances
  int step;

  initial begin
    string path;
    path = $sformatf("%m");
    step = -1;
    for (int i = 0; i + 7 <= path.len(); i++) begin
      if (path.substr(i, i + 6) == "g_step[") step = path.substr(i + 7, path.len() - 1).atoi();
    end
  end

  // A tie of candidates i and j for state to, on a step that compares them.
  // In NRZ only the pair of states 0 and 3 is compared.
  function automatic logic tie(input int to, input int first, input int second);
    return in_valid && (!in_previous_nrz || (first == 3 && second == 0)) &&
        candidate[to][first] == candidate[to][second];
  endfunction

  // Every compare of every destination state
  // verilog_format: off
  c_acs_tie_0_10 : cover property (@(posedge clk) tie(0, 1, 0));
  c_acs_tie_0_20 : cover property (@(posedge clk) tie(0, 2, 0));
  c_acs_tie_0_30 : cover property (@(posedge clk) tie(0, 3, 0));
  c_acs_tie_0_21 : cover property (@(posedge clk) tie(0, 2, 1));
  c_acs_tie_0_31 : cover property (@(posedge clk) tie(0, 3, 1));
  c_acs_tie_0_32 : cover property (@(posedge clk) tie(0, 3, 2));
  c_acs_tie_1_10 : cover property (@(posedge clk) tie(1, 1, 0));
  c_acs_tie_1_20 : cover property (@(posedge clk) tie(1, 2, 0));
  c_acs_tie_1_30 : cover property (@(posedge clk) tie(1, 3, 0));
  c_acs_tie_1_21 : cover property (@(posedge clk) tie(1, 2, 1));
  c_acs_tie_1_31 : cover property (@(posedge clk) tie(1, 3, 1));
  c_acs_tie_1_32 : cover property (@(posedge clk) tie(1, 3, 2));
  c_acs_tie_2_10 : cover property (@(posedge clk) tie(2, 1, 0));
  c_acs_tie_2_20 : cover property (@(posedge clk) tie(2, 2, 0));
  c_acs_tie_2_30 : cover property (@(posedge clk) tie(2, 3, 0));
  c_acs_tie_2_21 : cover property (@(posedge clk) tie(2, 2, 1));
  c_acs_tie_2_31 : cover property (@(posedge clk) tie(2, 3, 1));
  c_acs_tie_2_32 : cover property (@(posedge clk) tie(2, 3, 2));
  c_acs_tie_3_10 : cover property (@(posedge clk) tie(3, 1, 0));
  c_acs_tie_3_20 : cover property (@(posedge clk) tie(3, 2, 0));
  c_acs_tie_3_30 : cover property (@(posedge clk) tie(3, 3, 0));
  c_acs_tie_3_21 : cover property (@(posedge clk) tie(3, 2, 1));
  c_acs_tie_3_31 : cover property (@(posedge clk) tie(3, 3, 1));
  c_acs_tie_3_32 : cover property (@(posedge clk) tie(3, 3, 2));
  // verilog_format: on

  logic any_tie;

  always_comb begin
    any_tie = 1'b0;
    for (int to = 0; to < MLSE_STATES; to++) begin
      for (int first = 1; first < MLSE_STATES; first++) begin
        for (int second = 0; second < first; second++) begin
          if (tie(to, first, second)) any_tie = 1'b1;
        end
      end
    end
  end

  // A tie in any compare, step by step
  // verilog_format: off
  c_acs_tie_step_00 : cover property (@(posedge clk) step == 0 && any_tie);
  c_acs_tie_step_01 : cover property (@(posedge clk) step == 1 && any_tie);
  c_acs_tie_step_02 : cover property (@(posedge clk) step == 2 && any_tie);
  c_acs_tie_step_03 : cover property (@(posedge clk) step == 3 && any_tie);
  c_acs_tie_step_04 : cover property (@(posedge clk) step == 4 && any_tie);
  c_acs_tie_step_05 : cover property (@(posedge clk) step == 5 && any_tie);
  c_acs_tie_step_06 : cover property (@(posedge clk) step == 6 && any_tie);
  c_acs_tie_step_07 : cover property (@(posedge clk) step == 7 && any_tie);
  c_acs_tie_step_08 : cover property (@(posedge clk) step == 8 && any_tie);
  c_acs_tie_step_09 : cover property (@(posedge clk) step == 9 && any_tie);
  c_acs_tie_step_10 : cover property (@(posedge clk) step == 10 && any_tie);
  c_acs_tie_step_11 : cover property (@(posedge clk) step == 11 && any_tie);
  c_acs_tie_step_12 : cover property (@(posedge clk) step == 12 && any_tie);
  c_acs_tie_step_13 : cover property (@(posedge clk) step == 13 && any_tie);
  c_acs_tie_step_14 : cover property (@(posedge clk) step == 14 && any_tie);
  c_acs_tie_step_15 : cover property (@(posedge clk) step == 15 && any_tie);
  c_acs_tie_step_16 : cover property (@(posedge clk) step == 16 && any_tie);
  c_acs_tie_step_17 : cover property (@(posedge clk) step == 17 && any_tie);
  c_acs_tie_step_18 : cover property (@(posedge clk) step == 18 && any_tie);
  c_acs_tie_step_19 : cover property (@(posedge clk) step == 19 && any_tie);
  c_acs_tie_step_20 : cover property (@(posedge clk) step == 20 && any_tie);
  c_acs_tie_step_21 : cover property (@(posedge clk) step == 21 && any_tie);
  c_acs_tie_step_22 : cover property (@(posedge clk) step == 22 && any_tie);
  c_acs_tie_step_23 : cover property (@(posedge clk) step == 23 && any_tie);
  c_acs_tie_step_24 : cover property (@(posedge clk) step == 24 && any_tie);
  c_acs_tie_step_25 : cover property (@(posedge clk) step == 25 && any_tie);
  c_acs_tie_step_26 : cover property (@(posedge clk) step == 26 && any_tie);
  c_acs_tie_step_27 : cover property (@(posedge clk) step == 27 && any_tie);
  c_acs_tie_step_28 : cover property (@(posedge clk) step == 28 && any_tie);
  c_acs_tie_step_29 : cover property (@(posedge clk) step == 29 && any_tie);
  c_acs_tie_step_30 : cover property (@(posedge clk) step == 30 && any_tie);
  c_acs_tie_step_31 : cover property (@(posedge clk) step == 31 && any_tie);
  c_acs_tie_step_32 : cover property (@(posedge clk) step == 32 && any_tie);
  c_acs_tie_step_33 : cover property (@(posedge clk) step == 33 && any_tie);
  c_acs_tie_step_34 : cover property (@(posedge clk) step == 34 && any_tie);
  c_acs_tie_step_35 : cover property (@(posedge clk) step == 35 && any_tie);
  c_acs_tie_step_36 : cover property (@(posedge clk) step == 36 && any_tie);
  c_acs_tie_step_37 : cover property (@(posedge clk) step == 37 && any_tie);
  c_acs_tie_step_38 : cover property (@(posedge clk) step == 38 && any_tie);
  c_acs_tie_step_39 : cover property (@(posedge clk) step == 39 && any_tie);
  c_acs_tie_step_40 : cover property (@(posedge clk) step == 40 && any_tie);
  c_acs_tie_step_41 : cover property (@(posedge clk) step == 41 && any_tie);
  c_acs_tie_step_42 : cover property (@(posedge clk) step == 42 && any_tie);
  c_acs_tie_step_43 : cover property (@(posedge clk) step == 43 && any_tie);
  // verilog_format: on

endmodule
