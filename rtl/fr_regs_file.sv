// ============================================================================
// fr_regs_file.sv
// Shadow, active set and settings registers
// ============================================================================

module fr_regs_file
  import fr_pkg::*;
  import fr_regs_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  fr_regs_write_t write_enable,
    input  word_t          write_value,
    input  logic           write_bytes,
    input  logic           apply,
    input  logic           prbs_reseed_request,
    input  logic           hist_clear_request,
    input  logic           adapt_update,
    input  fr_adapt_en_t   adapt_mask,
    input  fr_adapt_set_t  adapt_value,
    output fr_dp_cfg_t     shadow,
    output level_set_t     shadow_level,
    output fr_cfg_t        cfg,
    output logic           dp_reset,
    output fr_cmd_t        cmd
);

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  fr_dp_cfg_t                           active;
  logic                                 dp_reset_bit;
  logic             [      ALIGN_W-1:0] align;
  logic             [       CODE_W-1:0] manual_code;
  logic             [WORD_ERRORS_W-1:0] prbs_word_errors;
  logic             [  BAD_WORDS_W-1:0] prbs_bad_words;
  logic                                 prbs_reseed_pulse;
  level_set_t                           active_level;
  fr_regs_written_t                     written;
  fr_adapt_en_t                         adapt_en;
  fr_adapt_step_t                       adapt_step;
  logic                                 hist_run;
  logic                                 hist_clear_pulse;

  logic                                 cdr_loop;
  logic             [      SHIFT_W-1:0] cdr_kp;
  logic             [      SHIFT_W-1:0] cdr_ki;
  logic             [    FD_STEP_W-1:0] cdr_fd_step;
  logic             [   OPEN_MIN_W-1:0] cdr_open_min;
  logic             [CLOSE_WORDS_W-1:0] cdr_close_words;
  logic                                 cdr_ki_open;
  logic                                 cdr_pam4_only;
  logic             [ LOCK_WORDS_W-1:0] cdr_lock_words;
  logic             [ VOTE_WORDS_W-1:0] cdr_vote_words;
  logic             [    AFE_LAT_W-1:0] afe_latency;

  // --------------------------------------------------------------------------
  // Plain registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_reset_bit      <= 1'b1;
      align             <= '0;
      manual_code       <= '0;
      prbs_word_errors  <= PRBS_CTRL_RESET[WORD_ERRORS_LSB+:WORD_ERRORS_W];
      prbs_bad_words    <= PRBS_CTRL_RESET[BAD_WORDS_LSB+:BAD_WORDS_W];
      prbs_reseed_pulse <= 1'b0;
    end else begin
      if (write_enable.ctrl) begin
        dp_reset_bit <= write_value[CTRL_DP_RESET_BIT];
      end

      if (write_enable.align) begin
        align <= write_value[ALIGN_W-1:0];
      end

      if (write_enable.cdr_manual) begin
        manual_code <= write_value[CODE_W-1:0];
      end

      if (write_enable.prbs_ctrl) begin
        prbs_word_errors <= write_value[WORD_ERRORS_LSB+:WORD_ERRORS_W];
        prbs_bad_words   <= write_value[BAD_WORDS_LSB+:BAD_WORDS_W];
      end

      prbs_reseed_pulse <= prbs_reseed_request;
    end
  end

  // --------------------------------------------------------------------------
  // Adaptation and histogram settings
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_en         <= adapt_en_of(ADAPT_CTRL_RESET);
      adapt_step       <= adapt_step_of(ADAPT_STEP_RESET);
      hist_run         <= HIST_CTRL_RESET[HIST_RUN_BIT];
      hist_clear_pulse <= 1'b0;
    end else begin
      if (write_enable.adapt_ctrl) begin
        adapt_en <= adapt_en_of(write_value);
      end

      if (write_enable.adapt_step) begin
        adapt_step <= adapt_step_of(write_value);
      end

      if (write_enable.hist_ctrl) begin
        hist_run <= write_value[HIST_RUN_BIT];
      end

      hist_clear_pulse <= hist_clear_request;
    end
  end

  // --------------------------------------------------------------------------
  // Clock recovery settings
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cdr_loop        <= 1'b0;
      cdr_kp          <= SHIFT_W'(KP_RESET);
      cdr_ki          <= SHIFT_W'(KI_RESET);
      cdr_fd_step     <= FD_STEP_W'(FD_STEP_RESET);
      cdr_open_min    <= OPEN_MIN_W'(OPEN_MIN_RESET);
      cdr_close_words <= CLOSE_WORDS_W'(CLOSE_WORDS_RESET);
      cdr_ki_open     <= KI_OPEN_RESET;
      cdr_pam4_only   <= PAM4_ONLY_RESET;
      cdr_lock_words  <= LOCK_WORDS_W'(LOCK_WORDS_RESET);
      cdr_vote_words  <= VOTE_WORDS_W'(VOTE_WORDS_RESET);
      afe_latency     <= AFE_LAT_W'(AFE_LATENCY_RESET);
    end else begin
      if (write_enable.cdr_ctrl) begin
        cdr_loop <= write_value[CDR_LOOP_BIT];
        cdr_kp   <= write_value[CDR_KP_LSB+:SHIFT_W];
        cdr_ki   <= write_value[CDR_KI_LSB+:SHIFT_W];
      end

      if (write_enable.cdr_fd) begin
        cdr_fd_step     <= write_value[FD_STEP_LSB+:FD_STEP_W];
        cdr_open_min    <= write_value[OPEN_MIN_LSB+:OPEN_MIN_W];
        cdr_close_words <= write_value[CLOSE_WORDS_LSB+:CLOSE_WORDS_W];
        cdr_ki_open     <= write_value[KI_OPEN_BIT];
        cdr_pam4_only   <= write_value[PAM4_ONLY_BIT];
      end

      if (write_enable.cdr_lock) begin
        cdr_lock_words <= write_value[LOCK_WORDS_LSB+:LOCK_WORDS_W];
        cdr_vote_words <= write_value[VOTE_WORDS_LSB+:VOTE_WORDS_W];
      end

      if (write_enable.afe_latency) begin
        afe_latency <= write_value[AFE_LAT_W-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Shadow
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow       <= DP_CFG_RESET;
      shadow_level <= LEVEL_RESET;
    end else begin
      if (write_enable.level) begin
        shadow_level <= write_value;
      end

      if (write_enable.mode) begin
        shadow.mode.nrz     <= write_value[MODE_NRZ_BIT];
        shadow.mode.mlse    <= write_value[MODE_MLSE_BIT];
        shadow.mode.gray    <= write_value[MODE_GRAY_BIT];
        shadow.mode.precode <= write_value[MODE_PRECODE_BIT];
      end

      if (write_enable.order) begin
        for (int g = 0; g < GROUPS; g++) begin
          shadow.order[g] <= write_value[ORDER_NIBBLE_W*g+:GROUP_IDX_W];
        end
      end

      if (write_enable.agc) begin
        shadow.agc_gain <= write_value[GAIN_W-1:0];
      end

      for (int g = 0; g < GROUPS; g++) begin
        if (write_enable.trim[g]) begin
          shadow.trim_offset[g] <= write_value[TRIM_OFFSET_LSB+:SAMPLE_W];
          shadow.trim_gain[g]   <= write_value[TRIM_GAIN_LSB+:GAIN_W];
        end
      end

      for (int k = 0; k < FFE_TAPS_PER_WORD; k++) begin
        if (write_enable.ffe_tap_lo) begin
          shadow.ffe_tap[k] <= write_value[COEF_W*k+:COEF_W];
        end
        if (write_enable.ffe_tap_hi) begin
          shadow.ffe_tap[k+FFE_TAPS_PER_WORD] <= write_value[COEF_W*k+:COEF_W];
        end
      end

      if (write_enable.ffe_ctrl) begin
        shadow.ffe_shift  <= write_value[FFE_SHIFT_LSB+:FFE_SHIFT_W];
        shadow.ffe_cursor <= write_value[FFE_CURSOR_LSB+:CURSOR_W];
      end

      if (write_enable.dfe) begin
        shadow.dfe_h1 <= write_value[COEF_W-1:0];
      end

      if (write_enable.thresh) begin
        for (int j = 0; j < THRESHOLDS; j++) begin
          shadow.thresh[j] <= write_value[SAMPLE_W*j+:SAMPLE_W];
        end
      end

      if (write_enable.mlse) begin
        shadow.mlse_a <= write_value[COEF_W-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Written flags
  // --------------------------------------------------------------------------
  // A write with no byte strobe changes nothing and leaves its flag alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else if (apply) begin
      written <= '0;
    end else if (write_bytes) begin
      written <= written | shadow_writes(write_enable);
    end
  end

  // --------------------------------------------------------------------------
  // Active set
  // --------------------------------------------------------------------------
  // APPLY copies a written register only where its adaptation is off, and an
  // update takes the fields in its mask. The two never meet on one field,
  // because the mask holds enabled fields only. The mask is the late signal,
  // so it is applied last.
  fr_dp_cfg_t active_next;
  level_set_t active_level_next;

  always_comb begin
    active_next       = active;
    active_level_next = active_level;

    if (apply) begin
      if (written.mode) begin
        active_next.mode = shadow.mode;
      end
      if (written.order) begin
        active_next.order = shadow.order;
      end
      for (int g = 0; g < GROUPS; g++) begin
        if (written.trim[g]) begin
          active_next.trim_offset[g] = shadow.trim_offset[g];
          active_next.trim_gain[g]   = shadow.trim_gain[g];
        end
      end
      if (written.ffe_ctrl) begin
        active_next.ffe_shift  = shadow.ffe_shift;
        active_next.ffe_cursor = shadow.ffe_cursor;
      end
      for (int k = 0; k < FFE_TAPS_PER_WORD; k++) begin
        if (written.ffe_tap_lo && !adapt_en.tap[k]) begin
          active_next.ffe_tap[k] = shadow.ffe_tap[k];
        end
        if (written.ffe_tap_hi && !adapt_en.tap[k+FFE_TAPS_PER_WORD]) begin
          active_next.ffe_tap[k+FFE_TAPS_PER_WORD] = shadow.ffe_tap[k+FFE_TAPS_PER_WORD];
        end
      end
      if (written.dfe && !adapt_en.h1) begin
        active_next.dfe_h1 = shadow.dfe_h1;
      end
      if (written.mlse && !adapt_en.a) begin
        active_next.mlse_a = shadow.mlse_a;
      end
      if (written.thresh && !adapt_en.level) begin
        active_next.thresh = shadow.thresh;
      end
      if (written.level && !adapt_en.level) begin
        active_level_next = shadow_level;
      end
      if (written.agc && !adapt_en.agc) begin
        active_next.agc_gain = shadow.agc_gain;
      end
    end

    for (int k = 0; k < FFE_TAPS; k++) begin
      if (adapt_mask.tap[k]) begin
        active_next.ffe_tap[k] = adapt_value.ffe_tap[k];
      end
    end
    if (adapt_mask.h1) begin
      active_next.dfe_h1 = adapt_value.dfe_h1;
    end
    if (adapt_mask.a) begin
      active_next.mlse_a = adapt_value.mlse_a;
    end
    if (adapt_mask.level) begin
      active_next.thresh = adapt_value.thresh;
      active_level_next  = adapt_value.level;
    end
    if (adapt_mask.agc) begin
      active_next.agc_gain = adapt_value.agc_gain;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active       <= DP_CFG_RESET;
      active_level <= LEVEL_RESET;
    end else begin
      active       <= active_next;
      active_level <= active_level_next;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  always_comb begin
    cfg                  = '0;
    cfg.dp               = active;
    cfg.align            = align;
    cfg.manual_code      = manual_code;
    cfg.prbs_word_errors = prbs_word_errors;
    cfg.prbs_bad_words   = prbs_bad_words;
    cfg.cdr_loop         = cdr_loop;
    cfg.cdr_kp           = cdr_kp;
    cfg.cdr_ki           = cdr_ki;
    cfg.cdr_fd_step      = cdr_fd_step;
    cfg.cdr_open_min     = cdr_open_min;
    cfg.cdr_lock_words   = cdr_lock_words;
    cfg.cdr_close_words  = cdr_close_words;
    cfg.cdr_ki_open      = cdr_ki_open;
    cfg.cdr_pam4_only    = cdr_pam4_only;
    cfg.cdr_vote_words   = cdr_vote_words;
    cfg.afe_latency      = afe_latency;

    cfg.level            = active_level;
    cfg.adapt_en         = adapt_en;
    cfg.adapt_step       = adapt_step;
    cfg.hist_run         = hist_run;
  end

  assign dp_reset = dp_reset_bit;

  always_comb begin
    cmd             = '0;
    cmd.prbs_reseed = prbs_reseed_pulse;
    cmd.hist_clear  = hist_clear_pulse;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Values at the edge before
  fr_mode_t                past_shadow_mode;
  logic       [COEF_W-1:0] past_shadow_h1;
  level_set_t              past_shadow_level;
  fr_dp_cfg_t              past_active;
  level_set_t              past_active_level;
  logic                    past_hist_clear_request;
  logic                    past_reseed_request;

  always_ff @(posedge clk) begin
    past_shadow_mode        <= shadow.mode;
    past_shadow_h1          <= shadow.dfe_h1;
    past_shadow_level       <= shadow_level;
    past_active             <= active;
    past_active_level       <= active_level;
    past_hist_clear_request <= hist_clear_request;
    past_reseed_request     <= prbs_reseed_request;
  end

  // Checked conditions
  logic shadow_order_legal;
  logic active_order_legal;

  assign shadow_order_legal = is_permutation(order_word(shadow.order));
  assign active_order_legal = is_permutation(order_word(active.order));

  // Active set moves only with APPLY or an update
  a_active_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !apply && adapt_mask == '0 |=>
      {active, active_level} === {past_active, past_active_level});

  a_mask_with_update :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_mask != '0 |-> adapt_update);

  a_mask_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (adapt_mask & ~adapt_en) == '0);

  // APPLY copies written registers of fields that do not adapt
  a_apply_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply && written.mode |=> active.mode == past_shadow_mode);

  a_apply_dfe :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply && written.dfe && !adapt_en.h1 |=> active.dfe_h1 == past_shadow_h1);

  a_apply_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply && written.level && !adapt_en.level |=> active_level == past_shadow_level);

  // APPLY leaves adapted and unwritten fields alone
  a_apply_keeps_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) apply && adapt_mask == '0 && adapt_en.agc
      |=> active.agc_gain === past_active.agc_gain);

  a_apply_keeps_unwritten :
  assert property (@(posedge clk) disable iff (!rst_n) apply && !written.thresh && adapt_mask == '0
      |=> active.thresh === past_active.thresh);

  a_apply_clears_written :
  assert property (@(posedge clk) disable iff (!rst_n) apply |=> written == '0);

  // Clear pulse is high for the one clock after its write
  a_hist_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) hist_clear_request |=> cmd.hist_clear);

  a_hist_clear_cause :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.hist_clear |-> past_hist_clear_request);

  // Reseed pulse is high for the one clock after its write
  a_reseed_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      prbs_reseed_request |=> cmd.prbs_reseed ##1 !cmd.prbs_reseed);

  a_reseed_cause :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.prbs_reseed |-> past_reseed_request);

  // Legal settings only
  a_order_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_order_legal && active_order_legal);

  a_align_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, align} < (ALIGN_W + 1)'(SYMBOLS));

  a_afe_latency_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      afe_latency >= AFE_LAT_W'(AFE_LATENCY_MIN) && afe_latency <= AFE_LAT_W'(AFE_LAT_MAX));
`endif

endmodule
