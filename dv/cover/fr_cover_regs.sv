// ============================================================================
// fr_cover_regs.sv
// Cover points of the APB error responses
// ============================================================================

module fr_cover_regs (
    input logic clk,
    input logic rst_n,
    input logic access,
    input logic write,
    input logic error,
    input logic mapped,
    input logic read_only,
    input logic hist_hit,
    input logic hist_waiting,
    input logic hist_run,
    input logic hist_busy,
    input logic order_invalid,
    input logic align_invalid,
    input logic afe_latency_invalid,
    input logic afe_latency_zero
);

  logic refused;

  assign refused = access && error;

  // At eight groups every 3-bit ORDER field names a group, so a repeated
  // field is the only ORDER error the build can raise.
  c_apb_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) refused && !mapped);

  c_apb_read_only :
  cover property (@(posedge clk) disable iff (!rst_n) refused && write && read_only && !hist_hit);

  c_apb_hist_write :
  cover property (@(posedge clk) disable iff (!rst_n) refused && write && hist_hit);

  c_apb_hist_read_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      refused && !write && hist_hit && !hist_waiting && hist_run);

  c_apb_hist_read_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      refused && !write && hist_hit && !hist_waiting && !hist_run && hist_busy);

  c_apb_order_repeat :
  cover property (@(posedge clk) disable iff (!rst_n) refused && write && order_invalid);

  c_apb_align_range :
  cover property (@(posedge clk) disable iff (!rst_n) refused && write && align_invalid);

  c_apb_afe_latency_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      refused && write && afe_latency_invalid && afe_latency_zero);

  c_apb_afe_latency_high :
  cover property (@(posedge clk) disable iff (!rst_n)
      refused && write && afe_latency_invalid && !afe_latency_zero);

endmodule
