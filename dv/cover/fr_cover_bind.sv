// ============================================================================
// fr_cover_bind.sv
// Binds the cover points into the RTL
// ============================================================================

bind fr_regs fr_cover_regs u_cover_regs (
    .clk                (clk),
    .rst_n              (rst_n),
    .access             (access),
    .write              (apb_req.pwrite),
    .error              (error),
    .mapped             (mapped),
    .read_only          (read_only),
    .hist_hit           (hist_hit),
    .hist_waiting       (hist_waiting),
    .hist_run           (cfg.hist_run),
    .hist_busy          (status.hist_busy),
    .order_invalid      (order_invalid),
    .align_invalid      (align_invalid),
    .afe_latency_invalid(afe_latency_invalid),
    .afe_latency_zero   (afe_latency_merged == '0)
);

bind fr_decode fr_cover_decode u_cover_decode (
    .clk      (clk),
    .rst_n    (rst_n),
    .out_valid(out_valid),
    .out_mode (out_mode)
);

bind fr_ingress fr_cover_ingress u_cover_ingress (
    .clk          (clk),
    .rst_n        (rst_n),
    .adc_sample   (adc_sample),
    .slip_forward (slip_forward),
    .slip_backward(slip_backward)
);

bind fr_ingress_align fr_cover_align u_cover_align (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in_valid),
    .in_slip_forward (in_slip_forward),
    .in_slip_backward(in_slip_backward),
    .fill_offset     (fill_offset)
);

bind fr_ffe fr_cover_ffe u_cover_ffe (
    .clk        (clk),
    .rst_n      (rst_n),
    .acc_valid  (acc_valid),
    .saturated  (saturated),
    .sample_next(sample_next)
);

bind fr_mlse fr_cover_mlse u_cover_mlse (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(in_valid)
);

bind fr_mlse_acs fr_cover_acs u_cover_acs (
    .clk            (clk),
    .in_valid       (in_valid),
    .in_previous_nrz(in_previous_nrz),
    .candidate      (candidate)
);

bind fr_mlse_block fr_cover_block u_cover_block (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_final_nrz(in_final_nrz),
    .final_metric(final_metric)
);

bind fr_hist fr_cover_hist u_cover_hist (
    .clk          (clk),
    .rst_n        (rst_n),
    .run          (run),
    .clear        (clear),
    .entry_valid  (entry_valid),
    .update_valid (update_valid),
    .update_bin   (update_bin),
    .current_count(current_count),
    .clear_running(clear_running)
);

bind fr_adapt fr_cover_adapt u_cover_adapt (
    .clk             (clk),
    .rst_n           (rst_n),
    .dp_rst_n        (dp_rst_n),
    .dp_reset_landing(dp_reset_landing),
    .in_sample_valid (in_sample_valid),
    .window_valid    (window_valid),
    .in_ffe_valid    (in_ffe_valid),
    .filtered_valid  (filtered_valid),
    .in_dfe_valid    (in_dfe_valid),
    .picked_valid    (picked_valid),
    .signed_valid    (signed_valid),
    .pending_valid   (pending_valid)
);
