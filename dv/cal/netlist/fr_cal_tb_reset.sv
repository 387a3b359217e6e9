// ============================================================================
// fr_cal_tb_reset.sv
// Calibration engine outputs and registers after reset from unknown state
// ============================================================================

`timescale 1ns / 1ps

module fr_cal_tb_reset;
  import fr_pkg::fr_apb_req_t;
  import fr_pkg::fr_apb_rsp_t;
  import fr_pkg::adc_word_t;
  import fr_pkg::APB_ADDR_W;
  import fr_cal_pkg::*;
  import fr_cal_tb_pkg::*;

  localparam realtime CLOCK_PERIOD = 2.4ns;
  localparam int RESET_EDGES = 8;
  localparam int RELEASE_EDGES = 16;
  localparam int SNAPSHOT_EDGES = 4;

  // ==========================================================================
  // Clock and device
  // ==========================================================================
  logic        clk;
  logic        rst_n;
  adc_word_t   adc_sample;
  code_set_t   skew_code;
  fr_apb_req_t apb_req;
  fr_apb_rsp_t apb_rsp;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  fr_cal_top dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc_sample(adc_sample),
      .skew_code (skew_code),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  int errors;
  int reads;
  int edges;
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

  // The outputs are checked at every falling edge after time 0, before the
  // inputs of that edge change. The clock's first step at time 0 also counts
  // as a falling edge and is passed over. Under rst_n pready must be low and
  // every code 0.
  always @(negedge clk) begin
    if (watching) begin
      edges++;
      if ($isunknown(skew_code)) fail($sformatf("skew_code %h at %0t", skew_code, $time));
      if ($isunknown(apb_rsp.pready)) fail($sformatf("pready %b at %0t", apb_rsp.pready, $time));
      if ($isunknown(apb_rsp.pslverr)) begin
        fail($sformatf("pslverr %b at %0t", apb_rsp.pslverr, $time));
      end
      if (!rst_n && apb_rsp.pready !== 1'b0) begin
        fail($sformatf("pready %b under rst_n at %0t", apb_rsp.pready, $time));
      end
      if (!rst_n && skew_code !== '0) begin
        fail($sformatf("skew_code %h under rst_n at %0t", skew_code, $time));
      end
    end
  end

  // The ADC carries random known samples from the start
  always @(negedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < GROUP_SAMPLES; j++) adc_sample[g][j] = ADC_W'(next_random());
    end
  end

  // ==========================================================================
  // APB
  // ==========================================================================
  // Idle clocks carry random address and data, which the block must ignore
  task automatic apb_idle();
    apb_req        = '0;
    apb_req.paddr  = APB_ADDR_W'(next_random());
    apb_req.pwdata = next_random();
  endtask

  // A transfer lands in its access phase with no wait state. Its data and
  // error bit are checked for unknown bits.
  task automatic apb_transfer(addr_t addr, bit write, data_t wdata, string name, output data_t data,
                              output logic error);
    @(negedge clk);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = addr;
    apb_req.pwdata  = wdata;
    apb_req.pstrb   = write ? 4'hf : 4'h0;
    apb_req.pprot   = '0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #(CLOCK_PERIOD / 4);
    if (apb_rsp.pready !== 1'b1)
      fail($sformatf("%s: pready %b in the access phase", name, apb_rsp.pready));
    data  = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    if ($isunknown(data)) fail($sformatf("%s: prdata %b", name, data));
    if ($isunknown(error)) fail($sformatf("%s: pslverr %b", name, error));
    if (error !== 1'b0) fail($sformatf("%s: pslverr %b", name, error));
    if (!write) reads++;
    @(negedge clk);
    apb_idle();
  endtask

  // Reset values of the register map. PARAM holds the build, with a decide
  // latency of 8.
  function automatic data_t reset_value(addr_t addr);
    case (addr)
      FR_CAL_ORDER:  return 32'h7654_3210;
      FR_CAL_SETTLE: return 32'h0000_0010;
      FR_CAL_ACQ:    return 32'h0040_040a;
      FR_CAL_TRACK:  return 32'h0000_010e;
      FR_CAL_GUARD:  return 32'h0000_f090;
      FR_CAL_PARAM:  return {8'h00, 8'd8, 8'(GROUPS), 8'(SYMBOLS)};
      default:       return '0;
    endcase
  endfunction

  // Every register of the map, read and compared with its reset value. The
  // thresholds step on every word once the datapath leaves reset, so only
  // their unused bits are compared.
  task automatic read_map(string pass_name);
    addr_t map[$];
    data_t data;
    data_t mask;
    logic error;
    mapped_addresses(map);
    foreach (map[i]) begin
      string name;
      name = $sformatf("%s 0x%03h", pass_name, map[i]);
      apb_transfer(map[i], 1'b0, '0, name, data, error);
      mask = '1;
      if (map[i] >= FR_CAL_THRESH && map[i] < FR_CAL_THRESH + addr_t'(4 * GROUPS)) begin
        mask = ~data_t'((1 << THRESH_W) - 1);
      end
      if ((data & mask) !== (reset_value(map[i]) & mask)) begin
        fail($sformatf("%s reads 0x%08h, expected 0x%08h", name, data, reset_value(map[i])));
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    data_t data;
    logic  error;
    state    = 32'h1357_9bdf;
    errors   = 0;
    reads    = 0;
    edges    = 0;
    watching = 1'b0;
    rst_n    = 1'b1;
    apb_idle();

    // rst_n falls after time 0, so that the synchronizer clears on an edge.
    // It falls in a thread of its own, and the edges below count from time 0.
    fork
      #(CLOCK_PERIOD / 4) rst_n = 1'b0;
    join_none

    @(negedge clk);
    watching = 1'b1;
    repeat (RESET_EDGES) @(negedge clk);
    rst_n = 1'b1;
    repeat (RELEASE_EDGES) @(negedge clk);

    // The map as reset leaves it, then again after a snapshot has copied the
    // live counters and the last block's counts into the readable registers
    read_map("reset");
    apb_transfer(FR_CAL_CNT_CTRL, 1'b1, CNT_CTRL_SNAPSHOT, "CNT_CTRL snapshot", data, error);
    repeat (SNAPSHOT_EDGES) @(negedge clk);
    read_map("snapshot");

    $display("tb_reset: %0d reads, %0d edges watched, %0d errors", reads, edges, errors);
    if (errors == 0) $display("TEST PASSED tb_reset 1");
    else $error("TEST FAILED tb_reset 1: %0d errors", errors);
    $finish;
  end

endmodule
