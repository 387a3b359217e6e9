// ============================================================================
// tb_dfe_datapath.sv
// Whole DFE bench against a serial model
// ============================================================================

module tb_dfe_datapath #(
    parameter int unsigned SEED          = 32'h2545_f491,
    parameter int          RANDOM_CLOCKS = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  import fr_pkg::*;

  logic           rst_n;
  logic           in_valid;
  sample_word_t   in_data;
  fr_dp_cfg_t     in_cfg;
  fr_dp_cfg_t     in_next_cfg;
  logic           out_valid;
  decision_word_t out_decision;
  z_word_t        out_z;
  err_word_t      out_err;
  fr_dp_cfg_t     out_cfg;

  fr_dfe u_dfe (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_data     (in_data),
      .in_cfg      (in_cfg),
      .in_next_cfg (in_next_cfg),
      .out_valid   (out_valid),
      .out_decision(out_decision),
      .out_z       (out_z),
      .out_err     (out_err),
      .out_cfg     (out_cfg)
  );

  // --------------------------------------------------------------------------
  // Serial model
  // --------------------------------------------------------------------------
  typedef struct {
    logic       valid;
    int         decision[SYMBOLS];
    int         z[SYMBOLS];
    int         err[SYMBOLS];
    fr_dp_cfg_t cfg;
  } expected_t;

  localparam int MODEL_LEVEL[4] = '{-72, -24, 24, 72};

  function automatic int post_cursor_of(input fr_dp_cfg_t cfg, input int state);
    return (int'($signed(cfg.dfe_h1)) * MODEL_LEVEL[state] + 64) >>> 7;
  endfunction

  function automatic int threshold_of(input fr_dp_cfg_t cfg, input int index, input int state);
    return int'($signed(cfg.thresh[index])) + post_cursor_of(cfg, state);
  endfunction

  function automatic void model_word(input sample_word_t data, input fr_dp_cfg_t cfg,
                                     inout int carry, output expected_t word);
    int previous;
    int sample;
    int decision;
    word.valid = 1'b1;
    word.cfg   = cfg;
    previous   = carry;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      sample = int'($signed(data[symbol]));
      if (cfg.mode.nrz) begin
        decision = (sample >= threshold_of(cfg, 1, previous)) ? 3 : 0;
      end else begin
        decision = 0;
        for (int index = 0; index < 3; index++) begin
          if (sample >= threshold_of(cfg, index, previous)) decision++;
        end
      end
      word.decision[symbol] = decision;
      word.z[symbol]        = sample - post_cursor_of(cfg, previous);
      word.err[symbol]      = word.z[symbol] - MODEL_LEVEL[decision];
      previous              = decision;
    end
    carry = previous;
  endfunction

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  expected_t pending;
  int        model_carry = 0;
  int        words_checked = 0;

  task automatic compare(input expected_t target);
    int decision;
    int z;
    int err;
    if (out_valid !== target.valid) begin
      errors++;
      $error("datapath: out_valid %b, expected %b", out_valid, target.valid);
      return;
    end
    if (!target.valid) return;
    words_checked++;
    if (out_cfg !== target.cfg) begin
      errors++;
      $error("datapath: out_cfg differs from the word's own set");
    end
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      decision = int'(out_decision[symbol]);
      z = int'($signed(out_z[symbol]));
      err = int'($signed(out_err[symbol]));
      if (decision != target.decision[symbol] || z != target.z[symbol] ||
          err != target.err[symbol]) begin
        errors++;
        $error("datapath word %0d symbol %0d: d %0d z %0d e %0d, expected d %0d z %0d e %0d",
               words_checked, symbol, decision, z, err, target.decision[symbol], target.z[symbol],
               target.err[symbol]);
      end
    end
  endtask

  // A word sampled at edge t is on the outputs after edge t+1 and is sampled
  // downstream at edge t+2
  initial begin
    expected_t target;
    pending.valid = 1'b0;
    forever begin
      @(posedge clk);
      target = pending;
      if (!rst_n) begin
        pending.valid = 1'b0;
        target.valid  = 1'b0;
        model_carry   = 0;
      end else if (in_valid) begin
        model_word(in_data, in_cfg, model_carry, pending);
      end else begin
        pending.valid = 1'b0;
      end
      #1;
      compare(target);
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------
  int unsigned random_state = SEED;

  function automatic int unsigned next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  function automatic int random_range(input int low, input int high);
    return low + int'(next_random() % unsigned'(high - low + 1));
  endfunction

  function automatic sample_t saturate(input int value);
    if (value > 127) return 8'sd127;
    if (value < -128) return -8'sd128;
    return sample_t'(value);
  endfunction

  function automatic fr_dp_cfg_t random_cfg();
    logic [$bits(fr_dp_cfg_t)-1:0] bits;
    for (int bit_index = 0; bit_index < $bits(fr_dp_cfg_t); bit_index += 32) begin
      bits = (bits << 32) | $bits(fr_dp_cfg_t)'(next_random());
    end
    return fr_dp_cfg_t'(bits);
  endfunction

  function automatic fr_dp_cfg_t link_cfg(input int h1, input logic nrz);
    fr_dp_cfg_t cfg;
    cfg           = random_cfg();
    cfg.mode.nrz  = nrz;
    cfg.dfe_h1    = COEF_W'(h1);
    cfg.thresh[0] = SAMPLE_W'(-48 + random_range(-4, 4));
    cfg.thresh[1] = SAMPLE_W'(random_range(-4, 4));
    cfg.thresh[2] = SAMPLE_W'(48 + random_range(-4, 4));
    return cfg;
  endfunction

  function automatic fr_dp_cfg_t directed_cfg(input int h1, input int t0, input int t1,
                                              input int t2, input logic nrz);
    fr_dp_cfg_t cfg;
    cfg           = random_cfg();
    cfg.mode.nrz  = nrz;
    cfg.dfe_h1    = COEF_W'(h1);
    cfg.thresh[0] = SAMPLE_W'(t0);
    cfg.thresh[1] = SAMPLE_W'(t1);
    cfg.thresh[2] = SAMPLE_W'(t2);
    return cfg;
  endfunction

  // A PAM4 or NRZ line through a 1-tap post-cursor channel with bounded noise
  int line_previous = 0;

  function automatic sample_word_t line_word(input fr_dp_cfg_t cfg, input int noise);
    int level;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      level = cfg.mode.nrz ? 3 * random_range(0, 1) : random_range(0, 3);
      line_word[symbol] = saturate(
          MODEL_LEVEL[level] + post_cursor_of(cfg, line_previous) + random_range(-noise, noise));
      line_previous = level;
    end
  endfunction

  // The bench stands in for the last FFE stage, so a word shows its settings
  // on in_next_cfg one clock before it reaches the other inputs.
  logic         staged_reset_n = 1'b0;
  logic         staged_valid = 1'b0;
  sample_word_t staged_data = '0;
  fr_dp_cfg_t   staged_cfg = '0;

  task automatic drive(input logic reset_n, input logic valid, input sample_word_t data,
                       input fr_dp_cfg_t cfg);
    @(negedge clk);
    rst_n          = staged_reset_n;
    in_valid       = staged_valid;
    in_data        = staged_data;
    in_cfg         = staged_cfg;
    in_next_cfg    = cfg;
    staged_reset_n = reset_n;
    staged_valid   = valid;
    staged_data    = data;
    staged_cfg     = cfg;
  endtask

  task automatic drive_bubble();
    drive(1'b1, 1'b0, sample_word_t'({SYMBOLS{next_random()}}), random_cfg());
  endtask

  // --------------------------------------------------------------------------
  // Directed and random traffic
  // --------------------------------------------------------------------------
  localparam int H1_CASES[9] = '{0, 77, -77, 127, -128, 8, -8, 24, 1};

  initial begin
    sample_word_t data;
    fr_dp_cfg_t   cfg;
    int           words;
    done        = 1'b0;
    errors      = 0;
    rst_n       = 1'b0;
    in_valid    = 1'b0;
    in_data     = '0;
    in_cfg      = '0;
    in_next_cfg = '0;

    // Reset with traffic on the input
    repeat (3) drive(1'b0, 1'b1, sample_word_t'({SYMBOLS{next_random()}}), random_cfg());

    // Sweeps of every sample value over settings at and beyond their limits
    words = (256 + SYMBOLS - 1) / SYMBOLS;
    for (int nrz = 0; nrz < 2; nrz++) begin
      for (int h1_case = 0; h1_case < 9; h1_case++) begin
        for (int threshold_case = 0; threshold_case < 4; threshold_case++) begin
          case (threshold_case)
            0: cfg = directed_cfg(H1_CASES[h1_case], -48, 0, 48, nrz[0]);
            1: cfg = directed_cfg(H1_CASES[h1_case], -128, 127, 0, nrz[0]);
            2: cfg = directed_cfg(H1_CASES[h1_case], 48, -48, 0, nrz[0]);
            default: cfg = directed_cfg(H1_CASES[h1_case], 5, 5, 5, nrz[0]);
          endcase
          for (int word = 0; word < words; word++) begin
            for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
              data[symbol] = sample_t'((word * SYMBOLS + symbol) * (2 * threshold_case + 1) - 128);
            end
            drive(1'b1, 1'b1, data, cfg);
          end
        end
      end
    end

    // Samples on the shifted thresholds themselves
    for (int word = 0; word < 200; word++) begin
      cfg = (word % 2 == 0) ? link_cfg(random_range(-128, 127), 1'(word % 3 == 0)) : random_cfg();
      for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
        data[symbol] = saturate(threshold_of(cfg, random_range(0, 2), random_range(0, 3)));
      end
      drive(1'b1, 1'b1, data, cfg);
    end

    // Line traffic with bubbles, mode switches and resets
    for (int clock = 0; clock < RANDOM_CLOCKS; clock++) begin
      if (clock == RANDOM_CLOCKS / 3 || clock == 2 * RANDOM_CLOCKS / 3) begin
        repeat (random_range(1, 3)) drive(1'b0, 1'b1, line_word(cfg, 10), cfg);
        line_previous = 0;
      end
      if (next_random() % 5 == 0) begin
        drive_bubble();
      end else begin
        case (next_random() % 8)
          0: cfg = random_cfg();
          1, 2: cfg = link_cfg(random_range(0, 100), 1'b1);
          default: cfg = link_cfg(random_range(-20, 100), 1'b0);
        endcase
        drive(1'b1, 1'b1, line_word(cfg, 12), cfg);
      end
    end

    repeat (3) drive_bubble();
    $display("datapath %0d symbols: %0d words, %0d errors", SYMBOLS, words_checked, errors);
    done = 1'b1;
  end

endmodule
