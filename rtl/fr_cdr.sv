// ============================================================================
// fr_cdr.sv
// Baud-rate clock recovery and slip tracker
// ============================================================================

module fr_cdr
  import fr_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         dp_rst_n,
    // Only the clock-recovery fields of the configuration are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  fr_cfg_t                      cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         in_valid,
    input  decision_word_t               in_decision,
    input  z_word_t                      in_z,
    input  err_word_t                    in_err,
    input  logic                         in_nrz,
    output code_t                        pi_code,
    output logic                         slip_forward,
    output logic                         slip_backward,
    output logic                         locked,
    output logic           [PHASE_W-1:0] phase,
    output logic           [ FREQ_W-1:0] freq
);

  // --------------------------------------------------------------------------
  // Phase detector
  // --------------------------------------------------------------------------
  logic                           detect_valid;
  logic signed [    DETECT_W-1:0] detect_sum;
  logic        [OPEN_COUNT_W-1:0] detect_open;
  logic                           detect_nrz;

  fr_cdr_detector u_detector (
      .clk        (clk),
      .rst_n      (dp_rst_n),
      .in_valid   (in_valid),
      .in_decision(in_decision),
      .in_z       (in_z),
      .in_err     (in_err),
      .in_nrz     (in_nrz),
      .out_valid  (detect_valid),
      .out_sum    (detect_sum),
      .out_open   (detect_open),
      .out_nrz    (detect_nrz)
  );

  // --------------------------------------------------------------------------
  // Loop filter
  // --------------------------------------------------------------------------
  logic                    line_guarded;
  logic                    guard_ki_open;
  logic [VOTE_WORDS_W-1:0] guard_vote_words;

  // With PAM4_ONLY an NRZ word integrates and votes unguarded
  assign line_guarded     = !(cfg.cdr_pam4_only && detect_nrz);
  assign guard_ki_open    = cfg.cdr_ki_open && line_guarded;
  assign guard_vote_words = line_guarded ? cfg.cdr_vote_words : '0;

  fr_cdr_loop u_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .dp_rst_n    (dp_rst_n),
      .loop_enable (cfg.cdr_loop),
      .manual_code (cfg.manual_code),
      .kp          (cfg.cdr_kp),
      .ki          (cfg.cdr_ki),
      .fd_step     (cfg.cdr_fd_step),
      .open_min    (cfg.cdr_open_min),
      .ki_open     (guard_ki_open),
      .lock_words  (cfg.cdr_lock_words),
      .vote_words  (guard_vote_words),
      .close_words (cfg.cdr_close_words),
      .detect_valid(detect_valid),
      .detect_sum  (detect_sum),
      .detect_open (detect_open),
      .phase       (phase),
      .freq        (freq),
      .locked      (locked)
  );

  assign pi_code = phase[PHASE_W-1:PHASE_FRAC];

  // --------------------------------------------------------------------------
  // Slip tracker
  // --------------------------------------------------------------------------
  fr_cdr_tracker u_tracker (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_rst_n     (dp_rst_n),
      .code         (pi_code),
      .afe_latency  (cfg.afe_latency),
      .slip_forward (slip_forward),
      .slip_backward(slip_backward)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_code_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pi_code));

  a_code_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !dp_rst_n |=> $stable(pi_code));

  a_slip_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({slip_forward, slip_backward}));

  a_never_both :
  assert property (@(posedge clk) disable iff (!rst_n) !(slip_forward && slip_backward));
`endif

endmodule
