// ============================================================================
// fr_word_delay.sv
// Word delay line stepped by valid words
// ============================================================================

module fr_word_delay #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data
);

  localparam int FILL_W = $clog2(DEPTH + 1);

  // --------------------------------------------------------------------------
  // Fill count
  // --------------------------------------------------------------------------
  logic [FILL_W-1:0] fill;
  logic              full;

  assign full = (fill == FILL_W'(DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill <= '0;
    end else if (in_valid && !full) begin
      fill <= fill + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Stages
  // --------------------------------------------------------------------------
  // The stages hold no reset, because nothing reads them until the fill count
  // says they hold words of the current run.
  logic [DEPTH-1:0][WIDTH-1:0] stage;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage[0] <= in_data;
      for (int index = 1; index < DEPTH; index++) begin
        stage[index] <= stage[index-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  assign out_valid = in_valid && full;
  assign out_data  = stage[DEPTH-1];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 1)
    else $error("fr_word_delay needs a depth of at least one");
  end

  a_fill_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, fill}));

  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= FILL_W'(DEPTH));

  a_fill_steps :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !full |=> fill == $past(
      fill
  ) + 1'b1);

  a_fill_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid || full |=> $stable(fill));

  a_stage_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |=> $stable(stage));

  a_stage_loads :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> stage[0] == $past(in_data));

  // A queue of the words taken gives the word that must leave
  logic [WIDTH-1:0] taken  [$];
  logic [WIDTH-1:0] oldest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken.delete();
    end else if (in_valid) begin
      taken.push_back(in_data);
      if (taken.size() > DEPTH) begin
        void'(taken.pop_front());
      end
    end
  end

  always_comb begin
    oldest = (taken.size() != 0) ? taken[0] : '0;
  end

  a_queue_matches_fill :
  assert property (@(posedge clk) disable iff (!rst_n) taken.size() == int'(fill));

  a_out_after_depth :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> taken.size() == DEPTH);

  a_out_is_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == oldest);
`endif

endmodule
