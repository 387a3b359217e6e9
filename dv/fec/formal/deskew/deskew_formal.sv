// ============================================================================
// deskew_formal.sv
// Proof harness of the deskew with counted lane words
// ============================================================================

module deskew_formal
  import fr_fec_pkg::*;
#(
    localparam int WIDTH   = 8,
    localparam int DEPTH   = 8,
    localparam int SKEW    = 2,
    localparam int ADDR_W  = $clog2(DEPTH),
    localparam int SHIFT_W = $clog2(WIDTH),
    localparam int AGE_MAX = DEPTH - 1 - SKEW
) (
    input logic                                 clk,
    input logic                                 reset_request,
    input logic [LANES-1:0]                     valid_request,
    input logic                                 restart,
    input logic [LANES-1:0]                     tag_request,
    input logic [LANES-1:0][        ADDR_W-1:0] tag_age,
    input logic [LANES-1:0][       SHIFT_W-1:0] tag_offset,
    input logic [LANES-1:0][MARKER_COUNT_W-1:0] tag_count,
    input logic [LANES-1:0]                     locked,
    input logic [LANES-1:0][ LANE_NUMBER_W-1:0] lane_number,
    input logic                                 pair_valid,
    input logic                                 pair_uncorrectable,
    input logic [RUN_W-1:0]                     uncorrectable_run
);

  typedef logic [WIDTH-1:0] word_t;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  logic initialized = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  assign rst_n = initialized && !reset_request;

  // --------------------------------------------------------------------------
  // Lane words
  // --------------------------------------------------------------------------
  // Every lane word is its own count since reset, so a window of two words at
  // offset o names the word it starts at. A tag names a word accepted 1 to
  // AGE_MAX words before it, as a lock does within its latency.
  word_t [LANES-1:0]             accepted;
  logic  [LANES-1:0][  ADDR_W:0] history;
  logic  [LANES-1:0]             tag_valid;
  logic  [LANES-1:0][ADDR_W-1:0] tag_address;
  word_t [LANES-1:0]             tag_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= '0;
      history  <= '0;
    end else begin
      for (int p = 0; p < LANES; p++) begin
        if (valid_request[p]) begin
          accepted[p] <= accepted[p] + 1'b1;
          if (history[p] != (ADDR_W + 1)'(DEPTH)) history[p] <= history[p] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      tag_valid[p] = tag_request[p] && tag_age[p] != '0 && 32'(tag_age[p]) <= AGE_MAX &&
          32'(tag_age[p]) <= 32'(history[p]);
      tag_word[p] = accepted[p] - WIDTH'(tag_age[p]);
      tag_address[p] = ADDR_W'(tag_word[p]);
    end
  end

  // --------------------------------------------------------------------------
  // Deskew
  // --------------------------------------------------------------------------
  logic                          search;
  logic                          aligned;
  logic                          out_valid;
  logic                          out_first;
  word_t [LANES-1:0]             out_data;
  logic                          end_alignment;
  logic  [LANES-1:0][ADDR_W-1:0] skew;
  logic                          align_loss;
  logic                          skew_error;
  logic                          overflow;

  fr_fec_deskew_core #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .SKEW (SKEW)
  ) u_core (
      .clk               (clk),
      .rst_n             (rst_n),
      .uncorrectable_run (uncorrectable_run),
      .restart           (restart),
      .lane_valid        (valid_request),
      .lane_data         (accepted),
      .tag_valid         (tag_valid),
      .tag_address       (tag_address),
      .tag_offset        (tag_offset),
      .tag_count         (tag_count),
      .locked            (locked),
      .lane_number       (lane_number),
      .pair_valid        (pair_valid),
      .pair_uncorrectable(pair_uncorrectable),
      .search            (search),
      .aligned           (aligned),
      .out_valid         (out_valid),
      .out_first         (out_first),
      .out_data          (out_data),
      .end_alignment     (end_alignment),
      .skew              (skew),
      .align_loss        (align_loss),
      .skew_error        (skew_error),
      .overflow          (overflow)
  );

  // --------------------------------------------------------------------------
  // Reference of the aligned stream
  // --------------------------------------------------------------------------
  // From the start of an alignment, output k of the lane whose lock reports
  // logical lane l must be the window at word base + k of that lane.
  localparam int FINE_W = SHIFT_W / 2;
  localparam int COARSE_BITS = WIDTH + (1 << FINE_W) - 1;

  typedef logic [2*WIDTH-1:0] pair_t;

  function automatic word_t window(input word_t base, input logic [SHIFT_W-1:0] offset);
    pair_t both;
    both = {base + 1'b1, base};
    return word_t'(both >> offset);
  endfunction

  logic                           active;
  word_t [LANES-1:0]              last_word;
  logic  [LANES-1:0][SHIFT_W-1:0] last_offset;
  word_t [LANES-1:0]              base;
  logic  [LANES-1:0][SHIFT_W-1:0] offset;
  logic  [LANES-1:0][ LANE_W-1:0] logical;
  word_t                          reads;
  word_t                          outputs;
  logic                           shifted;
  logic                           presented;

  always_ff @(posedge clk) begin
    for (int p = 0; p < LANES; p++) begin
      if (tag_valid[p]) begin
        last_word[p]   <= tag_word[p];
        last_offset[p] <= tag_offset[p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active    <= 1'b0;
      reads     <= '0;
      outputs   <= '0;
      shifted   <= 1'b0;
      presented <= 1'b0;
    end else if (u_core.start) begin
      active    <= 1'b1;
      reads     <= '0;
      outputs   <= '0;
      shifted   <= 1'b0;
      presented <= 1'b0;
      for (int p = 0; p < LANES; p++) begin
        base[p]    <= tag_valid[p] ? tag_word[p] : last_word[p];
        offset[p]  <= tag_valid[p] ? tag_offset[p] : last_offset[p];
        logical[p] <= LANE_W'(lane_number[p]);
      end
    end else if (u_core.ending) begin
      active <= 1'b0;
    end else if (active) begin
      reads   <= reads + WIDTH'(u_core.fetch);
      outputs <= outputs + WIDTH'(out_valid);
      if (u_core.u_shift.coarse_valid) shifted <= 1'b1;
      if (out_valid) presented <= 1'b1;
    end
  end

  // Output check
  always_comb begin
    if (rst_n && out_valid) begin
      assert (active);
      assert (out_first == !presented);
      for (int p = 0; p < LANES; p++) begin
        assert (out_data[logical[p]] == window(base[p] + outputs, offset[p]));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  // Words written to each RAM and how many of its slots hold one since reset
  word_t [LANES-1:0]           written;
  logic  [LANES-1:0][ADDR_W:0] stored;
  logic  [LANES-1:0]           write_valid;
  word_t                       arrived;
  word_t                       windows;

  word_t                       in_flight;
  logic                        primed;
  logic                        windowed;

  assign arrived   = reads - WIDTH'(u_core.u_shift.read_valid);
  assign in_flight = outputs + WIDTH'(out_valid);

  // The first word read only fills the held word, and each later one closes
  // a window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed   <= 1'b0;
      windowed <= 1'b0;
    end else if (u_core.start || !active) begin
      primed   <= 1'b0;
      windowed <= 1'b0;
    end else if (u_core.u_shift.read_valid) begin
      primed   <= 1'b1;
      windowed <= primed;
    end
  end
  assign windows = arrived - 1'b1;

  for (genvar p = 0; p < LANES; p++) begin : g_lane
    assign write_valid[p] = u_core.g_lane[p].u_fifo.write_valid;
    assign written[p] = accepted[p] - WIDTH'(write_valid[p]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stored[p] <= '0;
      end else if (write_valid[p] && stored[p] != (ADDR_W + 1)'(DEPTH)) begin
        stored[p] <= stored[p] + 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        // Write side
        assert (u_core.g_lane[p].u_fifo.write_address == ADDR_W'(written[p]));
        if (write_valid[p]) assert (u_core.g_lane[p].u_fifo.write_data == written[p]);
        assert (32'(stored[p]) <= 32'(history[p]));
        assert (32'(history[p]) <= DEPTH);
        assert (32'(stored[p]) + 32'(write_valid[p]) >= 32'(history[p]));
        if (32'(history[p]) < DEPTH) begin
          assert (32'(stored[p]) + 32'(write_valid[p]) == 32'(history[p]));
        end
        for (int age = 0; age < DEPTH; age++) begin
          if (age < 32'(stored[p])) begin
            assert (u_core.g_lane[p].u_fifo.u_ram.g_flops.memory[ADDR_W'(written[p] - 1'b1 -
                WIDTH'(age))] == written[p] - 1'b1 - WIDTH'(age));
          end
        end

        // Attempt: the last tag of a lane taken by the attempt is still in
        // its FIFO when the attempt can close
        if (u_core.u_ctrl.state == 2'd1 && u_core.u_ctrl.seen[p]) begin
          assert (u_core.u_ctrl.held_address[p] == ADDR_W'(last_word[p]));
          assert (u_core.u_ctrl.held_offset[p] == last_offset[p]);
          assert (32'(WIDTH'(accepted[p] - last_word[p])) <=
                  AGE_MAX + 1 + 32'(u_core.u_ctrl.timer));
          assert (32'(WIDTH'(accepted[p] - last_word[p])) >= 1);
          assert (32'(WIDTH'(accepted[p] - last_word[p])) <= 32'(history[p]));
        end

        // Alignment
        if (active) begin
          assert (u_core.offset[p] == offset[p]);
          assert (u_core.logical[p] == logical[p]);
          assert (u_core.g_lane[p].u_fifo.read_address == ADDR_W'(base[p] + reads));
          assert (32'(u_core.g_lane[p].u_fifo.fill) == 32'(WIDTH'(written[p] - base[p] - reads)));
          assert (32'(WIDTH'(written[p] - base[p] - reads)) <= DEPTH);
          assert (32'(u_core.g_lane[p].u_fifo.fill) <= 32'(stored[p]));
          if (u_core.u_shift.read_valid) begin
            assert (u_core.read_data[p] == base[p] + reads - 1'b1);
          end
          if (primed) begin
            assert (u_core.u_shift.held[p] == base[p] + arrived - 1'b1);
          end
          if (u_core.u_shift.coarse_valid) begin
            assert (u_core.u_shift.coarse[p] == COARSE_BITS'(
                pair_t'({base[p] + in_flight + 1'b1, base[p] + in_flight}) >>
                {offset[p][SHIFT_W-1:FINE_W], FINE_W'(0)}));
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (active == u_core.aligned);
      assert (u_core.aligned == (u_core.u_ctrl.state == 2'd2));
      assert (u_core.u_ctrl.state != 2'd3);
      if (u_core.u_ctrl.state == 2'd1) assert (32'(u_core.u_ctrl.timer) < SKEW);
      if (!active) begin
        assert (!u_core.u_shift.read_valid);
        assert (!u_core.u_shift.coarse_valid);
        assert (!out_valid);
        assert (!u_core.u_shift.prime);
        assert (!u_core.u_shift.pending);
      end else begin
        assert (u_core.u_shift.prime == (!primed && reads == '0));
        assert (u_core.u_shift.read_primes == (u_core.u_shift.read_valid && !primed));
        assert (u_core.u_shift.pending == !windowed);
        if (!primed) begin
          assert (reads == WIDTH'(u_core.u_shift.read_valid));
        end
        if (windowed) begin
          assert (primed);
        end
        for (int p = 0; p < LANES; p++) begin
          for (int q = p + 1; q < LANES; q++) begin
            assert (logical[p] != logical[q]);
          end
        end
        if (primed) begin
          assert (windows == in_flight + WIDTH'(u_core.u_shift.coarse_valid));
        end else begin
          assert (in_flight == '0);
          assert (!u_core.u_shift.coarse_valid);
        end
        assert (u_core.u_shift.coarse_first == (u_core.u_shift.coarse_valid && !shifted));
        if (shifted) assert (windowed);
        if (windowed) assert (u_core.u_shift.coarse_valid || shifted);
        if (shifted) assert (out_valid || presented);
        if (presented) assert (shifted);
        if (out_valid) assert (shifted);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cases reached
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      cover (out_valid && outputs == 8'd2);
      cover (out_valid && offset[0] != offset[1] && logical[0] == 1'b1);
      cover (active && u_core.ending && out_valid);
      cover (overflow);
      cover (skew_error);
      cover (out_valid && presented && !valid_request[0]);
    end
  end

endmodule
