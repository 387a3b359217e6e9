// ============================================================================
// fr_fec_regs_file.sv
// FEC settings registers and the alignment settings taken
// ============================================================================

module fr_fec_regs_file
  import fr_fec_pkg::*;
  import fr_fec_regs_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        write_ctrl,
    input  logic        write_am_period,
    input  logic        write_marker,
    input  logic        write_align,
    input  word_t       write_value,
    input  logic        restart_request,
    output fr_fec_cfg_t settings,
    output fr_fec_cfg_t cfg,
    output logic        dp_reset,
    output logic        restart
);

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings <= CFG_RESET;
      dp_reset <= 1'b0;
    end else begin
      if (write_ctrl) begin
        dp_reset          <= write_value[CTRL_DP_RESET_BIT];
        settings.correct  <= write_value[CTRL_CORRECT_BIT];
        settings.indicate <= write_value[CTRL_INDICATE_BIT];
      end

      if (write_am_period) begin
        settings.am_period <= write_value[AM_PERIOD_LSB+:AM_PERIOD_W];
      end

      if (write_marker) begin
        settings.tolerance <= write_value[MARKER_TOLERANCE_LSB+:TOLERANCE_W];
        settings.confirm   <= write_value[MARKER_CONFIRM_LSB+:CONFIRM_W];
        settings.loss      <= write_value[MARKER_LOSS_LSB+:LOSS_W];
      end

      if (write_align) begin
        settings.uncorrectable_run <= write_value[ALIGN_RUN_LSB+:RUN_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Alignment settings taken
  // --------------------------------------------------------------------------
  // The taken set follows the registers for as long as DP_RESET is set, so
  // the lane side leaves the datapath reset with the values that stand when
  // the bit is cleared. The edge that clears it still sees the bit set.
  logic [AM_PERIOD_W-1:0] taken_am_period;
  logic [TOLERANCE_W-1:0] taken_tolerance;
  logic [  CONFIRM_W-1:0] taken_confirm;
  logic [     LOSS_W-1:0] taken_loss;
  logic [      RUN_W-1:0] taken_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_am_period <= CFG_RESET.am_period;
      taken_tolerance <= CFG_RESET.tolerance;
      taken_confirm   <= CFG_RESET.confirm;
      taken_loss      <= CFG_RESET.loss;
      taken_run       <= CFG_RESET.uncorrectable_run;
    end else if (restart_request || dp_reset) begin
      taken_am_period <= settings.am_period;
      taken_tolerance <= settings.tolerance;
      taken_confirm   <= settings.confirm;
      taken_loss      <= settings.loss;
      taken_run       <= settings.uncorrectable_run;
    end
  end

  always_comb begin
    cfg                   = CFG_RESET;
    cfg.correct           = settings.correct;
    cfg.indicate          = settings.indicate;
    cfg.am_period         = taken_am_period;
    cfg.tolerance         = taken_tolerance;
    cfg.confirm           = taken_confirm;
    cfg.loss              = taken_loss;
    cfg.uncorrectable_run = taken_run;
  end

  // --------------------------------------------------------------------------
  // Restart command
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart <= 1'b0;
    end else begin
      restart <= restart_request;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int TAKEN_W = AM_PERIOD_W + TOLERANCE_W + CONFIRM_W + LOSS_W + RUN_W;

  logic [TAKEN_W-1:0] taken_set;
  logic [TAKEN_W-1:0] settings_set;
  logic [TAKEN_W-1:0] past_taken_set;
  logic [TAKEN_W-1:0] past_settings_set;
  logic               past_taking;

  assign taken_set = {cfg.am_period, cfg.tolerance, cfg.confirm, cfg.loss, cfg.uncorrectable_run};
  assign settings_set = {
    settings.am_period,
    settings.tolerance,
    settings.confirm,
    settings.loss,
    settings.uncorrectable_run
  };

  always_ff @(posedge clk) begin
    past_taken_set    <= taken_set;
    past_settings_set <= settings_set;
    past_taking       <= restart_request || dp_reset;
  end

  // The alignment fields move only at a restart or in a datapath reset
  a_taken_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !past_taking |-> taken_set == past_taken_set);

  a_taken_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_taking |-> taken_set == past_settings_set);
`endif

endmodule
