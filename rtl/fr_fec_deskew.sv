// ============================================================================
// fr_fec_deskew.sv
// Lane deskew, alignment and reorder
// ============================================================================

module fr_fec_deskew
  import fr_fec_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  fr_fec_cfg_t                                 cfg,
    input  logic                                        restart,
    input  logic                [LANES-1:0]             lane_valid,
    input  lane_words_t                                 lane_data,
    input  fr_fec_tag_t                                 tag                     [LANES],
    input  fr_fec_lock_status_t                         lock_status             [LANES],
    input  logic                                        pair_uncorrectable_valid,
    input  logic                                        pair_uncorrectable,
    output logic                                        search,
    output logic                                        aligned,
    output fr_fec_aligned_t                             out,
    output logic                                        end_alignment,
    output logic                [LANES-1:0][SKEW_W-1:0] skew,
    output logic                                        align_loss,
    output logic                                        skew_error,
    output logic                                        overflow
);

  // --------------------------------------------------------------------------
  // Tags and lock states
  // --------------------------------------------------------------------------
  logic [LANES-1:0]                     tag_valid;
  logic [LANES-1:0][   FIFO_ADDR_W-1:0] tag_address;
  logic [LANES-1:0][      OFFSET_W-1:0] tag_offset;
  logic [LANES-1:0][MARKER_COUNT_W-1:0] tag_count;
  logic [LANES-1:0]                     locked;
  logic [LANES-1:0][ LANE_NUMBER_W-1:0] lane_number;

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      tag_valid[p]   = tag[p].valid;
      tag_address[p] = tag[p].address;
      tag_offset[p]  = tag[p].offset;
      tag_count[p]   = tag[p].count;
      locked[p]      = lock_status[p].state == LOCK_LOCKED;
      lane_number[p] = lock_status[p].lane_number;
    end
  end

  // --------------------------------------------------------------------------
  // Deskew
  // --------------------------------------------------------------------------
  logic unused_cfg;
  logic unused_status;

  fr_fec_deskew_core #(
      .WIDTH(LANE_BITS),
      .DEPTH(FIFO_DEPTH),
      .SKEW (SKEW_WORDS)
  ) u_core (
      .clk               (clk),
      .rst_n             (rst_n),
      .uncorrectable_run (cfg.uncorrectable_run),
      .restart           (restart),
      .lane_valid        (lane_valid),
      .lane_data         (lane_data),
      .tag_valid         (tag_valid),
      .tag_address       (tag_address),
      .tag_offset        (tag_offset),
      .tag_count         (tag_count),
      .locked            (locked),
      .lane_number       (lane_number),
      .pair_valid        (pair_uncorrectable_valid),
      .pair_uncorrectable(pair_uncorrectable),
      .search            (search),
      .aligned           (aligned),
      .out_valid         (out.valid),
      .out_first         (out.first),
      .out_data          (out.data),
      .end_alignment     (end_alignment),
      .skew              (skew),
      .align_loss        (align_loss),
      .skew_error        (skew_error),
      .overflow          (overflow)
  );

  // Unused settings and lock events
  assign unused_cfg = ^{cfg.correct, cfg.indicate, cfg.am_period, cfg.tolerance, cfg.confirm,
                        cfg.loss};

  always_comb begin
    unused_status = 1'b0;
    for (int p = 0; p < LANES; p++) begin
      unused_status ^= ^{lock_status[p].mismatch, lock_status[p].lock_loss, lock_status[p].slip};
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar p = 0; p < LANES; p++) begin : g_lane_checks
    a_tag_known :
    assert property (@(posedge clk) disable iff (!rst_n) tag[p].valid |-> !$isunknown(tag[p]));

    a_tag_valid_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tag[p].valid));

    a_state_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(lock_status[p].state));
  end

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {lane_valid, restart, pair_uncorrectable_valid}
  ));
`endif

endmodule
