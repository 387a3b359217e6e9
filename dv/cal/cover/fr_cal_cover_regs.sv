// ============================================================================
// fr_cal_cover_regs.sv
// Cover points of the calibration register accesses
// ============================================================================

module fr_cal_cover_regs (
    input logic clk,
    input logic rst_n,
    input logic code_write,
    input logic code_refused,
    input logic enable,
    input logic settings_write,
    input logic snapshot,
    input logic decided
);

  c_cal_code_write :
  cover property (@(posedge clk) disable iff (!rst_n) code_write);

  c_cal_code_refused :
  cover property (@(posedge clk) disable iff (!rst_n) code_refused);

  c_cal_settings_enabled :
  cover property (@(posedge clk) disable iff (!rst_n) enable && settings_write);

  c_cal_snapshot_at_decide :
  cover property (@(posedge clk) disable iff (!rst_n) snapshot && decided);

endmodule
