// ============================================================================
// fr_mlse_line.sv
// Valid-stepped delay line with every stage tapped
// ============================================================================

module fr_mlse_line #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 1,
    // Taps past the depth read 0
    parameter int TAPS  = DEPTH,
    parameter bit RESET = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic [WIDTH-1:0]           in_data,
    output logic [ TAPS-1:0][WIDTH-1:0] out_tap
);

  logic [DEPTH-1:0][WIDTH-1:0] stage;

  if (RESET) begin : g_reset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage <= '0;
      end else if (in_valid) begin
        stage[0] <= in_data;
        for (int index = 1; index < DEPTH; index++) stage[index] <= stage[index-1];
      end
    end
  end else begin : g_plain
    always_ff @(posedge clk) begin
      if (in_valid) begin
        stage[0] <= in_data;
        for (int index = 1; index < DEPTH; index++) stage[index] <= stage[index-1];
      end
    end
  end

  for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
    if (tap < DEPTH) begin : g_stage
      assign out_tap[tap] = stage[tap];
    end else begin : g_beyond
      assign out_tap[tap] = '0;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 1 && TAPS >= DEPTH)
    else $error("fr_mlse_line needs a depth of at least one and a tap for every stage");
  end

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |=> $stable(stage));

  a_shift :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> stage[0] == $past(in_data) &&
      (DEPTH == 1 || stage[DEPTH-1] == $past(stage[(DEPTH == 1) ? 0 : DEPTH-2])));
`endif

endmodule
