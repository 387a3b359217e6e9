// ============================================================================
// fr_checker_bind.sv
// Proof checkers bound into the design for simulation
// ============================================================================

// ----------------------------------------------------------------------------
// Histogram counts
// ----------------------------------------------------------------------------
bind fr_hist hist_checker #(
    .RAM_DEPTH(RAM_DEPTH),
    .COUNT_W  (COUNT_W)
) u_hist_checker (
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
    .pending      (),
    .walking      (),
    .walk_word    (),
    .entered      (),
    .entered_bin  (),
    .counting     (),
    .counting_bin ()
);

// ----------------------------------------------------------------------------
// Ingress slip flags
// ----------------------------------------------------------------------------
bind fr_ingress ingress_checker u_ingress_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .align            (align),
    .slip_forward     (slip_forward),
    .slip_backward    (slip_backward),
    .out_valid        (out_valid),
    .out_slip_forward (out_slip_forward),
    .out_slip_backward(out_slip_backward),
    .out_dropped      (out_dropped),
    .released         (),
    .word_valid       (),
    .word_forward     (),
    .word_backward    (),
    .fill             ()
);
