// ============================================================================
// fr_cal_tb.sv
// Calibration engine top-level testbench against the reference model
// ============================================================================

`timescale 1ns / 1ps

module fr_cal_tb;
  import fr_pkg::fr_apb_req_t;
  import fr_pkg::fr_apb_rsp_t;
  import fr_pkg::adc_word_t;
  import fr_pkg::APB_ADDR_W;
  import fr_cal_pkg::*;
  import fr_cal_tb_pkg::*;

  // ==========================================================================
  // Clock and device
  // ==========================================================================
  localparam realtime CLOCK_PERIOD = 2.4ns;
  localparam realtime SAMPLE_DELAY = CLOCK_PERIOD / 4;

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
  // APB driver
  // ==========================================================================
  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_phase_t;

  fr_cal_tb_tests    env;
  apb_phase_t        apb_phase;
  fr_cal_tb_apb_item apb_active;
  int                apb_idle_left;

  // Idle cycles carry random address and data, which the block must ignore
  function automatic void drive_apb();
    fr_apb_req_t request;
    data_t       data;
    data = env.rng.next32();
    if (apb_phase == APB_IDLE) begin
      request = '{
          paddr: APB_ADDR_W'(env.rng.range(0, (1 << APB_ADDR_W) - 1)),
          psel: 1'b0,
          penable: env.rng.chance(50),
          pwrite: env.rng.chance(50),
          pwdata: data,
          pstrb: 4'(env.rng.range(0, 15)),
          pprot: 3'(env.rng.range(0, 7))
      };
    end else begin
      if (apb_active.write) data = apb_active.wdata;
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
      apb_idle_left = apb_active.land_edge > 0 ? 0 : env.rng.range(0, env.apb_idle_max);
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

  // ==========================================================================
  // AFE word
  // ==========================================================================
  function automatic void drive_word();
    env.next_word();
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < GROUP_SAMPLES; j++) adc_sample[g][j] = ADC_W'(env.word[g][j]);
    end
  endfunction

  function automatic void read_codes(output int codes[GROUPS]);
    for (int g = 0; g < GROUPS; g++) codes[g] = int'(skew_code[g]);
  endfunction

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  task automatic cycle_loop();
    logic  sampled_pready;
    logic  sampled_pslverr;
    data_t sampled_prdata;
    int    expected_pready;
    int    expected_prdata;
    int    expected_pslverr;
    bit    rst_at_edge;
    bit    landed;
    bit    access;
    int    codes[GROUPS];

    #(SAMPLE_DELAY / 2);
    rst_n         = 1'b0;
    rst_at_edge   = 1'b0;
    apb_phase     = APB_IDLE;
    apb_active    = null;
    apb_idle_left = 0;
    fr_cal_reset(env.model);
    drive_word();
    drive_apb();
    #(SAMPLE_DELAY);
    sampled_pready  = apb_rsp.pready;
    sampled_pslverr = apb_rsp.pslverr;
    sampled_prdata  = apb_rsp.prdata;
    read_codes(env.afe_codes);

    forever begin
      @(negedge clk);
      env.edge_count++;

      // Reference for the edge just taken
      access = apb_phase == APB_ACCESS;
      landed = access && sampled_pready === 1'b1;
      fr_cal_edge(env.model, int'(rst_at_edge), int'(apb_req.psel), int'(apb_req.penable),
                  int'(apb_req.pwrite), int'(apb_req.paddr), int'(apb_req.pwdata),
                  int'(apb_req.pstrb));
      read_codes(codes);
      env.edge_taken(codes, landed ? apb_active : null, sampled_prdata, sampled_pslverr);
      if (env.edge_count > env.watchdog_limit) begin
        env.fail($sformatf("watchdog: no end after %0d edges", env.watchdog_limit));
        env.watchdog_limit = 1 << 30;
        env.finish_now();
      end

      // Inputs for the next edge. rst_n falls at once and the model with it.
      if (!env.rst_request && rst_n) begin
        rst_n = 1'b0;
        fr_cal_reset(env.model);
        env.rst_asserted();
      end else if (env.rst_request && !rst_n) begin
        rst_n = 1'b1;
        env.rst_released();
      end
      rst_at_edge = rst_n;
      drive_word();
      next_apb_phase(landed, env.edge_count + 1);
      drive_apb();
      expected_pready = fr_cal_respond(
          env.model,
          int'(apb_req.psel),
          int'(apb_req.penable),
          int'(apb_req.pwrite),
          int'(apb_req.paddr),
          int'(apb_req.pwdata),
          int'(apb_req.pstrb),
          expected_prdata,
          expected_pslverr
      );

      #(SAMPLE_DELAY);
      sampled_pready  = apb_rsp.pready;
      sampled_pslverr = apb_rsp.pslverr;
      sampled_prdata  = apb_rsp.prdata;
      if (apb_req.psel && apb_req.penable) begin
        env.check_response(apb_active, sampled_pready, sampled_prdata, sampled_pslverr,
                           expected_pready != 0, data_t'(expected_prdata), expected_pslverr != 0);
      end
      read_codes(codes);
      if (!rst_n) env.check_codes(codes, "under rst_n");
      env.afe_codes = codes;
      ->env.cycle_done;
    end
  endtask

  // ==========================================================================
  // Start
  // ==========================================================================
  initial begin
    string       test_name;
    int unsigned seed;
    // rst_n starts high and falls after time 0, so that the asynchronous
    // reset sees a falling edge before the first clock
    rst_n      = 1'b1;
    apb_req    = '0;
    adc_sample = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "cal_smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    env       = new(test_name, seed);
    env.trace = $test$plusargs("trace");
    fork
      cycle_loop();
    join_none
    env.run();
    $finish;
  end

endmodule
