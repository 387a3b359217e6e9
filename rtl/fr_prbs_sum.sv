// ============================================================================
// fr_prbs_sum.sv
// Balanced adder tree for the PRBS error counts
// ============================================================================

module fr_prbs_sum #(
    parameter int COUNT = 16,
    parameter int IN_W  = 1,
    parameter int OUT_W = 5
) (
    input  logic [COUNT-1:0][IN_W-1:0] in_values,
    output logic [OUT_W-1:0]           out_sum
);

  localparam int LEVELS = (COUNT > 1) ? $clog2(COUNT) : 0;
  localparam int LEAVES = 1 << LEVELS;

  // --------------------------------------------------------------------------
  // Tree
  // --------------------------------------------------------------------------
  // Every node is OUT_W wide and the unused upper bits are constant 0, which
  // synthesis removes. A written-out tree keeps the depth at LEVELS adds
  // whatever the tool does with a chained sum.
  logic [LEVELS:0][LEAVES-1:0][OUT_W-1:0] node;

  always_comb begin
    node = '0;
    for (int leaf = 0; leaf < COUNT; leaf++) begin
      node[0][leaf] = OUT_W'(in_values[leaf]);
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int pair = 0; pair < (LEAVES >>> (level + 1)); pair++) begin
        node[level+1][pair] = node[level][2*pair] + node[level][2*pair+1];
      end
    end
  end

  assign out_sum = node[LEVELS][0];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (OUT_W >= $clog2(COUNT * ((1 << IN_W) - 1) + 1))
    else $error("fr_prbs_sum output is too narrow for the largest sum");
  end
`endif

endmodule
