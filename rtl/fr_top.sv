// ============================================================================
// fr_top.sv
// Finfoot-RX receive DSP top level
// ============================================================================

module fr_top
  import fr_pkg::*;
#(
    parameter type req_t = fr_pkg::fr_apb_req_t,
    parameter type rsp_t = fr_pkg::fr_apb_rsp_t
) (
    input  logic       clk,
    input  logic       rst_n,
    input  adc_word_t  adc_sample,
    output code_t      pi_code,
    output logic       rx_valid,
    output data_word_t rx_data,
    input  req_t       apb_req,
    output rsp_t       apb_rsp
);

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
  fr_cfg_t       cfg;
  fr_cmd_t       cmd;
  fr_status_t    status;
  fr_count_inc_t count_inc;
  logic          dp_reset_landing;

  logic          adapt_update;
  fr_adapt_en_t  adapt_mask;
  fr_adapt_set_t adapt_value;
  fr_hist_read_t hist_read;
  fr_hist_data_t hist_data;

  fr_regs #(
      .req_t      (req_t),
      .rsp_t      (rsp_t),
      .hist_read_t(fr_hist_read_t),
      .hist_data_t(fr_hist_data_t)
  ) u_regs (
      .clk             (clk),
      .rst_n           (sys_rst_n),
      .apb_req         (apb_req),
      .apb_rsp         (apb_rsp),
      .cfg             (cfg),
      .dp_reset        (dp_reset_request),
      .dp_reset_landing(dp_reset_landing),
      .cmd             (cmd),
      .status          (status),
      .count_inc       (count_inc),
      .adapt_update    (adapt_update),
      .adapt_mask      (adapt_mask),
      .adapt_value     (adapt_value),
      .hist_read       (hist_read),
      .hist_data       (hist_data)
  );

  // --------------------------------------------------------------------------
  // Ingress
  // --------------------------------------------------------------------------
  logic         aligned_valid;
  sample_word_t aligned_data;
  fr_dp_cfg_t   aligned_cfg;

  logic         slip_forward;
  logic         slip_backward;
  logic         aligned_slip_forward;
  logic         aligned_slip_backward;
  logic         aligned_dropped;

  fr_ingress u_ingress (
      .clk              (clk),
      .rst_n            (dp_rst_n),
      .cfg_dp           (cfg.dp),
      .agc_gain         (cfg.dp.agc_gain),
      .align            (cfg.align),
      .adc_sample       (adc_sample),
      .slip_forward     (slip_forward),
      .slip_backward    (slip_backward),
      .out_valid        (aligned_valid),
      .out_data         (aligned_data),
      .out_cfg          (aligned_cfg),
      .out_slip_forward (aligned_slip_forward),
      .out_slip_backward(aligned_slip_backward),
      .out_dropped      (aligned_dropped)
  );

  // --------------------------------------------------------------------------
  // FFE
  // --------------------------------------------------------------------------
  logic                           ffe_valid;
  sample_word_t                   ffe_data;
  fr_dp_cfg_t                     ffe_cfg;
  fr_dp_cfg_t                     ffe_next_cfg;
  logic         [BIT_COUNT_W-1:0] ffe_sat_count;

  fr_ffe u_ffe (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .in_valid     (aligned_valid),
      .in_data      (aligned_data),
      .in_cfg       (aligned_cfg),
      .out_valid    (ffe_valid),
      .out_data     (ffe_data),
      .out_cfg      (ffe_cfg),
      .out_next_cfg (ffe_next_cfg),
      .out_sat_count(ffe_sat_count)
  );

  // --------------------------------------------------------------------------
  // DFE
  // --------------------------------------------------------------------------
  logic           dfe_valid;
  decision_word_t dfe_decision;
  z_word_t        dfe_z;
  err_word_t      dfe_err;
  fr_dp_cfg_t     dfe_cfg;

  fr_dfe u_dfe (
      .clk         (clk),
      .rst_n       (dp_rst_n),
      .in_valid    (ffe_valid),
      .in_data     (ffe_data),
      .in_cfg      (ffe_cfg),
      .in_next_cfg (ffe_next_cfg),
      .out_valid   (dfe_valid),
      .out_decision(dfe_decision),
      .out_z       (dfe_z),
      .out_err     (dfe_err),
      .out_cfg     (dfe_cfg)
  );

  // --------------------------------------------------------------------------
  // MLSE
  // --------------------------------------------------------------------------
  decision_word_t mlse_decision;

  fr_mlse u_mlse (
      .clk         (clk),
      .rst_n       (dp_rst_n),
      .in_valid    (ffe_valid),
      .in_data     (ffe_data),
      .in_cfg      (ffe_cfg),
      .out_decision(mlse_decision)
  );

  // --------------------------------------------------------------------------
  // Detector delay and select
  // --------------------------------------------------------------------------
  // The FFE count leaves an edge after its word, so one register puts it
  // beside the DFE outputs of the same word.
  logic [BIT_COUNT_W-1:0] dfe_sat_count;

  fr_delay #(
      .WIDTH(BIT_COUNT_W),
      .DEPTH(1)
  ) u_sat_count_align (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .in_data (ffe_sat_count),
      .out_data(dfe_sat_count)
  );

  logic                             detect_valid;
  decision_word_t                   detect_decision;
  fr_mode_t                         detect_mode;
  logic           [BIT_COUNT_W-1:0] detect_sat_count;

  fr_detect u_detect (
      .clk             (clk),
      .rst_n           (dp_rst_n),
      .in_valid        (dfe_valid),
      .in_dfe_decision (dfe_decision),
      .in_cfg          (dfe_cfg),
      .in_sat_count    (dfe_sat_count),
      .in_mlse_decision(mlse_decision),
      .out_valid       (detect_valid),
      .out_decision    (detect_decision),
      .out_mode        (detect_mode),
      .out_sat_count   (detect_sat_count)
  );

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  // Only the mode passes the detector delay, because it is the one setting
  // that the decoder reads.
  fr_dp_cfg_t decode_cfg;
  fr_mode_t   rx_mode;

  always_comb begin
    decode_cfg      = '0;
    decode_cfg.mode = detect_mode;
  end

  fr_decode u_decode (
      .clk        (clk),
      .rst_n      (dp_rst_n),
      .in_valid   (detect_valid),
      .in_decision(detect_decision),
      .in_cfg     (decode_cfg),
      .out_valid  (rx_valid),
      .out_data   (rx_data),
      .out_mode   (rx_mode)
  );

  // --------------------------------------------------------------------------
  // PRBS checker
  // --------------------------------------------------------------------------
  logic                   prbs_locked;
  logic [BIT_COUNT_W-1:0] prbs_err_count;
  logic [BIT_COUNT_W-1:0] prbs_bit_count;
  logic                   prbs_reseed_event;

  fr_prbs_check u_prbs_check (
      .clk         (clk),
      .rst_n       (dp_rst_n),
      .in_valid    (rx_valid),
      .in_data     (rx_data),
      .in_nrz      (rx_mode.nrz),
      .word_errors (cfg.prbs_word_errors),
      .bad_words   (cfg.prbs_bad_words),
      .reseed      (cmd.prbs_reseed),
      .locked      (prbs_locked),
      .err_count   (prbs_err_count),
      .bit_count   (prbs_bit_count),
      .reseed_event(prbs_reseed_event)
  );

  // --------------------------------------------------------------------------
  // Clock recovery
  // --------------------------------------------------------------------------
  logic               cdr_locked;
  logic [PHASE_W-1:0] cdr_phase;
  logic [ FREQ_W-1:0] cdr_freq;

  fr_cdr u_cdr (
      .clk          (clk),
      .rst_n        (sys_rst_n),
      .dp_rst_n     (dp_rst_n),
      .cfg          (cfg),
      .in_valid     (dfe_valid),
      .in_decision  (dfe_decision),
      .in_z         (dfe_z),
      .in_err       (dfe_err),
      .in_nrz       (dfe_cfg.mode.nrz),
      .pi_code      (pi_code),
      .slip_forward (slip_forward),
      .slip_backward(slip_backward),
      .locked       (cdr_locked),
      .phase        (cdr_phase),
      .freq         (cdr_freq)
  );

  // --------------------------------------------------------------------------
  // Adaptation
  // --------------------------------------------------------------------------
  fr_adapt_set_t adapt_live;

  always_comb begin
    adapt_live          = '0;
    adapt_live.ffe_tap  = cfg.dp.ffe_tap;
    adapt_live.dfe_h1   = cfg.dp.dfe_h1;
    adapt_live.mlse_a   = cfg.dp.mlse_a;
    adapt_live.thresh   = cfg.dp.thresh;
    adapt_live.level    = cfg.level;
    adapt_live.agc_gain = cfg.dp.agc_gain;
  end

  fr_adapt u_adapt (
      .clk             (clk),
      .rst_n           (sys_rst_n),
      .dp_rst_n        (dp_rst_n),
      .cfg             (cfg),
      .live            (adapt_live),
      .dp_reset_landing(dp_reset_landing),
      .in_sample_valid (aligned_valid),
      .in_sample       (aligned_data),
      .in_ffe_valid    (ffe_valid),
      .in_ffe          (ffe_data),
      .in_dfe_valid    (dfe_valid),
      .in_decision     (dfe_decision),
      .in_z            (dfe_z),
      .in_err          (dfe_err),
      .in_cfg          (dfe_cfg),
      .out_update      (adapt_update),
      .out_mask        (adapt_mask),
      .out_value       (adapt_value)
  );

  // --------------------------------------------------------------------------
  // Eye histogram
  // --------------------------------------------------------------------------
  logic hist_busy;

  fr_hist #(
      .read_t(fr_hist_read_t),
      .data_t(fr_hist_data_t)
  ) u_hist (
      .clk          (clk),
      .rst_n        (sys_rst_n),
      .dp_rst_n     (dp_rst_n),
      .in_valid     (dfe_valid),
      .in_decision  (dfe_decision),
      .in_z         (dfe_z),
      .run          (cfg.hist_run),
      .clear        (cmd.hist_clear),
      .read_request (hist_read),
      .read_response(hist_data),
      .busy         (hist_busy)
  );

  // --------------------------------------------------------------------------
  // Counter alignment
  // --------------------------------------------------------------------------
  // Every increment reaches the counters in the cycle before edge r+4, where r
  // is the word's edge on rx_data. The PRBS checker meets that by itself, and
  // the FFE count leaves the detector delay an edge before its word reaches
  // rx_data.
  localparam int WORD_COUNT_DELAY = COUNT_LATENCY - 1;
  localparam int SLIP_COUNT_DELAY = RX_LATENCY + COUNT_LATENCY - 2;
  localparam int FFE_COUNT_DELAY = COUNT_LATENCY;

  logic                   word_count_inc;
  logic [BIT_COUNT_W-1:0] ffe_sat_inc;

  fr_delay #(
      .WIDTH(1),
      .DEPTH(WORD_COUNT_DELAY)
  ) u_word_count_delay (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .in_data (rx_valid),
      .out_data(word_count_inc)
  );

  fr_delay #(
      .WIDTH(BIT_COUNT_W),
      .DEPTH(FFE_COUNT_DELAY)
  ) u_ffe_count_delay (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .in_data (detect_sat_count),
      .out_data(ffe_sat_inc)
  );

  logic [2:0] slip_count_inc;

  fr_delay #(
      .WIDTH(3),
      .DEPTH(SLIP_COUNT_DELAY)
  ) u_slip_count_delay (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .in_data ({aligned_slip_forward, aligned_slip_backward, aligned_dropped}),
      .out_data(slip_count_inc)
  );

  always_comb begin
    count_inc               = '0;
    count_inc.words         = word_count_inc;
    count_inc.ffe_sat       = ffe_sat_inc;
    count_inc.prbs_err      = prbs_err_count;
    count_inc.prbs_bits     = prbs_bit_count;
    count_inc.prbs_reseed   = prbs_reseed_event;
    count_inc.slip_forward  = slip_count_inc[2];
    count_inc.slip_backward = slip_count_inc[1];
    count_inc.dropped       = slip_count_inc[0];
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  // The lock state lands in STATUS at edge r+4, like the counts of its word.
  logic status_locked;

  fr_delay #(
      .WIDTH(1),
      .DEPTH(1)
  ) u_lock_delay (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .in_data (prbs_locked),
      .out_data(status_locked)
  );

  always_comb begin
    status             = '0;
    status.dp_in_reset = ~dp_rst_n;
    status.prbs_locked = status_locked;
    status.cdr_locked  = cdr_locked;
    status.cdr_phase   = cdr_phase;
    status.cdr_freq    = cdr_freq;
    status.hist_busy   = hist_busy;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_valid_in_reset :
  assert property (@(posedge clk) !dp_rst_n |=> !rx_valid);

  a_pready_low_in_reset :
  assert property (@(posedge clk) !sys_rst_n |-> !apb_rsp.pready);

  a_rx_known :
  assert property (@(posedge clk) disable iff (!sys_rst_n) !$isunknown(rx_valid));

  // Saturations are counted only for words that reach rx_data
  a_saturation_with_word :
  assert property (@(posedge clk) disable iff (!dp_rst_n) ffe_sat_inc != '0 |-> word_count_inc);

  a_code_known :
  assert property (@(posedge clk) disable iff (!sys_rst_n) !$isunknown(pi_code));
`endif

endmodule
