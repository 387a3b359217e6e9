// ============================================================================
// fr_decode.sv
// Precode and Gray decoder, output register
// ============================================================================

module fr_decode
  import fr_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           in_valid,
    input  decision_word_t in_decision,
    input  fr_dp_cfg_t     in_cfg,
    output logic           out_valid,
    output data_word_t     out_data,
    output fr_mode_t       out_mode
);

  // --------------------------------------------------------------------------
  // Carried decision
  // --------------------------------------------------------------------------
  decision_t carry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry <= '0;
    end else if (in_valid) begin
      carry <= in_decision[SYMBOLS-1];
    end
  end

  // --------------------------------------------------------------------------
  // Symbol decode
  // --------------------------------------------------------------------------
  fr_mode_t mode;
  decision_word_t previous;
  data_word_t data_next;

  assign mode = in_cfg.mode;
  assign previous = decision_word_t'({in_decision[SYMBOLS-2:0], carry});

  always_comb begin
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      decision_t level;
      decision_t pam4_bits;
      logic      bit_now;
      logic      bit_before;

      // PAM4
      level = mode.precode ? in_decision[symbol] + previous[symbol] : in_decision[symbol];
      pam4_bits = mode.gray ? {level[1], level[1] ^ level[0]} : level;

      // NRZ
      bit_now = in_decision[symbol][1];
      bit_before = previous[symbol][1];

      if (mode.nrz) begin
        data_next[2*symbol+:2] = {1'b0, mode.precode ? bit_now ^ bit_before : bit_now};
      end else begin
        data_next[2*symbol+:2] = pam4_bits;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_mode  <= '0;
    end else begin
      out_valid <= in_valid;
      out_mode  <= mode;
    end
  end

  // The word is not specified while out_valid is low, so the data register
  // loads at every edge and needs no reset.
  always_ff @(posedge clk) begin
    out_data <= data_next;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SYMBOLS >= 2)
    else $error("fr_decode needs at least two symbols a word");
  end

  // Checked conditions
  logic input_known;
  logic output_known;

  assign input_known  = !$isunknown({in_decision, in_cfg.mode});
  assign output_known = !$isunknown({out_data, out_mode});

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  a_input_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> input_known);

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> output_known);

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == $past(in_valid));

  a_mode_travels :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> out_mode == $past(in_cfg.mode));

  a_carry_held :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |=> $stable(carry));

  for (genvar symbol = 0; symbol < SYMBOLS; symbol++) begin : g_nrz_upper
    a_nrz_upper_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && out_mode.nrz |-> !out_data[2*symbol+1]);
  end
`endif

endmodule
