// ============================================================================
// mlse_compare_formal.sv
// Modulo compare of close values gives their order
// ============================================================================

module mlse_compare_formal
  import fr_pkg::*;
#(
    parameter int WIDE_W = 18
) (
    input logic signed [WIDE_W-1:0] in_first,
    input logic signed [WIDE_W-1:0] in_second
);

  typedef logic [METRIC_W-1:0] metric_t;

  logic signed [WIDE_W:0] apart;

  assign apart = in_first - in_second;

  always_comb begin
    m_close :
    assume (apart < (WIDE_W + 1)'(2 ** (METRIC_W - 1)) &&
                   apart > -(WIDE_W + 1)'(2 ** (METRIC_W - 1)));
  end

  always_comb begin
    a_compare :
    assert (metric_below(metric_t'(in_first), metric_t'(in_second)) == (in_first < in_second));
  end

  always_comb begin
    c_wrap : cover (in_first < in_second && metric_t'(in_first) > metric_t'(in_second));
  end

endmodule
