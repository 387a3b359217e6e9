// ============================================================================
// progress_formal.sv
// Proof harness of the update within one cycle
// ============================================================================

module progress_formal
  import fr_cal_pkg::*;
(
    input logic               clk,
    input logic               reset_request,
    input logic               datapath_reset_request,
    input fr_cal_cfg_t        cfg,
    input fr_cal_code_write_t code_write,
    input count_set_t         count
);

  localparam int DECIDE_START = DECIDE_LATENCY - 2;

  typedef logic [GUARD_LIMIT_W-1:0] guard_limit_t;

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------
  logic initialized = 1'b0;
  logic sys_rst_n;
  logic rst_n;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  assign sys_rst_n = initialized && !reset_request;
  assign rst_n     = sys_rst_n && !datapath_reset_request;

  // --------------------------------------------------------------------------
  // Update unit
  // --------------------------------------------------------------------------
  logic           take;
  logic           first;
  order_t         order;
  code_set_t      skew_code;
  fr_cal_decide_t decide;
  fr_cal_status_t status;

  fr_cal_update u_update (
      .clk       (clk),
      .sys_rst_n (sys_rst_n),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .code_write(code_write),
      .count     (count),
      .take      (take),
      .first     (first),
      .order     (order),
      .skew_code (skew_code),
      .decide    (decide),
      .status    (status)
  );

  // --------------------------------------------------------------------------
  // Conditions
  // --------------------------------------------------------------------------
  // ENABLE is free and FREEZE stays clear. The settle length, both block
  // lengths, ACQ.UPDATES and the guard window hold one value for the whole
  // run, so that the cycle length is fixed for each mode.
  fr_cal_cfg_t last_cfg;

  always_ff @(posedge clk) begin
    last_cfg <= cfg;
  end

  always_comb begin
    assume (!cfg.freeze);
    assume (!code_write.valid || !cfg.enable);
    if (initialized) begin
      assume (cfg.settle == last_cfg.settle);
      assume (cfg.acq.block_log2 == last_cfg.acq.block_log2);
      assume (cfg.track.block_log2 == last_cfg.track.block_log2);
      assume (cfg.acq_updates == last_cfg.acq_updates);
      assume (cfg.guard_low == last_cfg.guard_low);
      assume (cfg.guard_high == last_cfg.guard_high);
    end
  end

  // Update count and mode, as the controller keeps them
  logic           enable_before;
  logic           cycle_start;
  logic     [7:0] updates;
  logic           tracking;
  int             block_log2;
  int             cycle_length;

  assign cycle_start  = cfg.enable && (!enable_before || u_update.apply);
  assign tracking     = updates >= cfg.acq_updates;
  assign block_log2   = int'(tracking ? cfg.track.block_log2 : cfg.acq.block_log2);
  assign cycle_length = int'(cfg.settle) + (1 << block_log2) + DECIDE_LATENCY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_before <= 1'b0;
      updates       <= '0;
    end else begin
      enable_before <= cfg.enable;
      if (cfg.enable && !enable_before) begin
        updates <= '0;
      end else if (u_update.apply && updates != '1) begin
        updates <= updates + 1'b1;
      end
    end
  end

  // The guard is met, every count of every block inside the window of its
  // mode
  logic guard_met;

  always_comb begin
    int pairs;
    pairs     = 1 << (block_log2 + GROUP_SAMPLES_LOG2);
    guard_met = 1'b1;
    for (int k = 0; k < GROUPS; k++) begin
      if (int'(cfg.guard_low) * pairs > 256 * int'(count[k]) ||
          256 * int'(count[k]) > int'(cfg.guard_high) * pairs) begin
        guard_met = 1'b0;
      end
    end
    assume (guard_met);
  end

  // --------------------------------------------------------------------------
  // Update within one cycle
  // --------------------------------------------------------------------------
  // The wait counts the edges since ENABLE was first seen or since the last
  // update. The first decide edge after the set of ENABLE and every later
  // one comes cycle_length edges after its start.
  int waited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= 0;
    end else if (!cfg.enable || cycle_start) begin
      waited <= 0;
    end else begin
      waited <= waited + 1;
    end
  end

  a_update_within_cycle :
  assert property (@(posedge clk) !rst_n || waited < cycle_length);

  // Simulation form, for the update unit's own assertions
`ifndef SYNTHESIS
  a_update_comes :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycle_start ##1 (cfg.enable && !u_update.apply) [* 1:$] |-> waited < cycle_length);
`endif

  // Invariants that close the induction. The wait places the controller
  // in its cycle, and the held settings are those of the mode.
  logic in_block;
  int   held_length;
  int   phase_count;
  logic place_met;
  logic held_met;
  logic guard_pipe_met;

  assign in_block    = u_update.phase == PHASE_GATHER || u_update.phase == PHASE_DECIDE;
  assign held_length = 1 << int'(u_update.held.mode.block_log2);
  assign phase_count = int'(u_update.phase_count);

  always_comb begin
    unique case (u_update.phase)
      PHASE_IDLE:   place_met = waited == 0;
      PHASE_SETTLE: place_met = waited >= 0 && waited + phase_count == int'(cfg.settle);
      PHASE_GATHER:
      place_met = phase_count < held_length &&
          waited + phase_count == int'(cfg.settle) + held_length;
      default:
      place_met = phase_count <= DECIDE_START &&
          waited + phase_count == int'(cfg.settle) + held_length + DECIDE_START + 1;
    endcase
    held_met = !in_block || (u_update.held.tracking == tracking &&
        int'(u_update.held.mode.block_log2) == block_log2 &&
        u_update.held.guard_low == cfg.guard_low && u_update.held.guard_high == cfg.guard_high);
    guard_pipe_met = u_update.phase != PHASE_DECIDE || (u_update.guard_low_limit ==
        (guard_limit_t'(u_update.held.guard_low) << u_update.guard_shift) &&
        u_update.guard_high_limit == (guard_limit_t'(u_update.held.guard_high) <<
        u_update.guard_shift) && (phase_count > 2 || u_update.e1_in_window == '1) &&
        (phase_count > 1 || u_update.e2_guard_met) && (phase_count > 0 || u_update.e3_guard_met));
  end

  a_cycle_place :
  assert property (@(posedge clk) !rst_n || place_met);

  a_held_mode :
  assert property (@(posedge clk) !rst_n || held_met);

  a_guard_pipe :
  assert property (@(posedge clk) !rst_n || guard_pipe_met);

  a_updates_match :
  assert property (@(posedge clk) !rst_n || u_update.updates == updates);

  a_enable_seen :
  assert property (@(posedge clk) !rst_n || enable_before == (u_update.phase != PHASE_IDLE));

  a_decide_last :
  assert property (@(posedge clk) !rst_n || u_update.decide_last ==
      (u_update.phase == PHASE_DECIDE && u_update.phase_count == '0));

  // --------------------------------------------------------------------------
  // Reach
  // --------------------------------------------------------------------------
  // The first update after ENABLE, a later one at the full cycle length, and
  // an update in tracking mode
  c_first_update :
  cover property (@(posedge clk) rst_n && u_update.apply && updates == '0 && cfg.settle != '0 &&
      waited == cycle_length - 1);

  c_later_update :
  cover property (@(posedge clk) rst_n && u_update.apply && updates != '0 &&
      waited == cycle_length - 1);

  c_tracking_update :
  cover property (@(posedge clk) rst_n && u_update.apply && u_update.held.tracking &&
      cfg.acq_updates != '0);

endmodule
