// ============================================================================
// hist_formal.sv
// Proof harness of the histogram read-modify-write
// ============================================================================

module hist_formal
  import fr_pkg::*;
#(
    parameter  int RAM_DEPTH = 2,
    parameter  int COUNT_W   = HIST_BIN_W,
    localparam int OFFSETS   = 2 * RAM_DEPTH,
    localparam int OFFSET_W  = $clog2(OFFSETS),
    localparam int WORD_W    = $clog2(RAM_DEPTH)
) (
    input logic           clk,
    input logic           reset_request,
    input logic           dp_reset_request,
    input logic           valid_request,
    input decision_word_t in_decision,
    input z_word_t        in_z,
    input logic           run,
    input logic           clear,
    input fr_hist_read_t  read_request
);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [2*COUNT_W-1:0] ram_word_t;

  typedef struct packed {
    decision_t         level;
    logic [WORD_W-1:0] word;
    logic              half;
  } bin_t;

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------
  // The harness's own start flag holds the first step in reset. Both resets
  // can come again at any later step.
  logic initialized = 1'b0;
  logic rst_n;
  logic dp_rst_n;
  logic in_valid;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  assign rst_n    = initialized && !reset_request;
  assign dp_rst_n = initialized && !dp_reset_request;
  assign in_valid = dp_rst_n && valid_request;

  // --------------------------------------------------------------------------
  // Histogram and reference
  // --------------------------------------------------------------------------
  fr_hist_data_t read_response;
  logic          busy;

  fr_hist #(
      .RAM_DEPTH(RAM_DEPTH),
      .COUNT_W  (COUNT_W)
  ) u_hist (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_rst_n     (dp_rst_n),
      .in_valid     (in_valid),
      .in_decision  (in_decision),
      .in_z         (in_z),
      .run          (run),
      .clear        (clear),
      .read_request (read_request),
      .read_response(read_response),
      .busy         (busy)
  );

  logic              pending;
  logic              walking;
  logic [WORD_W-1:0] walk_word;
  logic              entered;
  bin_t              entered_bin;
  logic              counting;
  bin_t              counting_bin;

  hist_checker #(
      .RAM_DEPTH(RAM_DEPTH),
      .COUNT_W  (COUNT_W)
  ) u_checker (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_rst_n     (dp_rst_n),
      .in_valid     (in_valid),
      .in_decision  (in_decision),
      .in_z         (in_z),
      .run          (run),
      .clear        (clear),
      .read_request (read_request),
      .read_response(read_response),
      .busy         (busy),
      .pending      (pending),
      .walking      (walking),
      .walk_word    (walk_word),
      .entered      (entered),
      .entered_bin  (entered_bin),
      .counting     (counting),
      .counting_bin (counting_bin)
  );

  // Reads as the register file sends them
  always_comb begin
    if (rst_n && read_request.valid) begin
      assume (!run && !busy);
    end
  end

  // --------------------------------------------------------------------------
  // RAM contents
  // --------------------------------------------------------------------------
  ram_word_t [LEVELS-1:0][RAM_DEPTH-1:0] memory;

  for (genvar word = 0; word < RAM_DEPTH; word++) begin : g_word
    assign memory[0][word] = u_hist.g_ram[0].u_ram.g_flops.memory[word];
    assign memory[1][word] = u_hist.g_ram[1].u_ram.g_flops.memory[word];
    assign memory[2][word] = u_hist.g_ram[2].u_ram.g_flops.memory[word];
    assign memory[3][word] = u_hist.g_ram[3].u_ram.g_flops.memory[word];
  end

  function automatic count_t stored(input bin_t bin);
    stored = memory[bin.level][bin.word][bin.half*COUNT_W+:COUNT_W];
  endfunction

  // --------------------------------------------------------------------------
  // Induction invariants
  // --------------------------------------------------------------------------
  // Outside a clear every RAM count equals its reference count. The word that
  // the update stage modifies equals the RAM word, whether it came from the
  // RAM or from the bypass. During a walk the words behind it hold zero.
  logic counts_match;
  logic walked_zero;
  logic shadow_zero;

  always_comb begin
    counts_match = 1'b1;
    walked_zero  = 1'b1;
    shadow_zero  = 1'b1;
    for (int level = 0; level < LEVELS; level++) begin
      for (int offset = 0; offset < OFFSETS; offset++) begin
        bin_t bin;
        bin          = bin_t'({decision_t'(level), OFFSET_W'(offset)});
        counts_match = counts_match && stored(bin) == u_checker.shadow[bin];
        shadow_zero  = shadow_zero && u_checker.shadow[bin] == '0;
        if (bin.word < walk_word) begin
          walked_zero = walked_zero && stored(bin) == '0;
        end
      end
    end
  end

  a_control_matches :
  assert property (@(posedge clk) !rst_n || (u_hist.clear_pending == pending &&
      u_hist.clear_running == walking && u_hist.entry_valid == entered &&
      u_hist.update_valid == counting));

  a_slot_matches :
  assert property (@(posedge clk) u_hist.slot == u_checker.slot);

  a_walk_matches :
  assert property (@(posedge clk) !rst_n || !walking || u_hist.clear_address == walk_word);

  a_bins_match :
  assert property (@(posedge clk) !rst_n || ((!entered || u_hist.entry_bin == entered_bin) &&
      (!counting || u_hist.update_bin == counting_bin)));

  a_response_matches :
  assert property (@(posedge clk) !rst_n || !u_checker.read_pending ||
      (u_hist.response_level == u_checker.read_bin.level &&
      {u_hist.response_half} == u_checker.read_bin.offset[0]));

  a_counts_match :
  assert property (@(posedge clk) !rst_n || pending || walking || counts_match);

  a_update_word :
  assert property (@(posedge clk) !rst_n || !counting ||
      u_hist.current_word == memory[counting_bin.level][counting_bin.word]);

  a_walk_clears :
  assert property (@(posedge clk) !rst_n || !walking || (walked_zero && shadow_zero));

  // The macro drives unknown data after a clock without a read, so every word
  // taken from a RAM must come from a read enabled at the edge before.
  logic [LEVELS-1:0] past_read_enable;

  always_ff @(posedge clk) begin
    past_read_enable <= u_hist.ram_read_enable;
  end

  a_update_word_read :
  assert property (@(posedge clk) !rst_n || !counting || u_hist.update_bypass ||
      (past_read_enable[counting_bin.level] && u_hist.update_source[LEVELS-1:0] ==
      LEVELS'(1) << counting_bin.level));

  a_response_read :
  assert property (@(posedge clk) !rst_n || !u_checker.read_pending ||
      past_read_enable[u_checker.read_bin.level]);

  // --------------------------------------------------------------------------
  // Reach
  // --------------------------------------------------------------------------
  // The hazard patterns on one RAM word, each with samples on every clock
  bin_t previous_bin;
  bin_t earlier_bin;
  logic previous_counting;
  logic earlier_counting;
  logic counted_after_clear = 1'b0;
  logic walk_seen = 1'b0;

  always_ff @(posedge clk) begin
    previous_bin        <= counting_bin;
    earlier_bin         <= previous_bin;
    previous_counting   <= rst_n && counting;
    earlier_counting    <= previous_counting;
    walk_seen           <= walk_seen || (rst_n && walking && !u_checker.walk_start);
    counted_after_clear <= counted_after_clear || (rst_n && counting && walk_seen);
  end

  c_same_bin_back_to_back :
  cover property (@(posedge clk) rst_n && counting && previous_counting &&
      counting_bin == previous_bin);

  c_same_bin_around_other_word :
  cover property (@(posedge clk) rst_n && counting && previous_counting && earlier_counting &&
      counting_bin == earlier_bin && previous_bin.word != counting_bin.word);

  c_same_word_other_half :
  cover property (@(posedge clk) rst_n && counting && previous_counting &&
      counting_bin.level == previous_bin.level && counting_bin.word == previous_bin.word &&
      counting_bin.half != previous_bin.half);

  c_three_on_one_bin :
  cover property (@(posedge clk) rst_n && counting && previous_counting && earlier_counting &&
      counting_bin == previous_bin && counting_bin == earlier_bin);

  c_saturated :
  cover property (@(posedge clk) rst_n && counting && u_hist.current_count == '1);

  c_drop_by_clear :
  cover property (@(posedge clk) rst_n && entered && clear && counted_after_clear);

  c_clear_during_walk :
  cover property (@(posedge clk) rst_n && walking && clear && counted_after_clear);

  c_read_counted :
  cover property (@(posedge clk) rst_n && read_response.valid && read_response.data > 1 &&
      counted_after_clear);

endmodule
