// ============================================================================
// fr_ingress_align.sv
// Interleave order, word alignment and slip stage
// ============================================================================

module fr_ingress_align
  import fr_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        in_valid,
    input  logic         [ GROUPS-1:0][GROUP_SAMPLES-1:0][SAMPLE_W-1:0] in_data,
    input  fr_dp_cfg_t                                                  in_cfg,
    input  logic                                                        in_slip_forward,
    input  logic                                                        in_slip_backward,
    input  logic         [ALIGN_W-1:0]                                  align,
    output logic                                                        out_valid,
    output sample_word_t                                                out_data,
    output fr_dp_cfg_t                                                  out_cfg,
    output logic                                                        out_slip_forward,
    output logic                                                        out_slip_backward,
    output logic                                                        out_dropped
);

  localparam int ROTATE_LEVELS = SYMBOL_IDX_W;

  typedef logic [SYMBOL_IDX_W-1:0] fill_t;

  // --------------------------------------------------------------------------
  // Interleave order
  // --------------------------------------------------------------------------
  logic         [GROUPS-1:0][GROUPS-1:0] slot_select;
  sample_word_t                          ordered;

  always_comb begin
    for (int slot = 0; slot < GROUPS; slot++) begin
      for (int group = 0; group < GROUPS; group++) begin
        slot_select[slot][group] = int'(in_cfg.order[group]) == slot;
      end
    end
  end

  always_comb begin
    for (int index = 0; index < GROUP_SAMPLES; index++) begin
      for (int slot = 0; slot < GROUPS; slot++) begin
        logic [SAMPLE_W-1:0] picked;
        picked = '0;
        for (int group = 0; group < GROUPS; group++) begin
          picked |= in_data[group][index] & {SAMPLE_W{slot_select[slot][group]}};
        end
        ordered[GROUPS*index+slot] = picked;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Fill offset and slips
  // --------------------------------------------------------------------------
  // ALIGN is taken at the release edge, the one edge out of reset at which the
  // trim stage has not yet raised in_valid. After it, in_valid low is a bubble
  // that leaves the buffer as it is.
  logic  started;
  fill_t fill_offset;
  fill_t rotate_amount;
  logic  word_short;

  // A forward slip appends one sample less, so the word is rotated one slot
  // less and the duplicate in slot 0 falls under the held samples. From a fill
  // of 0 the rotation wraps to SYMBOLS-1 and no word is complete.
  always_comb begin
    rotate_amount = fill_offset;
    if (in_slip_forward) begin
      rotate_amount = (fill_offset == '0) ? fill_t'(SYMBOLS - 1) : fill_offset - 1'b1;
    end
  end

  assign word_short = in_slip_forward && fill_offset == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started     <= 1'b0;
      fill_offset <= '0;
    end else if (!started) begin
      started     <= 1'b1;
      fill_offset <= fill_t'(align);
    end else if (in_valid) begin
      fill_offset <= rotate_amount;
    end
  end

  // --------------------------------------------------------------------------
  // Barrel rotation
  // --------------------------------------------------------------------------
  // Each level rotates by its power of two modulo SYMBOLS, which also covers
  // a SYMBOLS that is not a power of two.
  sample_word_t [ROTATE_LEVELS:0] level;

  assign level[0] = ordered;

  for (genvar stage = 0; stage < ROTATE_LEVELS; stage++) begin : g_rotate
    localparam int STEP = (1 << stage) % SYMBOLS;

    for (genvar slot = 0; slot < SYMBOLS; slot++) begin : g_slot
      localparam int SOURCE = (slot + SYMBOLS - STEP) % SYMBOLS;

      assign level[stage+1][slot] = rotate_amount[stage] ? level[stage][SOURCE] : level[stage][slot];
    end
  end

  // --------------------------------------------------------------------------
  // Two-word buffer
  // --------------------------------------------------------------------------
  // The rotated word lands at slots rotate_amount and up, wrapping into the
  // low slots of the next word. The slots below fill_offset of the aligned
  // word come from the previous rotated word, so one word of held samples is
  // enough.
  sample_word_t rotated;
  sample_word_t held;
  sample_word_t merged;

  assign rotated = level[ROTATE_LEVELS];

  always_comb begin
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      merged[slot] = (fill_t'(slot) < fill_offset) ? held[slot] : rotated[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else if (in_valid) begin
      held <= rotated;
    end
  end

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    out_data <= merged;
    out_cfg  <= in_cfg;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid         <= 1'b0;
      out_slip_forward  <= 1'b0;
      out_slip_backward <= 1'b0;
      out_dropped       <= 1'b0;
    end else begin
      out_valid         <= in_valid && !word_short;
      out_slip_forward  <= in_valid && in_slip_forward;
      out_slip_backward <= in_valid && in_slip_backward;
      out_dropped       <= in_valid && word_short;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Values at the edge before
  fill_t      past_fill;
  logic       past_forward;
  logic       past_backward;
  fr_dp_cfg_t past_cfg;

  always_ff @(posedge clk) begin
    past_fill     <= fill_offset;
    past_forward  <= in_slip_forward;
    past_backward <= in_slip_backward;
    past_cfg      <= in_cfg;
  end

  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !out_valid);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  a_align_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) !started |-> int'(align) < SYMBOLS);

  a_fill_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fill_offset) < SYMBOLS);

  a_fill_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && !(in_valid && in_slip_forward) |=> fill_offset === past_fill);

  a_fill_forward :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_slip_forward |=>
      int'(fill_offset) == (int'(past_fill) + SYMBOLS - 1) % SYMBOLS);

  a_held_clear_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) !started |=> held == '0);

  a_no_word_at_release :
  assert property (@(posedge clk) disable iff (!rst_n) !started |-> !in_valid);

  a_one_slip :
  assert property (@(posedge clk) disable iff (!rst_n) !(in_slip_forward && in_slip_backward));

  a_slip_with_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_slip_forward || in_slip_backward |-> in_valid);

  a_drop_when_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_slip_forward && fill_offset == '0 |=> !out_valid && out_dropped);

  a_word_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !(in_slip_forward && fill_offset == '0) |=> out_valid && !out_dropped);

  a_bubble_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_valid |=> !out_valid && !out_dropped && !out_slip_forward && !out_slip_backward);

  a_slip_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |=> out_slip_forward == past_forward && out_slip_backward == past_backward);

  a_one_slip_out :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_slip_forward && out_slip_backward));

  a_word_carries_set :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_cfg == past_cfg);

  for (genvar slot = 0; slot < GROUPS; slot++) begin : g_order_check
    a_order_permutation :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> $onehot(slot_select[slot]));
  end
`endif

endmodule
