// ============================================================================
// count_formal.sv
// Proof harness of the block agreement counts
// ============================================================================

module count_formal
  import fr_cal_pkg::*;
(
    input logic              clk,
    input logic              reset_request,
    input fr_pkg::adc_word_t adc_sample,
    input order_t            order,
    input logic              take,
    input logic              first
);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  logic initialized = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  assign rst_n = initialized && !reset_request;

  // --------------------------------------------------------------------------
  // Sign detector and correlator
  // --------------------------------------------------------------------------
  sign_word_t  sign_word;
  logic        sign_carry;
  thresh_set_t thresh;
  count_set_t  count;

  fr_cal_sign u_sign (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc_sample(adc_sample),
      .order     (order),
      .sign_word (sign_word),
      .sign_carry(sign_carry),
      .thresh    (thresh)
  );

  fr_cal_correlate u_correlate (
      .clk       (clk),
      .rst_n     (rst_n),
      .sign_word (sign_word),
      .sign_carry(sign_carry),
      .take      (take),
      .first     (first),
      .count     (count)
  );

  // --------------------------------------------------------------------------
  // Block flags
  // --------------------------------------------------------------------------
  // Take and first are registers of the controller, so their value after
  // edge c marks the word captured at edge c. A block opens with first, and a
  // taken word without first follows a taken word. The order is free, because
  // the counts are formed from the time-ordered word whatever order placed it.
  logic take_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_before <= 1'b0;
    end else begin
      take_before <= take;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!first || take);
      assume (!take || first || take_before);
    end
  end

  // --------------------------------------------------------------------------
  // Shadow count
  // --------------------------------------------------------------------------
  // The sign word after edge c+2 is the word captured at edge c, and its
  // earlier neighbour in slot 0 is the last slot of the word before it. The
  // shadow adds the agreements of every taken word bit by bit at edge c+3,
  // and the accumulators hold the same sum one edge later.
  logic       word_taken;
  logic       word_first;
  logic       taken_delayed;
  logic       first_delayed;
  logic       last_slot;
  count_set_t shadow;
  count_set_t shadow_before;

  function automatic count_set_t word_agreements(input sign_word_t bits, input logic carry);
    count_set_t total;
    total = '0;
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      logic earlier;
      int   position;
      earlier  = (slot == 0) ? carry : bits[slot-1];
      position = (slot == 0) ? GROUPS - 1 : (slot - 1) % GROUPS;
      if (earlier == bits[slot]) begin
        total[position] = total[position] + 1'b1;
      end
    end
    return total;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_delayed <= 1'b0;
      first_delayed <= 1'b0;
      word_taken    <= 1'b0;
      word_first    <= 1'b0;
      last_slot     <= 1'b0;
      shadow        <= '0;
      shadow_before <= '0;
    end else begin
      taken_delayed <= take;
      first_delayed <= first;
      word_taken    <= taken_delayed;
      word_first    <= first_delayed;
      last_slot     <= sign_word[SYMBOLS-1];
      if (word_taken) begin
        for (int k = 0; k < GROUPS; k++) begin
          shadow[k] <= (word_first ? count_t'(0) : shadow[k]) +
              word_agreements(sign_word, last_slot)[k];
        end
      end
      shadow_before <= shadow;
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // Every position of the accumulators holds the agreements of the taken
  // words of its block, each counted once, and of no other word.
  a_counts_exact :
  assert property (@(posedge clk) !rst_n || count == shadow_before);

  // Simulation form, for the correlator's own assertions
`ifndef SYNTHESIS
  a_block_counts :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> count == $past(shadow));
`endif

  // --------------------------------------------------------------------------
  // Reach
  // --------------------------------------------------------------------------
  // A taken word is in the accumulators four edges after its take
  logic [2:0] taken_history;
  logic [2:0] first_history;
  logic       landed;
  logic       landed_first;
  logic       landed_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_history <= '0;
      first_history <= '0;
      landed_taken  <= 1'b0;
    end else begin
      taken_history <= {taken_history[1:0], take};
      first_history <= {first_history[1:0], first};
      landed_taken  <= landed;
    end
  end

  assign landed       = taken_history[2];
  assign landed_first = first_history[2];

  // A block of two words ends with the boundary pair of its first word
  // agreeing, after a word outside the block
  c_boundary_pair :
  cover property (@(posedge clk) rst_n && landed_taken && !landed && count[GROUPS-1] == count_t'(
      2 * GROUP_SAMPLES) && count[0] == '0);

  // Blocks back to back, a new block opening on the word after the last
  c_back_to_back :
  cover property (@(posedge clk) rst_n && landed && landed_first && landed_taken &&
      count != '0);

  // A block cut by a reset, and a block counted after it
  logic was_taking;
  logic reset_in_block = 1'b0;

  always_ff @(posedge clk) begin
    was_taking <= rst_n && take;
    if (initialized && !rst_n && was_taking) begin
      reset_in_block <= 1'b1;
    end
  end

  c_reset_in_block :
  cover property (@(posedge clk) rst_n && reset_in_block && landed_taken && !landed &&
      count != '0);

endmodule
