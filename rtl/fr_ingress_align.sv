// ============================================================================
// fr_ingress_align.sv
// Interleave order and word alignment by barrel rotation
// ============================================================================

module fr_ingress_align
  import fr_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        in_valid,
    input  logic         [ GROUPS-1:0][GROUP_SAMPLES-1:0][SAMPLE_W-1:0] in_data,
    input  fr_dp_cfg_t                                                  in_cfg,
    input  logic         [ALIGN_W-1:0]                                  align,
    output logic                                                        out_valid,
    output sample_word_t                                                out_data,
    output fr_dp_cfg_t                                                  out_cfg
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
  // Fill offset
  // --------------------------------------------------------------------------
  // ALIGN is taken at the first accepted word, the one edge out of reset at
  // which the trim stage has not yet raised in_valid.
  fill_t fill_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_offset <= '0;
    end else if (!in_valid) begin
      fill_offset <= fill_t'(align);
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

      assign level[stage+1][slot] = fill_offset[stage] ? level[stage][SOURCE] : level[stage][slot];
    end
  end

  // --------------------------------------------------------------------------
  // Two-word buffer
  // --------------------------------------------------------------------------
  // The rotated word lands at slots fill_offset and up, wrapping into the low
  // slots of the next word. The slots below fill_offset of the aligned word
  // come from the previous rotated word, so one word of held samples is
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
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !out_valid);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  a_align_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |-> int'(align) < SYMBOLS);

  a_fill_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fill_offset) < SYMBOLS);

  a_fill_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> $stable(fill_offset));

  a_held_clear_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !out_valid |-> held == '0);

  for (genvar slot = 0; slot < GROUPS; slot++) begin : g_order_check
    a_order_permutation :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> $onehot(slot_select[slot]));
  end
`endif

endmodule
