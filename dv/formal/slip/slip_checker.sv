// ============================================================================
// slip_checker.sv
// Checks that tagged samples leave the slip stage once
// ============================================================================

module slip_checker
  import fr_pkg::*;
#(
    localparam int INDEX_W = SAMPLE_W - 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic         [ALIGN_W-1:0] align,
    input  logic         [INDEX_W-1:0] first_index,
    input  logic                       in_valid,
    input  logic                       in_slip_forward,
    input  logic                       out_valid,
    input  sample_word_t               out_data,
    output logic         [INDEX_W-1:0] last_index,
    output logic         [ALIGN_W-1:0] zeros_left,
    output int                         held_count
);

  // --------------------------------------------------------------------------
  // Tag format
  // --------------------------------------------------------------------------
  // Bits [6:0] hold the symbol index mod 128. Bit 7 marks a sample taken after
  // a skipped symbol, so the index must step by two there and by one
  // elsewhere. The zero samples of the fill come first and are counted, not
  // tagged.
  typedef logic [INDEX_W-1:0] index_t;

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  logic                 released;
  int                   backlog;
  index_t               next_last_index;
  logic   [ALIGN_W-1:0] next_zeros_left;
  logic                 word_ok;

  always_comb begin
    index_t running;
    int     zeros;
    running = last_index;
    zeros   = int'(zeros_left);
    word_ok = 1'b1;
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      if (zeros > 0) begin
        word_ok = word_ok && out_data[slot] == '0;
        zeros   = zeros - 1;
      end else begin
        word_ok = word_ok && out_data[slot][INDEX_W-1:0] ==
            running + index_t'(1) + index_t'(out_data[slot][INDEX_W]);
        running = out_data[slot][INDEX_W-1:0];
      end
    end
    next_last_index = running;
    next_zeros_left = (ALIGN_W)'(zeros);
  end

  assign held_count = backlog - (out_valid ? SYMBOLS : 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released   <= 1'b0;
      backlog    <= 0;
      last_index <= '0;
      zeros_left <= '0;
    end else if (!released) begin
      released   <= 1'b1;
      backlog    <= int'(align);
      last_index <= first_index - index_t'(1);
      zeros_left <= align;
    end else begin
      backlog <= held_count + (in_valid ? SYMBOLS - int'(in_slip_forward) : 0);
      if (out_valid) begin
        last_index <= next_last_index;
        zeros_left <= next_zeros_left;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // Each check is one clocked expression, so the same text runs in the
  // simulator and in the proof.
  a_stream_in_order :
  assert property (@(posedge clk) !rst_n || !released || !out_valid || word_ok);

  a_nothing_invented :
  assert property (@(posedge clk) !rst_n || !released || held_count >= 0);

  a_nothing_kept :
  assert property (@(posedge clk) !rst_n || !released || held_count < SYMBOLS);

  a_no_word_before_release :
  assert property (@(posedge clk) !rst_n || released || !out_valid);

endmodule
