// ============================================================================
// delay_formal.sv
// Proof harness of the word delay with a tracked word
// ============================================================================

module delay_formal #(
    parameter int WIDTH = 42,
    parameter int DEPTH = 52
) (
    input logic             clk,
    input logic             reset_request,
    input logic             valid_request,
    input logic             pick_request,
    input logic [WIDTH-1:0] in_data
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int ROW_W = $clog2(DEPTH);
  localparam bit USE_MACRO = DEPTH * WIDTH > 4096;
  localparam int MACRO_WIDTH = 64;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

  // --------------------------------------------------------------------------
  // Reset and traffic
  // --------------------------------------------------------------------------
  // The harness's own start flag holds the first step in reset. A reset can
  // come again at any later step, and no word is offered during one.
  logic initialized = 1'b0;
  logic rst_n;
  logic in_valid;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  assign rst_n    = initialized && !reset_request;
  assign in_valid = rst_n && valid_request;

  // The ring reads nothing in reset, so its read data is live from the second
  // step out of reset
  logic read_live = 1'b0;

  always_ff @(posedge clk) begin
    read_live <= rst_n;
  end

  // --------------------------------------------------------------------------
  // Word delay
  // --------------------------------------------------------------------------
  logic             out_valid;
  logic [WIDTH-1:0] out_data;

  fr_word_delay #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_data (out_data)
  );

  // --------------------------------------------------------------------------
  // Words since reset
  // --------------------------------------------------------------------------
  logic [COUNT_W-1:0] seen;
  logic               filled;

  assign filled = (seen == COUNT_W'(DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= '0;
    end else if (in_valid && !filled) begin
      seen <= seen + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Tracked word
  // --------------------------------------------------------------------------
  // One word, picked freely, is followed until DEPTH more words have been
  // taken. Because the pick is free, the check covers every word of every run.
  logic               tracking;
  logic [  WIDTH-1:0] tracked_word;
  logic [  ROW_W-1:0] tracked_row;
  logic [COUNT_W-1:0] words_after;
  logic               pick;
  logic               due;

  assign pick = in_valid && !tracking && pick_request;
  assign due  = in_valid && tracking && words_after == COUNT_W'(DEPTH - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking    <= 1'b0;
      words_after <= '0;
    end else if (due) begin
      tracking <= 1'b0;
    end else if (pick) begin
      tracking    <= 1'b1;
      words_after <= '0;
    end else if (in_valid && tracking) begin
      words_after <= words_after + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      tracked_word <= in_data;
      tracked_row  <= u_delay.write_row;
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // Together they say that the output stream is the input stream, each word
  // leaving once, in order, with the DEPTH-th valid word after it.
  a_valid_after_fill :
  assert property (@(posedge clk) !rst_n || out_valid == (in_valid && filled));

  a_tracked_word_leaves :
  assert property (@(posedge clk) !rst_n || !due || (out_valid && out_data == tracked_word));

  // --------------------------------------------------------------------------
  // Induction invariants
  // --------------------------------------------------------------------------
  // The ring row under the write pointer has been read ahead, and the tracked
  // word sits in its own row, which the pointer reaches when the word is due.
  logic [WIDTH-1:0] ahead_word;
  logic [WIDTH-1:0] stored_word;

  if (USE_MACRO) begin : g_macro_rows
    logic [COLUMNS*MACRO_WIDTH-1:0] ahead_bits;
    logic [COLUMNS*MACRO_WIDTH-1:0] stored_bits;

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      assign ahead_bits[column*MACRO_WIDTH+:MACRO_WIDTH] =
          u_delay.u_ram.g_macro.g_bank[0].g_column[column].u_macro.memory[u_delay.write_row];
      assign stored_bits[column*MACRO_WIDTH+:MACRO_WIDTH] =
          u_delay.u_ram.g_macro.g_bank[0].g_column[column].u_macro.memory[tracked_row];
    end

    assign ahead_word  = ahead_bits[WIDTH-1:0];
    assign stored_word = stored_bits[WIDTH-1:0];
  end else begin : g_flop_rows
    assign ahead_word  = u_delay.u_ram.g_flops.memory[u_delay.write_row];
    assign stored_word = u_delay.u_ram.g_flops.memory[tracked_row];
  end

  a_fill_is_seen :
  assert property (@(posedge clk) !rst_n || u_delay.fill == seen);

  a_row_in_range :
  assert property (@(posedge clk) !rst_n || int'(u_delay.write_row) < DEPTH);

  a_row_during_fill :
  assert property (@(posedge clk) !rst_n || filled || int'(u_delay.write_row) == int'(seen));

  a_read_ahead :
  assert property (@(posedge clk) !rst_n || !read_live || u_delay.ring_data == ahead_word);

  a_tracked_in_flight :
  assert property (@(posedge clk) !rst_n || !tracking || int'(words_after) < int'(seen));

  a_tracked_row :
  assert property (@(posedge clk) !rst_n || !tracking || (int'(tracked_row) < DEPTH &&
      (int'(tracked_row) + int'(words_after) + 1) % DEPTH == int'(u_delay.write_row)));

  a_tracked_stored :
  assert property (@(posedge clk) !rst_n || !tracking || stored_word == tracked_word);

  // --------------------------------------------------------------------------
  // Reach
  // --------------------------------------------------------------------------
  // Sticky flags that are not reset show that a tracked word leaves after a
  // bubble and after a reset under traffic.
  logic bubble_seen = 1'b0;
  logic traffic_seen = 1'b0;
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    bubble_seen  <= bubble_seen || (rst_n && tracking && !in_valid);
    traffic_seen <= traffic_seen || in_valid;
    reset_seen   <= reset_seen || (traffic_seen && !rst_n);
  end

  c_due_after_bubble :
  cover property (@(posedge clk) rst_n && due && bubble_seen);

  c_due_after_reset :
  cover property (@(posedge clk) rst_n && due && bubble_seen && reset_seen);

endmodule
