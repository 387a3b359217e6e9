// ============================================================================
// fr_ffe.sv
// Parallel 8-tap feed-forward equalizer
// ============================================================================

module fr_ffe
  import fr_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  sample_word_t                   in_data,
    input  fr_dp_cfg_t                     in_cfg,
    output logic                           out_valid,
    output sample_word_t                   out_data,
    output fr_dp_cfg_t                     out_cfg,
    output logic         [BIT_COUNT_W-1:0] out_sat_count
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // The main tap sits 7 samples back and the cursor reaches 7 further, so the
  // oldest sample a word needs is 14 before its slot 0.
  localparam int REACH = FFE_TAPS - 1;
  localparam int HISTORY = 2 * REACH;
  localparam int SPAN = HISTORY + SYMBOLS;
  localparam int WINDOW = REACH + SYMBOLS;
  localparam int PRODUCT_W = SAMPLE_W + COEF_W;
  localparam int ACC_W = PRODUCT_W + $clog2(FFE_TAPS);

  typedef logic signed [ACC_W-1:0] acc_t;

  // --------------------------------------------------------------------------
  // Sample history
  // --------------------------------------------------------------------------
  logic [HISTORY-1:0][SAMPLE_W-1:0] history;
  logic [   SPAN-1:0][SAMPLE_W-1:0] span;

  assign span = {in_data, history};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else if (in_valid) begin
      history <= span[SPAN-1-:HISTORY];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: cursor window and filter sums
  // --------------------------------------------------------------------------
  logic [WINDOW-1:0][SAMPLE_W-1:0] window;
  acc_t [SYMBOLS-1:0] acc_next;

  always_comb begin
    for (int slot = 0; slot < WINDOW; slot++) begin
      window[slot] = span[slot+int'(in_cfg.ffe_cursor)];
    end
  end

  always_comb begin
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      acc_next[slot] = '0;
      for (int tap = 0; tap < FFE_TAPS; tap++) begin
        acc_next[slot] += ACC_W'($signed(in_cfg.ffe_tap[tap]) * $signed(window[slot+REACH-tap]));
      end
    end
  end

  logic                     acc_valid;
  fr_dp_cfg_t               acc_cfg;
  acc_t       [SYMBOLS-1:0] acc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid <= 1'b0;
      acc_cfg   <= '0;
    end else begin
      acc_valid <= in_valid;
      acc_cfg   <= in_cfg;
    end
  end

  // The sums and output samples carry no reset, because a valid bit marks
  // every word they hold.
  always_ff @(posedge clk) begin
    acc <= acc_next;
  end

  // --------------------------------------------------------------------------
  // Stage 2: round, saturate and count
  // --------------------------------------------------------------------------
  logic         [FFE_SHIFT_W-1:0] shift;
  acc_t                           half;
  sample_word_t                   sample_next;
  logic         [    SYMBOLS-1:0] saturated;
  logic         [    SYMBOLS-1:0] sat_flags;
  logic         [BIT_COUNT_W-1:0] sat_count_next;

  assign shift = acc_cfg.ffe_shift;
  assign half  = (shift == '0) ? '0 : acc_t'(1) << (shift - 1'b1);

  always_comb begin
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      acc_t rounded;
      logic [ACC_W-SAMPLE_W:0] upper;

      rounded = (acc[slot] + half) >>> shift;

      // Fits when the dropped bits all equal the new sign bit
      upper = rounded[ACC_W-1:SAMPLE_W-1];
      saturated[slot] = (upper != '0) && (upper != '1);

      if (!saturated[slot]) begin
        sample_next[slot] = rounded[SAMPLE_W-1:0];
      end else if (rounded[ACC_W-1]) begin
        sample_next[slot] = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
      end else begin
        sample_next[slot] = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_cfg   <= '0;
      sat_flags <= '0;
    end else begin
      out_valid <= acc_valid;
      out_cfg   <= acc_cfg;
      sat_flags <= acc_valid ? saturated : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: saturation count
  // --------------------------------------------------------------------------
  // The count leaves one edge after its word, because the shift fans out to
  // every rounder and left no room for the popcount in stage 2.
  always_comb begin
    sat_count_next = '0;
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      sat_count_next += BIT_COUNT_W'(sat_flags[slot]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sat_count <= '0;
    end else begin
      out_sat_count <= sat_count_next;
    end
  end

  always_ff @(posedge clk) begin
    out_data <= sample_next;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  a_input_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_data, in_cfg.ffe_tap, in_cfg.ffe_shift, in_cfg.ffe_cursor}
  ));

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data));

  a_count_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_sat_count));

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> ##1 out_valid);

  a_hole_latency :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |=> ##1 !out_valid);

  a_cfg_travels :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> ##1 out_cfg == $past(
      in_cfg, 2
  ));

  a_history_held :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |=> $stable(history));

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_sat_count <= BIT_COUNT_W'(SYMBOLS));

  a_count_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |=> out_sat_count == '0);
`endif

endmodule
