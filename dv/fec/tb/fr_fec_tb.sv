// ============================================================================
// fr_fec_tb.sv
// FEC decoder top-level testbench against the reference model
// ============================================================================

`timescale 1ns / 1ps

module fr_fec_tb;
  import fr_pkg::fr_apb_req_t;
  import fr_pkg::fr_apb_rsp_t;
  import fr_pkg::APB_ADDR_W;
  import fr_fec_pkg::*;
  import fr_fec_tb_pkg::*;

  // ==========================================================================
  // Clock and device
  // ==========================================================================
  localparam realtime CLOCK_PERIOD = 2.4ns;
  localparam realtime SAMPLE_DELAY = CLOCK_PERIOD / 4;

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
  // Cycle loop
  // ==========================================================================
  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_phase_t;

  fr_fec_tb_tests    env;
  apb_phase_t        apb_phase;
  fr_fec_tb_apb_item apb_active;
  int                apb_idle_left;
  bit                rst_at_edge;
  bit                reset_seen;

  // Idle cycles carry random address and data, which the block must ignore
  function automatic void drive_apb();
    fr_apb_req_t request;
    data_t       data;
    data = env.rng.next32();
    if (apb_phase != APB_IDLE && apb_active.write) data = apb_active.wdata;
    if (apb_phase == APB_IDLE) begin
      request = '{
          paddr: APB_ADDR_W'(env.rng.range(0, (1 << APB_ADDR_W) - 1)),
          psel: 1'b0,
          penable: 1'b0,
          pwrite: env.rng.chance(50),
          pwdata: data,
          pstrb: 4'(env.rng.range(0, 15)),
          pprot: 3'(env.rng.range(0, 7))
      };
    end else begin
      request = '{
          paddr: apb_active.addr,
          psel: 1'b1,
          penable: apb_phase == APB_ACCESS,
          pwrite: apb_active.write,
          pwdata: data,
          pstrb: apb_active.strb,
          pprot: apb_active.prot
      };
    end
    apb_req = request;
  endfunction

  // A transfer with a landing edge starts its setup phase one edge before
  // it, and the others after a few idle clocks
  function automatic void next_apb_phase(bit landed, int next_edge);
    case (apb_phase)
      APB_SETUP: apb_phase = APB_ACCESS;
      APB_ACCESS: begin
        if (landed) begin
          apb_active = null;
          apb_phase  = APB_IDLE;
        end
      end
      default:   ;
    endcase
    if (apb_phase != APB_IDLE) return;
    if (apb_active == null && env.apb_queue.size() > 0) begin
      apb_active    = env.apb_queue.pop_front();
      apb_idle_left = apb_active.land_edge > 0 ? 0 : env.rng.range(0, 2);
    end
    if (apb_active == null) return;
    if (apb_active.land_edge > 0) begin
      if (next_edge + 1 > apb_active.land_edge) begin
        env.fail($sformatf("%s cannot land at edge %0d", apb_active.describe(), apb_active.land_edge
                 ));
        apb_active.land_edge = 0;
      end else if (next_edge + 1 == apb_active.land_edge) begin
        apb_phase = APB_SETUP;
      end
      return;
    end
    if (apb_idle_left == 0) apb_phase = APB_SETUP;
    else apb_idle_left--;
  endfunction

  task automatic cycle_loop();
    logic  sampled_pready;
    logic  sampled_pslverr;
    data_t sampled_prdata;
    bit    expected_pready;
    bit    landed;

    #(SAMPLE_DELAY / 2);
    rst_n           = 1'b0;
    rst_at_edge     = 1'b0;
    apb_phase       = APB_IDLE;
    apb_active      = null;
    apb_idle_left   = 0;
    expected_pready = 1'b0;
    reset_seen      = 1'b0;
    lane_valid      = '0;
    lane_data       = '0;
    drive_apb();
    #(SAMPLE_DELAY);
    sampled_pready = apb_rsp.pready;

    forever begin
      @(negedge clk);
      env.edge_count++;

      // Reference for the edge just taken
      landed = 1'b0;
      if (!rst_at_edge) begin
        fec_model_edge(env.model, 0);
        if (!reset_seen) env.board.reset_at(env.edge_count, 1);
        reset_seen = 1'b1;
        if (sampled_pready !== 1'b0) env.fail("pready high under rst_n");
      end else begin
        reset_seen = 1'b0;
        if (sampled_pready !== expected_pready) begin
          env.fail($sformatf(
                   "pready before the edge expected %0d, seen %b", expected_pready, sampled_pready
                   ));
        end
        landed = apb_phase == APB_ACCESS && sampled_pready === 1'b1;
        if (landed) env.landed(apb_active, env.edge_count, sampled_prdata, sampled_pslverr);
        fec_model_edge(env.model, 1);
      end

      // Outputs presented at the next edge
      env.board.observe(env.edge_count + 1, fec_valid, fec_start, fec_marker, fec_uncorrectable,
                        fec_data);
      env.board.check_overdue(env.edge_count + 1);
      env.collect();
      if (env.edge_count > env.watchdog_limit) begin
        env.fail($sformatf("watchdog: no end after %0d edges", env.watchdog_limit));
        env.watchdog_limit = 1 << 30;
      end

      // Inputs for the next edge
      rst_n       = env.rst_request;
      rst_at_edge = env.rst_request;
      for (int p = 0; p < LANES; p++) begin
        lane_valid[p] = 1'(fec_model_lane_valid(env.model, p));
        for (int c = 0; c < LANE_CHUNKS; c++)
        lane_data[p][32*c+:32] = fec_model_lane_data(env.model, p, c);
      end
      next_apb_phase(landed, env.edge_count + 1);
      drive_apb();
      expected_pready = fec_model_pready(env.model) != 0 && rst_n;

      #(SAMPLE_DELAY);
      sampled_pready  = apb_rsp.pready;
      sampled_pslverr = apb_rsp.pslverr;
      sampled_prdata  = apb_rsp.prdata;
      ->env.cycle_done;
    end
  endtask

  // ==========================================================================
  // Start
  // ==========================================================================
  initial begin
    string       test_name;
    int unsigned seed;
    longint      start_time;
    // rst_n starts high and falls after time 0, so that the asynchronous
    // reset sees a falling edge before the first clock
    rst_n   = 1'b1;
    apb_req = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fec_smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    env             = new(test_name, seed);
    env.trace       = $test$plusargs("trace");
    env.board.trace = env.trace;
    fork
      cycle_loop();
    join_none
    env.run();
    $finish;
  end

endmodule
