// ============================================================================
// fr_fec_deskew_core.sv
// Deskew FIFOs, alignment controller and read pipeline
// ============================================================================

module fr_fec_deskew_core
  import fr_fec_pkg::*;
#(
    parameter  int WIDTH   = LANE_BITS,
    parameter  int DEPTH   = FIFO_DEPTH,
    parameter  int SKEW    = SKEW_WORDS,
    localparam int ADDR_W  = $clog2(DEPTH),
    localparam int SHIFT_W = $clog2(WIDTH),
    localparam int TIMER_W = $clog2(DEPTH),
    localparam int FILL_W  = $clog2(DEPTH + 1)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [RUN_W-1:0]                     uncorrectable_run,
    input  logic                                 restart,
    input  logic [LANES-1:0]                     lane_valid,
    input  logic [LANES-1:0][         WIDTH-1:0] lane_data,
    input  logic [LANES-1:0]                     tag_valid,
    input  logic [LANES-1:0][        ADDR_W-1:0] tag_address,
    input  logic [LANES-1:0][       SHIFT_W-1:0] tag_offset,
    input  logic [LANES-1:0][MARKER_COUNT_W-1:0] tag_count,
    input  logic [LANES-1:0]                     locked,
    input  logic [LANES-1:0][ LANE_NUMBER_W-1:0] lane_number,
    input  logic                                 pair_valid,
    input  logic                                 pair_uncorrectable,
    output logic                                 search,
    output logic                                 aligned,
    output logic                                 out_valid,
    output logic                                 out_first,
    output logic [LANES-1:0][         WIDTH-1:0] out_data,
    output logic                                 end_alignment,
    output logic [LANES-1:0][       TIMER_W-1:0] skew,
    output logic                                 align_loss,
    output logic                                 skew_error,
    output logic                                 overflow
);

  // --------------------------------------------------------------------------
  // Controller
  // --------------------------------------------------------------------------
  logic                          ending;
  logic                          start;
  logic [LANES-1:0][ ADDR_W-1:0] start_address;
  logic [LANES-1:0][SHIFT_W-1:0] offset;
  logic [LANES-1:0][ LANE_W-1:0] logical;
  logic [LANES-1:0]              overflow_write;

  fr_fec_align_ctrl #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .SKEW (SKEW)
  ) u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .uncorrectable_run (uncorrectable_run),
      .restart           (restart),
      .tag_valid         (tag_valid),
      .tag_address       (tag_address),
      .tag_offset        (tag_offset),
      .tag_count         (tag_count),
      .locked            (locked),
      .lane_number       (lane_number),
      .pair_valid        (pair_valid),
      .pair_uncorrectable(pair_uncorrectable),
      .overflow_write    (overflow_write),
      .aligned           (aligned),
      .ending            (ending),
      .start             (start),
      .start_address     (start_address),
      .offset            (offset),
      .logical           (logical),
      .search            (search),
      .end_alignment     (end_alignment),
      .skew              (skew),
      .align_loss        (align_loss),
      .skew_error        (skew_error),
      .overflow          (overflow)
  );

  // --------------------------------------------------------------------------
  // Lane FIFOs
  // --------------------------------------------------------------------------
  // Reads move together and only while every FIFO holds the next word. A read
  // at the edge that ends alignment is dropped by the shift stages.
  logic                         fetch;
  logic                         active;
  logic [LANES-1:0]             has_word;
  logic [LANES-1:0][ WIDTH-1:0] read_data;
  logic [LANES-1:0][ADDR_W-1:0] read_address;
  logic [LANES-1:0][FILL_W-1:0] fill;

  assign fetch  = aligned && &has_word;
  assign active = aligned && !ending;

  for (genvar p = 0; p < LANES; p++) begin : g_lane
    fr_fec_deskew_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk           (clk),
        .rst_n         (rst_n),
        .in_valid      (lane_valid[p]),
        .in_data       (lane_data[p]),
        .load          (start),
        .load_address  (start_address[p]),
        .active        (active),
        .fetch         (fetch),
        .has_word      (has_word[p]),
        .overflow_write(overflow_write[p]),
        .read_data     (read_data[p]),
        .read_address  (read_address[p]),
        .fill          (fill[p])
    );
  end

  // --------------------------------------------------------------------------
  // Window shift and reorder
  // --------------------------------------------------------------------------
  fr_fec_deskew_shift #(
      .WIDTH(WIDTH)
  ) u_shift (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (start),
      .kill     (ending),
      .fetch    (fetch),
      .read_data(read_data),
      .offset   (offset),
      .logical  (logical),
      .out_valid(out_valid),
      .out_first(out_first),
      .out_data (out_data)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Read pointers from the start of the alignment, which every lane shares
  logic [LANES-1:0][ADDR_W-1:0] base_address;

  always_ff @(posedge clk) begin
    if (start) base_address <= start_address;
  end

  for (genvar p = 0; p < LANES; p++) begin : g_lane_checks
    a_read_holds_word :
    assert property (@(posedge clk) disable iff (!rst_n) fetch |-> fill[p] != '0);

    a_pointers_together :
    assert property (@(posedge clk) disable iff (!rst_n)
        aligned |-> ADDR_W'(read_address[p] - base_address[p]) ==
                    ADDR_W'(read_address[0] - base_address[0]));

    a_no_overtake :
    assert property (@(posedge clk) disable iff (!rst_n) aligned && overflow_write[p] |-> ending);

    a_fill_bound :
    assert property (@(posedge clk) disable iff (!rst_n) aligned |-> 32'(fill[p]) <= DEPTH);
  end

  // Ghost FIFO addresses through the shift stages. Every aligned word must
  // start at the word after the one before it, on every lane.
  logic [ LANES-1:0][ADDR_W-1:0] fetched_address;
  logic [ LANES-1:0][ADDR_W-1:0] held_address;
  logic [ LANES-1:0][ADDR_W-1:0] coarse_address;
  logic [ LANES-1:0][ADDR_W-1:0] out_address;
  logic [ADDR_W-1:0]             out_count;
  logic                          out_seen;

  always_ff @(posedge clk) begin
    if (fetch) fetched_address <= read_address;
    if (u_shift.read_valid) held_address <= fetched_address;
    if (u_shift.read_valid && !u_shift.read_primes) coarse_address <= held_address;
    if (u_shift.coarse_valid) out_address <= coarse_address;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count <= '0;
      out_seen  <= 1'b0;
    end else if (start) begin
      out_count <= '0;
      out_seen  <= 1'b0;
    end else if (out_valid) begin
      out_count <= out_count + 1'b1;
      out_seen  <= 1'b1;
    end
  end

  for (genvar p = 0; p < LANES; p++) begin : g_order_checks
    a_words_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid |-> out_address[p] == ADDR_W'(base_address[p] + out_count));
  end

  a_first_word_first :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_first == !out_seen);

  a_out_only_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(aligned));

  a_no_out_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) end_alignment |-> !out_valid);

  a_search_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) end_alignment |-> search && !aligned);
`endif

endmodule
