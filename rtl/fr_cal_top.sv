// ============================================================================
// fr_cal_top.sv
// Finfoot-RX timing-skew calibration engine top level
// ============================================================================

module fr_cal_top
  import fr_cal_pkg::*;
#(
    parameter type req_t = fr_pkg::fr_apb_req_t,
    parameter type rsp_t = fr_pkg::fr_apb_rsp_t
) (
    input  logic              clk,
    input  logic              rst_n,
    input  fr_pkg::adc_word_t adc_sample,
    output code_set_t         skew_code,
    input  req_t              apb_req,
    output rsp_t              apb_rsp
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
  fr_cal_cfg_t        cfg;
  fr_cal_code_write_t code_write;
  thresh_set_t        thresh;
  fr_cal_status_t     status;
  fr_cal_decide_t     decide;
  logic               dp_in_reset;

  assign dp_in_reset = ~dp_rst_n;

  fr_cal_regs #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_regs (
      .clk        (clk),
      .rst_n      (sys_rst_n),
      .apb_req    (apb_req),
      .apb_rsp    (apb_rsp),
      .cfg        (cfg),
      .dp_reset   (dp_reset_request),
      .dp_in_reset(dp_in_reset),
      .code_write (code_write),
      .skew_code  (skew_code),
      .thresh     (thresh),
      .status     (status),
      .decide     (decide)
  );

  // --------------------------------------------------------------------------
  // Sign detector
  // --------------------------------------------------------------------------
  order_t     order;
  sign_word_t sign_word;
  logic       sign_carry;

  fr_cal_sign u_sign (
      .clk       (clk),
      .rst_n     (dp_rst_n),
      .adc_sample(adc_sample),
      .order     (order),
      .sign_word (sign_word),
      .sign_carry(sign_carry),
      .thresh    (thresh)
  );

  // --------------------------------------------------------------------------
  // Correlator
  // --------------------------------------------------------------------------
  logic       take;
  logic       first;
  count_set_t count;

  fr_cal_correlate u_correlate (
      .clk       (clk),
      .rst_n     (dp_rst_n),
      .sign_word (sign_word),
      .sign_carry(sign_carry),
      .take      (take),
      .first     (first),
      .count     (count)
  );

  // --------------------------------------------------------------------------
  // Controller and codes
  // --------------------------------------------------------------------------
  fr_cal_update u_update (
      .clk       (clk),
      .sys_rst_n (sys_rst_n),
      .rst_n     (dp_rst_n),
      .cfg       (cfg),
      .code_write(code_write),
      .count     (count),
      .take      (take),
      .first     (first),
      .order     (order),
      .skew_code (skew_code),
      .decide    (decide),
      .status    (status)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pready_low_in_reset :
  assert property (@(posedge clk) !sys_rst_n |-> !apb_rsp.pready);

  a_code_zero_in_reset :
  assert property (@(posedge clk) !sys_rst_n |=> skew_code == '0);

  a_code_known :
  assert property (@(posedge clk) disable iff (!sys_rst_n) !$isunknown(skew_code));

  a_datapath_idle_in_reset :
  assert property (@(posedge clk) !dp_rst_n |=> !take && thresh == '0 &&
      status.phase == PHASE_IDLE);

  // A datapath reset keeps the codes
  code_set_t past_skew_code;
  logic      past_code_hold;

  always_ff @(posedge clk) begin
    past_skew_code <= skew_code;
    past_code_hold <= !dp_rst_n && !code_write.valid;
  end

  a_code_kept_by_datapath_reset :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      past_code_hold |-> skew_code == past_skew_code);
`endif

endmodule
