// ============================================================================
// fr_word_delay.sv
// Word delay in a RAM ring stepped by valid words
// ============================================================================

module fr_word_delay #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int FILL_W = $clog2(DEPTH + 1);
  localparam logic [ADDR_W-1:0] LAST_ROW = ADDR_W'(DEPTH - 1);

  // --------------------------------------------------------------------------
  // Fill count
  // --------------------------------------------------------------------------
  logic [FILL_W-1:0] fill;
  logic              full;

  assign full = (fill == FILL_W'(DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill <= '0;
    end else if (in_valid && !full) begin
      fill <= fill + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Row pointers
  // --------------------------------------------------------------------------
  // The ring has exactly DEPTH rows, so the row that a valid word overwrites
  // holds the word that leaves with it. The RAM takes a clock to read, so it
  // reads the row that the write pointer holds after this clock. That row is
  // never the one written in the same clock, and the RAM's behaviour on a
  // read-write collision does not matter.
  logic [ADDR_W-1:0] write_row;
  logic [ADDR_W-1:0] next_row;
  logic [ADDR_W-1:0] read_row;

  assign next_row = (write_row == LAST_ROW) ? '0 : write_row + 1'b1;
  assign read_row = in_valid ? next_row : write_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_row <= '0;
    end else if (in_valid) begin
      write_row <= next_row;
    end
  end

  // --------------------------------------------------------------------------
  // Ring
  // --------------------------------------------------------------------------
  // Read on every clock out of reset, bubbles included, because the register
  // file macro gives unknown data after a clock without a read. Both ports
  // stay idle in reset, so that no row is read before the pointer has taken
  // its reset value.
  logic [WIDTH-1:0] ring_data;

  fr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk          (clk),
      .read_enable  (rst_n),
      .read_address (read_row),
      .read_data    (ring_data),
      .write_enable (in_valid && rst_n),
      .write_address(write_row),
      .write_data   (in_data)
  );

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  assign out_valid = in_valid && full;
  assign out_data  = ring_data;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("fr_word_delay needs a depth of at least two");
  end

  a_fill_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, fill, write_row}));

  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= FILL_W'(DEPTH));

  // Fill of the edge before, for the check of one step
  logic [FILL_W-1:0] fill_before;

  always_ff @(posedge clk) begin
    fill_before <= fill;
  end

  a_fill_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !full |=> fill == fill_before + 1'b1);

  a_fill_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid || full |=> $stable(fill));

  a_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) write_row <= LAST_ROW);

  a_row_follows_fill :
  assert property (@(posedge clk) disable iff (!rst_n) !full |-> int'(write_row) == int'(fill));

  a_row_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |=> $stable(write_row));

  a_read_misses_write :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> read_row != write_row);

  // A queue of the words taken gives the word that must leave
  logic [WIDTH-1:0] taken  [$];
  logic [WIDTH-1:0] oldest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken.delete();
    end else if (in_valid) begin
      taken.push_back(in_data);
      if (taken.size() > DEPTH) begin
        void'(taken.pop_front());
      end
    end
  end

  always_comb begin
    oldest = (taken.size() != 0) ? taken[0] : '0;
  end

  a_queue_matches_fill :
  assert property (@(posedge clk) disable iff (!rst_n) taken.size() == int'(fill));

  a_out_after_depth :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (in_valid && taken.size() == DEPTH));

  a_out_is_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == oldest);
`endif

endmodule
