// ============================================================================
// fr_dfe.sv
// Parallel 1-tap speculative DFE
// ============================================================================

module fr_dfe
  import fr_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           in_valid,
    input  sample_word_t   in_data,
    input  fr_dp_cfg_t     in_cfg,
    // Only the slicer fields of the next word's settings are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  fr_dp_cfg_t     in_next_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           out_valid,
    output decision_word_t out_decision,
    output z_word_t        out_z,
    output err_word_t      out_err,
    output fr_dp_cfg_t     out_cfg
);

  localparam int STATES = 2 ** $bits(decision_t);
  localparam int H1_FRAC = 7;
  localparam int ROUND_HALF = 2 ** (H1_FRAC - 1);
  localparam int NRZ_THRESHOLD = 1;

  // t_j + c(s) spans -200..199, and 128 * t_j + h1 * L(s) + 64 spans +-25536
  localparam int THRESHOLD_W = SAMPLE_W + 1;
  localparam int SUM_W = SAMPLE_W + H1_FRAC + 1;

  typedef logic signed [THRESHOLD_W-1:0] threshold_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef decision_t [STATES-1:0] state_map_t;

  // --------------------------------------------------------------------------
  // Per-word thresholds
  // --------------------------------------------------------------------------
  // The thresholds are formed from in_next_cfg, which leads in_cfg by one
  // clock, and registered as their word arrives, so the comparators start from
  // a register. in_cfg must repeat what in_next_cfg gave one clock before.
  threshold_t post_cursor_next [    STATES];
  threshold_t threshold_next   [THRESHOLDS] [STATES];
  threshold_t post_cursor      [    STATES];
  threshold_t shifted_threshold[THRESHOLDS] [STATES];

  // Each shifted threshold is formed as one sum ahead of the shift, because
  // 128 * t_j is a multiple of 128 and passes round_7 unchanged. In NRZ all
  // three take T(1, s), so the count of comparisons is 0 or 3 and the slicer
  // needs no mode select.
  always_comb begin
    logic signed [COEF_W-1:0] h1;
    sum_t                     product;
    sum_t                     threshold_sum;
    int                       source;
    h1 = in_next_cfg.dfe_h1;
    for (int state = 0; state < STATES; state++) begin
      product = sum_t'(h1) * sum_t'(level_of(decision_t'(state)));
      post_cursor_next[state] = threshold_t'((product + sum_t'(ROUND_HALF)) >>> H1_FRAC);
      for (int index = 0; index < THRESHOLDS; index++) begin
        source = in_next_cfg.mode.nrz ? NRZ_THRESHOLD : index;
        threshold_sum = (sum_t'($signed(in_next_cfg.thresh[source])) <<< H1_FRAC) + product +
            sum_t'(ROUND_HALF);
        threshold_next[index][state] = threshold_t'(threshold_sum >>> H1_FRAC);
      end
    end
  end

  always_ff @(posedge clk) begin
    post_cursor       <= post_cursor_next;
    shifted_threshold <= threshold_next;
  end

  // --------------------------------------------------------------------------
  // Speculative slicing
  // --------------------------------------------------------------------------
  state_map_t [SYMBOLS-1:0] symbol_map;

  always_comb begin
    threshold_t                  sample;
    logic       [THRESHOLDS-1:0] above;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      sample = threshold_t'($signed(in_data[symbol]));
      for (int state = 0; state < STATES; state++) begin
        for (int index = 0; index < THRESHOLDS; index++) begin
          above[index] = sample >= shifted_threshold[index][state];
        end
        symbol_map[symbol][state] = decision_t'(above[0]) + decision_t'(above[1]) +
            decision_t'(above[2]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Speculative compensated samples and errors
  // --------------------------------------------------------------------------
  // Both are formed for each previous decision and registered, so only a
  // 4-to-1 select follows the carried decision. Formed in stage 2 instead, the
  // subtractions are moved behind the select by synthesis.
  zsample_t z_option  [SYMBOLS][STATES];
  err_t     err_option[SYMBOLS][STATES];

  always_comb begin
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      for (int state = 0; state < STATES; state++) begin
        z_option[symbol][state] = zsample_t'($signed(in_data[symbol])) -
            zsample_t'(post_cursor[state]);
        err_option[symbol][state] = err_t'($signed(in_data[symbol])) - err_t'(post_cursor[state]) -
            err_t'(level_of(symbol_map[symbol][state]));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1 registers
  // --------------------------------------------------------------------------
  logic       stage_valid;
  zsample_t   stage_z_option  [SYMBOLS][STATES];
  err_t       stage_err_option[SYMBOLS][STATES];
  fr_dp_cfg_t stage_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_z_option   <= z_option;
    stage_err_option <= err_option;
    stage_cfg        <= in_cfg;
  end

  // --------------------------------------------------------------------------
  // Prefix resolver and carried decision
  // --------------------------------------------------------------------------
  decision_t      carry;
  decision_word_t decision;

  fr_dfe_resolver #(
      .SYMBOLS(SYMBOLS)
  ) u_resolver (
      .clk         (clk),
      .in_map      (symbol_map),
      .in_carry    (carry),
      .out_decision(decision)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry <= '0;
    end else if (stage_valid) begin
      carry <= decision[SYMBOLS-1];
    end
  end

  // --------------------------------------------------------------------------
  // Select by previous decision
  // --------------------------------------------------------------------------
  z_word_t   z;
  err_word_t err;

  always_comb begin
    decision_t previous;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      previous    = (symbol == 0) ? carry : decision[symbol-1];
      z[symbol]   = stage_z_option[symbol][previous];
      err[symbol] = stage_err_option[symbol][previous];
    end
  end

  // --------------------------------------------------------------------------
  // Output registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_decision <= decision;
    out_z        <= z;
    out_err      <= err;
    out_cfg      <= stage_cfg;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic logic follows_maps(input state_map_t [SYMBOLS-1:0] maps,
                                        input decision_t carry_in, input decision_word_t decisions);
    decision_t previous;
    follows_maps = 1'b1;
    previous = carry_in;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      if (decisions[symbol] != maps[symbol][previous]) begin
        follows_maps = 1'b0;
      end
      previous = decisions[symbol];
    end
  endfunction

  function automatic logic errors_match(input decision_word_t decisions, input z_word_t samples,
                                        input err_word_t errors);
    err_t expected;
    errors_match = 1'b1;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      expected = err_t'($signed(samples[symbol])) - err_t'(level_of(decisions[symbol]));
      if (errors[symbol] != expected) begin
        errors_match = 1'b0;
      end
    end
  endfunction

  // Values at earlier edges, bit n from n edges before
  logic           [           2:1]               past_rst_n;
  logic           [           2:1]               past_valid;
  state_map_t     [   SYMBOLS-1:0]               past_symbol_map;
  decision_word_t                                past_decision;
  logic                                          past_next_nrz;
  logic           [    COEF_W-1:0]               past_next_h1;
  logic           [THRESHOLDS-1:0][SAMPLE_W-1:0] past_next_thresh;

  always_ff @(posedge clk) begin
    past_rst_n       <= {past_rst_n[1], rst_n};
    past_valid       <= {past_valid[1], in_valid};
    past_symbol_map  <= symbol_map;
    past_decision    <= decision;
    past_next_nrz    <= in_next_cfg.mode.nrz;
    past_next_h1     <= in_next_cfg.dfe_h1;
    past_next_thresh <= in_next_cfg.thresh;
  end

  // Checked conditions
  logic maps_followed;
  logic next_cfg_led;
  logic errors_agree;
  logic outputs_known;

  assign maps_followed = follows_maps(past_symbol_map, carry, decision);
  assign next_cfg_led = in_cfg.mode.nrz == past_next_nrz && in_cfg.dfe_h1 == past_next_h1 &&
      in_cfg.thresh == past_next_thresh;
  assign errors_agree = errors_match(out_decision, out_z, out_err);
  assign outputs_known = !$isunknown({out_decision, out_z, out_err});

  a_decisions_follow_maps :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> maps_followed);

  a_carry_held :
  assert property (@(posedge clk) disable iff (!rst_n) !stage_valid |=> $stable(carry));

  a_carry_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid |=> carry == past_decision[SYMBOLS-1]);

  a_next_cfg_leads :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> next_cfg_led);

  a_error_from_z :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> errors_agree);

  a_two_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
      &past_rst_n[2:1] |-> out_valid == past_valid[2]);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> outputs_known);

  // Thresholds T(j, s) = t_j + round_7(h1 * L(s)) of every word from its own
  // settings, with T(1, s) in every place in NRZ
  logic word_thresholds;

  always_comb begin
    word_thresholds = 1'b1;
    for (int state = 0; state < STATES; state++) begin
      int post;
      post = (int'($signed(in_cfg.dfe_h1)) * int'(level_of(decision_t'(state))) + ROUND_HALF) >>>
          H1_FRAC;
      if (int'(post_cursor[state]) != post) word_thresholds = 1'b0;
      for (int index = 0; index < THRESHOLDS; index++) begin
        int source;
        source = in_cfg.mode.nrz ? NRZ_THRESHOLD : index;
        if (int'(shifted_threshold[index][state]) != int'($signed(
                in_cfg.thresh[source]
            )) + post) begin
          word_thresholds = 1'b0;
        end
      end
    end
  end

  a_word_thresholds :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> word_thresholds);
`endif

endmodule
