// ============================================================================
// tb_cal_system.sv
// Receiver and calibration engine on one AFE
// ============================================================================

`timescale 1ns / 1ps

module tb_cal_system;
  import fr_pkg::*;

  // ==========================================================================
  // Models
  // ==========================================================================
  import "DPI-C" function chandle fr_model_new(
    input int symbols,
    input int groups,
    input int seed
  );
  import "DPI-C" function int fr_model_set(
    input chandle model,
    input string  key,
    input real    value
  );
  import "DPI-C" function void fr_afe_step(
    input chandle model,
    input int     code
  );
  import "DPI-C" function int fr_afe_sample(
    input chandle model,
    input int     group,
    input int     index
  );
  import "DPI-C" function void fr_afe_skew_code(
    input chandle model,
    input int     group,
    input int     code
  );
  import "DPI-C" function int fr_afe_skew_applied(
    input chandle model,
    input int     group
  );
  import "DPI-C" function real fr_afe_instant(
    input chandle model,
    input int     group
  );
  import "DPI-C" function real fr_afe_phase_error(input chandle model);
  import "DPI-C" function longint fr_afe_lost(input chandle model);
  import "DPI-C" function real fr_model_true_phase(input chandle model);
  import "DPI-C" function void fr_rx_reset(input chandle model);
  import "DPI-C" function int fr_rx_apb(
    input  chandle model,
    input  int     write,
    input  int     addr,
    input  int     wdata,
    input  int     strb,
    output int     rdata
  );
  import "DPI-C" function void fr_rx_edge(input chandle model);
  import "DPI-C" function int fr_rx_valid(input chandle model);
  import "DPI-C" function int fr_rx_data(
    input chandle model,
    input int     chunk
  );
  import "DPI-C" function longint fr_rx_symbol(
    input chandle model,
    input int     slot
  );
  import "DPI-C" function int fr_rx_code(input chandle model);
  import "DPI-C" function int fr_rx_pready(input chandle model);

  import "DPI-C" function chandle fr_cal_new(
    input int symbols,
    input int groups
  );
  import "DPI-C" function void fr_cal_reset(input chandle model);
  import "DPI-C" function void fr_cal_sample(
    input chandle model,
    input int     group,
    input int     index,
    input int     value
  );
  import "DPI-C" function void fr_cal_edge(
    input chandle model,
    input int     rst_n,
    input int     psel,
    input int     penable,
    input int     pwrite,
    input int     paddr,
    input int     pwdata,
    input int     pstrb
  );
  import "DPI-C" function int fr_cal_respond(
    input  chandle model,
    input  int     psel,
    input  int     penable,
    input  int     pwrite,
    input  int     paddr,
    input  int     pwdata,
    input  int     pstrb,
    output int     prdata,
    output int     pslverr
  );
  import "DPI-C" function int fr_cal_code(
    input chandle model,
    input int     group
  );
  import "DPI-C" function int fr_cal_phase(input chandle model);
  import "DPI-C" function int fr_cal_updates(input chandle model);

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam realtime CLOCK_PERIOD = 2.4ns;
  localparam realtime SAMPLE_DELAY = CLOCK_PERIOD / 4;

  localparam int PORTS       = 2;
  localparam int RX_PORT     = 0;
  localparam int CAL_PORT    = 1;
  localparam int DATA_CHUNKS = WORD_BITS / 32;
  localparam int CODE_BITS   = fr_cal_pkg::CODE_W;

  // Channel of the receiver lock tests, a transmitter 100 ppm slow and a
  // skew of 0.05 UI on every sub-ADC, late on half of them and early on the
  // others, so that the mean instant is the receiver's own
  localparam real PULSE[4]   = '{0.5, 5.0, 2.25, 0.75};
  localparam int  PULSE_MAIN = 1;
  localparam real NOISE_RMS  = 1.0;
  localparam int  PPM        = -100;
  localparam real SKEW       = 0.05;

  // Equalizer of the receiver lock tests for that pulse
  localparam int TAPS[FFE_TAPS] = '{1, -8, 80, 1, -13, 6, -1, -1};
  localparam int FFE_SHIFT      = 6;
  localparam int FFE_CURSOR     = 2;
  localparam int DFE_H1         = 58;

  // Engine in acquisition mode throughout. Blocks of 2^9 words, half the
  // reset length, give an update every 536 clocks with the reset SETTLE of
  // 16, and ACQ.UPDATES at its maximum keeps the tracking mode out of the
  // run. Shorter blocks or a larger step left the codes wandering by about
  // 0.02 UI on this channel's noise.
  localparam int ACQ_BLOCK_LOG2 = 9;
  localparam int ACQ_STEP       = 4;
  localparam int ACQ_UPDATES    = 255;

  // Run lengths in clocks and the bounds of the checks
  localparam int  RESET_CLOCKS     = 4;
  localparam int  LOCK_LIMIT       = 6000;
  localparam int  RUN_CLOCKS       = 24000;
  localparam int  RESIDUAL_WINDOW  = 1024;
  localparam real LOCK_BOUND       = 1.0 / 16.0;
  localparam real RESIDUAL_RATIO   = 0.5;
  localparam int  UPDATES_MIN      = 30;
  localparam int  SYMBOLS_MIN      = RUN_CLOCKS / 2 * SYMBOLS;
  localparam int  WATCHDOG         = 40000;
  localparam int  MESSAGE_LIMIT    = 40;

  // Receiver registers
  localparam logic [12:0] RX_CTRL              = 13'h008;
  localparam logic [12:0] RX_STATUS            = 13'h00C;
  localparam logic [12:0] RX_ALIGN             = 13'h014;
  localparam logic [12:0] RX_ORDER             = 13'h018;
  localparam logic [12:0] RX_FFE_TAP_LO        = 13'h040;
  localparam logic [12:0] RX_FFE_TAP_HI        = 13'h044;
  localparam logic [12:0] RX_FFE_CTRL          = 13'h048;
  localparam logic [12:0] RX_DFE               = 13'h04C;
  localparam logic [12:0] RX_CDR_MANUAL        = 13'h060;
  localparam logic [12:0] RX_CDR_CTRL          = 13'h064;
  localparam logic [31:0] RX_CTRL_DP_RESET     = 32'h1;
  localparam logic [31:0] RX_CTRL_APPLY        = 32'h2;
  localparam logic [31:0] RX_STATUS_CDR_LOCKED = 32'h4;
  localparam logic [31:0] RX_CDR_LOOP          = 32'h1;

  // Engine registers
  localparam logic [12:0] CAL_CTRL              = 13'h000;
  localparam logic [12:0] CAL_STATUS            = 13'h004;
  localparam logic [12:0] CAL_ORDER             = 13'h008;
  localparam logic [12:0] CAL_ACQ               = 13'h010;
  localparam logic [12:0] CAL_CNT_CTRL          = 13'h020;
  localparam logic [12:0] CAL_CODE              = 13'h040;
  localparam logic [12:0] CAL_CNT_BLOCKS        = 13'h0C0;
  localparam logic [12:0] CAL_CNT_SKIPPED       = 13'h0C4;
  localparam logic [12:0] CAL_CNT_UPDATES_ACQ   = 13'h0C8;
  localparam logic [12:0] CAL_CNT_UPDATES_TRACK = 13'h0CC;
  localparam logic [12:0] CAL_CNT_SATURATIONS   = 13'h0D0;
  localparam logic [31:0] CAL_CTRL_ENABLE       = 32'h1;
  localparam logic [31:0] CAL_STATUS_TRACKING   = 32'h8;
  localparam logic [31:0] CAL_CNT_SNAPSHOT      = 32'h1;
  // verilog_format: on

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                  clk;
  logic                  rst_n;
  adc_word_t             adc_sample;
  code_t                 pi_code;
  logic                  rx_valid;
  data_word_t            rx_data;
  fr_cal_pkg::code_set_t skew_code;
  fr_apb_req_t           apb_req    [PORTS];
  fr_apb_rsp_t           apb_rsp    [PORTS];

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  fr_top u_receiver (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc_sample(adc_sample),
      .pi_code   (pi_code),
      .rx_valid  (rx_valid),
      .rx_data   (rx_data),
      .apb_req   (apb_req[RX_PORT]),
      .apb_rsp   (apb_rsp[RX_PORT])
  );

  fr_cal_top u_engine (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc_sample(adc_sample),
      .skew_code (skew_code),
      .apb_req   (apb_req[CAL_PORT]),
      .apb_rsp   (apb_rsp[CAL_PORT])
  );

  // ==========================================================================
  // Run state
  // ==========================================================================
  typedef struct {
    int          id;
    bit          write;
    logic [12:0] addr;
    logic [31:0] wdata;
  } request_t;

  typedef struct {
    logic [31:0] rdata;
    int          landed;
  } result_t;

  string                  test_name;
  int unsigned            seed;
  longint unsigned        random_state;
  chandle                 receiver;
  chandle                 engine;
  int                     edge_count;
  int                     failures;
  int                     messages_shown;
  event                   cycle_done;

  // Channel
  int                     afe_order        [GROUPS];
  real                    adc_skew         [GROUPS];
  real                    start_phase;
  int                     align;
  real                    true_phase;

  // APB masters, one a port
  request_t               requests         [ PORTS] [$];
  request_t               active           [ PORTS];
  int                     bus_phase        [ PORTS];
  result_t                results          [int];
  int                     next_id;
  logic                   sampled_ready    [ PORTS];
  logic                   sampled_error    [ PORTS];
  logic            [31:0] sampled_rdata    [ PORTS];
  logic                   rst_sampled;

  // AFE codes as driven after the edge before, for the next AFE word
  code_t                  code_before;
  int                     skew_before      [GROUPS];

  // Progress and figures
  int                     takeover_edge;
  int                     locked_edge;
  bit                     locked;
  longint                 lost_at_lock;
  longint                 last_symbol;
  longint                 symbols_checked;
  int                     slips;
  real                    worst_phase;
  int                     worst_phase_edge;
  int                     updates_seen;
  int                     updates_at_lock;
  int                     last_updates;
  int                     update_edges     [     $];
  real                    residual_first   [GROUPS];
  real                    residual_square  [     $];
  real                    residual_last    [GROUPS];
  int                     words_compared;

  // ==========================================================================
  // Verdict
  // ==========================================================================
  function automatic void fail(string reason);
    failures++;
    if (messages_shown < MESSAGE_LIMIT) $display("tb: FAIL at edge %0d: %s", edge_count, reason);
    else if (messages_shown == MESSAGE_LIMIT) $display("tb: further failures are not shown");
    messages_shown++;
  endfunction

  function automatic void stop(string reason);
    $display("tb: FAIL at edge %0d: %s", edge_count, reason);
    $display("TEST FAILED %s %0d: %s", test_name, seed, reason);
    $fatal(1, "%s", reason);
  endfunction

  function automatic void require(bit condition, string reason);
    if (!condition) fail(reason);
  endfunction

  function automatic string signed_text(real value, int digits);
    string text;
    text = digits == 3 ? $sformatf("%.3f", value < 0 ? -value : value) :
        $sformatf("%.4f", value < 0 ? -value : value);
    return {value < 0 ? "-" : "+", text};
  endfunction

  // ==========================================================================
  // Random values
  // ==========================================================================
  function automatic longint unsigned next64();
    longint unsigned z;
    random_state += 64'h9E37_79B9_7F4A_7C15;
    z = random_state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic int range(int low, int high);
    longint unsigned span;
    span = longint'(high) - longint'(low) + 1;
    return int'(longint'(low) + longint'(next64() % span));
  endfunction

  function automatic void shuffle(ref int values[GROUPS]);
    int pick;
    int swap;
    for (int g = 0; g < GROUPS; g++) values[g] = g;
    for (int g = GROUPS - 1; g > 0; g--) begin
      pick         = range(0, g);
      swap         = values[g];
      values[g]    = values[pick];
      values[pick] = swap;
    end
  endfunction

  // ==========================================================================
  // Channel and models
  // ==========================================================================
  function automatic void model_set(string key, real value);
    if (fr_model_set(receiver, key, value) != 0) stop($sformatf("model refused key %s", key));
  endfunction

  function automatic void build_models();
    int late[GROUPS];

    shuffle(afe_order);
    shuffle(late);
    for (int g = 0; g < GROUPS; g++) adc_skew[g] = late[g] < GROUPS / 2 ? SKEW : -SKEW;
    start_phase = range(0, 999) / 1000.0;
    align       = range(0, SYMBOLS - 1);

    receiver    = fr_model_new(SYMBOLS, GROUPS, int'(seed));
    if (receiver == null) stop("receiver model did not start");
    for (int k = 0; k < 4; k++) model_set($sformatf("pulse[%0d]", k), PULSE[k]);
    model_set("pulse_main", PULSE_MAIN);
    model_set("noise_rms", NOISE_RMS);
    model_set("ppm", PPM);
    model_set("delay", start_phase);
    for (int g = 0; g < GROUPS; g++) begin
      model_set($sformatf("afe_order[%0d]", g), afe_order[g]);
      model_set($sformatf("adc_skew[%0d]", g), adc_skew[g]);
    end

    engine = fr_cal_new(SYMBOLS, GROUPS);
    if (engine == null) stop("engine model did not start");
  endfunction

  function automatic void show_channel();
    string order;
    string skews;
    order = "";
    skews = "";
    for (int g = 0; g < GROUPS; g++) begin
      order = {order, $sformatf("%0d", afe_order[g])};
      skews = {skews, " ", signed_text(adc_skew[g], 3)};
    end
    $display("tb: %s, seed %0d, %0d symbols, %0d ppm, start %.3f UI, order %s, ALIGN %0d",
             test_name, seed, SYMBOLS, PPM, start_phase, order, align);
    $display("tb: sub-ADC skews%s UI", skews);
    $display("tb: engine blocks of 2^%0d words, step %0d, SETTLE at reset", ACQ_BLOCK_LOG2,
             ACQ_STEP);
  endfunction

  // ==========================================================================
  // APB
  // ==========================================================================
  task automatic transfer(int port, bit write, logic [12:0] addr, logic [31:0] wdata,
                          output logic [31:0] rdata, output int landed);
    request_t request;
    request.id    = next_id++;
    request.write = write;
    request.addr  = addr;
    request.wdata = wdata;
    requests[port].push_back(request);
    while (!results.exists(request.id)) @(cycle_done);
    rdata  = results[request.id].rdata;
    landed = results[request.id].landed;
    results.delete(request.id);
  endtask

  task automatic write(int port, logic [12:0] addr, logic [31:0] wdata);
    logic [31:0] ignored;
    int          landed;
    transfer(port, 1'b1, addr, wdata, ignored, landed);
  endtask

  task automatic read(int port, logic [12:0] addr, output logic [31:0] rdata);
    int landed;
    transfer(port, 1'b0, addr, '0, rdata, landed);
  endtask

  task automatic wait_clocks(int count);
    repeat (count) @(cycle_done);
  endtask

  // Idle cycles carry random address and data, which both blocks must ignore
  function automatic void drive_port(int port);
    if (bus_phase[port] == 0) begin
      apb_req[port].psel    = 1'b0;
      apb_req[port].penable = 1'b0;
      apb_req[port].pwrite  = 1'(next64());
      apb_req[port].paddr   = 13'(next64());
      apb_req[port].pwdata  = 32'(next64());
      apb_req[port].pstrb   = 4'(next64());
      apb_req[port].pprot   = 3'(next64());
    end else begin
      apb_req[port].psel    = 1'b1;
      apb_req[port].penable = bus_phase[port] == 2;
      apb_req[port].pwrite  = active[port].write;
      apb_req[port].paddr   = active[port].addr;
      apb_req[port].pwdata  = active[port].write ? active[port].wdata : 32'(next64());
      apb_req[port].pstrb   = active[port].write ? 4'hF : 4'h0;
      apb_req[port].pprot   = 3'(next64());
    end
  endfunction

  function automatic void next_bus_phase(int port, bit landed);
    if (bus_phase[port] == 1) bus_phase[port] = 2;
    else if (bus_phase[port] == 2 && landed) bus_phase[port] = 0;
    if (bus_phase[port] == 0 && requests[port].size() > 0) begin
      active[port]    = requests[port].pop_front();
      bus_phase[port] = 1;
    end
  endfunction

  function automatic bit access_landed(int port);
    return bus_phase[port] == 2 && sampled_ready[port] === 1'b1;
  endfunction

  function automatic void finish_transfer(int port);
    result_t result;
    result.rdata             = sampled_rdata[port];
    result.landed            = edge_count;
    results[active[port].id] = result;
    if (sampled_error[port] !== 1'b0) begin
      fail($sformatf(
           "%s %s 0x%03h: pslverr %b",
           port == RX_PORT ? "receiver" : "engine",
           active[port].write ? "write" : "read",
           active[port].addr,
           sampled_error[port]
           ));
    end
  endfunction

  // ==========================================================================
  // Receiver against its model
  // ==========================================================================
  function automatic void land_receiver();
    int rdata;
    int error;
    error = fr_rx_apb(
        receiver,
        int'(active[RX_PORT].write),
        int'(active[RX_PORT].addr),
        int'(active[RX_PORT].wdata),
        active[RX_PORT].write ? 'hF : 0,
        rdata
    );
    if (sampled_error[RX_PORT] !== 1'(error) || sampled_rdata[RX_PORT] !== 32'(rdata)) begin
      fail($sformatf(
           "receiver %s 0x%03h: expected pslverr %0d prdata 0x%08h, seen pslverr %b prdata 0x%08h",
           active[RX_PORT].write ? "write" : "read",
           active[RX_PORT].addr,
           error,
           32'(rdata),
           sampled_error[RX_PORT],
           sampled_rdata[RX_PORT]
           ));
    end
    finish_transfer(RX_PORT);
  endfunction

  function automatic void compare_receiver();
    int         expected_valid;
    int         expected_code;
    data_word_t expected_data;
    expected_valid = fr_rx_valid(receiver);
    expected_code  = fr_rx_code(receiver);
    if (rx_valid !== 1'(expected_valid)) begin
      fail($sformatf("rx_valid expected %0d, seen %b", expected_valid, rx_valid));
    end
    if (expected_valid != 0) begin
      for (int c = 0; c < DATA_CHUNKS; c++) expected_data[32*c+:32] = fr_rx_data(receiver, c);
      if (rx_data !== expected_data) begin
        fail($sformatf("rx_data expected 0x%h, seen 0x%h", expected_data, rx_data));
      end
      words_compared++;
      check_stream();
    end
    if (pi_code !== code_t'(expected_code)) begin
      fail($sformatf("pi_code expected %0d, seen %0d", expected_code, pi_code));
    end
  endfunction

  // Every symbol after the first lock follows the one before it, which rules
  // out a cycle slip of the loop and a symbol lost or repeated at a wrap
  function automatic void check_stream();
    longint symbol;
    for (int i = 0; i < SYMBOLS; i++) begin
      symbol = fr_rx_symbol(receiver, i);
      if (symbol < 0) continue;
      if (locked && last_symbol >= 0) begin
        symbols_checked++;
        if (symbol != last_symbol + 1) begin
          slips++;
          fail($sformatf("rx slot %0d carries symbol %0d after %0d", i, symbol, last_symbol));
        end
      end
      last_symbol = symbol;
    end
  endfunction

  // ==========================================================================
  // Engine against its model
  // ==========================================================================
  function automatic void engine_edge();
    fr_cal_edge(engine, int'(rst_sampled), int'(apb_req[CAL_PORT].psel),
                int'(apb_req[CAL_PORT].penable), int'(apb_req[CAL_PORT].pwrite),
                int'(apb_req[CAL_PORT].paddr), int'(apb_req[CAL_PORT].pwdata),
                int'(apb_req[CAL_PORT].pstrb));
  endfunction

  function automatic void compare_engine();
    int expected;
    int updates;
    for (int g = 0; g < GROUPS; g++) begin
      expected = fr_cal_code(engine, g);
      if (skew_code[g] !== CODE_BITS'(expected)) begin
        fail($sformatf("skew_code[%0d] expected %0d, seen %0d", g, expected, $signed(skew_code[g])
             ));
      end
    end
    updates = fr_cal_updates(engine);
    if (updates != last_updates) begin
      if (updates > last_updates) begin
        updates_seen += updates - last_updates;
        update_edges.push_back(edge_count);
      end
      last_updates = updates;
    end
  endfunction

  // The response to the inputs just driven, from the state after the last
  // edge, against the block a quarter period before the next edge
  function automatic void check_engine_response();
    int expected_ready;
    int expected_rdata;
    int expected_error;
    expected_ready = fr_cal_respond(
        engine,
        int'(apb_req[CAL_PORT].psel),
        int'(apb_req[CAL_PORT].penable),
        int'(apb_req[CAL_PORT].pwrite),
        int'(apb_req[CAL_PORT].paddr),
        int'(apb_req[CAL_PORT].pwdata),
        int'(apb_req[CAL_PORT].pstrb),
        expected_rdata,
        expected_error
    );
    if (sampled_ready[CAL_PORT] !== 1'(expected_ready)) begin
      fail($sformatf("engine pready expected %0d, seen %b", expected_ready, sampled_ready[CAL_PORT]
           ));
    end
    if (apb_req[CAL_PORT].psel && apb_req[CAL_PORT].penable && expected_ready != 0 &&
        (sampled_error[CAL_PORT] !== 1'(expected_error) ||
         sampled_rdata[CAL_PORT] !== 32'(expected_rdata))) begin
      fail($sformatf(
           "engine %s 0x%03h: expected pslverr %0d prdata 0x%08h, seen pslverr %b prdata 0x%08h",
           apb_req[CAL_PORT].pwrite ? "write" : "read",
           apb_req[CAL_PORT].paddr,
           expected_error,
           32'(expected_rdata),
           sampled_error[CAL_PORT],
           sampled_rdata[CAL_PORT]
           ));
    end
  endfunction

  // ==========================================================================
  // AFE
  // ==========================================================================
  // The word captured at the next edge, sampled with the codes both blocks
  // drove after the edge before this one
  function automatic void drive_afe();
    int value;
    for (int g = 0; g < GROUPS; g++) fr_afe_skew_code(receiver, g, skew_before[g]);
    fr_afe_step(receiver, int'(code_before));
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < GROUP_SAMPLES; j++) begin
        value            = fr_afe_sample(receiver, g, j);
        adc_sample[g][j] = ADC_W'(value);
        fr_cal_sample(engine, g, j, value);
      end
    end
  endfunction

  // Residual of each sub-ADC, its instant less the mean of all, and the word's
  // mean phase error, which the skews leave alone because they sum to zero
  function automatic void record_word();
    real instant[GROUPS];
    real mean;
    real square;
    real phase;
    mean = 0.0;
    for (int g = 0; g < GROUPS; g++) begin
      instant[g] = fr_afe_instant(receiver, g);
      mean += instant[g] / GROUPS;
    end
    square = 0.0;
    for (int g = 0; g < GROUPS; g++) begin
      residual_last[g] = instant[g] - mean;
      square += residual_last[g] * residual_last[g] / GROUPS;
    end
    if (edge_count == 0) residual_first = residual_last;
    residual_square.push_back(square);

    if (!locked) return;
    phase = fr_afe_phase_error(receiver);
    if (phase < 0) phase = -phase;
    if (phase > worst_phase) begin
      worst_phase      = phase;
      worst_phase_edge = edge_count + 1;
    end
    if (phase > LOCK_BOUND) begin
      fail($sformatf(
           "AFE word of edge %0d: phase error %.4f UI, beyond 1/16 UI",
           edge_count + 1,
           fr_afe_phase_error(
               receiver
           )
           ));
    end
  endfunction

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  // Every input changes at the falling edge, where both models take the
  // rising edge just passed. The APB responses are sampled a quarter period
  // before the next rising edge.
  task automatic cycle_loop();
    bit landed[PORTS];
    forever begin
      @(negedge clk);
      edge_count++;
      if (edge_count > WATCHDOG) stop($sformatf("no end after %0d edges", WATCHDOG));

      // Models at the edge just taken
      for (int p = 0; p < PORTS; p++) landed[p] = rst_sampled && access_landed(p);
      if (!rst_sampled) fr_rx_reset(receiver);
      else begin
        if (landed[RX_PORT]) land_receiver();
        fr_rx_edge(receiver);
      end
      engine_edge();
      if (landed[CAL_PORT]) finish_transfer(CAL_PORT);
      compare_receiver();
      compare_engine();

      // Next AFE word
      drive_afe();
      record_word();
      code_before = pi_code;
      for (int g = 0; g < GROUPS; g++) skew_before[g] = int'(skew_code[g]);

      // Inputs for the next edge
      rst_sampled = edge_count >= RESET_CLOCKS;
      rst_n       = rst_sampled;
      for (int p = 0; p < PORTS; p++) begin
        next_bus_phase(p, landed[p]);
        drive_port(p);
      end

      #(SAMPLE_DELAY);
      for (int p = 0; p < PORTS; p++) begin
        sampled_ready[p] = apb_rsp[p].pready;
        sampled_error[p] = apb_rsp[p].pslverr;
        sampled_rdata[p] = apb_rsp[p].prdata;
      end
      if (sampled_ready[RX_PORT] !== 1'(fr_rx_pready(receiver))) begin
        fail($sformatf(
             "receiver pready expected %0d, seen %b", fr_rx_pready(receiver), sampled_ready[RX_PORT]
             ));
      end
      check_engine_response();
      ->cycle_done;
    end
  endtask

  // ==========================================================================
  // Bring-up
  // ==========================================================================
  function automatic logic [31:0] order_word();
    logic [31:0] word;
    word = '0;
    for (int g = 0; g < GROUPS; g++) word[4*g+:4] = 4'(afe_order[g]);
    return word;
  endfunction

  function automatic logic [31:0] tap_word(int half);
    logic [31:0] word;
    for (int k = 0; k < 4; k++) word[8*k+:8] = 8'(TAPS[4*half+k]);
    return word;
  endfunction

  // Reset gains of the loop at this size with LOOP set
  function automatic logic [31:0] loop_word();
    int kp;
    int ki;
    kp = $clog2(SYMBOLS) - 3;
    ki = $clog2(SYMBOLS) - 2;
    if (kp < 0) kp = 0;
    if (ki < 0) ki = 0;
    return (32'(ki) << 8) | (32'(kp) << 4) | RX_CDR_LOOP;
  endfunction

  task automatic wait_ready();
    while (sampled_ready[RX_PORT] !== 1'b1 || sampled_ready[CAL_PORT] !== 1'b1) @(cycle_done);
  endtask

  // The engine starts at once on the interleave order of the AFE and runs
  // through the receiver's bring-up and lock
  task automatic start_engine();
    write(CAL_PORT, CAL_ORDER, order_word());
    write(CAL_PORT, CAL_ACQ, (32'(ACQ_UPDATES) << 16) | (32'(ACQ_STEP) << 8) | 32'(ACQ_BLOCK_LOG2));
    write(CAL_PORT, CAL_CTRL, CAL_CTRL_ENABLE);
  endtask

  // As the receiver lock tests bring a link up. The loop takes over at an
  // unwrapped code of 64, reached in two steps because a single step of 64
  // reads as -64.
  task automatic start_receiver();
    logic [31:0] status;
    write(RX_PORT, RX_ORDER, order_word());
    write(RX_PORT, RX_FFE_TAP_LO, tap_word(0));
    write(RX_PORT, RX_FFE_TAP_HI, tap_word(1));
    write(RX_PORT, RX_FFE_CTRL, (32'(FFE_CURSOR) << 8) | 32'(FFE_SHIFT));
    write(RX_PORT, RX_DFE, 32'(8'(DFE_H1)));
    write(RX_PORT, RX_CTRL, RX_CTRL_DP_RESET | RX_CTRL_APPLY);
    true_phase = fr_model_true_phase(receiver);
    $display("tb: true phase %.4f UI", true_phase);
    write(RX_PORT, RX_ALIGN, 32'(align));
    write(RX_PORT, RX_CTRL, '0);
    wait_clocks(10);
    write(RX_PORT, RX_CDR_MANUAL, 32);
    wait_clocks(2);
    write(RX_PORT, RX_CDR_MANUAL, 64);
    wait_clocks(10);
    write(RX_PORT, RX_CDR_CTRL, loop_word());
    takeover_edge = edge_count;

    do begin
      if (edge_count > takeover_edge + LOCK_LIMIT) begin
        stop($sformatf("no CDR_LOCKED %0d clocks after the loop took over", LOCK_LIMIT));
      end
      wait_clocks(range(0, 20));
      read(RX_PORT, RX_STATUS, status);
    end while ((status & RX_STATUS_CDR_LOCKED) == 0);
    locked_edge     = edge_count;
    locked          = 1'b1;
    lost_at_lock    = fr_afe_lost(receiver);
    updates_at_lock = updates_seen;
    $display("tb: receiver locked %0d clocks after takeover, %0d engine updates before",
             locked_edge - takeover_edge, updates_at_lock);
  endtask

  // Both status registers are read throughout. The receiver must stay
  // locked, and the engine in acquisition mode.
  task automatic watch(int until_edge);
    logic [31:0] status;
    while (edge_count < until_edge) begin
      wait_clocks(range(10, 60));
      if (range(0, 1) == 0) begin
        read(RX_PORT, RX_STATUS, status);
        require((status & RX_STATUS_CDR_LOCKED) != 0, "receiver STATUS shows CDR_LOCKED low");
      end else begin
        read(CAL_PORT, CAL_STATUS, status);
        require((status & CAL_STATUS_TRACKING) == 0, "engine STATUS shows the tracking mode");
      end
    end
  endtask

  // ==========================================================================
  // Results
  // ==========================================================================
  function automatic real window_rms(int first, int count);
    real sum;
    sum = 0.0;
    for (int i = first; i < first + count; i++) sum += residual_square[i];
    return $sqrt(sum / count);
  endfunction

  task automatic report_engine();
    logic  [31:0] blocks;
    logic  [31:0] skipped;
    logic  [31:0] acquired;
    logic  [31:0] tracked;
    logic  [31:0] saturations;
    logic  [31:0] code;
    string        codes;
    int           landed;
    int           expected;
    transfer(CAL_PORT, 1'b1, CAL_CNT_CTRL, CAL_CNT_SNAPSHOT, code, landed);
    read(CAL_PORT, CAL_CNT_BLOCKS, blocks);
    read(CAL_PORT, CAL_CNT_SKIPPED, skipped);
    read(CAL_PORT, CAL_CNT_UPDATES_ACQ, acquired);
    read(CAL_PORT, CAL_CNT_UPDATES_TRACK, tracked);
    read(CAL_PORT, CAL_CNT_SATURATIONS, saturations);
    codes = "";
    for (int g = 0; g < GROUPS; g++) begin
      read(CAL_PORT, CAL_CODE + 13'(4 * g), code);
      codes = {codes, $sformatf(" %0d", $signed(code[CODE_BITS-1:0]))};
    end
    $display(
        "tb: engine %0d blocks, %0d skipped, %0d updates in acquisition, %0d in tracking, %0d saturations",
        blocks, skipped, acquired, tracked, saturations);
    $display("tb: codes%s", codes);
    require(tracked == 0, $sformatf("%0d updates in the tracking mode", tracked));
    require(saturations == 0, $sformatf("%0d saturated codes", saturations));

    // The snapshot holds the updates of decide edges before the one it
    // landed at
    expected = 0;
    foreach (update_edges[i]) if (update_edges[i] < landed) expected++;
    require(int'(acquired) == expected, $sformatf(
            "CNT_UPDATES_ACQ is %0d, the model made %0d updates before edge %0d",
            acquired,
            expected,
            landed
            ));
  endtask

  task automatic report();
    real   first_rms;
    real   last_rms;
    int    words;
    string starts;
    string residuals;
    words = residual_square.size();
    require(words > 2 * RESIDUAL_WINDOW, $sformatf("%0d AFE words recorded", words));
    first_rms = $sqrt(residual_square[0]);
    last_rms  = window_rms(words - RESIDUAL_WINDOW, RESIDUAL_WINDOW);
    starts    = "";
    residuals = "";
    for (int g = 0; g < GROUPS; g++) begin
      starts    = {starts, " ", signed_text(residual_first[g], 4)};
      residuals = {residuals, " ", signed_text(residual_last[g], 4)};
    end
    $display("tb: residual RMS %.4f UI at the start, %.4f UI over the last %0d words", first_rms,
             last_rms, RESIDUAL_WINDOW);
    $display("tb: residuals at the start%s UI", starts);
    $display("tb: residuals at the end%s UI", residuals);
    $display("tb: %0d updates after the first lock, phase error at most %.4f UI (edge %0d)",
             updates_seen - updates_at_lock, worst_phase, worst_phase_edge);
    $display("tb: %0d words compared, %0d symbols checked after the first lock, %0d slips",
             words_compared, symbols_checked, slips);
    require(last_rms <= RESIDUAL_RATIO * first_rms, $sformatf(
            "residual RMS %.4f UI at the end, more than %.2f of the %.4f UI at the start",
            last_rms,
            RESIDUAL_RATIO,
            first_rms
            ));
    require(updates_seen - updates_at_lock >= UPDATES_MIN, $sformatf(
            "%0d updates after the first lock, fewer than %0d",
            updates_seen - updates_at_lock,
            UPDATES_MIN
            ));
    require(symbols_checked >= longint'(SYMBOLS_MIN), $sformatf(
            "%0d symbols checked after the first lock", symbols_checked));
    require(fr_afe_lost(receiver) == lost_at_lock, $sformatf(
            "the AFE lost %0d symbols to backward slips after the first lock",
            fr_afe_lost(
                receiver
            ) - lost_at_lock
            ));
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  task automatic run();
    logic [31:0] status;
    wait_ready();
    fork
      start_engine();
      start_receiver();
    join
    watch(takeover_edge + RUN_CLOCKS);
    read(RX_PORT, RX_STATUS, status);
    require((status & RX_STATUS_CDR_LOCKED) != 0,
            "receiver STATUS shows CDR_LOCKED low at the end");
    report_engine();
    report();
    if (failures != 0) begin
      $display("TEST FAILED %s %0d: %0d failures", test_name, seed, failures);
      $fatal(1, "%0d failures", failures);
    end
    $display("TEST PASSED %s %0d", test_name, seed);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "cal_system";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (test_name != "cal_system") stop($sformatf("no test %s", test_name));
    random_state     = 64'h5851_F42D_4C95_7F2D ^ {32'h0, seed};
    edge_count       = 0;
    failures         = 0;
    messages_shown   = 0;
    next_id          = 0;
    locked           = 1'b0;
    locked_edge      = 0;
    takeover_edge    = 0;
    last_symbol      = -1;
    symbols_checked  = 0;
    slips            = 0;
    worst_phase      = 0.0;
    worst_phase_edge = 0;
    updates_seen     = 0;
    updates_at_lock  = 0;
    last_updates     = 0;
    words_compared   = 0;
    code_before      = '0;
    adc_sample       = '0;
    rst_sampled      = 1'b0;
    for (int g = 0; g < GROUPS; g++) skew_before[g] = 0;
    for (int p = 0; p < PORTS; p++) begin
      bus_phase[p]     = 0;
      sampled_ready[p] = 1'b0;
      sampled_error[p] = 1'b0;
      sampled_rdata[p] = '0;
      drive_port(p);
    end
    build_models();
    show_channel();

    // A real falling edge of rst_n, so the asynchronous reset acts before
    // the first edge
    rst_n = 1'b1;
    #(SAMPLE_DELAY / 2);
    rst_n = 1'b0;
    fr_cal_reset(engine);
    drive_afe();
    record_word();
    fork
      cycle_loop();
    join_none
    run();
  end

endmodule
