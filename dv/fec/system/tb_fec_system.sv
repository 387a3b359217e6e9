// ============================================================================
// tb_fec_system.sv
// Four receivers carrying FEC lanes into the decoder
// ============================================================================

`timescale 1ns / 1ps

module tb_fec_system;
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
  import "DPI-C" function void fr_rx_reset(input chandle model);

  import "DPI-C" function chandle fr_system_new(
    input int seed,
    input int decode_latency
  );
  import "DPI-C" function int fr_system_set(
    input chandle system,
    input string  key,
    input int     index,
    input int     value
  );
  import "DPI-C" function int fr_system_add(
    input chandle system,
    input string  kind,
    input int     a,
    input int     b,
    input int     c,
    input int     d
  );
  import "DPI-C" function int fr_system_attach(
    input chandle system,
    input int     lane,
    input chandle receiver,
    input int     gray,
    input int     precode
  );
  import "DPI-C" function int fr_system_start(input chandle system);
  import "DPI-C" function int fr_system_feed(
    input chandle system,
    input int     lane
  );
  import "DPI-C" function void fr_system_sampled(
    input chandle system,
    input int     lane
  );
  import "DPI-C" function void fr_system_lane_chunk(
    input chandle system,
    input int     lane,
    input int     chunk,
    input int     value
  );
  import "DPI-C" function void fr_system_lane_word(
    input chandle system,
    input int     lane,
    input int     edge_number
  );
  import "DPI-C" function void fr_system_track(
    input chandle system,
    input int     lane
  );
  import "DPI-C" function void fr_system_output_chunk(
    input chandle system,
    input int     chunk,
    input int     value
  );
  import "DPI-C" function int fr_system_output_word(
    input chandle system,
    input int     edge_number,
    input int     start,
    input int     marker,
    input int     flags
  );
  import "DPI-C" function void fr_system_clear(input chandle system);
  import "DPI-C" function void fr_system_restart(
    input chandle system,
    input int     edge_number,
    input int     window
  );
  import "DPI-C" function void fr_system_mark(input chandle system);
  import "DPI-C" function longint fr_system_get(
    input chandle system,
    input string  key,
    input int     index
  );
  import "DPI-C" function string fr_system_message(input chandle system);
  import "DPI-C" function int fr_system_marker_distance(
    input chandle system,
    input int     lane,
    input int     pair
  );
  import "DPI-C" function int fr_system_bad_markers(
    input chandle system,
    input int     lane,
    input int     first_edge,
    input int     last_edge,
    input int     tolerance,
    input int     latency
  );
  import "DPI-C" function int fr_system_outcome(
    input chandle system,
    input int     pair,
    input int     codeword,
    input int     received
  );

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam realtime CLOCK_PERIOD = 2.4ns;
  localparam realtime SAMPLE_DELAY = CLOCK_PERIOD / 4;

  localparam int RECEIVERS     = fr_fec_pkg::LANES;
  localparam int PORTS         = RECEIVERS + 1;
  localparam int FEC_PORT      = RECEIVERS;
  localparam int LANE_BITS     = fr_fec_pkg::LANE_BITS;
  localparam int RX_WORDS      = LANE_BITS / WORD_BITS;
  localparam int LANE_CHUNKS   = LANE_BITS / 32;
  localparam int OUTPUT_BITS   = fr_fec_pkg::DECODER_BITS;
  localparam int OUTPUT_CHUNKS = (OUTPUT_BITS + 31) / 32;
  localparam int HIST_BINS     = fr_fec_pkg::T + 2;

  // The smallest marker period at four lanes, 1,615 clocks at 16 symbols
  localparam int AM_PERIOD     = 19;
  localparam int PERIOD_CLOCKS = AM_PERIOD * fr_fec_pkg::LANE_PAIR_BITS / WORD_BITS;

  // Skew of a lane in symbols, up to eight lane words, which with the
  // gathering of lane words stays inside the 96 clocks that alignment takes
  localparam int SKEW_SYMBOLS_MAX = 8 * LANE_BITS / 2;

  // Near the top of the skew window, 10.5 lane words and up to 32 symbols
  // more on one lane, while the others stay within 32 symbols. The skew seen
  // is 80 or 88 clocks, as the lane word boundaries fall, plus the difference
  // between the lanes' gathering phases, which forward slips move by a clock
  // or two.
  localparam int TOP_SKEW_SYMBOLS = 1344;
  localparam int TOP_SKEW_SPREAD  = 32;

  // Injected errors, the model's random errors of 0 to 15 symbols in every
  // codeword and 16 to 23 more on every eleventh pair, spaced so that no run
  // of uncorrectable pairs can end the alignment
  localparam int ERRORS_MAX       = fr_fec_pkg::T;
  localparam int HEAVY_FIRST      = 30;
  localparam int HEAVY_SPACING    = 11;
  localparam int HEAVY_PAIRS      = 40;
  localparam int HEAVY_ERRORS     = fr_fec_pkg::T + 1;

  // A fast transmitter on one lane at the largest offset of the receiver
  // specification. Each backward slip, about one every 312 clocks, loses a
  // symbol, so the lane's marker lock can never confirm and the block must
  // stay unaligned and present nothing.
  localparam int FAST_PPM         = 200;
  localparam int UNALIGNED_CHECK  = 4 * PERIOD_CLOCKS;

  // First marker on pair 11, about 1,010 clocks into the run and after every
  // receiver of the suite's seeds has locked, so that the alignment after the
  // RESTART starts at it and not one marker period later
  localparam int MARKER_PHASE   = 11;

  // Lane events of fec_system_events, placed once the decoder is aligned.
  // One marker pair is corrupted on three lanes, by the tolerance on one and
  // by one bit more on the other two, and on one of those two again in the
  // following markers until one short of the loss limit. Three pairs of that
  // marker period carry a burst on one lane from unit 100. Each burst starts
  // with symbol A of a unit, so 300, 310 and 320 bits give 15 + 15, 16 + 15
  // and 16 + 16 symbols in A and B.
  localparam int          MARKER_TOLERANCE     = 3;
  localparam int          MARKER_LOSS          = 3;
  localparam logic [31:0] MARKER_RESET         = 32'h0003_0203;
  localparam int          LANE_COUNT_LATENCY   = 6;
  localparam int          BURSTS               = 3;
  localparam int          BURST_FIRST_BIT      = 100 * fr_fec_pkg::UNIT_BITS;
  localparam int          BURST_LENGTH[BURSTS] = '{300, 310, 320};
  localparam int          BURST_SPACING        = 2;

  // Bring-up and run lengths in clocks
  localparam int RESET_CLOCKS   = 4;
  localparam int LOCK_LIMIT     = 6000;
  localparam int SETTLE_CLOCKS  = 500;
  localparam int CONFIRM_LIMIT  = 2 * PERIOD_CLOCKS;
  localparam int ALIGN_LIMIT    = 6 * PERIOD_CLOCKS;
  localparam int MINIMUM_PAIRS  = 2 * AM_PERIOD;
  localparam int SNAPSHOT_DELAY = 8;
  localparam int RESTART_GUARD  = 8;
  localparam int PAIR_CLOCKS    = fr_fec_pkg::LANE_PAIR_BITS / WORD_BITS;
  localparam int DRAIN_CLOCKS   = fr_fec_pkg::DECODE_LATENCY + 2 * fr_fec_pkg::PAIR_WORDS + 16;
  localparam int WATCHDOG       = 60000;
  localparam int MESSAGE_LIMIT  = 40;

  // Equalizer of the receiver lock tests for the pulse 0.5, 5.0, 2.25, 0.75
  localparam int  TAPS[FFE_TAPS] = '{1, -8, 80, 1, -13, 6, -1, -1};
  localparam int  FFE_SHIFT      = 6;
  localparam int  FFE_CURSOR     = 2;
  localparam int  DFE_H1         = 58;
  localparam real PULSE[4]       = '{0.5, 5.0, 2.25, 0.75};
  localparam int  PULSE_MAIN     = 1;

  // Receiver registers
  localparam logic [12:0] RX_CTRL              = 13'h008;
  localparam logic [12:0] RX_STATUS            = 13'h00C;
  localparam logic [12:0] RX_MODE              = 13'h010;
  localparam logic [12:0] RX_ALIGN             = 13'h014;
  localparam logic [12:0] RX_ORDER             = 13'h018;
  localparam logic [12:0] RX_FFE_TAP_LO        = 13'h040;
  localparam logic [12:0] RX_FFE_TAP_HI        = 13'h044;
  localparam logic [12:0] RX_FFE_CTRL          = 13'h048;
  localparam logic [12:0] RX_DFE               = 13'h04C;
  localparam logic [12:0] RX_CDR_MANUAL        = 13'h060;
  localparam logic [12:0] RX_CDR_CTRL          = 13'h064;
  localparam logic [12:0] RX_CNT_CTRL          = 13'h080;
  localparam logic [12:0] RX_CNT_SLIP_FWD      = 13'h09C;
  localparam logic [12:0] RX_CNT_SLIP_BWD      = 13'h0A0;
  localparam logic [31:0] RX_CTRL_DP_RESET     = 32'h1;
  localparam logic [31:0] RX_CTRL_APPLY        = 32'h2;
  localparam logic [31:0] RX_STATUS_CDR_LOCKED = 32'h4;
  localparam logic [31:0] RX_MODE_GRAY         = 32'h4;
  localparam logic [31:0] RX_MODE_PRECODE      = 32'h8;
  localparam logic [31:0] RX_CDR_LOOP          = 32'h1;

  // FEC registers
  localparam logic [12:0] FEC_CTRL                 = 13'h000;
  localparam logic [12:0] FEC_AM_PERIOD            = 13'h004;
  localparam logic [12:0] FEC_MARKER               = 13'h008;
  localparam logic [12:0] FEC_STATUS               = 13'h010;
  localparam logic [12:0] FEC_CNT_CTRL             = 13'h014;
  localparam logic [12:0] FEC_LANE_STATUS          = 13'h020;
  localparam logic [12:0] FEC_CNT_PAIRS            = 13'h100;
  localparam logic [12:0] FEC_CNT_CW_CORRECTED     = 13'h104;
  localparam logic [12:0] FEC_CNT_CW_UNCORRECTABLE = 13'h108;
  localparam logic [12:0] FEC_CNT_SYMBOLS          = 13'h10C;
  localparam logic [12:0] FEC_CNT_BITS_LO          = 13'h110;
  localparam logic [12:0] FEC_CNT_BITS_HI          = 13'h114;
  localparam logic [12:0] FEC_CNT_ALIGN_LOSS       = 13'h118;
  localparam logic [12:0] FEC_CNT_SKEW_ERR         = 13'h11C;
  localparam logic [12:0] FEC_CNT_LANE_SYMBOLS     = 13'h120;
  localparam logic [12:0] FEC_CNT_MISMATCH         = 13'h140;
  localparam logic [12:0] FEC_CNT_LOCK_LOSS        = 13'h160;
  localparam logic [12:0] FEC_HIST                 = 13'h180;
  localparam logic [31:0] FEC_CTRL_RESTART         = 32'h2;
  localparam logic [31:0] FEC_CTRL_CORRECT         = 32'h4;
  localparam logic [31:0] FEC_CTRL_INDICATE        = 32'h8;
  localparam logic [31:0] FEC_CNT_SNAPSHOT         = 32'h1;
  localparam logic [31:0] FEC_CNT_CLEAR            = 32'h2;
  localparam logic [31:0] FEC_STATUS_ALIGNED       = 32'h1;
  localparam logic [31:0] FEC_STATUS_ALL           = 32'h7;
  localparam int          LOCK_CONFIRM             = 1;
  localparam int          LOCK_LOCKED              = 2;

  // Order of the expected counters in the C side
  localparam int EXPECT_PAIRS         = 0;
  localparam int EXPECT_CORRECTED     = 1;
  localparam int EXPECT_UNCORRECTABLE = 2;
  localparam int EXPECT_SYMBOLS       = 3;
  localparam int EXPECT_BITS          = 4;
  localparam int EXPECT_LANE_SYMBOLS  = 5;
  localparam int EXPECT_HIST          = EXPECT_LANE_SYMBOLS + RECEIVERS;
  // verilog_format: on

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                                      clk;
  logic                                      rst_n;
  adc_word_t                                 adc_sample        [RECEIVERS];
  code_t                                     pi_code           [RECEIVERS];
  logic                                      rx_valid          [RECEIVERS];
  data_word_t                                rx_data           [RECEIVERS];
  fr_apb_req_t                               apb_req           [    PORTS];
  fr_apb_rsp_t                               apb_rsp           [    PORTS];

  logic                    [  RECEIVERS-1:0] lane_valid;
  fr_fec_pkg::lane_words_t                   lane_data;
  logic                                      fec_valid;
  logic                    [OUTPUT_BITS-1:0] fec_data;
  logic                                      fec_start;
  logic                                      fec_marker;
  logic                    [            1:0] fec_uncorrectable;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  for (genvar p = 0; p < RECEIVERS; p++) begin : g_receiver
    fr_top u_receiver (
        .clk       (clk),
        .rst_n     (rst_n),
        .adc_sample(adc_sample[p]),
        .pi_code   (pi_code[p]),
        .rx_valid  (rx_valid[p]),
        .rx_data   (rx_data[p]),
        .apb_req   (apb_req[p]),
        .apb_rsp   (apb_rsp[p])
    );
  end

  fr_fec_top u_fec (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_valid       (lane_valid),
      .lane_data        (lane_data),
      .fec_valid        (fec_valid),
      .fec_data         (fec_data),
      .fec_start        (fec_start),
      .fec_marker       (fec_marker),
      .fec_uncorrectable(fec_uncorrectable),
      .apb_req          (apb_req[FEC_PORT]),
      .apb_rsp          (apb_rsp[FEC_PORT])
  );

  // ==========================================================================
  // Run state
  // ==========================================================================
  string                           test_name;
  int unsigned                     seed;
  longint unsigned                 random_state;
  chandle                          system;
  chandle                          receiver       [RECEIVERS];
  int                              edge_count;
  int                              failures;
  int                              messages_shown;

  // Settings of each physical lane
  int                              afe_order      [RECEIVERS] [GROUPS];
  int                              align          [RECEIVERS];
  bit                              gray           [RECEIVERS];
  bit                              precode        [RECEIVERS];
  real                             noise          [RECEIVERS];
  real                             pulse          [RECEIVERS] [     4];
  real                             start_phase    [RECEIVERS];
  int                              skew_symbols   [RECEIVERS];
  int                              logical        [RECEIVERS];
  int                              ppm;
  int                              lane_ppm       [RECEIVERS];
  bit                              inject;
  bit                              fast;
  int                              fast_lane;
  bit                              events;
  int                              output_words;
  int                              landing_edge;
  int                              backward_history[RECEIVERS] [$];

  // Progress
  int                              takeover_edge  [RECEIVERS];
  int                              locked_edge    [RECEIVERS];
  int                              restart_edge;
  int                              aligned_edge;
  bit                              checking;
  bit                              synced;
  bit                              late_period;
  int                              last_word_edge;
  bit                              pair_done;
  bit                              pair_started;
  int                              snapshot_edge;
  int                              clear_edge;

  // Lane events
  int                              event_pair;
  int                              burst_pair     [   BURSTS];
  int                              burst_lane;
  int                              within_lane;
  int                              single_lane;
  int                              double_lane;
  int                              events_edge;
  logic            [         31:0] mismatch_before[RECEIVERS];
  int                              bad_markers    [RECEIVERS];
  int                              pairs_before_restart;

  // Lane word gathering
  logic            [LANE_BITS-1:0] gather         [RECEIVERS];
  int                              gathered       [RECEIVERS];
  code_t                           code_before    [RECEIVERS];

  // ==========================================================================
  // Verdict
  // ==========================================================================
  function automatic void show(string text);
    if (messages_shown < MESSAGE_LIMIT) $display("tb: %s", text);
    else if (messages_shown == MESSAGE_LIMIT) $display("tb: further messages are left out");
    messages_shown++;
  endfunction

  function automatic void fail(string reason);
    failures++;
    $display("tb: FAIL at edge %0d: %s", edge_count, reason);
  endfunction

  function automatic void stop(string reason);
    fail(reason);
    $display("TEST FAILED %s %0d: %s", test_name, seed, reason);
    $fatal(1, "%s", reason);
  endfunction

  function automatic void require(bit condition, string reason);
    if (!condition) fail(reason);
  endfunction

  // Findings of the C side, failures counted there
  function automatic void drain_messages();
    string text;
    forever begin
      text = fr_system_message(system);
      if (text == "") break;
      show(text);
    end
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

  function automatic int range(int lo, int hi);
    longint unsigned span;
    span = longint'(hi) - longint'(lo) + 1;
    return int'(longint'(lo) + longint'(next64() % span));
  endfunction

  function automatic real uniform(real lo, real hi);
    return lo + (hi - lo) * range(0, 1000000) / 1000000.0;
  endfunction

  function automatic void shuffle(ref int values[RECEIVERS]);
    int pick;
    int swap;
    for (int i = 0; i < RECEIVERS; i++) values[i] = i;
    for (int i = RECEIVERS - 1; i > 0; i--) begin
      pick         = range(0, i);
      swap         = values[i];
      values[i]    = values[pick];
      values[pick] = swap;
    end
  endfunction

  function automatic void shuffle_groups(int p);
    int pick;
    int swap;
    for (int g = 0; g < GROUPS; g++) afe_order[p][g] = g;
    for (int g = GROUPS - 1; g > 0; g--) begin
      pick               = range(0, g);
      swap               = afe_order[p][g];
      afe_order[p][g]    = afe_order[p][pick];
      afe_order[p][pick] = swap;
    end
  endfunction

  // ==========================================================================
  // Lanes and channels
  // ==========================================================================
  // One transmitter clock for every lane, below the receiver clock. Above it
  // every backward slip loses a symbol (a known issue of the receiver), which
  // would end the alignment each time, so only the fast test runs a lane
  // above it.
  function automatic void choose_lanes();
    int top_lane;

    ppm = range(-200, -20);
    shuffle(logical);
    for (int p = 0; p < RECEIVERS; p++) begin
      shuffle_groups(p);
      align[p]        = range(0, SYMBOLS - 1);
      gray[p]         = range(0, 1) == 1;
      precode[p]      = range(0, 1) == 1;
      noise[p]        = uniform(0.8, 1.3);
      start_phase[p]  = uniform(0.0, 1.0);
      skew_symbols[p] = range(0, SKEW_SYMBOLS_MAX);
      for (int k = 0; k < 4; k++) pulse[p][k] = PULSE[k] + uniform(-0.1, 0.1);
    end

    foreach (lane_ppm[p]) lane_ppm[p] = ppm;
    fast_lane = -1;
    if (inject) begin
      top_lane = range(0, RECEIVERS - 1);
      for (int p = 0; p < RECEIVERS; p++) skew_symbols[p] = range(0, TOP_SKEW_SPREAD);
      skew_symbols[top_lane] += TOP_SKEW_SYMBOLS;
    end
    if (fast) begin
      fast_lane           = range(0, RECEIVERS - 1);
      lane_ppm[fast_lane] = FAST_PPM;
    end
  endfunction

  function automatic void model_set(int p, string key, real value);
    if (fr_model_set(receiver[p], key, value) != 0) stop($sformatf("model refused key %s", key));
  endfunction

  function automatic void system_set(string key, int index, int value);
    if (fr_system_set(system, key, index, value) != 0) begin
      stop($sformatf("FEC model refused key %s[%0d] = %0d", key, index, value));
    end
  endfunction

  function automatic void build_models();
    system = fr_system_new(int'(seed), fr_fec_pkg::DECODE_LATENCY);
    if (system == null) stop("FEC model did not start");
    system_set("am_period", -1, AM_PERIOD);
    system_set("marker_phase", -1, MARKER_PHASE);
    for (int p = 0; p < RECEIVERS; p++) begin
      receiver[p] = fr_model_new(SYMBOLS, GROUPS, int'(seed) * 16 + p);
      if (receiver[p] == null) stop("receiver model did not start");
      for (int k = 0; k < 4; k++) model_set(p, $sformatf("pulse[%0d]", k), pulse[p][k]);
      model_set(p, "pulse_main", PULSE_MAIN);
      model_set(p, "noise_rms", noise[p]);
      model_set(p, "ppm", lane_ppm[p]);
      model_set(p, "delay", start_phase[p]);
      for (int g = 0; g < GROUPS; g++)
      model_set(p, $sformatf("afe_order[%0d]", g), afe_order[p][g]);
      system_set("perm", p, logical[p]);
      system_set("skew_bits", p, 2 * skew_symbols[p]);
      if (fr_system_attach(system, p, receiver[p], int'(gray[p]), int'(precode[p])) != 0) begin
        stop("lane source refused");
      end
    end
    if (inject) begin
      system_set("errors_min", -1, 0);
      system_set("errors_max", -1, ERRORS_MAX);
      for (int k = 0; k < HEAVY_PAIRS; k++) begin
        if (fr_system_add(system, "symbols", HEAVY_FIRST + HEAVY_SPACING * k, k % 3,
                          HEAVY_ERRORS + k % 8, 0) != 0) begin
          stop("FEC model refused an error item");
        end
      end
    end
    if (fr_system_start(system) != 0) stop("lane sources did not start");
  endfunction

  function automatic void show_lanes();
    $display("tb: %s, seed %0d, %0d ppm, marker period %0d pairs (%0d clocks)", test_name, seed,
             ppm, AM_PERIOD, PERIOD_CLOCKS);
    if (fast) $display("tb: lane %0d at %0d ppm", fast_lane, lane_ppm[fast_lane]);
    if (inject) begin
      $display("tb: 0 to %0d symbol errors a codeword, %0d to %0d more on pairs %0d + %0dk",
               ERRORS_MAX, HEAVY_ERRORS, HEAVY_ERRORS + 7, HEAVY_FIRST, HEAVY_SPACING);
    end
    for (int p = 0; p < RECEIVERS; p++) begin
      string order;
      order = "";
      for (int g = 0; g < GROUPS; g++) order = {order, $sformatf("%0d", afe_order[p][g])};
      $display(
          "tb: lane %0d carries logical lane %0d, skew %0d symbols, pulse %.3f %.3f %.3f %.3f, noise %.3f LSB, start %.3f UI, order %s, ALIGN %0d, Gray %0d, precode %0d",
          p, logical[p], skew_symbols[p], pulse[p][0], pulse[p][1], pulse[p][2], pulse[p][3],
          noise[p], start_phase[p], order, align[p], gray[p], precode[p]);
    end
  endfunction

  // ==========================================================================
  // APB
  // ==========================================================================
  // Inputs change at the falling edge and the response is sampled a quarter
  // period before the rising edge at which the transfer lands
  task automatic transfer(int port, bit write, logic [12:0] addr, logic [31:0] wdata,
                          output logic [31:0] rdata);
    @(negedge clk);
    apb_req[port].psel    = 1'b1;
    apb_req[port].penable = 1'b0;
    apb_req[port].pwrite  = write;
    apb_req[port].paddr   = addr;
    apb_req[port].pwdata  = wdata;
    apb_req[port].pstrb   = write ? 4'hF : 4'h0;
    apb_req[port].pprot   = 3'h0;
    @(negedge clk);
    apb_req[port].penable = 1'b1;
    forever begin
      #(SAMPLE_DELAY);
      if (apb_rsp[port].pready === 1'b1) break;
      @(negedge clk);
    end
    landing_edge = edge_count + 1;
    rdata = apb_rsp[port].prdata;
    if (apb_rsp[port].pslverr !== 1'b0) begin
      fail($sformatf(
           "port %0d %s 0x%03h: pslverr %b",
           port,
           write ? "write" : "read",
           addr,
           apb_rsp[port].pslverr
           ));
    end
    @(negedge clk);
    apb_req[port].psel    = 1'b0;
    apb_req[port].penable = 1'b0;
  endtask

  task automatic write(int port, logic [12:0] addr, logic [31:0] wdata);
    logic [31:0] ignored;
    transfer(port, 1'b1, addr, wdata, ignored);
  endtask

  task automatic read(int port, logic [12:0] addr, output logic [31:0] rdata);
    transfer(port, 1'b0, addr, '0, rdata);
  endtask

  task automatic wait_clocks(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_until(int edge_number);
    while (edge_count < edge_number) @(negedge clk);
  endtask

  // ==========================================================================
  // Receiver bring-up
  // ==========================================================================
  function automatic logic [31:0] tap_word(int half);
    logic [31:0] word;
    for (int k = 0; k < 4; k++) word[8*k+:8] = 8'(TAPS[4*half+k]);
    return word;
  endfunction

  function automatic logic [31:0] order_word(int p);
    logic [31:0] word;
    word = '0;
    for (int g = 0; g < GROUPS; g++) word[4*g+:4] = 4'(afe_order[p][g]);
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

  // As the receiver lock tests bring a link up. The loop takes over at an
  // unwrapped code of 64, the middle of the slip window, reached in two
  // steps because a single step of 64 reads as -64.
  task automatic bring_up(int p);
    logic [31:0] status;
    write(p, RX_MODE, (gray[p] ? RX_MODE_GRAY : 0) | (precode[p] ? RX_MODE_PRECODE : 0));
    write(p, RX_ORDER, order_word(p));
    write(p, RX_FFE_TAP_LO, tap_word(0));
    write(p, RX_FFE_TAP_HI, tap_word(1));
    write(p, RX_FFE_CTRL, (32'(FFE_CURSOR) << 8) | 32'(FFE_SHIFT));
    write(p, RX_DFE, 32'(8'(DFE_H1)));
    write(p, RX_CTRL, RX_CTRL_DP_RESET | RX_CTRL_APPLY);
    write(p, RX_ALIGN, 32'(align[p]));
    write(p, RX_CTRL, '0);
    wait_clocks(10);
    write(p, RX_CDR_MANUAL, 32);
    wait_clocks(2);
    write(p, RX_CDR_MANUAL, 64);
    wait_clocks(10);
    write(p, RX_CDR_CTRL, loop_word());
    takeover_edge[p] = edge_count;

    do begin
      read(p, RX_STATUS, status);
      if (edge_count > takeover_edge[p] + LOCK_LIMIT) begin
        stop($sformatf(
             "receiver %0d shows no CDR_LOCKED %0d clocks after the loop took over", p, LOCK_LIMIT
             ));
      end
      wait_clocks(range(5, 30));
    end while ((status & RX_STATUS_CDR_LOCKED) == 0);
    locked_edge[p] = edge_count;
    $display("tb: receiver %0d locked %0d clocks after takeover", p,
             locked_edge[p] - takeover_edge[p]);
  endtask

  task automatic track(int p);
    wait_until(locked_edge[p] + SETTLE_CLOCKS);
    fr_system_track(system, p);
  endtask

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  // The AFE word captured at edge t + 1 is built after edge t from the code
  // the receiver drove after edge t - 1, which the model applies at once for
  // an AFE latency of 2
  function automatic void drive_afe(int p);
    if (fr_system_feed(system, p) != 0) fail($sformatf("lane %0d sent symbols of its own", p));
    fr_afe_step(receiver[p], int'(code_before[p]));
    fr_system_sampled(system, p);
    backward_history[p].push_back(int'(fr_system_get(system, "backward_slips", p)));
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < GROUP_SAMPLES; j++) begin
        adc_sample[p][g][j] = ADC_W'(fr_afe_sample(receiver[p], g, j));
      end
    end
    code_before[p] = pi_code[p];
  endfunction

  // Eight valid rx_data words of a receiver make one lane word, the first
  // word in the low bits, and the lane word is valid for one clock
  function automatic void gather_lanes();
    lane_valid = '0;
    for (int p = 0; p < RECEIVERS; p++) begin
      if (rx_valid[p] !== 1'b1) continue;
      gather[p][WORD_BITS*gathered[p]+:WORD_BITS] = rx_data[p];
      gathered[p]++;
      if (gathered[p] < RX_WORDS) continue;
      gathered[p]   = 0;
      lane_data[p]  = gather[p];
      lane_valid[p] = 1'b1;
      for (int c = 0; c < LANE_CHUNKS; c++) fr_system_lane_chunk(system, p, c, gather[p][32*c+:32]);
      fr_system_lane_word(system, p, edge_count + 1);
    end
  endfunction

  function automatic void check_output();
    int added;
    if (!rst_n) return;
    if ($isunknown(fec_valid)) begin
      fail("fec_valid is unknown");
      return;
    end
    if (!fec_valid) begin
      require(fec_data == '0 && !fec_start && !fec_marker && fec_uncorrectable == '0,
              "fec_data, fec_start, fec_marker or fec_uncorrectable nonzero with fec_valid low");
      return;
    end
    output_words++;
    if (fast) begin
      fail("an output word while a lane loses symbols");
      return;
    end
    if (!checking) return;
    if (!synced && !fec_start) return;
    synced = 1'b1;
    if (fec_start) pair_started = 1'b1;
    for (int c = 0; c < OUTPUT_CHUNKS; c++) begin
      fr_system_output_chunk(system, c, 32'(fec_data >> (32 * c)));
    end
    added = fr_system_output_word(system, edge_count, int'(fec_start), int'(fec_marker),
                                  int'(fec_uncorrectable));
    if (fr_system_get(system, "in_pair", 0) == 0) begin
      last_word_edge = edge_count;
      pair_done      = 1'b1;
    end
    drain_messages();
  endfunction

  task automatic cycle_loop();
    forever begin
      @(negedge clk);
      edge_count++;
      for (int p = 0; p < RECEIVERS; p++) begin
        if (!rst_n) fr_rx_reset(receiver[p]);
        drive_afe(p);
      end
      gather_lanes();
      check_output();
      if (edge_count > WATCHDOG) stop($sformatf("no end after %0d clocks", WATCHDOG));
      if (edge_count == RESET_CLOCKS) rst_n = 1'b1;
    end
  endtask

  // ==========================================================================
  // FEC checks
  // ==========================================================================
  // The CLEAR and the RESTART land in the gap after a pair's last word
  // when the lanes are aligned, so that no pair's counts straddle the CLEAR.
  // With in_pair the RESTART waits for the next pair's first word and lands
  // while that pair is presented, when the pair after it is being gathered.
  task automatic restart(bit in_pair);
    logic [31:0] status;
    int          asked;
    read(FEC_PORT, FEC_STATUS, status);
    if ((status & FEC_STATUS_ALIGNED) != 0) begin
      pair_done = 1'b0;
      asked     = edge_count;
      while (!pair_done && edge_count < asked + 4 * PAIR_CLOCKS) wait_clocks(1);
      require(pair_done, "aligned, but no pair presented");
      wait_until(last_word_edge + SNAPSHOT_DELAY);
    end
    fr_system_clear(system);
    write(FEC_PORT, FEC_CNT_CTRL, FEC_CNT_CLEAR);
    clear_edge = landing_edge;
    if (in_pair) begin
      pair_started = 1'b0;
      asked        = edge_count;
      while (!pair_started && edge_count < asked + 2 * PAIR_CLOCKS) wait_clocks(1);
      require(pair_started, "no pair presented after the CLEAR");
    end
    write(FEC_PORT, FEC_CTRL, FEC_CTRL_CORRECT | FEC_CTRL_INDICATE | FEC_CTRL_RESTART);
    restart_edge = edge_count;
    fr_system_restart(system, restart_edge, DRAIN_CLOCKS);
    $display("tb: RESTART at edge %0d, landed at edge %0d", restart_edge, landing_edge);
    if (in_pair) begin
      require(fr_system_get(system, "held_pair", 0) >= 0, $sformatf(
              "the RESTART at edge %0d landed after the last word of the pair it was meant for",
              landing_edge));
      $display("tb: RESTART landed while pair %0d was presented", fr_system_get(
               system, "held_pair", 0));
    end
  endtask

  task automatic wait_aligned();
    logic [31:0] status;
    wait_clocks(RESTART_GUARD);
    read(FEC_PORT, FEC_STATUS, status);
    require((status & FEC_STATUS_ALIGNED) == 0, "still aligned after RESTART");
    do begin
      wait_clocks(range(20, 60));
      read(FEC_PORT, FEC_STATUS, status);
      if (edge_count > restart_edge + ALIGN_LIMIT) begin
        stop($sformatf("STATUS 0x%0h, not aligned %0d clocks after RESTART", status, ALIGN_LIMIT));
      end
    end while ((status & FEC_STATUS_ALIGNED) == 0);
    aligned_edge = edge_count;
    require(status == FEC_STATUS_ALL, $sformatf("STATUS 0x%0h when aligned, 0x7 expected", status));
    $display("tb: aligned %0d clocks after RESTART (%.2f marker periods)",
             aligned_edge - restart_edge, real'(aligned_edge - restart_edge) / PERIOD_CLOCKS);
  endtask

  // Every lane must have found a marker on the reset period and be waiting
  // in confirm for the next one, 1,024 pairs on, when the RESTART brings in
  // the short period
  task automatic wait_confirm();
    logic [31:0] status;
    int          confirming;
    int          limit;
    limit = 0;
    foreach (locked_edge[p]) if (locked_edge[p] > limit) limit = locked_edge[p];
    limit += CONFIRM_LIMIT;
    do begin
      if (edge_count > limit) begin
        stop($sformatf(
             "not every lane in confirm %0d clocks after the receivers locked", CONFIRM_LIMIT));
      end
      wait_clocks(range(20, 60));
      confirming = 0;
      for (int p = 0; p < RECEIVERS; p++) begin
        read(FEC_PORT, FEC_LANE_STATUS + 13'(4 * p), status);
        if (status[1:0] == 2'(LOCK_CONFIRM)) confirming++;
      end
    end while (confirming < RECEIVERS);
  endtask

  task automatic show_lane_status();
    logic [31:0] status;
    read(FEC_PORT, FEC_STATUS, status);
    $display("tb: STATUS 0x%0h before RESTART", status);
    for (int p = 0; p < RECEIVERS; p++) begin
      read(FEC_PORT, FEC_LANE_STATUS + 13'(4 * p), status);
      $display("tb: LANE_STATUS[%0d] 0x%08h before RESTART", p, status);
    end
  endtask

  // With one lane losing a symbol at every backward slip, the block must
  // stay unaligned for the whole check, that lane must never lock, and the
  // other lanes must lock on their own lane numbers
  task automatic check_unaligned();
    logic [31:0] status;
    bit          locked_seen[RECEIVERS];
    wait_clocks(RESTART_GUARD);
    foreach (locked_seen[p]) locked_seen[p] = 1'b0;
    while (edge_count < restart_edge + UNALIGNED_CHECK) begin
      read(FEC_PORT, FEC_STATUS, status);
      require((status & FEC_STATUS_ALIGNED) == 0, $sformatf(
              "STATUS 0x%0h, aligned while lane %0d loses symbols", status, fast_lane));
      require(status[1] == 1'b0, $sformatf("STATUS 0x%0h, ALL_LOCKED with lane %0d slipping",
                                           status, fast_lane));
      read(FEC_PORT, FEC_LANE_STATUS + 13'(4 * fast_lane), status);
      require(status[1:0] != 2'(LOCK_LOCKED), $sformatf(
              "lane %0d locked while it loses symbols", fast_lane));
      for (int p = 0; p < RECEIVERS; p++) begin
        if (p == fast_lane) continue;
        read(FEC_PORT, FEC_LANE_STATUS + 13'(4 * p), status);
        if (status[1:0] == 2'(LOCK_LOCKED)) begin
          locked_seen[p] = 1'b1;
          require(int'(status[15:8]) == logical[p], $sformatf(
                  "lane %0d shows lane number %0d, it carries %0d", p, status[15:8], logical[p]));
        end
      end
      wait_clocks(range(20, 60));
    end
    for (int p = 0; p < RECEIVERS; p++) begin
      if (p != fast_lane) require(locked_seen[p], $sformatf("lane %0d never locked", p));
    end
    $display("tb: unaligned for %0d clocks after RESTART (%.2f marker periods)",
             edge_count - restart_edge, real'(edge_count - restart_edge) / PERIOD_CLOCKS);
  endtask

  task automatic check_lane_status();
    logic [31:0] status;
    int          skew;
    while (fr_system_get(system, "first_pair", 0) < 0) wait_clocks(1);
    for (int p = 0; p < RECEIVERS; p++) begin
      read(FEC_PORT, FEC_LANE_STATUS + 13'(4 * p), status);
      skew = int'(fr_system_get(system, "skew", p));
      $display("tb: LANE_STATUS[%0d] 0x%08h, lane %0d, skew %0d clocks, expected lane %0d skew %0d",
               p, status, status[15:8], status[22:16], logical[p], skew);
      require(status[1:0] == 2'(LOCK_LOCKED), $sformatf("lane %0d is not locked", p));
      require(int'(status[15:8]) == logical[p], $sformatf(
              "lane %0d shows lane number %0d, it carries %0d", p, status[15:8], logical[p]));
      require(skew >= 0, $sformatf("lane %0d: no expected skew, its marker was not placed", p));
      require(int'(status[22:16]) == skew, $sformatf(
              "lane %0d shows a skew of %0d clocks, expected %0d", p, status[22:16], skew));
    end
  endtask

  // The snapshot lands in the gap after a pair's last word, once its counts
  // have landed and well before the next pair's
  task automatic take_snapshot();
    pair_done = 1'b0;
    while (!pair_done && !fast) wait_clocks(1);
    if (!fast) wait_until(last_word_edge + SNAPSHOT_DELAY);
    fr_system_mark(system);
    write(FEC_PORT, FEC_CNT_CTRL, FEC_CNT_SNAPSHOT);
    snapshot_edge = landing_edge;
  endtask

  task automatic check_count(logic [12:0] addr, string name, longint expected);
    logic [31:0] value;
    read(FEC_PORT, addr, value);
    $display("tb: %-24s %0d, expected %0d", name, value, expected);
    require(longint'(value) == expected, $sformatf("%s is %0d, expected %0d", name, value, expected
            ));
  endtask

  task automatic check_counters();
    logic   [31:0] low;
    logic   [31:0] high;
    longint        bits;
    check_count(FEC_CNT_PAIRS, "CNT_PAIRS", fr_system_get(system, "expected", EXPECT_PAIRS));
    check_count(FEC_CNT_CW_CORRECTED, "CNT_CW_CORRECTED", fr_system_get(
                system, "expected", EXPECT_CORRECTED));
    check_count(FEC_CNT_CW_UNCORRECTABLE, "CNT_CW_UNCORRECTABLE", fr_system_get(
                system, "expected", EXPECT_UNCORRECTABLE));
    check_count(FEC_CNT_SYMBOLS, "CNT_SYMBOLS", fr_system_get(system, "expected", EXPECT_SYMBOLS));
    read(FEC_PORT, FEC_CNT_BITS_LO, low);
    read(FEC_PORT, FEC_CNT_BITS_HI, high);
    bits = {high[15:0], low};
    $display("tb: %-24s %0d, expected %0d", "CNT_BITS", bits, fr_system_get(system, "expected",
                                                                            EXPECT_BITS));
    require(bits == fr_system_get(system, "expected", EXPECT_BITS) && high[31:16] == 0, $sformatf(
            "CNT_BITS is 0x%08h%08h", high, low));
    for (int l = 0; l < RECEIVERS; l++) begin
      check_count(FEC_CNT_LANE_SYMBOLS + 13'(4 * l), $sformatf("CNT_LANE_SYMBOLS[%0d]", l),
                  fr_system_get(system, "expected", EXPECT_LANE_SYMBOLS + l));
    end
    for (int b = 0; b < HIST_BINS; b++) begin
      check_count(FEC_HIST + 13'(4 * b), $sformatf("HIST[%0d]", b), fr_system_get(
                  system, "expected", EXPECT_HIST + b));
    end

    // No lane may lose its place or its lock in a run that no receiver
    // slipped in
    check_count(FEC_CNT_ALIGN_LOSS, "CNT_ALIGN_LOSS", 0);
    for (int p = 0; p < RECEIVERS; p++) begin
      check_count(FEC_CNT_LOCK_LOSS + 13'(4 * p), $sformatf("CNT_LOCK_LOSS[%0d]", p), 0);
    end
    for (int p = 0; p < RECEIVERS; p++) begin
      logic [31:0] value;
      read(FEC_PORT, FEC_CNT_MISMATCH + 13'(4 * p), value);
      if (!events) $display("tb: %-24s %0d", $sformatf("CNT_MISMATCH[%0d]", p), value);
      if (p == fast_lane) begin
        require(value != 0, $sformatf("no bad marker counted on lane %0d, which loses symbols", p));
      end
    end
    read(FEC_PORT, FEC_CNT_SKEW_ERR, low);
    $display("tb: %-24s %0d", "CNT_SKEW_ERR", low);
  endtask

  // Correction must have been exercised on both sides of the limit
  function automatic void check_injection();
    longint restorable;
    longint beyond;
    restorable = fr_system_get(system, "codewords_within", 0);
    beyond = fr_system_get(system, "codewords_beyond", 0);
    $display(
        "tb: %0d codewords within %0d symbols of the encoded one, %0d beyond, %0d of them miscorrected",
        restorable, fr_fec_pkg::T, beyond, fr_system_get(system, "codewords_miscorrected", 0));
    require(fr_system_get(system, "expected", EXPECT_CORRECTED) >= MINIMUM_PAIRS, $sformatf(
            "only %0d codewords corrected", fr_system_get(system, "expected", EXPECT_CORRECTED)));
    require(beyond > 0 && fr_system_get(system, "expected", EXPECT_UNCORRECTABLE) > 0,
            "no codeword beyond the correction limit was counted");
  endfunction

  // ==========================================================================
  // Lane events
  // ==========================================================================
  function automatic void add_item(string kind, int a, int b, int c, int d);
    if (fr_system_add(system, kind, a, b, c, d) != 0) begin
      stop($sformatf("FEC model refused item %s %0d %0d %0d %0d", kind, a, b, c, d));
    end
  endfunction

  // The lanes with the fewest receiver bit errors so far carry the events, so
  // that a receiver error rarely meets a corrupted marker or a burst. Every
  // event lies beyond the pairs that the model has built. The snapshot taken
  // here lands before the first corrupted marker is checked, so the markers
  // counted up to the next snapshot are those of the events.
  task automatic plan_events();
    logic [31:0] value;
    int          order[RECEIVERS];
    int          pick;
    int          swap;
    int          first;

    for (int p = 0; p < RECEIVERS; p++) order[p] = p;
    for (int i = 0; i < RECEIVERS; i++) begin
      pick = i;
      for (int j = i + 1; j < RECEIVERS; j++) begin
        if (fr_system_get(system, "bit_errors", order[j]) <
            fr_system_get(system, "bit_errors", order[pick]))
          pick = j;
      end
      swap        = order[i];
      order[i]    = order[pick];
      order[pick] = swap;
    end
    within_lane = order[0];
    burst_lane  = order[0];
    single_lane = order[1];
    double_lane = order[2];

    read(FEC_PORT, FEC_MARKER, value);
    require(value == MARKER_RESET, $sformatf("MARKER reads 0x%08h, reset value 0x%08h expected",
                                             value, MARKER_RESET));

    first      = int'(fr_system_get(system, "pairs_built", 0)) + 1;
    event_pair = MARKER_PHASE + AM_PERIOD * ((first - MARKER_PHASE + AM_PERIOD - 1) / AM_PERIOD);
    for (int k = 0; k < MARKER_LOSS - 1; k++) begin
      add_item("marker_bits", event_pair + AM_PERIOD * k, logical[within_lane], MARKER_TOLERANCE, 0);
      add_item("marker_bits", event_pair + AM_PERIOD * k, logical[double_lane],
               MARKER_TOLERANCE + 1, 0);
    end
    add_item("marker_bits", event_pair, logical[single_lane], MARKER_TOLERANCE + 1, 0);
    for (int b = 0; b < BURSTS; b++) begin
      burst_pair[b] = event_pair + BURST_SPACING * (b + 1);
      add_item("burst_bits", burst_pair[b], logical[burst_lane], BURST_FIRST_BIT, BURST_LENGTH[b]);
    end

    write(FEC_PORT, FEC_CNT_CTRL, FEC_CNT_SNAPSHOT);
    events_edge = landing_edge;
    for (int p = 0; p < RECEIVERS; p++) begin
      read(FEC_PORT, FEC_CNT_MISMATCH + 13'(4 * p), mismatch_before[p]);
    end
    $display(
        "tb: events from pair %0d: %0d marker bits flipped on lane %0d, %0d on lane %0d, %0d on lane %0d in %0d markers, bursts of %0d, %0d and %0d bits on lane %0d in pairs %0d, %0d and %0d",
        event_pair, MARKER_TOLERANCE, within_lane, MARKER_TOLERANCE + 1, single_lane,
        MARKER_TOLERANCE + 1, double_lane, MARKER_LOSS - 1, BURST_LENGTH[0], BURST_LENGTH[1],
        BURST_LENGTH[2], burst_lane, burst_pair[0], burst_pair[1], burst_pair[2]);
  endtask

  // Lock and alignment must hold until every event's pair has been presented
  task automatic watch_events();
    logic [31:0] status;
    int          last;
    bit          kept;
    last = burst_pair[BURSTS-1];
    if (event_pair + AM_PERIOD * (MARKER_LOSS - 2) > last) begin
      last = event_pair + AM_PERIOD * (MARKER_LOSS - 2);
    end
    kept = 1'b1;
    while (fr_system_get(system, "pairs_checked", 0) < MINIMUM_PAIRS ||
           fr_system_get(system, "pair", 0) <= last) begin
      if (edge_count > events_edge + 4 * PERIOD_CLOCKS) begin
        stop($sformatf("pair %0d not presented %0d clocks after the events were placed", last + 1,
                       4 * PERIOD_CLOCKS));
      end
      read(FEC_PORT, FEC_STATUS, status);
      if (kept && status != FEC_STATUS_ALL) begin
        fail($sformatf("STATUS 0x%0h during the lane events", status));
        kept = 1'b0;
      end
      for (int p = 0; p < RECEIVERS; p++) begin
        read(FEC_PORT, FEC_LANE_STATUS + 13'(4 * p), status);
        if (kept && (status[1:0] != 2'(LOCK_LOCKED) || int'(status[15:8]) != logical[p])) begin
          fail($sformatf("LANE_STATUS[%0d] 0x%08h during the lane events", p, status));
          kept = 1'b0;
        end
      end
      wait_clocks(range(20, 60));
    end
  endtask

  // Bad markers counted on each lane since a base, against the markers beyond
  // the tolerance as the receivers delivered them
  task automatic check_mismatch(int first_edge);
    logic [31:0] value;
    for (int p = 0; p < RECEIVERS; p++) begin
      read(FEC_PORT, FEC_CNT_MISMATCH + 13'(4 * p), value);
      bad_markers[p] = fr_system_bad_markers(system, p, first_edge, snapshot_edge,
                                             MARKER_TOLERANCE, LANE_COUNT_LATENCY);
      $display("tb: %-24s %0d, expected %0d + %0d bad markers from edge %0d to %0d",
               $sformatf("CNT_MISMATCH[%0d]", p), value, mismatch_before[p], bad_markers[p],
               first_edge, snapshot_edge);
      require(bad_markers[p] >= 0, $sformatf("lane %0d: markers not known", p));
      require(longint'(value) == longint'(mismatch_before[p]) + bad_markers[p], $sformatf(
              "CNT_MISMATCH[%0d] is %0d, expected %0d", p, value,
              longint'(mismatch_before[p]) + bad_markers[p]));
    end
  endtask

  // The markers and bursts must have reached the decoder as injected, with
  // the outcomes they were chosen for
  task automatic check_events();
    int distance;
    int line;
    int outcome;
    int symbols;
    int expected;

    require(bad_markers[within_lane] == 0, $sformatf(
            "%0d bad markers on lane %0d, whose markers are within the tolerance",
            bad_markers[within_lane], within_lane));
    require(bad_markers[single_lane] == 1, $sformatf("%0d bad markers on lane %0d, 1 injected",
                                                     bad_markers[single_lane], single_lane));
    require(bad_markers[double_lane] == MARKER_LOSS - 1, $sformatf(
            "%0d bad markers on lane %0d, %0d injected", bad_markers[double_lane], double_lane,
            MARKER_LOSS - 1));
    for (int k = 0; k < MARKER_LOSS - 1; k++) begin
      distance = fr_system_marker_distance(system, within_lane, event_pair + AM_PERIOD * k);
      $display("tb: marker of pair %0d on lane %0d received %0d bits off", event_pair +
               AM_PERIOD * k, within_lane, distance);
      require(distance == MARKER_TOLERANCE, $sformatf("lane %0d: marker received %0d bits off",
                                                      within_lane, distance));
      distance = fr_system_marker_distance(system, double_lane, event_pair + AM_PERIOD * k);
      $display("tb: marker of pair %0d on lane %0d received %0d bits off", event_pair +
               AM_PERIOD * k, double_lane, distance);
      require(distance == MARKER_TOLERANCE + 1, $sformatf(
              "lane %0d: marker received %0d bits off", double_lane, distance));
    end
    distance = fr_system_marker_distance(system, single_lane, event_pair);
    $display("tb: marker of pair %0d on lane %0d received %0d bits off", event_pair, single_lane,
             distance);
    require(distance == MARKER_TOLERANCE + 1, $sformatf("lane %0d: marker received %0d bits off",
                                                        single_lane, distance));

    for (int b = 0; b < BURSTS; b++) begin
      symbols = (BURST_LENGTH[b] + fr_fec_pkg::SYMBOL_W - 1) / fr_fec_pkg::SYMBOL_W;
      for (int c = 0; c < 2; c++) begin
        expected = c == 0 ? (symbols + 1) / 2 : symbols / 2;
        line     = fr_system_outcome(system, burst_pair[b], c, 0);
        outcome  = fr_system_outcome(system, burst_pair[b], c, 1);
        $display("tb: burst pair %0d codeword %s: %0d symbol errors on the lanes, decoded %0d",
                 burst_pair[b], c == 0 ? "A" : "B", line, outcome);
        require(line == expected, $sformatf(
                "burst pair %0d codeword %0d has %0d symbol errors, %0d expected", burst_pair[b],
                c, line, expected));
        expected = expected <= fr_fec_pkg::T ? expected : -1;
        require(outcome == expected, $sformatf(
                "burst pair %0d codeword %0d decodes to %0d as received, %0d expected",
                burst_pair[b], c, outcome, expected));
      end
    end
  endtask

  // The pair presented when the RESTART landed leaves in full, the pair then
  // being gathered never leaves, and the next pair is the marker pair of the
  // new alignment
  task automatic check_drain();
    longint held;
    longint first;
    held  = fr_system_get(system, "held_pair", 0);
    first = fr_system_get(system, "first_pair", 0);
    $display("tb: pair %0d left in full after the RESTART, %0d more before pair %0d of the new alignment",
             held, fr_system_get(system, "drained", 0), first);
    require(held >= 0 && fr_system_get(system, "held_complete", 0) != 0, $sformatf(
            "pair %0d, presented when the RESTART landed, did not leave in full", held));
    require(fr_system_get(system, "drained", 0) == 0, $sformatf(
            "%0d pairs began after the RESTART", fr_system_get(system, "drained", 0)));
    require(first > held + 1, $sformatf(
            "pair %0d, which was being gathered at the RESTART, left the decoder", held + 1));
  endtask

  task automatic report_receivers();
    logic [31:0] status;
    logic [31:0] forward;
    logic [31:0] backward;
    int expected_backward;
    int skipped;
    for (int p = 0; p < RECEIVERS; p++) begin
      write(p, RX_CNT_CTRL, 32'h1);

      // The snapshot holds the slips of the ADC words captured 11 or more
      // edges before it lands, which the AFE stepped one edge earlier
      expected_backward = backward_history[p][landing_edge-12];
      read(p, RX_CNT_SLIP_FWD, forward);
      read(p, RX_CNT_SLIP_BWD, backward);
      read(p, RX_STATUS, status);
      require((status & RX_STATUS_CDR_LOCKED) != 0, $sformatf("receiver %0d lost CDR_LOCKED", p));
      skipped = int'(fr_system_get(system, "skipped_tracked", p));
      $display(
          "tb: receiver %0d: %0d bits compared, %0d bit errors, %0d symbol errors, %0d forward and %0d backward slips since release, %0d symbols never sampled while tracked",
          p, fr_system_get(system, "compared_bits", p), fr_system_get(system, "bit_errors", p),
          fr_system_get(system, "symbol_errors", p), forward, backward, skipped);
      require(fr_system_get(system, "placed", p) != 0 && fr_system_get(system, "losses", p) == 0,
              $sformatf("receiver %0d lost its place in the sent stream", p));
      require(int'(backward) == expected_backward, $sformatf(
              "receiver %0d counts %0d backward slips, the AFE made %0d", p, backward,
              expected_backward));
      if (p == fast_lane) begin
        require(skipped > 0, $sformatf("receiver %0d at %0d ppm skipped no symbol while tracked", p,
                                       lane_ppm[p]));
      end
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  task automatic run();
    logic [31:0] status;
    int          pairs;

    // Both sides out of reset and the FEC at its marker period. The lane
    // side takes the period at a RESTART, which comes here before any lane
    // word unless the run asks for the period to be taken only after the
    // receivers have locked.
    wait_until(RESET_CLOCKS + 4);
    write(FEC_PORT, FEC_AM_PERIOD, AM_PERIOD);
    if (!late_period)
      write(FEC_PORT, FEC_CTRL, FEC_CTRL_CORRECT | FEC_CTRL_INDICATE | FEC_CTRL_RESTART);
    fork
      bring_up(0);
      bring_up(1);
      bring_up(2);
      bring_up(3);
    join
    fork
      track(0);
      track(1);
      track(2);
      track(3);
    join_none

    // The RESTART follows the locks at once, or in fec_system_late once every
    // lane is in confirm. The first pair checked leaves the decoder at least
    // three marker periods later, past the 3,000 clocks after takeover in
    // which the receiver's lock target lets the loop settle.
    if (late_period) wait_confirm();
    checking = 1'b1;
    show_lane_status();
    restart(1'b0);
    if (fast) begin
      check_unaligned();
    end else begin
      wait_aligned();
      if (events) plan_events();
      check_lane_status();
      if (events) watch_events();
      while (fr_system_get(system, "pairs_checked", 0) < MINIMUM_PAIRS) wait_clocks(10);
    end

    take_snapshot();
    check_counters();

    // A second RESTART, while aligned and with a pair being presented, and a
    // new alignment on clean markers
    if (events) begin
      check_mismatch(events_edge);
      check_events();
      pairs_before_restart = int'(fr_system_get(system, "pairs_checked", 0));
      restart(1'b1);
      wait_aligned();
      check_lane_status();
      check_drain();
      while (fr_system_get(system, "pairs_checked", 0) <= AM_PERIOD) wait_clocks(10);
      take_snapshot();
      check_counters();
      foreach (mismatch_before[p]) mismatch_before[p] = '0;
      check_mismatch(clear_edge);
    end
    report_receivers();
    read(FEC_PORT, FEC_STATUS, status);
    if (fast) begin
      require((status & FEC_STATUS_ALIGNED) == 0, $sformatf("STATUS 0x%0h at the end", status));
    end else begin
      require(status == FEC_STATUS_ALL, $sformatf("STATUS 0x%0h at the end", status));
    end

    drain_messages();
    pairs = int'(fr_system_get(system, "pairs_checked", 0));
    if (fast) begin
      require(output_words == 0, $sformatf("%0d output words", output_words));
    end else if (events) begin
      require(pairs_before_restart >= MINIMUM_PAIRS, $sformatf(
              "%0d pairs checked before the second RESTART, fewer than %0d", pairs_before_restart,
              MINIMUM_PAIRS));
    end else begin
      require(pairs >= MINIMUM_PAIRS, $sformatf(
              "%0d pairs checked, fewer than %0d", pairs, MINIMUM_PAIRS));
    end
    require(fr_system_get(system, "pairs_unknown", 0) == 0,
            "pairs whose received words were not known");
    if (inject) check_injection();
    $display(
        "tb: %0d edges, %0d pairs checked, %0d with corrections, %0d failed, %0d failures in C",
        edge_count, pairs, fr_system_get(system, "pairs_corrected", 0), fr_system_get(
        system, "pairs_failed", 0), fr_system_get(system, "failures", 0));
    failures += int'(fr_system_get(system, "failures", 0));
    if (failures != 0) begin
      $display("TEST FAILED %s %0d: %0d failures", test_name, seed, failures);
      $fatal(1, "%0d failures", failures);
    end
    $display("TEST PASSED %s %0d", test_name, seed);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "fec_system";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    late_period = test_name == "fec_system_late";
    inject      = test_name == "fec_system_errors";
    fast        = test_name == "fec_system_fast";
    events      = test_name == "fec_system_events";
    if (!late_period && !inject && !fast && !events && test_name != "fec_system") begin
      stop($sformatf("no test %s", test_name));
    end
    random_state   = 64'h2545_F491_4F6C_DD1D ^ {32'h0, seed};
    edge_count     = 0;
    failures       = 0;
    messages_shown = 0;
    checking       = 1'b0;
    synced         = 1'b0;
    pair_done      = 1'b0;
    pair_started   = 1'b0;
    last_word_edge = 0;
    output_words   = 0;
    landing_edge   = 0;
    lane_valid     = '0;
    lane_data      = '0;
    for (int p = 0; p < PORTS; p++) apb_req[p] = '0;
    for (int p = 0; p < RECEIVERS; p++) begin
      gathered[p]    = 0;
      gather[p]      = '0;
      code_before[p] = '0;
      adc_sample[p]  = '0;
    end
    choose_lanes();
    build_models();
    show_lanes();

    // A real falling edge of rst_n, so the asynchronous reset acts before
    // the first edge
    rst_n = 1'b1;
    #(SAMPLE_DELAY / 2);
    rst_n = 1'b0;
    for (int p = 0; p < RECEIVERS; p++) drive_afe(p);
    fork
      cycle_loop();
    join_none
    run();
  end

endmodule
