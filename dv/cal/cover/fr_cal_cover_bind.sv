// ============================================================================
// fr_cal_cover_bind.sv
// Binds the calibration cover points into the RTL
// ============================================================================

bind fr_cal_regs fr_cal_cover_regs u_cover_regs (
    .clk           (clk),
    .rst_n         (rst_n),
    .code_write    (code_write.valid),
    .code_refused  (access && apb_req.pwrite && code_refused),
    .enable        (cfg.enable),
    .settings_write(write && address inside {[ORDER_OFFSET : GUARD_OFFSET]}),
    .snapshot      (snapshot),
    .decided       (decide.decided)
);

bind fr_cal_update fr_cal_cover_update #(
    .GROUPS (GROUPS),
    .CODE_W (CODE_W),
    .STEP_W (STEP_W),
    .COUNT_W(COUNT_W),
    .LIMIT_W(GUARD_LIMIT_W)
) u_cover_update (
    .clk             (clk),
    .sys_rst_n       (sys_rst_n),
    .rst_n           (rst_n),
    .enable          (cfg.enable),
    .freeze          (cfg.freeze),
    .phase           (phase),
    .phase_next      (phase_next),
    .decide_edge     (decide_edge),
    .guard_met       (e3_guard_met),
    .apply           (apply),
    .tracking        (held.tracking),
    .count           (count),
    .guard_low_limit (guard_low_limit),
    .guard_high_limit(guard_high_limit),
    .mean            (mean),
    .step            (held.mode.step),
    .new_code        (e3_new_code),
    .saturated       (e3_saturated)
);
