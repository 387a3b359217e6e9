// ============================================================================
// fr_delay.sv
// Fixed register delay line with reset
// ============================================================================

module fr_delay #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  logic [DEPTH-1:0][WIDTH-1:0] stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage[0] <= in_data;
      for (int index = 1; index < DEPTH; index++) begin
        stage[index] <= stage[index-1];
      end
    end
  end

  assign out_data = stage[DEPTH-1];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 1)
    else $error("fr_delay needs a depth of at least one");
  end

  int unsigned filled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= 0;
    end else if (filled < DEPTH) begin
      filled <= filled + 1;
    end
  end

  logic full;

  assign full = filled == DEPTH;

  a_delay_matches :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> out_data == $past(in_data, DEPTH));
`endif

endmodule
