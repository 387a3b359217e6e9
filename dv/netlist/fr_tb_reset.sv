// ============================================================================
// fr_tb_reset.sv
// Known outputs and registers after reset from unknown state
// ============================================================================

`timescale 1ns / 1ps

module fr_tb_reset;
  import fr_pkg::*;
  import fr_tb_pkg::*;

  localparam realtime CLOCK_PERIOD = 2.4ns;
  localparam int RESET_EDGES = 8;
  localparam int RELEASE_EDGES = 16;
  localparam int WAIT_LIMIT = 8;
  localparam int BUSY_LIMIT = 64;

  // ==========================================================================
  // Clock and device
  // ==========================================================================
  logic        clk;
  logic        rst_n;
  adc_word_t   adc_sample;
  code_t       pi_code;
  logic        rx_valid;
  data_word_t  rx_data;
  fr_apb_req_t apb_req;
  fr_apb_rsp_t apb_rsp;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  fr_top dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc_sample(adc_sample),
      .pi_code   (pi_code),
      .rx_valid  (rx_valid),
      .rx_data   (rx_data),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  int errors;
  int reads;
  bit watching;
  bit [31:0] state;

  function automatic bit [31:0] next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("tb_reset: %s", what);
  endfunction

  // Control outputs are checked at every falling edge from the second edge of
  // reset on, before the inputs of that edge change.
  always @(negedge clk) begin
    if (watching) begin
      if ($isunknown(rx_valid)) fail($sformatf("rx_valid %b at %0t", rx_valid, $time));
      if ($isunknown(pi_code)) fail($sformatf("pi_code %b at %0t", pi_code, $time));
      if ($isunknown(apb_rsp.pready)) fail($sformatf("pready %b at %0t", apb_rsp.pready, $time));
      if ($isunknown(apb_rsp.pslverr)) begin
        fail($sformatf("pslverr %b at %0t", apb_rsp.pslverr, $time));
      end
    end
  end

  // The AFE word takes new known samples at every falling edge
  always @(negedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < GROUP_SAMPLES; j++) adc_sample[g][j] = ADC_W'(next_random());
    end
  end

  // ==========================================================================
  // APB
  // ==========================================================================
  task automatic apb_idle();
    apb_req        = '0;
    apb_req.paddr  = APB_ADDR_W'(next_random());
    apb_req.pwdata = next_random();
  endtask

  // A read that lands returns its data and error bit, each checked for unknown
  // bits
  task automatic apb_read(addr_t addr, string name, output data_t data, output logic error);
    int waits;
    @(negedge clk);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = 1'b0;
    apb_req.paddr   = addr;
    apb_req.pstrb   = '0;
    apb_req.pprot   = '0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    waits = 0;
    forever begin
      #(CLOCK_PERIOD / 4);
      if (apb_rsp.pready === 1'b1) break;
      if (apb_rsp.pready !== 1'b0 || waits == WAIT_LIMIT) begin
        fail($sformatf("%s: pready %b after %0d wait states", name, apb_rsp.pready, waits));
        break;
      end
      waits++;
      @(negedge clk);
    end
    data  = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    if ($isunknown(data)) fail($sformatf("%s: prdata %b", name, data));
    if ($isunknown(error)) fail($sformatf("%s: pslverr %b", name, error));
    reads++;
    @(negedge clk);
    apb_idle();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  reg_row_t rows[$];

  initial begin
    data_t data;
    logic  error;
    int    busy_reads;
    state    = 32'h1234_5679;
    errors   = 0;
    reads    = 0;
    watching = 1'b0;
    rst_n    = 1'b1;
    apb_idle();

    // rst_n falls after time 0, so that the synchronizer clears on an edge.
    // It falls in a thread of its own, and the edges below count from time 0.
    fork
      #(CLOCK_PERIOD / 4) rst_n = 1'b0;
    join_none

    repeat (2) @(negedge clk);
    watching = 1'b1;
    repeat (RESET_EDGES) @(negedge clk);
    rst_n = 1'b1;
    repeat (RELEASE_EDGES) @(negedge clk);

    // Every register of the map
    register_table(rows);
    foreach (rows[i]) begin
      apb_read(rows[i].addr, rows[i].name, data, error);
      if (error !== 1'b0) fail($sformatf("%s: pslverr %b on a read", rows[i].name, error));
      if (rows[i].addr == FR_ID && data !== FR_ID_VALUE) begin
        fail($sformatf("ID reads 0x%08h", data));
      end
    end

    // The clear that reset leaves pending ends before the bins can be read
    busy_reads = 0;
    do begin
      apb_read(FR_HIST_STATUS, "HIST_STATUS", data, error);
      busy_reads++;
    end while ((data & HIST_STATUS_BUSY) != 0 && busy_reads < BUSY_LIMIT);
    if ((data & HIST_STATUS_BUSY) != 0) fail("HIST_STATUS.BUSY still set");

    // Every histogram bin, which the clear after reset leaves at zero
    for (int bin = 0; bin < HIST_BIN_COUNT; bin++) begin
      apb_read(hist_addr(bin), $sformatf("HIST[%0d]", bin), data, error);
      if (error !== 1'b0) fail($sformatf("HIST[%0d]: pslverr %b", bin, error));
      if (data !== '0) fail($sformatf("HIST[%0d] reads 0x%08h", bin, data));
    end

    $display("tb_reset: %0d reads, %0d errors", reads, errors);
    if (errors == 0) $display("TEST PASSED tb_reset 1");
    else $error("TEST FAILED tb_reset 1: %0d errors", errors);
    $finish;
  end

endmodule
