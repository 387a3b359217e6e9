// ============================================================================
// fr_tb.sv
// Top-level testbench against the reference model
// ============================================================================

`timescale 1ns / 1ps

module fr_tb;
  import fr_pkg::*;
  import fr_tb_pkg::*;

  // ==========================================================================
  // Clock and device
  // ==========================================================================
  localparam realtime CLOCK_PERIOD = 2.4ns;
  localparam realtime SAMPLE_DELAY = CLOCK_PERIOD / 4;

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
  // Cycle loop
  // ==========================================================================
  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_phase_t;

  localparam int DATA_CHUNKS = WORD_BITS / 32;

  fr_tb_cdr_spec  env;
  apb_phase_t     apb_phase;
  fr_tb_apb_item  apb_active;
  int             apb_idle_left;
  bit             apb_waited;
  bit             rst_at_edge;
  bit             expected_pready;

  // Every input changes at the falling edge. The outputs of edge t are
  // sampled at the falling edge after it, and the APB response that edge t
  // takes is sampled a quarter period before it.
  //
  // The AFE word captured at edge t + 1 is built after edge t from the code
  // the block drove after edge t - 1, which the model applies at once for an
  // AFE latency of 2 and holds back one word for each edge beyond. At a
  // latency of 1 the word takes the code driven after edge t itself, so that
  // code is handed over instead.
  function automatic void drive_afe(code_t code_before, code_t code_after, int twin_before,
                                    int twin_after, int capture_edge);
    bit newest;
    newest = env.afe_latency == 1;
    fr_afe_step(env.model, newest ? int'(code_after) : int'(code_before));
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < GROUP_SAMPLES; j++) begin
        adc_sample[g][j] = ADC_W'(fr_afe_sample(env.model, g, j));
      end
    end
    env.afe_word_built(capture_edge);
    if (env.twin != null) fr_afe_step(env.twin, newest ? twin_after : twin_before);
  endfunction

  // Idle cycles carry random address and data, which the block must ignore
  function automatic void drive_apb();
    if (apb_phase == APB_IDLE) begin
      apb_req.psel    = 1'b0;
      apb_req.penable = 1'b0;
      apb_req.pwrite  = env.rng.chance(50);
      apb_req.paddr   = APB_ADDR_W'(env.rng.next32());
      apb_req.pwdata  = env.rng.next32();
      apb_req.pstrb   = 4'(env.rng.next32());
      apb_req.pprot   = 3'(env.rng.next32());
    end else begin
      apb_req.psel    = 1'b1;
      apb_req.penable = apb_phase == APB_ACCESS;
      apb_req.pwrite  = apb_active.write;
      apb_req.paddr   = apb_active.addr;
      apb_req.pwdata  = apb_active.write ? apb_active.wdata : env.rng.next32();
      apb_req.pstrb   = apb_active.strb;
      apb_req.pprot   = apb_active.prot;
    end
  endfunction

  function automatic void next_apb_phase(bit landed);
    case (apb_phase)
      APB_SETUP: begin
        apb_phase  = APB_ACCESS;
        apb_waited = 1'b0;
      end
      APB_ACCESS: begin
        if (landed) begin
          apb_active = null;
          apb_phase  = APB_IDLE;
        end
      end
      default:   ;
    endcase
    if (apb_phase == APB_IDLE) begin
      if (apb_active == null && env.apb_queue.size() > 0) begin
        apb_active    = env.apb_queue.pop_front();
        apb_idle_left = apb_active.idle;
      end
      if (apb_active != null) begin
        if (apb_idle_left == 0) apb_phase = APB_SETUP;
        else apb_idle_left--;
      end
    end
  endfunction

  function automatic void land_transfer(fr_tb_apb_item item, logic pslverr, data_t prdata);
    int    rdata;
    int    error;
    string what;
    error = fr_rx_apb(env.model, int'(item.write), int'(item.addr), int'(item.wdata),
                      int'(item.strb), rdata);
    if (env.twin != null) begin
      int twin_rdata;
      void'(fr_rx_apb(
          env.twin, int'(item.write), int'(item.addr), int'(item.wdata), int'(item.strb), twin_rdata
      ));
      item.twin_rdata = twin_rdata;
    end
    env.note_landing(item, error != 0, env.edge_count);
    what = $sformatf("edge %0d, APB %s", env.edge_count, item.describe());
    if (pslverr !== 1'(error) || prdata !== data_t'(rdata)) begin
      env.fail($sformatf(
               "%s: expected pslverr %0d prdata 0x%08h, seen pslverr %b prdata 0x%08h",
               what,
               error,
               data_t'(rdata),
               pslverr,
               prdata
               ));
    end
    if (item.expect_error != UNCHECKED) begin
      env.require(pslverr === 1'(item.expect_error), $sformatf(
                  "%s: pslverr %b, the specification gives %0d", what, pslverr, item.expect_error));
    end
    if (item.expect_mask != '0) begin
      env.require((prdata & item.expect_mask) === (item.expect_data & item.expect_mask), $sformatf(
                  "%s: prdata 0x%08h, the specification gives 0x%08h under mask 0x%08h",
                  what,
                  prdata,
                  item.expect_data,
                  item.expect_mask
                  ));
    end
    if (env.trace) $display("%s: pslverr %b prdata 0x%08h", what, pslverr, prdata);
    item.rdata       = prdata;
    item.slverr      = pslverr;
    item.edge_landed = env.edge_count;
    item.done        = 1'b1;
    env.transfers++;
  endfunction

  function automatic void compare_outputs();
    int         expected_valid;
    int         expected_code;
    int         expected_ready;
    data_word_t expected_data;
    expected_valid = fr_rx_valid(env.model);
    expected_code  = fr_rx_code(env.model);
    expected_ready = fr_rx_pready(env.model);
    if (rx_valid !== 1'(expected_valid)) begin
      env.fail($sformatf(
               "edge %0d, word %0d: rx_valid expected %0d, seen %b",
               env.edge_count,
               env.words,
               expected_valid,
               rx_valid
               ));
    end
    if (expected_valid != 0) begin
      for (int c = 0; c < DATA_CHUNKS; c++) expected_data[32*c+:32] = fr_rx_data(env.model, c);
      if (rx_data !== expected_data) begin
        env.fail($sformatf(
                 "edge %0d, word %0d: rx_data %s",
                 env.edge_count,
                 env.words,
                 word_difference(
                     expected_data, rx_data
                 )
                 ));
      end
      env.words++;
      env.valid_edges.push_back(env.edge_count);
    end
    env.check_rx_word(env.edge_count, rx_valid);
    if (pi_code !== code_t'(expected_code)) begin
      env.fail($sformatf(
               "edge %0d: pi_code expected %0d, seen %0d", env.edge_count, expected_code, pi_code));
    end
    // In an access phase pready follows the bus, which still shows the
    // transfer just landed, so it is checked before each edge instead
    if (!(apb_req.psel && apb_req.penable) && apb_rsp.pready !== 1'(expected_ready)) begin
      env.fail(
          $sformatf(
          "edge %0d: pready expected %0d, seen %b", env.edge_count, expected_ready, apb_rsp.pready
          ));
    end
    if (!expected_pready && expected_ready != 0) env.ready_edge = env.edge_count + 1;
    expected_pready = 1'(expected_ready);
  endfunction

  // A served histogram read takes one wait state. The model decides it at
  // the edge that ends the first access clock, before that edge is taken.
  function automatic bit wait_state();
    bit waiting;
    if (apb_phase != APB_ACCESS || apb_waited) return 1'b0;
    waiting = fr_rx_apb_wait(env.model, int'(apb_active.write), int'(apb_active.addr)) != 0;
    if (env.twin != null) begin
      void'(fr_rx_apb_wait(env.twin, int'(apb_active.write), int'(apb_active.addr)));
    end
    return waiting;
  endfunction

  task automatic cycle_loop();
    logic  sampled_pready;
    logic  sampled_pslverr;
    data_t sampled_prdata;
    bit    landed;
    bit    waiting;
    code_t code_before;
    int    twin_code_before;

    // A real falling edge of rst_n, so the asynchronous reset acts before edge 1
    #(SAMPLE_DELAY / 2);
    rst_n            = 1'b0;
    rst_at_edge      = 1'b0;
    apb_phase        = APB_IDLE;
    apb_active       = null;
    apb_idle_left    = 0;
    apb_waited       = 1'b0;
    expected_pready  = 1'b0;
    code_before      = '0;
    twin_code_before = 0;
    drive_apb();
    drive_afe('0, '0, 0, 0, 1);
    #(SAMPLE_DELAY);
    sampled_pready  = apb_rsp.pready;
    sampled_pslverr = apb_rsp.pslverr;
    sampled_prdata  = apb_rsp.prdata;

    forever begin
      @(negedge clk);
      env.edge_count++;

      // Reference for the edge just taken
      landed = 1'b0;
      if (!rst_at_edge) begin
        fr_rx_reset(env.model);
        if (env.twin != null) fr_rx_reset(env.twin);
        env.note_rst_n(env.edge_count);
        apb_waited = 1'b0;
        if (sampled_pready !== 1'b0) begin
          env.fail($sformatf("edge %0d: pready high under rst_n", env.edge_count));
        end
      end else begin
        waiting = wait_state();
        if (sampled_pready !== (expected_pready && !waiting)) begin
          env.fail($sformatf(
                   "edge %0d: pready before the edge expected %0d, seen %b%s",
                   env.edge_count,
                   expected_pready && !waiting,
                   sampled_pready,
                   apb_active != null ? {" in ", apb_active.describe()} : ""
                   ));
        end
        if (waiting) begin
          apb_waited = 1'b1;
          apb_active.waits++;
          env.wait_states++;
        end
        landed = apb_phase == APB_ACCESS && !waiting && sampled_pready === 1'b1;
        if (landed) land_transfer(apb_active, sampled_pslverr, sampled_prdata);
        fr_rx_edge(env.model);
        if (env.twin != null) fr_rx_edge(env.twin);
      end
      compare_outputs();
      env.design_codes.push_back(int'(pi_code));
      if (env.twin != null) begin
        env.twin_codes.push_back(fr_rx_code(env.twin));
        env.peek_phases();
      end
      if (env.edge_count > env.watchdog_limit) begin
        env.fail($sformatf("watchdog: no end after %0d edges", env.watchdog_limit));
      end

      // Slip tracker, the word this edge captured, and the next AFE word
      env.track_pi_code(pi_code, env.edge_count, !rst_at_edge);
      env.cdr_spec_edge(adc_sample, pi_code, landed ? apb_active : null, !rst_at_edge);
      env.accept_word(env.edge_count);
      drive_afe(code_before, pi_code, twin_code_before,
                env.twin != null ? fr_rx_code(env.twin) : 0, env.edge_count + 1);
      code_before = pi_code;
      if (env.twin != null) twin_code_before = fr_rx_code(env.twin);

      // Inputs for the next edge
      rst_n       = env.rst_request;
      rst_at_edge = env.rst_request;
      next_apb_phase(landed);
      drive_apb();

      #(SAMPLE_DELAY);
      sampled_pready  = apb_rsp.pready;
      sampled_pslverr = apb_rsp.pslverr;
      sampled_prdata  = apb_rsp.prdata;
      env.code_now    = pi_code;
      env.pready_now  = apb_rsp.pready;
      ->env.cycle_done;
    end
  endtask

  // ==========================================================================
  // Start
  // ==========================================================================
  initial begin
    string       test_name;
    int unsigned seed;
    string       cases_dir;
    rst_n      = 1'b1;
    apb_req    = '0;
    adc_sample = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    env = new(test_name, seed, cases_dir);
    env.trace = $test$plusargs("trace");
    env.setup();
    fork
      cycle_loop();
    join_none
    env.run();
  end

endmodule
