// ============================================================================
// fr_fec_tb_reset.sv
// FEC decoder outputs and registers after reset from unknown state
// ============================================================================

`timescale 1ns / 1ps

module fr_fec_tb_reset;
  import fr_pkg::fr_apb_req_t;
  import fr_pkg::fr_apb_rsp_t;
  import fr_pkg::APB_ADDR_W;
  import fr_fec_pkg::*;
  import fr_fec_tb_pkg::*;

  localparam realtime CLOCK_PERIOD = 2.4ns;
  localparam int RESET_EDGES = 8;
  localparam int RELEASE_EDGES = 16;
  localparam int SNAPSHOT_EDGES = 4;

  // ==========================================================================
  // Clock and device
  // ==========================================================================
  logic                      clk;
  logic                      rst_n;
  logic          [LANES-1:0] lane_valid;
  lane_words_t               lane_data;
  logic                      fec_valid;
  decoder_data_t             fec_data;
  logic                      fec_start;
  logic                      fec_marker;
  logic          [      1:0] fec_uncorrectable;
  fr_apb_req_t               apb_req;
  fr_apb_rsp_t               apb_rsp;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  fr_fec_top dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_valid       (lane_valid),
      .lane_data        (lane_data),
      .fec_valid        (fec_valid),
      .fec_data         (fec_data),
      .fec_start        (fec_start),
      .fec_marker       (fec_marker),
      .fec_uncorrectable(fec_uncorrectable),
      .apb_req          (apb_req),
      .apb_rsp          (apb_rsp)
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

  // Control outputs are checked at every falling edge from the second edge of
  // reset on, before the inputs of that edge change. pready must stay low
  // while rst_n is low.
  always @(negedge clk) begin
    if (watching) begin
      edges++;
      if ($isunknown(fec_valid)) fail($sformatf("fec_valid %b at %0t", fec_valid, $time));
      if ($isunknown(fec_start)) fail($sformatf("fec_start %b at %0t", fec_start, $time));
      if ($isunknown(fec_marker)) fail($sformatf("fec_marker %b at %0t", fec_marker, $time));
      if ($isunknown(fec_uncorrectable)) begin
        fail($sformatf("fec_uncorrectable %b at %0t", fec_uncorrectable, $time));
      end
      if ($isunknown(apb_rsp.pready)) fail($sformatf("pready %b at %0t", apb_rsp.pready, $time));
      if ($isunknown(apb_rsp.pslverr)) begin
        fail($sformatf("pslverr %b at %0t", apb_rsp.pslverr, $time));
      end
      if (!rst_n && apb_rsp.pready !== 1'b0) begin
        fail($sformatf("pready %b under rst_n at %0t", apb_rsp.pready, $time));
      end
    end
  end

  // The lanes carry random known words, valid on most clocks, which hold no
  // marker, so every lane stays in search
  always @(negedge clk) begin
    for (int p = 0; p < LANES; p++) begin
      lane_valid[p] = next_random() % 8 != 0;
      for (int c = 0; c < LANE_CHUNKS; c++) lane_data[p][32*c+:32] = next_random();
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
  task automatic apb_transfer(addr_t addr, bit write, data_t wdata, string name,
                              output data_t data, output logic error);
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
    if (apb_rsp.pready !== 1'b1) fail($sformatf("%s: pready %b in the access phase", name,
                                                apb_rsp.pready));
    data  = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    if ($isunknown(data)) fail($sformatf("%s: prdata %b", name, data));
    if ($isunknown(error)) fail($sformatf("%s: pslverr %b", name, error));
    if (error !== 1'b0) fail($sformatf("%s: pslverr %b", name, error));
    if (!write) reads++;
    @(negedge clk);
    apb_idle();
  endtask

  // Reset values of the read-write registers, and 0 for the rest while every
  // lane is in search and nothing has been counted
  function automatic data_t reset_value(addr_t addr);
    case (addr)
      CTRL:      return 32'h0000_000c;
      AM_PERIOD: return 32'h0000_0400;
      MARKER:    return 32'h0003_0203;
      ALIGN:     return 32'h0000_0008;
      default:   return '0;
    endcase
  endfunction

  // Every register of the map, read and compared with its reset value. The
  // lock state and lane number of LANE_STATUS are compared, and its skew is
  // only checked for unknown bits.
  task automatic read_map(string pass_name);
    addr_t map[$];
    data_t data;
    data_t mask;
    logic  error;
    mapped_addresses(map);
    foreach (map[i]) begin
      string name;
      name = $sformatf("%s 0x%03h", pass_name, map[i]);
      apb_transfer(map[i], 1'b0, '0, name, data, error);
      mask = '1;
      if (map[i] >= LANE_STATUS && map[i] < LANE_STATUS + addr_t'(4 * LANES)) begin
        mask = 32'h0000_ffff;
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
    state    = 32'h2468_ace1;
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

    repeat (2) @(negedge clk);
    watching = 1'b1;
    repeat (RESET_EDGES) @(negedge clk);
    rst_n = 1'b1;
    repeat (RELEASE_EDGES) @(negedge clk);

    // The map as reset leaves it, then again after a snapshot has copied the
    // live counters into the readable registers
    read_map("reset");
    apb_transfer(CNT_CTRL, 1'b1, CNT_CTRL_SNAPSHOT, "CNT_CTRL snapshot", data, error);
    repeat (SNAPSHOT_EDGES) @(negedge clk);
    read_map("snapshot");

    $display("tb_reset: %0d reads, %0d edges watched, %0d errors", reads, edges, errors);
    if (errors == 0) $display("TEST PASSED tb_reset 1");
    else $error("TEST FAILED tb_reset 1: %0d errors", errors);
    $finish;
  end

endmodule
