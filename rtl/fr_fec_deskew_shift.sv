// ============================================================================
// fr_fec_deskew_shift.sv
// Window shift by marker offset and lane reorder
// ============================================================================

module fr_fec_deskew_shift
  import fr_fec_pkg::*;
#(
    parameter  int WIDTH       = LANE_BITS,
    localparam int SHIFT_W     = $clog2(WIDTH),
    localparam int FINE_W      = SHIFT_W / 2,
    localparam int COARSE_W    = SHIFT_W - FINE_W,
    localparam int COARSE_BITS = WIDTH + (1 << FINE_W) - 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          load,
    input  logic                          kill,
    input  logic                          fetch,
    input  logic [LANES-1:0][  WIDTH-1:0] read_data,
    input  logic [LANES-1:0][SHIFT_W-1:0] offset,
    input  logic [LANES-1:0][ LANE_W-1:0] logical,
    output logic                          out_valid,
    output logic                          out_first,
    output logic [LANES-1:0][  WIDTH-1:0] out_data
);

  // --------------------------------------------------------------------------
  // Read control
  // --------------------------------------------------------------------------
  // The first read of an alignment only fills the held word, which is the
  // word at the tag's address. Every later read brings the word after it.
  logic prime;
  logic pending;
  logic read_valid;
  logic read_primes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prime       <= 1'b0;
      pending     <= 1'b0;
      read_valid  <= 1'b0;
      read_primes <= 1'b0;
    end else if (kill) begin
      prime       <= 1'b0;
      pending     <= 1'b0;
      read_valid  <= 1'b0;
      read_primes <= 1'b0;
    end else begin
      if (load) begin
        prime   <= 1'b1;
        pending <= 1'b1;
      end else begin
        if (fetch) prime <= 1'b0;
        if (read_valid && !read_primes) pending <= 1'b0;
      end
      read_valid  <= fetch;
      read_primes <= fetch && prime;
    end
  end

  // --------------------------------------------------------------------------
  // Coarse shift
  // --------------------------------------------------------------------------
  // Bits o to o + WIDTH - 1 of the held word followed by the word read. The
  // upper offset bits shift here, the lower ones in the next stage. The
  // coarse register loads at every edge, which keeps the read valid off its
  // enable, and only coarse_valid marks its content.
  logic                                           coarse_valid;
  logic                                           coarse_first;
  logic [LANES-1:0][      WIDTH-1:0]              held;
  logic [LANES-1:0][COARSE_BITS-1:0]              coarse;
  logic [LANES-1:0][     COARSE_W:0][2*WIDTH-1:0] coarse_level;

  for (genvar p = 0; p < LANES; p++) begin : g_coarse
    assign coarse_level[p][0] = {read_data[p], held[p]};

    for (genvar step = 0; step < COARSE_W; step++) begin : g_step
      localparam int BIT = SHIFT_W - 1 - step;

      assign coarse_level[p][step+1] = offset[p][BIT] ?
          coarse_level[p][step] >> (1 << BIT) : coarse_level[p][step];
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < LANES; p++) begin
      if (read_valid) begin
        held[p] <= read_data[p];
      end
      coarse[p] <= coarse_level[p][COARSE_W][COARSE_BITS-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_valid <= 1'b0;
      coarse_first <= 1'b0;
    end else if (kill) begin
      coarse_valid <= 1'b0;
      coarse_first <= 1'b0;
    end else begin
      coarse_valid <= read_valid && !read_primes;
      coarse_first <= read_valid && !read_primes && pending;
    end
  end

  // --------------------------------------------------------------------------
  // Fine shift and reorder
  // --------------------------------------------------------------------------
  logic [LANES-1:0][ FINE_W:0][COARSE_BITS-1:0] fine_level;
  logic [LANES-1:0][WIDTH-1:0]                  shifted;
  logic [LANES-1:0][WIDTH-1:0]                  ordered;

  for (genvar p = 0; p < LANES; p++) begin : g_fine
    assign fine_level[p][0] = coarse[p];

    for (genvar step = 0; step < FINE_W; step++) begin : g_step
      localparam int BIT = FINE_W - 1 - step;

      assign fine_level[p][step+1] = offset[p][BIT] ?
          fine_level[p][step] >> (1 << BIT) : fine_level[p][step];
    end

    assign shifted[p] = fine_level[p][FINE_W][WIDTH-1:0];
  end

  // The lane map is a permutation, so one physical lane drives each slot
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      ordered[l] = '0;
      for (int p = 0; p < LANES; p++) begin
        ordered[l] |= shifted[p] & {WIDTH{logical[p] == LANE_W'(l)}};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (coarse_valid) begin
      out_data <= ordered;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
    end else if (kill) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
    end else begin
      out_valid <= coarse_valid;
      out_first <= coarse_first;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_load_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n) !(load && kill));

  a_first_once :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_first |-> coarse_valid);

  // Held word loaded since the start of the alignment
  logic held_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (kill || load) begin
      held_valid <= 1'b0;
    end else if (read_valid) begin
      held_valid <= 1'b1;
    end
  end

  a_window_has_held :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid && !read_primes |-> held_valid);

  a_prime_first :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid && read_primes |-> !held_valid);
`endif

endmodule
