// ============================================================================
// tb_dfe.sv
// Unit testbench of the DFE and its resolver
// ============================================================================

module tb_dfe;

  localparam int BENCHES = 4;
  localparam int TIMEOUT_CLOCKS = 40000;

  logic               clk = 1'b0;
  logic [BENCHES-1:0] done;
  int                 errors     [BENCHES];

  always #10 clk = ~clk;

  // --------------------------------------------------------------------------
  // Benches
  // --------------------------------------------------------------------------
  tb_dfe_resolver #(
      .SYMBOLS(4),
      .SEED   (32'h0000_0004)
  ) u_resolver_4 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_dfe_resolver #(
      .SYMBOLS(16),
      .SEED   (32'h0000_0016)
  ) u_resolver_16 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_dfe_resolver #(
      .SYMBOLS(128),
      .SEED   (32'h0000_0128)
  ) u_resolver_128 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_dfe_datapath u_datapath (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  initial begin
    int total;
    wait (&done);
    total = 0;
    for (int bench = 0; bench < BENCHES; bench++) total += errors[bench];
    if (total == 0) begin
      $display("PASS tb_dfe: resolver at 4, 16 and 128 symbols, datapath at %0d symbols",
               fr_pkg::SYMBOLS);
      $finish;
    end else begin
      $display("FAIL tb_dfe: %0d errors", total);
      $fatal(1, "tb_dfe failed");
    end
  end

  initial begin
    repeat (TIMEOUT_CLOCKS) @(posedge clk);
    $display("FAIL tb_dfe: timeout, benches done %b", done);
    $fatal(1, "tb_dfe timed out");
  end

endmodule
