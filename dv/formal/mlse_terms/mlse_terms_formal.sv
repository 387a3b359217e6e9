// ============================================================================
// mlse_terms_formal.sv
// Branch terms of every a and y lie in their ranges
// ============================================================================

module mlse_terms_formal
  import fr_pkg::*;
(
    input logic signed [COEF_W-1:0] in_a,
    input sample_t                  in_sample
);

  localparam int U_W = 11;
  localparam int U_SQUARE_W = 2 * (U_W - 1);

  // Ranges that the add-compare-select proof takes for p and Q
  localparam int PRODUCT_LOW = -1016;
  localparam int PRODUCT_HIGH = 1024;
  localparam int SQUARE_HIGH = 3456;

  typedef logic signed [U_W-1:0] u_t;
  typedef logic [MLSE_STATES-1:0][MLSE_STATES-1:0][SQUARE_W-1:0] square_table_t;

  // --------------------------------------------------------------------------
  // Terms
  // --------------------------------------------------------------------------
  function automatic int level(input int state);
    level = 2 * state - 3;
  endfunction

  // p = (a * y) >>> 4
  function automatic int product(input logic signed [COEF_W-1:0] a, input sample_t y);
    logic signed [2*SAMPLE_W-1:0] full;
    full    = a * y;
    product = int'(full >>> 4);
  endfunction

  // u = 128 * l(x) + a * l(x') for the step from x' to x
  function automatic u_t u_of(input logic signed [COEF_W-1:0] a, input int from, input int to);
    u_of = u_t'(128 * level(to)) + u_t'(a) * u_t'(level(from));
  endfunction

  // Q = (3 * u * u) >> 9
  function automatic square_table_t square_table(input logic signed [COEF_W-1:0] a);
    for (int from = 0; from < MLSE_STATES; from ++) begin
      for (int to = 0; to < MLSE_STATES; to++) begin
        logic signed [  U_SQUARE_W:0] wide;
        logic        [U_SQUARE_W-1:0] square;
        logic        [U_SQUARE_W+1:0] triple;
        wide = u_of(a, from, to);
        square = wide * wide;
        triple = 3 * (U_SQUARE_W + 2)'(square);
        square_table[from][to] = SQUARE_W'(triple >> 9);
      end
    end
  endfunction

  square_table_t squares;
  logic          squares_in_range;

  assign squares = square_table(in_a);

  // Q(x', x) = Q(3 - x', 3 - x), because u changes sign. The unit keeps the
  // targets 2 and 3 and reads the targets 0 and 1 mirrored.
  always_comb begin
    squares_in_range = 1'b1;
    for (int from = 0; from < MLSE_STATES; from ++) begin
      for (int to = 0; to < MLSE_STATES; to++) begin
        if (squares[from][to] != squares[MLSE_STATES-1-from][MLSE_STATES-1-to] ||
            squares[from][to] > SQUARE_HIGH) begin
          squares_in_range = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  always_comb begin
    a_product :
    assert (product(in_a, in_sample) >= PRODUCT_LOW && product(in_a, in_sample) <= PRODUCT_HIGH);
  end

  always_comb begin
    a_squares : assert (squares_in_range);
  end

  // Both ends of the product range and the top of the squares are reached
  always_comb begin
    c_product_low : cover (product(in_a, in_sample) == PRODUCT_LOW);
  end

  always_comb begin
    c_product_high : cover (product(in_a, in_sample) == PRODUCT_HIGH);
  end

  always_comb begin
    c_square_high : cover (squares[0][MLSE_STATES-1] == SQUARE_HIGH);
  end

endmodule
