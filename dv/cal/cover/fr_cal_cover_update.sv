// ============================================================================
// fr_cal_cover_update.sv
// Cover points of the calibration controller and decide
// ============================================================================

module fr_cal_cover_update #(
    parameter int GROUPS  = 8,
    parameter int CODE_W  = 9,
    parameter int STEP_W  = 4,
    parameter int COUNT_W = 17,
    parameter int LIMIT_W = 25
) (
    input logic                                   clk,
    input logic                                   sys_rst_n,
    input logic                                   rst_n,
    input logic                                   enable,
    input logic                                   freeze,
    input logic        [        1:0]              phase,
    input logic        [        1:0]              phase_next,
    input logic                                   decide_edge,
    input logic                                   guard_met,
    input logic                                   apply,
    input logic                                   tracking,
    input logic        [ GROUPS-1:0][COUNT_W-1:0] count,
    input logic        [LIMIT_W-1:0]              guard_low_limit,
    input logic        [LIMIT_W-1:0]              guard_high_limit,
    input logic signed [   CODE_W:0]              mean,
    input logic        [ STEP_W-1:0]              step,
    input logic        [ GROUPS-1:0][ CODE_W-1:0] new_code,
    input logic        [ GROUPS-1:0]              saturated
);

  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] SETTLE = 2'd1;
  localparam logic [1:0] GATHER = 2'd2;
  localparam logic [1:0] DECIDE = 2'd3;
  localparam logic [CODE_W-1:0] CODE_LOW = {1'b1, {(CODE_W - 1) {1'b0}}};
  localparam logic [CODE_W-1:0] CODE_HIGH = {1'b0, {(CODE_W - 1) {1'b1}}};

  // Guard window against the counts of the block
  logic [GROUPS-1:0] below_low;
  logic [GROUPS-1:0] above_high;
  logic [GROUPS-1:0] on_low;
  logic [GROUPS-1:0] on_high;
  logic [GROUPS-1:0] rail_low;
  logic [GROUPS-1:0] rail_high;

  always_comb begin
    for (int k = 0; k < GROUPS; k++) begin
      logic [LIMIT_W-1:0] scaled;
      scaled        = LIMIT_W'({count[k], 8'b0});
      below_low[k]  = scaled < guard_low_limit;
      above_high[k] = scaled > guard_high_limit;
      on_low[k]     = scaled == guard_low_limit;
      on_high[k]    = scaled == guard_high_limit;
      rail_low[k]   = saturated[k] && new_code[k] == CODE_LOW;
      rail_high[k]  = saturated[k] && new_code[k] == CODE_HIGH;
    end
  end

  // --------------------------------------------------------------------------
  // Enable, disable and freeze
  // --------------------------------------------------------------------------
  c_cal_enable :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(enable) && phase == IDLE);

  c_cal_disable_gather :
  cover property (@(posedge clk) disable iff (!rst_n) !enable && phase == GATHER);

  c_cal_disable_decide :
  cover property (@(posedge clk) disable iff (!rst_n) !enable && phase == DECIDE);

  c_cal_freeze :
  cover property (@(posedge clk) disable iff (!rst_n) decide_edge && guard_met && freeze);

  // --------------------------------------------------------------------------
  // Guard window
  // --------------------------------------------------------------------------
  // A count on a limit is inside the window, and the skips show each side
  c_cal_skip_low :
  cover property (@(posedge clk) disable iff (!rst_n) decide_edge && !guard_met && |below_low);

  c_cal_skip_high :
  cover property (@(posedge clk) disable iff (!rst_n) decide_edge && !guard_met && |above_high);

  c_cal_met_on_low :
  cover property (@(posedge clk) disable iff (!rst_n) decide_edge && guard_met && |on_low);

  c_cal_met_on_high :
  cover property (@(posedge clk) disable iff (!rst_n) decide_edge && guard_met && |on_high);

  // --------------------------------------------------------------------------
  // Updates
  // --------------------------------------------------------------------------
  c_cal_update_acq :
  cover property (@(posedge clk) disable iff (!rst_n) apply && !tracking);

  c_cal_update_track :
  cover property (@(posedge clk) disable iff (!rst_n) apply && tracking);

  c_cal_rail_low :
  cover property (@(posedge clk) disable iff (!rst_n) apply && |rail_low);

  c_cal_rail_high :
  cover property (@(posedge clk) disable iff (!rst_n) apply && |rail_high);

  c_cal_hold_limit_up :
  cover property (@(posedge clk) disable iff (!rst_n) apply && int'(mean) > int'(step));

  c_cal_hold_limit_down :
  cover property (@(posedge clk) disable iff (!rst_n) apply && int'(mean) < -int'(step));

  // --------------------------------------------------------------------------
  // Resets in every phase
  // --------------------------------------------------------------------------
  // Each point pairs the fall of a reset with the phase taken at the edge
  // before it, which the reset then clears. A datapath reset keeps sys_rst_n.
  c_cal_dp_reset_idle :
  cover property (@(posedge clk) $fell(rst_n) && sys_rst_n && $past(phase_next) == IDLE);

  c_cal_dp_reset_settle :
  cover property (@(posedge clk) $fell(rst_n) && sys_rst_n && $past(phase_next) == SETTLE);

  c_cal_dp_reset_gather :
  cover property (@(posedge clk) $fell(rst_n) && sys_rst_n && $past(phase_next) == GATHER);

  c_cal_dp_reset_decide :
  cover property (@(posedge clk) $fell(rst_n) && sys_rst_n && $past(phase_next) == DECIDE);

  c_cal_rst_n_idle :
  cover property (@(posedge clk) $fell(sys_rst_n) && $past(rst_n) && $past(phase_next) == IDLE);

  c_cal_rst_n_settle :
  cover property (@(posedge clk) $fell(sys_rst_n) && $past(rst_n) && $past(phase_next) == SETTLE);

  c_cal_rst_n_gather :
  cover property (@(posedge clk) $fell(sys_rst_n) && $past(rst_n) && $past(phase_next) == GATHER);

  c_cal_rst_n_decide :
  cover property (@(posedge clk) $fell(sys_rst_n) && $past(rst_n) && $past(phase_next) == DECIDE);

endmodule
