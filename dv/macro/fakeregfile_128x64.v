// ============================================================================
// fakeregfile_128x64.v
// Simulation model of the ASAP7 128 x 64 register file
// ============================================================================

module fakeregfile_128x64 (
    input  wire [ 6:0] raddr_in,
    input  wire        ren_in,
    input  wire        rclk,
    output reg  [63:0] rdata_out,
    input  wire [ 6:0] waddr_in,
    input  wire        wen_in,
    input  wire        wclk,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] memory[0:127];

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------
  // The Liberty file gives no output for a clock without ren_in, so the model
  // drives unknown data then. With rclk and wclk on one net, a read that meets
  // a write on its address returns the old word.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= {64{1'bx}};
    end
  end

  // --------------------------------------------------------------------------
  // Write port
  // --------------------------------------------------------------------------
  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
