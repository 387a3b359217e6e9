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
    // Only the clock-recovery fields and the line code are read here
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
  // Line-code switch hold
  // --------------------------------------------------------------------------
  // An APPLY that changes MODE.NRZ turns the next SWITCH_HOLD loop updates
  // into bubbles. Their words lie within 11 clocks of the first word of the
  // new line code, where the transmitter may still send the other one, and a
  // word sliced in the wrong line code gives a biased sum and a closed eye
  // that would end a locked passage.
  localparam int HOLD_W = $clog2(SWITCH_HOLD);

  logic              nrz_before;
  logic              switch_start;
  logic [HOLD_W-1:0] switch_count;
  logic              switch_hold;
  logic              loop_valid;

  assign switch_start = cfg.dp.mode.nrz != nrz_before;
  assign switch_hold  = switch_start || switch_count != '0;
  assign loop_valid   = detect_valid && !switch_hold;

  // Counts through a datapath reset, because the APPLY can land with it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrz_before   <= 1'b0;
      switch_count <= '0;
    end else begin
      nrz_before <= cfg.dp.mode.nrz;
      if (switch_start) begin
        switch_count <= HOLD_W'(SWITCH_HOLD - 1);
      end else if (switch_count != '0) begin
        switch_count <= switch_count - 1'b1;
      end
    end
  end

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
      .detect_valid(loop_valid),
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

  a_switch_count :
  assert property (@(posedge clk) disable iff (!rst_n) switch_count < HOLD_W'(SWITCH_HOLD));
`endif

endmodule
