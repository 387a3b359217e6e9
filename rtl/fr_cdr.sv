// ============================================================================
// fr_cdr.sv
// Phase interpolator code register
// ============================================================================

module fr_cdr
  import fr_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  dp_rst_n,
    input  code_t manual_code,
    output code_t pi_code
);

  // --------------------------------------------------------------------------
  // Phase
  // --------------------------------------------------------------------------
  // pi_code is the integer field of the phase. It takes the system reset, not
  // the datapath reset, because the code must hold while the datapath is in
  // reset, so dp_rst_n acts here as a load enable.
  code_t code_next;

  assign code_next = manual_code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pi_code <= '0;
    end else if (dp_rst_n) begin
      pi_code <= code_next;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_code_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pi_code));

  a_code_follows :
  assert property (@(posedge clk) disable iff (!rst_n) dp_rst_n |=> pi_code == $past(manual_code));

  a_code_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !dp_rst_n |=> $stable(pi_code));
`endif

endmodule
