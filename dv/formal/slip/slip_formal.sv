// ============================================================================
// slip_formal.sv
// Proof harness of the slip stage with tagged samples
// ============================================================================

module slip_formal
  import fr_pkg::*;
#(
    localparam int INDEX_W = SAMPLE_W - 1
) (
    input logic                                                      clk,
    input logic                                                      reset_request,
    input logic                                                      valid_request,
    input logic                                                      forward_request,
    input logic                                                      backward_request,
    input fr_dp_cfg_t                                                cfg_request,
    input logic       [ALIGN_W-1:0]                                  align,
    input logic       [INDEX_W-1:0]                                  first_index,
    input logic       [ GROUPS-1:0][GROUP_SAMPLES-1:0][SAMPLE_W-1:0] bubble_data
);

  typedef logic [INDEX_W-1:0] index_t;

  // --------------------------------------------------------------------------
  // Reset and release
  // --------------------------------------------------------------------------
  // The harness's own start flag holds the first step in reset. A reset can
  // come again at any later step.
  logic initialized = 1'b0;
  logic rst_n;
  logic released;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  assign rst_n = initialized && !reset_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released <= 1'b0;
    end else begin
      released <= 1'b1;
    end
  end

  always_comb begin
    if (!released) begin
      assume (int'(align) < SYMBOLS);
    end
  end

  // --------------------------------------------------------------------------
  // Tagged words
  // --------------------------------------------------------------------------
  // Slot tags follow the symbol index. A forward slip repeats the last index
  // of the previous word in slot 0, and a backward slip skips one index and
  // marks the sample after the gap.
  logic                                                       in_valid;
  logic                                                       in_slip_forward;
  logic                                                       in_slip_backward;
  index_t                                                     next_index;
  sample_word_t                                               slot_tag;
  logic         [GROUPS-1:0][GROUP_SAMPLES-1:0][SAMPLE_W-1:0] in_data;

  assign in_valid         = released && valid_request;
  assign in_slip_forward  = in_valid && forward_request;
  assign in_slip_backward = in_valid && backward_request && !forward_request;

  always_comb begin
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      if (in_slip_forward) begin
        slot_tag[slot] = {1'b0, next_index + index_t'(slot) - index_t'(1)};
      end else if (in_slip_backward) begin
        slot_tag[slot] = {slot == 0, next_index + index_t'(slot) + index_t'(1)};
      end else begin
        slot_tag[slot] = {1'b0, next_index + index_t'(slot)};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index <= '0;
    end else if (!released) begin
      next_index <= first_index;
    end else if (in_valid) begin
      next_index <= next_index + index_t'(SYMBOLS) - index_t'(in_slip_forward) +
          index_t'(in_slip_backward);
    end
  end

  // Any permutation of the groups, changing from word to word
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int other = group + 1; other < GROUPS; other++) begin
        assume (cfg_request.order[group] != cfg_request.order[other]);
      end
    end
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int index = 0; index < GROUP_SAMPLES; index++) begin
        in_data[group][index] = in_valid ?
            slot_tag[GROUPS*index+int'(cfg_request.order[group])] : bubble_data[group][index];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slip stage
  // --------------------------------------------------------------------------
  logic         out_valid;
  sample_word_t out_data;
  fr_dp_cfg_t   out_cfg;
  logic         out_slip_forward;
  logic         out_slip_backward;
  logic         out_dropped;

  fr_ingress_align u_align (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .in_data          (in_data),
      .in_cfg           (cfg_request),
      .in_slip_forward  (in_slip_forward),
      .in_slip_backward (in_slip_backward),
      .align            (align),
      .out_valid        (out_valid),
      .out_data         (out_data),
      .out_cfg          (out_cfg),
      .out_slip_forward (out_slip_forward),
      .out_slip_backward(out_slip_backward),
      .out_dropped      (out_dropped)
  );

  // --------------------------------------------------------------------------
  // Stream check
  // --------------------------------------------------------------------------
  index_t               last_index;
  logic   [ALIGN_W-1:0] zeros_left;
  int                   held_count;

  slip_checker u_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .align          (align),
      .first_index    (first_index),
      .in_valid       (in_valid),
      .in_slip_forward(in_slip_forward),
      .out_valid      (out_valid),
      .out_data       (out_data),
      .last_index     (last_index),
      .zeros_left     (zeros_left),
      .held_count     (held_count)
  );

  // --------------------------------------------------------------------------
  // Slip behaviour
  // --------------------------------------------------------------------------
  logic       last_valid;
  logic       last_forward;
  logic       last_backward;
  logic       last_short;
  fr_dp_cfg_t last_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid    <= 1'b0;
      last_forward  <= 1'b0;
      last_backward <= 1'b0;
      last_short    <= 1'b0;
    end else begin
      last_valid    <= in_valid;
      last_forward  <= in_slip_forward;
      last_backward <= in_slip_backward;
      last_short    <= in_slip_forward && u_align.fill_offset == '0;
    end
  end

  always_ff @(posedge clk) begin
    last_cfg <= cfg_request;
  end

  a_fill_in_range :
  assert property (@(posedge clk) !rst_n || int'(u_align.fill_offset) < SYMBOLS);

  a_valid_unless_short :
  assert property (@(posedge clk) !rst_n || out_valid == (last_valid && !last_short));

  a_dropped_when_short :
  assert property (@(posedge clk) !rst_n || out_dropped == (last_valid && last_short));

  a_slips_reported :
  assert property (@(posedge clk) !rst_n ||
      (out_slip_forward == last_forward && out_slip_backward == last_backward));

  a_one_slip_out :
  assert property (@(posedge clk) !rst_n || !(out_slip_forward && out_slip_backward));

  a_word_carries_set :
  assert property (@(posedge clk) !rst_n || !out_valid || out_cfg == last_cfg);

  // --------------------------------------------------------------------------
  // Induction invariants
  // --------------------------------------------------------------------------
  // The samples still in flight, the output word and then the held slots below
  // the fill, continue the delivered stream and end just before the next index
  // that the harness will give.
  logic   pending_ok;
  index_t pending_end;

  always_comb begin
    index_t running;
    int     zeros;
    running    = last_index;
    zeros      = int'(zeros_left);
    pending_ok = 1'b1;
    for (int slot = 0; slot < 2 * SYMBOLS; slot++) begin
      logic                in_flight;
      logic [SAMPLE_W-1:0] sample;
      if (slot < SYMBOLS) begin
        in_flight = out_valid;
        sample    = out_data[slot];
      end else begin
        in_flight = (slot - SYMBOLS) < int'(u_align.fill_offset);
        sample    = u_align.held[slot-SYMBOLS];
      end
      if (in_flight) begin
        if (zeros > 0) begin
          pending_ok = pending_ok && sample == '0;
          zeros      = zeros - 1;
        end else begin
          pending_ok = pending_ok &&
              sample[INDEX_W-1:0] == running + index_t'(1) + index_t'(sample[INDEX_W]);
          running = sample[INDEX_W-1:0];
        end
      end
    end
    pending_ok  = pending_ok && zeros == 0;
    pending_end = running;
  end

  a_started_matches :
  assert property (@(posedge clk) !rst_n || u_align.started == released);

  a_held_count_is_fill :
  assert property (@(posedge clk) !rst_n || !released || held_count == int'(u_align.fill_offset));

  a_pending_in_order :
  assert property (@(posedge clk) !rst_n || !released || pending_ok);

  a_pending_meets_next :
  assert property (@(posedge clk) !rst_n || !released || pending_end == next_index - index_t'(1));

  // --------------------------------------------------------------------------
  // Reach
  // --------------------------------------------------------------------------
  // Sticky flags that are not reset show that the cases the proof covers can
  // be reached within its depth.
  logic dropped_seen = 1'b0;
  logic bubble_seen = 1'b0;
  logic traffic_seen = 1'b0;
  logic reset_seen = 1'b0;
  logic gap_delivered;

  always_ff @(posedge clk) begin
    dropped_seen <= dropped_seen || (rst_n && out_dropped);
    bubble_seen  <= bubble_seen || (rst_n && out_valid && !in_valid && released);
    traffic_seen <= traffic_seen || (rst_n && out_valid);
    reset_seen   <= reset_seen || (traffic_seen && !rst_n);
  end

  always_comb begin
    gap_delivered = 1'b0;
    for (int slot = 0; slot < SYMBOLS; slot++) begin
      gap_delivered = gap_delivered || out_data[slot][INDEX_W];
    end
  end

  c_word_after_drop :
  cover property (@(posedge clk) rst_n && dropped_seen && out_valid && out_slip_forward);

  c_forward_with_word :
  cover property (@(posedge clk) rst_n && out_valid && out_slip_forward && zeros_left == '0);

  c_gap_delivered :
  cover property (@(posedge clk) rst_n && out_valid && gap_delivered && dropped_seen);

  c_word_after_bubble :
  cover property (@(posedge clk) rst_n && bubble_seen && out_valid);

  c_word_after_reset :
  cover property (@(posedge clk) rst_n && reset_seen && out_valid && int'(zeros_left) == SYMBOLS - 1);

endmodule
