// ============================================================================
// fr_fec_correct.sv
// Data delay, error correction and output flags
// ============================================================================

module fr_fec_correct
  import fr_fec_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     correct,
    input  logic                     indicate,
    input  fr_fec_word_t             word,
    input  logic                     discard,
    input  fr_fec_decision_t         decision         [2],
    input  fr_fec_errors_t           errors           [2],
    output logic                     fec_valid,
    output logic                     fec_start,
    output logic                     fec_marker,
    output logic               [1:0] fec_uncorrectable,
    output decoder_data_t            fec_data,
    output fr_fec_pair_event_t       pair_event
);

  localparam int CODEWORDS = 2;
  localparam int ADDRESS_W = $clog2(DELAY_DEPTH);
  localparam int ROW_W = DECODER_BITS + 1;
  localparam int LAST_INDEX = PAIR_WORDS - 1;
  localparam int LANE_COUNT_W = COUNT_SYMBOLS_W + 1;

  // The read address must be on the RAM two edges before the error values of
  // its word, so the schedule runs from the last word written.
  localparam int READ_LEAD = SYNDROME_LATENCY + KES_LATENCY + ERROR_LATENCY - 2;

  // Row pointers carry a wrap bit above the address
  typedef logic [ADDRESS_W:0] pointer_t;

  // --------------------------------------------------------------------------
  // Delay write side
  // --------------------------------------------------------------------------
  logic     write_enable;
  logic     pair_complete;
  pointer_t write_pointer;
  pointer_t pair_pointer;

  assign write_enable  = word.valid && !discard;
  assign pair_complete = write_enable && word.last;

  // The pair pointer holds the first row of the pair being written, or the
  // next row while no pair is open, so a discard returns the write pointer to
  // it and the next pair reuses the rows.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      pair_pointer  <= '0;
    end else begin
      if (discard) begin
        write_pointer <= pair_pointer;
      end else if (write_enable) begin
        write_pointer <= write_pointer + 1'b1;
      end

      if (pair_complete) begin
        pair_pointer <= write_pointer + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read schedule
  // --------------------------------------------------------------------------
  logic     [   READ_LEAD-1:0] pending;
  logic                        reading;
  logic     [WORD_INDEX_W-1:0] read_index;
  pointer_t                    read_pointer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending      <= '0;
      reading      <= 1'b0;
      read_index   <= '0;
      read_pointer <= '0;
    end else begin
      pending <= {pending[READ_LEAD-2:0], pair_complete};

      if (pending[READ_LEAD-1]) begin
        reading    <= 1'b1;
        read_index <= '0;
      end else if (reading) begin
        read_index <= read_index + 1'b1;
        if (read_index == WORD_INDEX_W'(LAST_INDEX)) begin
          reading <= 1'b0;
        end
      end

      if (reading) begin
        read_pointer <= read_pointer + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Data delay
  // --------------------------------------------------------------------------
  // The marker flag of the pair takes one bit above the data, which costs no
  // macro because the last column of the row has bits to spare.
  logic [ROW_W-1:0] row;

  fr_ram_1r1w #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(ROW_W)
  ) u_delay (
      .clk          (clk),
      .read_enable  (reading),
      .read_address (read_pointer[ADDRESS_W-1:0]),
      .read_data    (row),
      .write_enable (write_enable),
      .write_address(write_pointer[ADDRESS_W-1:0]),
      .write_data   ({word.marker, word.data})
  );

  decoder_data_t row_data;
  logic          row_marker;

  assign row_data   = row[DECODER_BITS-1:0];
  assign row_marker = row[DECODER_BITS];

  // --------------------------------------------------------------------------
  // Pair mode
  // --------------------------------------------------------------------------
  // The decision and the mode bits are taken with the first word and held
  // for the pair. The first word itself uses them straight from the inputs.
  logic                                         data_valid;
  logic                                         data_first;
  logic [WORD_INDEX_W-1:0]                      data_index;

  logic                                         pair_correct;
  logic                                         pair_indicate;
  logic [   CODEWORDS-1:0]                      pair_correctable;
  logic [   CODEWORDS-1:0]                      pair_nonzero;
  logic [   CODEWORDS-1:0][COUNT_SYMBOLS_W-1:0] pair_symbols;

  logic                                         mode_correct;
  logic                                         mode_indicate;
  logic [   CODEWORDS-1:0]                      mode_correctable;
  logic [   CODEWORDS-1:0]                      mode_nonzero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
      data_first <= 1'b0;
      data_index <= '0;
    end else begin
      data_valid <= reading;
      data_first <= reading && read_index == '0;
      data_index <= read_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_correct     <= 1'b0;
      pair_indicate    <= 1'b0;
      pair_correctable <= '0;
      pair_nonzero     <= '0;
      pair_symbols     <= '0;
    end else if (data_first) begin
      pair_correct  <= correct;
      pair_indicate <= indicate;
      for (int c = 0; c < CODEWORDS; c++) begin
        pair_correctable[c] <= decision[c].correctable;
        pair_nonzero[c]     <= decision[c].nonzero;
        pair_symbols[c]     <= decision[c].symbols;
      end
    end
  end

  always_comb begin
    if (data_first) begin
      mode_correct  = correct;
      mode_indicate = indicate;
      for (int c = 0; c < CODEWORDS; c++) begin
        mode_correctable[c] = decision[c].correctable;
        mode_nonzero[c]     = decision[c].nonzero;
      end
    end else begin
      mode_correct     = pair_correct;
      mode_indicate    = pair_indicate;
      mode_correctable = pair_correctable;
      mode_nonzero     = pair_nonzero;
    end
  end

  // --------------------------------------------------------------------------
  // Correction
  // --------------------------------------------------------------------------
  logic          [CODEWORDS-1:0] apply;
  logic          [CODEWORDS-1:0] flag;
  decoder_data_t                 corrected;

  always_comb begin
    for (int c = 0; c < CODEWORDS; c++) begin
      apply[c] = mode_correct && mode_correctable[c];
      flag[c]  = mode_indicate && (mode_correct ? !mode_correctable[c] : mode_nonzero[c]);
    end

    for (int u = 0; u < UNITS; u++) begin
      for (int c = 0; c < CODEWORDS; c++) begin
        corrected[u][SYMBOL_W*c+:SYMBOL_W] = row_data[u][SYMBOL_W*c+:SYMBOL_W]
            ^ (errors[c].value[u] & {SYMBOL_W{apply[c]}});
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fec_valid         <= 1'b0;
      fec_start         <= 1'b0;
      fec_marker        <= 1'b0;
      fec_uncorrectable <= '0;
      fec_data          <= '0;
    end else begin
      fec_valid         <= data_valid;
      fec_start         <= data_first;
      fec_marker        <= data_first && row_marker;
      fec_uncorrectable <= data_valid ? flag : '0;
      fec_data          <= data_valid ? corrected : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Word statistics
  // --------------------------------------------------------------------------
  // The counts follow the decoder's outcome whatever CORRECT and INDICATE say.
  // Each unit is counted in this stage and the units are summed in the next,
  // because a count over a lane or the whole word misses the clock at the
  // slow corner.
  localparam int UNIT_ONES_W = $clog2(UNIT_BITS + 1);
  localparam int UNIT_SYMBOLS_W = $clog2(CODEWORDS + 1);

  logic [UNITS-1:0][   UNIT_ONES_W-1:0] unit_bits_next;
  logic [UNITS-1:0][UNIT_SYMBOLS_W-1:0] unit_symbols_next;
  logic                                 count_valid;
  logic                                 count_first;
  logic                                 count_last;
  logic [UNITS-1:0][   UNIT_ONES_W-1:0] unit_bits;
  logic [UNITS-1:0][UNIT_SYMBOLS_W-1:0] unit_symbols;

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      unit_bits_next[u]    = '0;
      unit_symbols_next[u] = '0;
      for (int c = 0; c < CODEWORDS; c++) begin
        if (mode_correctable[c]) begin
          unit_bits_next[u] = unit_bits_next[u] + UNIT_ONES_W'($countones(errors[c].value[u]));
          unit_symbols_next[u] = unit_symbols_next[u] + UNIT_SYMBOLS_W'(errors[c].value[u] != '0);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid <= 1'b0;
      count_first <= 1'b0;
      count_last  <= 1'b0;
    end else begin
      count_valid <= data_valid;
      count_first <= data_first;
      count_last  <= data_valid && data_index == WORD_INDEX_W'(LAST_INDEX);
    end
  end

  // The unit counts are read only under count_valid
  always_ff @(posedge clk) begin
    unit_bits    <= unit_bits_next;
    unit_symbols <= unit_symbols_next;
  end

  // --------------------------------------------------------------------------
  // Pair event
  // --------------------------------------------------------------------------
  logic [BITS_PAIR_W-1:0]                   pair_bits;
  logic [      LANES-1:0][LANE_COUNT_W-1:0] pair_lane_symbols;
  logic [BITS_PAIR_W-1:0]                   running_bits;
  logic [      LANES-1:0][LANE_COUNT_W-1:0] running_lane_symbols;

  always_comb begin
    running_bits = count_first ? '0 : pair_bits;
    for (int l = 0; l < LANES; l++) begin
      running_lane_symbols[l] = count_first ? '0 : pair_lane_symbols[l];
    end
    for (int u = 0; u < UNITS; u++) begin
      running_bits = running_bits + BITS_PAIR_W'(unit_bits[u]);
      running_lane_symbols[u%LANES] = running_lane_symbols[u%LANES]
          + LANE_COUNT_W'(unit_symbols[u]);
    end
  end

  // The event leaves with the edge after the last word's counts, while the
  // held decision still belongs to the pair.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_bits         <= '0;
      pair_lane_symbols <= '0;
      pair_event        <= '0;
    end else begin
      if (count_valid) begin
        pair_bits         <= running_bits;
        pair_lane_symbols <= running_lane_symbols;
      end

      pair_event <= '0;
      if (count_last) begin
        pair_event.valid <= 1'b1;
        for (int c = 0; c < CODEWORDS; c++) begin
          pair_event.uncorrectable[c] <= !pair_correctable[c];
          pair_event.corrected[c]     <= pair_correctable[c] && pair_symbols[c] != '0;
          pair_event.symbols[c]       <= pair_correctable[c] ? pair_symbols[c] : '0;
        end
        pair_event.bits         <= running_bits;
        pair_event.lane_symbols <= running_lane_symbols;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DELAY_DEPTH == (1 << ADDRESS_W) && DELAY_DEPTH >= PAIR_WORDS + READ_LEAD + 2)
    else $error("fr_fec_correct needs a power-of-two delay that holds a pair and its decode");
    assert (READ_LEAD >= 2 && PAIR_WORDS >= 2)
    else $error("fr_fec_correct needs a read lead and a pair of at least two");
  end

  // Pair framing at the input
  logic                    pair_open;
  logic [WORD_INDEX_W-1:0] next_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_open  <= 1'b0;
      next_index <= '0;
    end else if (discard) begin
      pair_open <= 1'b0;
    end else if (word.valid) begin
      pair_open  <= !word.last;
      next_index <= word.index + 1'b1;
    end
  end

  a_start_opens_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      word.valid && word.start |-> !pair_open && word.index == '0);

  a_pair_words_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      word.valid && !word.start |-> pair_open && word.index == next_index);

  a_last_word_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      word.valid |-> word.last == (word.index == WORD_INDEX_W'(LAST_INDEX)));

  // A set-back is only for a pair begun and not finished
  a_discard_open_pair :
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> pair_open && !word.valid);

  a_pair_pointer_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !pair_open |-> pair_pointer == write_pointer);

  // Rows of whole pairs lie from the read pointer up to the pair pointer
  pointer_t held_rows;
  pointer_t whole_rows;

  assign held_rows  = write_pointer - read_pointer;
  assign whole_rows = pair_pointer - read_pointer;

  a_read_written_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading |-> whole_rows != '0 && 32'(whole_rows) <= DELAY_DEPTH);

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_enable |-> 32'(held_rows) < DELAY_DEPTH + 32'(reading));

  // The decoder units run in step with the read schedule
  for (genvar c = 0; c < CODEWORDS; c++) begin : g_step
    a_errors_in_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        errors[c].valid == data_valid && (data_valid -> errors[c].index == data_index));

    a_decision_with_first_word :
    assert property (@(posedge clk) disable iff (!rst_n) decision[c].valid == data_first);
  end

  // Output pairs
  a_output_pair_whole :
  assert property (@(posedge clk) disable iff (!rst_n) fec_start |=>
      (fec_valid && !fec_start) [* LAST_INDEX] ##1 (!fec_valid || fec_start));

  a_output_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !fec_valid |->
      fec_data == '0 && !fec_start && !fec_marker && fec_uncorrectable == '0);

  a_flags_stand :
  assert property (@(posedge clk) disable iff (!rst_n) fec_valid && !fec_start |-> $stable(
      fec_uncorrectable
  ));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fec_valid, fec_start, fec_marker, fec_uncorrectable, pair_event.valid}
  ));

  // A correctable codeword has nonzero error values at exactly its corrected
  // symbols, so the lanes share out the symbol count.
  function automatic int lane_total(input logic [LANES-1:0][LANE_COUNT_W-1:0] counts);
    int total;
    total = 0;
    for (int l = 0; l < LANES; l++) total += int'(counts[l]);
    return total;
  endfunction

  a_lane_symbols_total :
  assert property (@(posedge clk) disable iff (!rst_n) pair_event.valid |-> lane_total(
      pair_event.lane_symbols
  ) == int'(pair_event.symbols[0]) + int'(pair_event.symbols[1]));

  function automatic int bits_total(input logic [UNITS-1:0][UNIT_ONES_W-1:0] counts);
    int total;
    total = 0;
    for (int u = 0; u < UNITS; u++) total += int'(counts[u]);
    return total;
  endfunction

  a_bits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> bits_total(
      unit_bits_next
  ) <= 2 * T * SYMBOL_W);
`endif

endmodule
