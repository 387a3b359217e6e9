// ============================================================================
// fr_fec_deskew_fifo.sv
// Deskew FIFO of one lane
// ============================================================================

module fr_fec_deskew_fifo #(
    parameter  int WIDTH  = 256,
    parameter  int DEPTH  = 128,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int FILL_W = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic [ WIDTH-1:0] in_data,
    input  logic              load,
    input  logic [ADDR_W-1:0] load_address,
    input  logic              active,
    input  logic              fetch,
    output logic              has_word,
    output logic              overflow_write,
    output logic [ WIDTH-1:0] read_data,
    output logic [ADDR_W-1:0] read_address,
    output logic [FILL_W-1:0] fill
);

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  logic             write_valid;
  logic [WIDTH-1:0] write_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      write_data <= in_data;
    end
  end

  // --------------------------------------------------------------------------
  // Write address
  // --------------------------------------------------------------------------
  // The address counts the lane's valid words from reset, as the marker
  // lock's tags do. The word accepted first after reset goes to address 0.
  logic [ADDR_W-1:0] write_address;
  logic [ADDR_W-1:0] write_next;

  assign write_next = write_address + ADDR_W'(write_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address <= '0;
    end else begin
      write_address <= write_next;
    end
  end

  // --------------------------------------------------------------------------
  // RAM
  // --------------------------------------------------------------------------
  fr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk          (clk),
      .read_enable  (fetch),
      .read_address (read_address),
      .read_data    (read_data),
      .write_enable (write_valid),
      .write_address(write_address),
      .write_data   (write_data)
  );

  // --------------------------------------------------------------------------
  // Read pointer and occupancy
  // --------------------------------------------------------------------------
  // At the start of an alignment the FIFO holds the words from the tag's
  // address up to the write pointer after this edge. That count is below
  // DEPTH, so its value modulo DEPTH is exact.
  logic [FILL_W-1:0] start_fill;

  assign start_fill = FILL_W'(ADDR_W'(write_next - load_address));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_address <= '0;
      fill         <= '0;
    end else if (load) begin
      read_address <= load_address;
      fill         <= start_fill;
    end else if (active) begin
      read_address <= read_address + ADDR_W'(fetch);
      fill         <= fill + FILL_W'(write_valid) - FILL_W'(fetch);
    end else begin
      fill <= '0;
    end
  end

  assign has_word       = fill != '0;
  assign overflow_write = write_valid && fill == FILL_W'(DEPTH);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_fetch_has_word :
  assert property (@(posedge clk) disable iff (!rst_n) fetch |-> has_word);

  a_fill_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fill) <= DEPTH);

  a_start_fill_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> start_fill != '0);

  a_full_write_ends :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> !overflow_write);
`endif

endmodule
