// ============================================================================
// fr_reset_sync.sv
// Reset synchronizer wrapper, asynchronous assert
// ============================================================================

module fr_reset_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic [STAGES-1:0] chain;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      chain <= '0;
    end else begin
      chain <= {chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = chain[STAGES-1];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $error("fr_reset_sync needs at least two stages");
  end

  // Values at earlier edges, bit n from n + 1 edges before
  logic [STAGES-1:0] past_first;
  logic              past_out;

  always_ff @(posedge clk) begin
    past_first <= {past_first[STAGES-2:0], chain[0]};
    past_out   <= rst_n_out;
  end

  // A release is a rise of the output from any value other than 1
  a_release_after_stages :
  assert property (@(posedge clk) disable iff (!rst_n_in)
      rst_n_out && past_out !== 1'b1 |-> past_first[STAGES-2]);
`endif

endmodule
