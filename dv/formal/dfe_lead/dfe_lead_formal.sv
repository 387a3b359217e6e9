// ============================================================================
// dfe_lead_formal.sv
// Proof harness of the DFE thresholds of every word
// ============================================================================

module dfe_lead_formal
  import fr_pkg::*;
(
    input logic         clk,
    input logic         reset_request,
    input logic         valid_request,
    input sample_word_t in_data,
    input fr_dp_cfg_t   in_cfg,
    input sample_word_t slicer_data
);

  localparam int STATES = 2 ** $bits(decision_t);

  // --------------------------------------------------------------------------
  // Reset and traffic
  // --------------------------------------------------------------------------
  // The harness's own start flag holds the first step in reset. The datapath
  // reset can come again at any later step, no word is offered during one,
  // and the settings of the FFE input change at any edge, as an APPLY or an
  // adaptation update can move them.
  logic initialized = 1'b0;
  logic rst_n;
  logic in_valid;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  assign rst_n    = initialized && !reset_request;
  assign in_valid = rst_n && valid_request;

  // --------------------------------------------------------------------------
  // FFE and DFE
  // --------------------------------------------------------------------------
  // The DFE takes free samples, because its thresholds do not depend on them
  logic                             ffe_valid;
  sample_word_t                     ffe_data;
  fr_dp_cfg_t                       ffe_cfg;
  fr_dp_cfg_t                       ffe_next_cfg;
  logic           [BIT_COUNT_W-1:0] ffe_sat_count;
  logic                             dfe_valid;
  decision_word_t                   dfe_decision;
  z_word_t                          dfe_z;
  err_word_t                        dfe_err;
  fr_dp_cfg_t                       dfe_cfg;

  fr_ffe u_ffe (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .in_cfg       (in_cfg),
      .out_valid    (ffe_valid),
      .out_data     (ffe_data),
      .out_cfg      (ffe_cfg),
      .out_next_cfg (ffe_next_cfg),
      .out_sat_count(ffe_sat_count)
  );

  fr_dfe u_dfe (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (ffe_valid),
      .in_data     (slicer_data),
      .in_cfg      (ffe_cfg),
      .in_next_cfg (ffe_next_cfg),
      .out_valid   (dfe_valid),
      .out_decision(dfe_decision),
      .out_z       (dfe_z),
      .out_err     (dfe_err),
      .out_cfg     (dfe_cfg)
  );

  // --------------------------------------------------------------------------
  // Words in flight
  // --------------------------------------------------------------------------
  // A word offered to the FFE at one edge reaches the slicer two edges later
  // with the settings it was offered with
  logic       [2:1] word_valid;
  fr_dp_cfg_t [2:1] word_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid <= '0;
    end else begin
      word_valid <= {word_valid[1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    word_cfg <= {word_cfg[1], in_cfg};
  end

  // --------------------------------------------------------------------------
  // Reference thresholds
  // --------------------------------------------------------------------------
  // c(s) = round_7(h1 * L(s)) and T(j, s) = t_j + c(s). In NRZ only T(1, s)
  // decides, and the unit holds it for every j.
  function automatic int post_cursor(input fr_dp_cfg_t cfg, input int state);
    post_cursor = (int'($signed(cfg.dfe_h1)) * int'(level_of(decision_t'(state))) + 64) >>> 7;
  endfunction

  function automatic int threshold(input fr_dp_cfg_t cfg, input int index, input int state);
    threshold = int'($signed(cfg.thresh[cfg.mode.nrz?1 : index])) + post_cursor(cfg, state);
  endfunction

  logic thresholds_match;

  always_comb begin
    thresholds_match = 1'b1;
    for (int state = 0; state < STATES; state++) begin
      if (int'(u_dfe.post_cursor[state]) != post_cursor(word_cfg[2], state)) begin
        thresholds_match = 1'b0;
      end
      for (int index = 0; index < THRESHOLDS; index++) begin
        if (int'(u_dfe.shifted_threshold[index][state]) != threshold(
                word_cfg[2], index, state
            )) begin
          thresholds_match = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // Every word reaches the slicer two edges after the FFE took it, and is
  // sliced with the thresholds of its own settings
  a_word_arrives :
  assert property (@(posedge clk) !rst_n || ffe_valid == word_valid[2]);

  a_thresholds :
  assert property (@(posedge clk) !rst_n || !ffe_valid || thresholds_match);

  // --------------------------------------------------------------------------
  // Reach
  // --------------------------------------------------------------------------
  // A word sliced with settings other than those of the word before it, in
  // both line codes, and the first word after a reset under traffic
  logic traffic_seen = 1'b0;
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    traffic_seen <= traffic_seen || in_valid;
    reset_seen   <= reset_seen || (traffic_seen && !rst_n);
  end

  for (genvar nrz = 0; nrz < 2; nrz++) begin : g_line_code
    c_settings_change :
    cover property (@(posedge clk) rst_n && ffe_valid && word_valid[1] &&
        word_cfg[2].mode.nrz == nrz && word_cfg[2].thresh != word_cfg[1].thresh &&
        word_cfg[2].dfe_h1 != word_cfg[1].dfe_h1);
  end

  c_first_after_reset :
  cover property (@(posedge clk) rst_n && ffe_valid && reset_seen);

endmodule
