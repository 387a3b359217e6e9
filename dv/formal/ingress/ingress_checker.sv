// ============================================================================
// ingress_checker.sv
// Reference slip flags of the ingress
// ============================================================================

module ingress_checker
  import fr_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [     ALIGN_W-1:0] align,
    input  logic                    slip_forward,
    input  logic                    slip_backward,
    input  logic                    out_valid,
    input  logic                    out_slip_forward,
    input  logic                    out_slip_backward,
    input  logic                    out_dropped,
    output logic                    released,
    output logic                    word_valid,
    output logic                    word_forward,
    output logic                    word_backward,
    output logic [SYMBOL_IDX_W-1:0] fill
);

  typedef logic [SYMBOL_IDX_W-1:0] fill_t;

  // --------------------------------------------------------------------------
  // Words and their slips
  // --------------------------------------------------------------------------
  // Every clock after the release edge carries an ADC word, and a slip raised
  // in one clock applies to the word that reaches the alignment in the next.
  // The fill starts at ALIGN and drops by one, modulo the word, with each
  // forward slip. A forward slip from a fill of 0 leaves no aligned word.
  logic word_short;
  logic expect_valid;
  logic expect_forward;
  logic expect_backward;
  logic expect_dropped;

  assign word_short = word_valid && word_forward && fill == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released        <= 1'b0;
      word_valid      <= 1'b0;
      word_forward    <= 1'b0;
      word_backward   <= 1'b0;
      fill            <= '0;
      expect_valid    <= 1'b0;
      expect_forward  <= 1'b0;
      expect_backward <= 1'b0;
      expect_dropped  <= 1'b0;
    end else begin
      released        <= 1'b1;
      word_valid      <= 1'b1;
      word_forward    <= slip_forward;
      word_backward   <= slip_backward;
      expect_valid    <= word_valid && !word_short;
      expect_forward  <= word_valid && word_forward;
      expect_backward <= word_valid && word_backward;
      expect_dropped  <= word_short;
      if (!released) begin
        fill <= fill_t'(align);
      end else if (word_valid && word_forward) begin
        fill <= (fill == '0) ? fill_t'(SYMBOLS - 1) : fill - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // Each check is one clocked expression, so the same text runs in the
  // simulator and in the proof.
  a_valid_flag :
  assert property (@(posedge clk) !rst_n || out_valid == expect_valid);

  a_forward_flag :
  assert property (@(posedge clk) !rst_n || out_slip_forward == expect_forward);

  a_backward_flag :
  assert property (@(posedge clk) !rst_n || out_slip_backward == expect_backward);

  a_dropped_flag :
  assert property (@(posedge clk) !rst_n || out_dropped == expect_dropped);

endmodule
