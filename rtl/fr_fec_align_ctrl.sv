// ============================================================================
// fr_fec_align_ctrl.sv
// Lane alignment controller of the deskew
// ============================================================================

module fr_fec_align_ctrl
  import fr_fec_pkg::*;
#(
    parameter  int WIDTH   = LANE_BITS,
    parameter  int DEPTH   = FIFO_DEPTH,
    parameter  int SKEW    = SKEW_WORDS,
    localparam int ADDR_W  = $clog2(DEPTH),
    localparam int SHIFT_W = $clog2(WIDTH),
    localparam int TIMER_W = $clog2(DEPTH)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [RUN_W-1:0]                     uncorrectable_run,
    input  logic                                 restart,
    input  logic [LANES-1:0]                     tag_valid,
    input  logic [LANES-1:0][        ADDR_W-1:0] tag_address,
    input  logic [LANES-1:0][       SHIFT_W-1:0] tag_offset,
    input  logic [LANES-1:0][MARKER_COUNT_W-1:0] tag_count,
    input  logic [LANES-1:0]                     locked,
    input  logic [LANES-1:0][ LANE_NUMBER_W-1:0] lane_number,
    input  logic                                 pair_valid,
    input  logic                                 pair_uncorrectable,
    input  logic [LANES-1:0]                     overflow_write,
    output logic                                 aligned,
    output logic                                 ending,
    output logic                                 start,
    output logic [LANES-1:0][        ADDR_W-1:0] start_address,
    output logic [LANES-1:0][       SHIFT_W-1:0] offset,
    output logic [LANES-1:0][        LANE_W-1:0] logical,
    output logic                                 search,
    output logic                                 end_alignment,
    output logic [LANES-1:0][       TIMER_W-1:0] skew,
    output logic                                 align_loss,
    output logic                                 skew_error,
    output logic                                 overflow
);

  typedef enum logic [1:0] {
    WAITING = 2'd0,
    ATTEMPT = 2'd1,
    ALIGNED = 2'd2
  } state_e;

  typedef logic [TIMER_W-1:0] timer_t;
  typedef logic [MARKER_COUNT_W-1:0] count_t;

  state_e             state;

  // --------------------------------------------------------------------------
  // Lane map
  // --------------------------------------------------------------------------
  // A lane counts as released once its lock shows anything but locked after
  // the last search command. Until then its status and tags can still be the
  // ones from before the command.
  logic   [LANES-1:0] released;
  logic               map_ok;
  logic               ready;

  always_comb begin
    map_ok = 1'b1;
    for (int p = 0; p < LANES; p++) begin
      if (32'(lane_number[p]) >= LANES) map_ok = 1'b0;
      for (int q = p + 1; q < LANES; q++) begin
        if (lane_number[p] == lane_number[q]) map_ok = 1'b0;
      end
    end
  end

  assign ready = &locked && &released && map_ok;

  // --------------------------------------------------------------------------
  // End of alignment
  // --------------------------------------------------------------------------
  logic [RUN_W-1:0] run_count;
  logic [RUN_W-1:0] run_next;
  logic             run_ends;

  assign run_next = run_count + 1'b1;
  assign run_ends = state == ALIGNED && pair_valid && pair_uncorrectable &&
      uncorrectable_run != '0 && run_next == uncorrectable_run;

  assign ending = state == ALIGNED && (!(&locked) || |overflow_write || run_ends || restart);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_count <= '0;
    end else if (state != ALIGNED || ending) begin
      run_count <= '0;
    end else if (pair_valid) begin
      run_count <= pair_uncorrectable ? run_next : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Attempt
  // --------------------------------------------------------------------------
  // Clock 0 of an attempt is the clock of its first tag, and tags of one
  // clock are taken together. The attempt closes at clock SKEW.
  logic                            opening;
  logic                            judging;
  timer_t                          timer;
  timer_t                          now;
  count_t                          first_count;
  count_t                          expected;
  logic   [LANES-1:0]              seen;
  logic   [LANES-1:0]              seen_before;
  logic   [LANES-1:0]              seen_after;
  logic   [LANES-1:0]              conflict;
  logic                            failed;
  logic   [LANES-1:0][ ADDR_W-1:0] held_address;
  logic   [LANES-1:0][SHIFT_W-1:0] held_offset;
  logic   [LANES-1:0][TIMER_W-1:0] held_skew;

  assign opening = state == WAITING && ready && |tag_valid && !restart;
  assign judging = opening || (state == ATTEMPT && ready && !restart);
  assign now = opening ? '0 : timer + 1'b1;
  assign seen_before = opening ? '0 : seen;
  assign seen_after = seen_before | tag_valid;

  // Count of the lowest lane with a tag opens the attempt
  always_comb begin
    expected = first_count;
    if (opening) begin
      for (int p = LANES - 1; p >= 0; p--) begin
        if (tag_valid[p]) expected = tag_count[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      conflict[p] = tag_valid[p] && (seen_before[p] || tag_count[p] != expected);
    end
  end

  assign start  = judging && !(|conflict) && &seen_after;
  assign failed = judging && (|conflict || (!(&seen_after) && now == timer_t'(SKEW)));

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      start_address[p] = tag_valid[p] ? tag_address[p] : held_address[p];
    end
  end

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= WAITING;
      released    <= '0;
      timer       <= '0;
      first_count <= '0;
      seen        <= '0;
    end else begin
      if (restart || ending) begin
        released <= '0;
      end else begin
        released <= released | ~locked;
      end

      if (restart || ending || failed || (state == ATTEMPT && !ready)) begin
        state <= WAITING;
        seen  <= '0;
      end else if (start) begin
        state <= ALIGNED;
        seen  <= '0;
      end else if (judging) begin
        state       <= ATTEMPT;
        timer       <= now;
        first_count <= expected;
        seen        <= seen_after;
      end
    end
  end

  // Tag fields of an attempt steer data only and need no reset
  always_ff @(posedge clk) begin
    for (int p = 0; p < LANES; p++) begin
      if (judging && tag_valid[p]) begin
        held_address[p] <= tag_address[p];
        held_offset[p]  <= tag_offset[p];
        held_skew[p]    <= now;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Alignment
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned <= 1'b0;
      offset  <= '0;
      logical <= '0;
      skew    <= '0;
    end else begin
      if (start) begin
        aligned <= 1'b1;
      end else if (ending) begin
        aligned <= 1'b0;
      end

      if (start) begin
        for (int p = 0; p < LANES; p++) begin
          offset[p]  <= tag_valid[p] ? tag_offset[p] : held_offset[p];
          logical[p] <= LANE_W'(lane_number[p]);
          skew[p]    <= tag_valid[p] ? now : held_skew[p];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Commands and events
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search        <= 1'b0;
      end_alignment <= 1'b0;
      align_loss    <= 1'b0;
      skew_error    <= 1'b0;
      overflow      <= 1'b0;
    end else begin
      search        <= restart || ending;
      end_alignment <= ending;
      align_loss    <= ending && !restart;
      skew_error    <= failed;
      overflow      <= state == ALIGNED && |overflow_write;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SKEW < DEPTH)
    else $error("fr_fec_align_ctrl needs SKEW below DEPTH");
  end

  a_aligned_state :
  assert property (@(posedge clk) disable iff (!rst_n) aligned == (state == ALIGNED));

  a_start_not_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !aligned);

  a_start_equal_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> ready && (state == WAITING || first_count == expected));

  a_start_within_skew :
  assert property (@(posedge clk) disable iff (!rst_n) judging |-> 32'(now) <= SKEW);

  a_start_each_lane_once :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (seen_before & tag_valid) == '0);

  // Count of every lane's tag as taken by the attempt
  count_t [LANES-1:0] held_count;

  always_ff @(posedge clk) begin
    for (int p = 0; p < LANES; p++) begin
      if (judging && tag_valid[p]) held_count[p] <= tag_count[p];
    end
  end

  for (genvar p = 0; p < LANES; p++) begin : g_lane_checks
    a_start_lane_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        start |-> (tag_valid[p] ? tag_count[p] : held_count[p]) == expected);

    a_start_lane_skew :
    assert property (@(posedge clk) disable iff (!rst_n)
        start |-> 32'(tag_valid[p] ? now : held_skew[p]) <= SKEW);
  end

  a_aligned_locked :
  assert property (@(posedge clk) disable iff (!rst_n) aligned && !ending |-> &locked);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(start && failed));

  a_end_searches :
  assert property (@(posedge clk) disable iff (!rst_n) end_alignment |-> search);
`endif

endmodule
