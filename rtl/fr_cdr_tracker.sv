// ============================================================================
// fr_cdr_tracker.sv
// Slip tracker on the interpolator code
// ============================================================================

module fr_cdr_tracker
  import fr_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  dp_rst_n,
    input  code_t                 code,
    input  logic  [AFE_LAT_W-1:0] afe_latency,
    output logic                  slip_forward,
    output logic                  slip_backward
);

  localparam int UNWRAP_W = CODE_W + 2;
  localparam int WINDOW_LOW = -64;
  localparam int WINDOW_HIGH = 192;
  localparam int CODES_PER_UI = 2 ** CODE_W;
  localparam int DELAY_DEPTH = AFE_LAT_MAX - 1;
  localparam int TAP_W = $clog2(AFE_LAT_MAX);

  typedef logic signed [UNWRAP_W-1:0] unwrap_t;
  typedef logic signed [CODE_W-1:0] step_t;

  // --------------------------------------------------------------------------
  // Unwrapped phase
  // --------------------------------------------------------------------------
  // The tracker runs one edge behind the code register to keep it off the
  // loop update path. The step it sees in this cycle is the one taken at the
  // previous edge, and the event delay below is one edge shorter to make up
  // for it.
  code_t   last_code;
  unwrap_t unwrapped;
  step_t   step;
  unwrap_t stepped;
  logic    event_forward;
  logic    event_backward;
  unwrap_t unwrapped_next;

  assign step           = step_t'(code - last_code);
  assign stepped        = unwrapped + unwrap_t'(step);
  assign event_forward  = stepped >= unwrap_t'(WINDOW_HIGH);
  assign event_backward = stepped < unwrap_t'(WINDOW_LOW);

  always_comb begin
    unwrapped_next = stepped;
    if (event_forward) begin
      unwrapped_next = stepped - unwrap_t'(CODES_PER_UI);
    end else if (event_backward) begin
      unwrapped_next = stepped + unwrap_t'(CODES_PER_UI);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_code <= '0;
      unwrapped <= '0;
    end else begin
      last_code <= code;
      unwrapped <= unwrapped_next;
    end
  end

  // --------------------------------------------------------------------------
  // Event delay
  // --------------------------------------------------------------------------
  // Events in flight survive a datapath reset, because the AFE keeps its own
  // grid and a word accepted after a short reset may still need its slip.
  logic [DELAY_DEPTH-1:0][1:0] delayed;
  logic [AFE_LAT_MAX-1:0][1:0] tap;
  logic [      TAP_W-1:0]      tap_select;
  logic                        accepting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delayed <= '0;
    end else begin
      delayed <= {delayed[DELAY_DEPTH-2:0], {event_forward, event_backward}};
    end
  end

  always_comb begin
    tap[0] = {event_forward, event_backward};
    for (int index = 1; index < AFE_LAT_MAX; index++) begin
      tap[index] = delayed[index-1];
    end
  end

  assign tap_select = TAP_W'(afe_latency - 1'b1);

  // The ingress ignores events while the datapath is in reset and on the
  // first word after release, whose earlier neighbour was never accepted.
  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      accepting <= 1'b0;
    end else begin
      accepting <= 1'b1;
    end
  end

  assign slip_forward  = accepting && tap[tap_select][1];
  assign slip_backward = accepting && tap[tap_select][0];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_latency_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      afe_latency >= AFE_LAT_W'(1) && afe_latency <= AFE_LAT_W'(AFE_LAT_MAX));

  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      unwrapped >= unwrap_t'(WINDOW_LOW) && unwrapped < unwrap_t'(WINDOW_HIGH));

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(event_forward && event_backward));

  a_one_slip :
  assert property (@(posedge clk) disable iff (!rst_n) !(slip_forward && slip_backward));

  a_no_slip_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !dp_rst_n |=> !slip_forward && !slip_backward);
`endif

endmodule
