// ============================================================================
// fr_ram_1r1w.sv
// One-read one-write RAM on macros or flops
// ============================================================================

module fr_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     read_enable,
    input  logic [$clog2(DEPTH)-1:0] read_address,
    output logic [        WIDTH-1:0] read_data,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data
);

  // Arrays above this size go to the 128 x 64 register file macro
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = 7;

  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_LIMIT_BITS;
  localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int MACRO_BITS = COLUMNS * MACRO_WIDTH;

  if (USE_MACRO) begin : g_macro

    // ------------------------------------------------------------------------
    // Macro array
    // ------------------------------------------------------------------------
    // A partly used last bank or column is padded. Its spare rows are never
    // addressed, and its spare bits are written as zero and not read.
    logic [MACRO_ADDR_W-1:0]                 macro_read_address;
    logic [MACRO_ADDR_W-1:0]                 macro_write_address;
    logic [  MACRO_BITS-1:0]                 macro_write_data;
    logic [       BANKS-1:0]                 bank_read;
    logic [       BANKS-1:0]                 bank_write;
    logic [       BANKS-1:0][MACRO_BITS-1:0] bank_data;
    logic [  MACRO_BITS-1:0]                 macro_read_data;

    assign macro_read_address  = MACRO_ADDR_W'(read_address);
    assign macro_write_address = MACRO_ADDR_W'(write_address);
    assign macro_write_data    = MACRO_BITS'(write_data);
    assign read_data           = macro_read_data[WIDTH-1:0];

    if (MACRO_BITS > WIDTH) begin : g_pad
      logic unused_pad_bits;
      assign unused_pad_bits = ^macro_read_data[MACRO_BITS-1:WIDTH];
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (bank_read[bank]),
            .raddr_in (macro_read_address),
            .rdata_out(bank_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (bank_write[bank]),
            .waddr_in (macro_write_address),
            .wdata_in (macro_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end

    // ------------------------------------------------------------------------
    // Bank select
    // ------------------------------------------------------------------------
    if (BANKS > 1) begin : g_banks
      localparam int BANK_W = $clog2(BANKS);

      logic [BANK_W-1:0] read_bank;
      logic [BANK_W-1:0] write_bank;
      logic [BANK_W-1:0] data_bank;

      assign read_bank  = BANK_W'(read_address >> MACRO_ADDR_W);
      assign write_bank = BANK_W'(write_address >> MACRO_ADDR_W);

      for (genvar bank = 0; bank < BANKS; bank++) begin : g_enable
        assign bank_read[bank]  = read_enable && read_bank == BANK_W'(bank);
        assign bank_write[bank] = write_enable && write_bank == BANK_W'(bank);
      end

      // The bank only steers the data, so it needs no reset
      always_ff @(posedge clk) begin
        if (read_enable) begin
          data_bank <= read_bank;
        end
      end

      assign macro_read_data = bank_data[data_bank];
    end else begin : g_one_bank
      assign bank_read[0] = read_enable;
      assign bank_write[0] = write_enable;
      assign macro_read_data = bank_data[0];
    end

  end else begin : g_flops

    // ------------------------------------------------------------------------
    // Flop array
    // ------------------------------------------------------------------------
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
    end

    // Read before write, as in the macro
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory[read_address];
      end
    end

  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("fr_ram_1r1w needs a depth of at least two");
  end

  a_read_address_known :
  assert property (@(posedge clk) read_enable |-> !$isunknown(read_address));

  a_write_known :
  assert property (@(posedge clk) write_enable |-> !$isunknown({write_address, write_data}));

  a_read_in_range :
  assert property (@(posedge clk) read_enable |-> 32'(read_address) < DEPTH);

  a_write_in_range :
  assert property (@(posedge clk) write_enable |-> 32'(write_address) < DEPTH);

  a_enables_known :
  assert property (@(posedge clk) !$isunknown({read_enable, write_enable}));
`endif

endmodule
