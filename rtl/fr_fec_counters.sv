// ============================================================================
// fr_fec_counters.sv
// Bank of saturating counters with snapshot and clear
// ============================================================================

module fr_fec_counters #(
    parameter int COUNTERS = 4,
    parameter int WIDTH = 32,
    parameter int INCREMENT_W = 5
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [COUNTERS-1:0][INCREMENT_W-1:0] increment,
    input  logic                                 snapshot,
    input  logic                                 clear,
    output logic [COUNTERS-1:0][      WIDTH-1:0] count
);

  localparam int UPPER_W = WIDTH - INCREMENT_W;

  typedef logic [WIDTH-1:0] count_t;
  typedef logic [INCREMENT_W-1:0] increment_t;
  typedef logic [UPPER_W-1:0] upper_t;

  // --------------------------------------------------------------------------
  // Saturating add
  // --------------------------------------------------------------------------
  // Only the low bits take a real add. The upper bits are incremented by its
  // carry through a log-depth AND prefix to keep synthesis from building a
  // ripple chain, and the carry out of the top selects the saturated value.

  // Bit i of the result is the AND of bits i down to 0
  function automatic upper_t and_prefix(input upper_t bits);
    upper_t prefix;
    upper_t next;
    prefix = bits;
    for (int distance = 1; distance < UPPER_W; distance *= 2) begin
      next = prefix;
      for (int bit_index = distance; bit_index < UPPER_W; bit_index++) begin
        next[bit_index] = prefix[bit_index] & prefix[bit_index-distance];
      end
      prefix = next;
    end
    return prefix;
  endfunction

  function automatic count_t add_saturating(input count_t value, input increment_t step);
    logic   [INCREMENT_W:0] low_sum;
    upper_t                 upper;
    upper_t                 ones_below;
    upper_t                 carry_in;
    logic                   overflow;
    low_sum    = {1'b0, value[INCREMENT_W-1:0]} + {1'b0, step};
    upper      = value[WIDTH-1:INCREMENT_W];
    ones_below = and_prefix(upper);
    carry_in   = {ones_below[UPPER_W-2:0], 1'b1} & {UPPER_W{low_sum[INCREMENT_W]}};
    overflow   = low_sum[INCREMENT_W] & ones_below[UPPER_W-1];
    return overflow ? '1 : {upper ^ carry_in, low_sum[INCREMENT_W-1:0]};
  endfunction

  // --------------------------------------------------------------------------
  // Live counters
  // --------------------------------------------------------------------------
  // A clear restarts each counter from the increment of its own edge, so that
  // count is kept.
  count_t [COUNTERS-1:0] live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        live[counter] <= clear ? WIDTH'(increment[counter]) :
            add_saturating(live[counter], increment[counter]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Snapshot
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (snapshot) begin
      count <= live;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (UPPER_W >= 2)
    else $error("fr_fec_counters needs WIDTH at least two bits above INCREMENT_W");
  end

  count_t [COUNTERS-1:0] past_live;
  increment_t [COUNTERS-1:0] past_increment;
  logic past_clear;

  always_ff @(posedge clk) begin
    past_live      <= live;
    past_increment <= increment;
    past_clear     <= clear;
  end

  // Plain sum one bit wider than the counter, held at the top
  function automatic count_t counted(input count_t value, input increment_t step,
                                     input logic restart);
    logic [WIDTH:0] sum;
    sum = {1'b0, value} + (WIDTH + 1)'(step);
    if (restart) return WIDTH'(step);
    return sum[WIDTH] ? '1 : sum[WIDTH-1:0];
  endfunction

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_check
    a_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> live[counter] == counted(
        past_live[counter], past_increment[counter], past_clear
    ));
  end

  a_snapshot_copies :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot |=> count == past_live);

  a_snapshot_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !snapshot |=> $stable(count));

  a_counts_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(live));
`endif

endmodule
