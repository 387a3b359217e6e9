// ============================================================================
// fr_fec_top.sv
// Finfoot-RX FEC decoder top level
// ============================================================================

module fr_fec_top
  import fr_fec_pkg::*;
#(
    parameter type req_t = fr_pkg::fr_apb_req_t,
    parameter type rsp_t = fr_pkg::fr_apb_rsp_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic          [LANES-1:0] lane_valid,
    input  lane_words_t               lane_data,
    output logic                      fec_valid,
    output decoder_data_t             fec_data,
    output logic                      fec_start,
    output logic                      fec_marker,
    output logic          [      1:0] fec_uncorrectable,
    input  req_t                      apb_req,
    output rsp_t                      apb_rsp
);

  localparam int CODEWORDS = 2;

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------
  logic sys_rst_n;
  logic dp_reset_request;
  logic dp_rst_n_in;
  logic dp_rst_n_chain;
  logic dp_rst_n;

  fr_reset_sync #(
      .STAGES(2)
  ) u_sys_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(sys_rst_n)
  );

  assign dp_rst_n_in = sys_rst_n & ~dp_reset_request;

  fr_reset_sync #(
      .STAGES(2)
  ) u_dp_reset (
      .clk      (clk),
      .rst_n_in (dp_rst_n_in),
      .rst_n_out(dp_rst_n_chain)
  );

  // The datapath reset also follows its synchronizer's clear by level. The
  // chain alone does the same in silicon, but a two-state simulation can start
  // with the clear low and the chain released, and the clear then sees no edge.
  assign dp_rst_n = dp_rst_n_chain & dp_rst_n_in;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  fr_fec_cfg_t                                 cfg;
  logic                                        restart;
  fr_fec_lock_status_t                         lock_status[LANES];
  logic                                        aligned;
  logic                [LANES-1:0][SKEW_W-1:0] skew;
  logic                                        align_loss;
  logic                                        skew_error;
  fr_fec_pair_event_t                          pair_event;

  fr_fec_regs #(
      .req_t       (req_t),
      .rsp_t       (rsp_t),
      .COUNT_W     (COUNTER_W),
      .BITS_COUNT_W(BITS_COUNTER_W)
  ) u_regs (
      .clk        (clk),
      .rst_n      (sys_rst_n),
      .apb_req    (apb_req),
      .apb_rsp    (apb_rsp),
      .cfg        (cfg),
      .dp_reset   (dp_reset_request),
      .restart    (restart),
      .lock_status(lock_status),
      .aligned    (aligned),
      .skew       (skew),
      .align_loss (align_loss),
      .skew_error (skew_error),
      .pair_event (pair_event)
  );

  // --------------------------------------------------------------------------
  // Marker lock
  // --------------------------------------------------------------------------
  logic        search;
  fr_fec_tag_t tag    [LANES];

  for (genvar p = 0; p < LANES; p++) begin : g_lane
    fr_fec_lock u_lock (
        .clk     (clk),
        .rst_n   (dp_rst_n),
        .cfg     (cfg),
        .search  (search),
        .aligned (aligned),
        .in_valid(lane_valid[p]),
        .in_data (lane_data[p]),
        .tag     (tag[p]),
        .status  (lock_status[p])
    );
  end

  // --------------------------------------------------------------------------
  // Deskew
  // --------------------------------------------------------------------------
  // A pair counts toward the uncorrectable run by the decoder's outcome,
  // whatever CORRECT and INDICATE say.
  fr_fec_decision_t decision                 [CODEWORDS];
  logic             pair_uncorrectable_valid;
  logic             pair_uncorrectable;
  fr_fec_aligned_t  aligned_words;
  logic             end_alignment;
  logic             overflow;

  assign pair_uncorrectable_valid = decision[0].valid;
  assign pair_uncorrectable       = !decision[0].correctable && !decision[1].correctable;

  fr_fec_deskew u_deskew (
      .clk                     (clk),
      .rst_n                   (dp_rst_n),
      .cfg                     (cfg),
      .restart                 (restart),
      .lane_valid              (lane_valid),
      .lane_data               (lane_data),
      .tag                     (tag),
      .lock_status             (lock_status),
      .pair_uncorrectable_valid(pair_uncorrectable_valid),
      .pair_uncorrectable      (pair_uncorrectable),
      .search                  (search),
      .aligned                 (aligned),
      .out                     (aligned_words),
      .end_alignment           (end_alignment),
      .skew                    (skew),
      .align_loss              (align_loss),
      .skew_error              (skew_error),
      .overflow                (overflow)
  );

  // --------------------------------------------------------------------------
  // Gearbox
  // --------------------------------------------------------------------------
  fr_fec_word_t decoder_word;
  logic         discard;

  fr_fec_gearbox u_gearbox (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .cfg          (cfg),
      .in           (aligned_words),
      .end_alignment(end_alignment),
      .word         (decoder_word),
      .discard      (discard)
  );

  // --------------------------------------------------------------------------
  // Decoder, codeword A in [0] and B in [1]
  // --------------------------------------------------------------------------
  symbols_t          symbols  [CODEWORDS];
  fr_fec_syndromes_t syndromes[CODEWORDS];
  fr_fec_key_t       key      [CODEWORDS];
  fr_fec_errors_t    errors   [CODEWORDS];

  always_comb begin
    for (int c = 0; c < CODEWORDS; c++) begin
      for (int u = 0; u < UNITS; u++) begin
        symbols[c][u] = decoder_word.data[u][SYMBOL_W*c+:SYMBOL_W];
      end
    end
  end

  for (genvar c = 0; c < CODEWORDS; c++) begin : g_codeword
    fr_fec_syndrome u_syndrome (
        .clk      (clk),
        .rst_n    (dp_rst_n),
        .valid    (decoder_word.valid),
        .start    (decoder_word.start),
        .last     (decoder_word.last),
        .discard  (discard),
        .symbols  (symbols[c]),
        .syndromes(syndromes[c])
    );

    fr_fec_kes u_kes (
        .clk      (clk),
        .rst_n    (dp_rst_n),
        .syndromes(syndromes[c]),
        .key      (key[c])
    );

    fr_fec_chien u_chien (
        .clk     (clk),
        .rst_n   (dp_rst_n),
        .key     (key[c]),
        .decision(decision[c]),
        .errors  (errors[c])
    );
  end

  // --------------------------------------------------------------------------
  // Correction and output
  // --------------------------------------------------------------------------
  fr_fec_correct u_correct (
      .clk              (clk),
      .rst_n            (dp_rst_n),
      .correct          (cfg.correct),
      .indicate         (cfg.indicate),
      .word             (decoder_word),
      .discard          (discard),
      .decision         (decision),
      .errors           (errors),
      .fec_valid        (fec_valid),
      .fec_start        (fec_start),
      .fec_marker       (fec_marker),
      .fec_uncorrectable(fec_uncorrectable),
      .fec_data         (fec_data),
      .pair_event       (pair_event)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_valid_in_reset :
  assert property (@(posedge clk) !dp_rst_n |=> !fec_valid);

  a_pready_low_in_reset :
  assert property (@(posedge clk) !sys_rst_n |-> !apb_rsp.pready);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!sys_rst_n) !$isunknown(
      {fec_valid, fec_start, fec_marker, fec_uncorrectable}
  ));

  a_codewords_in_step :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      decision[0].valid == decision[1].valid && errors[0].valid == errors[1].valid);

  // A slip is counted through the lock loss that comes with it
  for (genvar p = 0; p < LANES; p++) begin : g_lane_check
    a_slip_is_lock_loss :
    assert property (@(posedge clk) disable iff (!dp_rst_n)
        lock_status[p].slip |-> lock_status[p].lock_loss);
  end
`endif

endmodule
