// ============================================================================
// tb_slip.sv
// Random traffic through the slip proof harness
// ============================================================================

module tb_slip;
  import fr_pkg::*;

  localparam int CLOCKS = 40000;
  localparam int INDEX_W = SAMPLE_W - 1;

  logic                                                      clk = 1'b0;
  logic                                                      reset_request = 1'b0;
  logic                                                      valid_request = 1'b0;
  logic                                                      forward_request = 1'b0;
  logic                                                      backward_request = 1'b0;
  fr_dp_cfg_t                                                cfg_request = '0;
  logic       [ALIGN_W-1:0]                                  align = '0;
  logic       [INDEX_W-1:0]                                  first_index = '0;
  logic       [ GROUPS-1:0][GROUP_SAMPLES-1:0][SAMPLE_W-1:0] bubble_data = '0;

  always #5 clk = ~clk;

  slip_formal u_harness (
      .clk             (clk),
      .reset_request   (reset_request),
      .valid_request   (valid_request),
      .forward_request (forward_request),
      .backward_request(backward_request),
      .cfg_request     (cfg_request),
      .align           (align),
      .first_index     (first_index),
      .bubble_data     (bubble_data)
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  function automatic void shuffle_order();
    int order[GROUPS];
    for (int group = 0; group < GROUPS; group++) order[group] = group;
    order.shuffle();
    for (int group = 0; group < GROUPS; group++) begin
      cfg_request.order[group] = GROUP_IDX_W'(order[group]);
    end
  endfunction

  int forward_run;

  task automatic drive();
    int roll;
    roll          = $urandom_range(0, 999);
    reset_request = reset_request ? $urandom_range(0, 2) != 0 : roll == 0;
    valid_request = $urandom_range(0, 9) != 0;
    align         = ALIGN_W'($urandom_range(0, SYMBOLS - 1));
    first_index   = INDEX_W'($urandom);
    bubble_data   = {GROUPS * GROUP_SAMPLES{8'($urandom)}};
    if ($urandom_range(0, 31) == 0) shuffle_order();

    // Mostly isolated slips, with runs of forward slips now and then
    if (forward_run > 0) begin
      forward_run--;
      forward_request  = 1'b1;
      backward_request = 1'b0;
    end else begin
      roll             = $urandom_range(0, 99);
      forward_request  = roll < 10;
      backward_request = roll >= 90;
      if (roll == 50) forward_run = $urandom_range(1, 2 * SYMBOLS);
    end
  endtask

  // --------------------------------------------------------------------------
  // Counts
  // --------------------------------------------------------------------------
  int words;
  int drops;
  int gaps;
  int resets;

  always @(posedge clk) begin
    if (u_harness.rst_n) begin
      words += int'(u_harness.out_valid);
      drops += int'(u_harness.out_dropped);
      gaps += int'(u_harness.out_valid && u_harness.gap_delivered);
    end
    resets += int'(reset_request && !u_harness.reset_seen);
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    shuffle_order();

    // Resets before traffic
    // The harness holds rst_n low from time 0, so from a random start no
    // asynchronous reset fires before the first edge, whose assertion attempts
    // then sample the start state. Force rst_n high until time 1 to give every
    // register a falling edge first.
    force u_harness.rst_n = 1'b1;
    #1 release u_harness.rst_n;
    repeat (2) @(posedge clk);
    #1 reset_request = 1'b1;
    repeat (2) @(posedge clk);
    #1 reset_request = 1'b0;

    for (int clock = 0; clock < CLOCKS; clock++) begin
      @(posedge clk);
      #1 drive();
    end
    @(posedge clk);
    $display("words %0d drops %0d gap words %0d", words, drops, gaps);
    if (drops > 0 && gaps > 0 && u_harness.reset_seen && u_harness.bubble_seen) begin
      $display("PASS tb_slip %0d", SYMBOLS);
    end else begin
      $display("FAIL tb_slip %0d: a case was not reached", SYMBOLS);
      $fatal(1);
    end
    $finish;
  end

endmodule
