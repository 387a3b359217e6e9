// ============================================================================
// fr_mlse_line.sv
// Valid-stepped delay line with every stage tapped
// ============================================================================

module fr_mlse_line #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 1,
    // Taps past the depth read 0
    parameter int TAPS = DEPTH,
    parameter bit RESET = 1'b0,
    // Valid words after reset until the input is known
    parameter int FILL_WORDS = 0
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic [WIDTH-1:0]            in_data,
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

  // An unreset line holds unknown stages after reset in a four-state
  // simulator, so its shift is checked once the valid words since reset have
  // filled it.
  localparam int FULL_WORDS = RESET ? FILL_WORDS : FILL_WORDS + DEPTH - 1;
  localparam int BEFORE_LAST = (DEPTH == 1) ? 0 : DEPTH - 2;

  int                    filled;
  logic                  shifting;
  logic [1:0][WIDTH-1:0] ends;
  logic [1:0][WIDTH-1:0] ends_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= 0;
    end else if (in_valid && filled < FULL_WORDS) begin
      filled <= filled + 1;
    end
  end

  // First and last stages, and what a shift loads into them
  assign shifting  = in_valid && filled >= FULL_WORDS;
  assign ends      = {stage[0], stage[DEPTH-1]};
  assign ends_next = {in_data, (DEPTH == 1) ? in_data : stage[BEFORE_LAST]};

  a_shift :
  assert property (@(posedge clk) disable iff (!rst_n) shifting |=> ends === $past(ends_next));
`endif

endmodule
