// ============================================================================
// tb_hist.sv
// Unit testbench of the eye histogram
// ============================================================================

module tb_hist;
  import fr_pkg::*;

  localparam int LEVEL_BINS = HIST_BINS / LEVELS;
  localparam int RAM_WORDS = LEVEL_BINS / 2;
  localparam int CLEAR_CLOCKS = RAM_WORDS;
  localparam int RANDOM_CLOCKS = 60000;
  localparam int SWEEP_EVERY = 6000;
  localparam int HOT_BINS = 8;
  localparam int SPACINGS = 4;
  localparam int TIMEOUT_CLOCKS = 400000;
  localparam bit [HIST_BIN_W-1:0] COUNT_MAX = '1;

  logic           clk = 1'b0;
  logic           rst_n = 1'b1;
  logic           dp_rst_n = 1'b1;
  logic           in_valid = 1'b0;
  decision_word_t in_decision = '0;
  z_word_t        in_z = '0;
  logic           run = 1'b0;
  logic           clear = 1'b0;
  fr_hist_read_t  read_request = '0;
  fr_hist_data_t  read_response;
  logic           busy;

  always #5 clk = ~clk;

  fr_hist u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_rst_n     (dp_rst_n),
      .in_valid     (in_valid),
      .in_decision  (in_decision),
      .in_z         (in_z),
      .run          (run),
      .clear        (clear),
      .read_request (read_request),
      .read_response(read_response),
      .busy         (busy)
  );

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  // Counts and clear timing as the interface specification states them. The
  // stimulus drives inputs at the falling edge, and the reference takes them at
  // the rising edge that follows. A CLEAR that lands at edge E reaches the
  // unit as a pulse in the clock after E, as the register file gives it.
  int unsigned expected_bins      [ HIST_BINS];
  int          flight_bin         [         $];
  int          flight_edge        [         $];
  bit          clear_pending;
  bit          clear_running;
  int          clear_word;
  int          aligned_words;
  bit          expected_busy;
  int          edge_count;
  bit          clear_lands;

  // Reached cases
  int          last_entry_edge    [ HIST_BINS];
  int          same_bin_spacing   [SPACINGS+1];
  int          same_word_spacing  [SPACINGS+1];
  int          saturated_counts;
  int          restarted_clears;
  int          dropped_at_landing;
  int          samples;
  int          errors;

  function automatic int bin_of(input decision_t decision, input int z);
    int saturated;
    saturated = (z > 127) ? 127 : (z < -128) ? -128 : z;
    return LEVEL_BINS * int'(decision) + saturated + 128;
  endfunction

  function automatic bit sample_in_flight(input int at_edge);
    foreach (flight_edge[index]) begin
      if (flight_edge[index] >= at_edge) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic note_entry(input int bin);
    for (int other = bin & ~1; other <= (bin | 1); other++) begin
      int spacing;
      spacing = edge_count - last_entry_edge[other];
      if (spacing >= 1 && spacing <= SPACINGS) begin
        if (other == bin) same_bin_spacing[spacing]++;
        else same_word_spacing[spacing]++;
      end
    end
    last_entry_edge[bin] = edge_count;
    samples++;
  endtask

  always @(posedge clk) begin : reference
    bit blocked;
    int slot;
    edge_count++;
    if (!rst_n) begin
      flight_bin.delete();
      flight_edge.delete();
      clear_pending = 1'b1;
      clear_running = 1'b0;
    end else begin
      blocked = clear_pending || clear_running || clear_lands;

      // Start and walk of a clear
      if (clear_pending && !sample_in_flight(edge_count)) begin
        if (clear_running) restarted_clears++;
        clear_pending = 1'b0;
        clear_running = 1'b1;
        clear_word    = 0;
      end
      if (clear_running) begin
        for (int level = 0; level < LEVELS; level++) begin
          expected_bins[LEVEL_BINS*level+2*clear_word]   = 0;
          expected_bins[LEVEL_BINS*level+2*clear_word+1] = 0;
        end
        clear_word++;
        if (clear_word == RAM_WORDS) clear_running = 1'b0;
      end

      // Counts that land at this edge
      while (flight_edge.size() > 0 && flight_edge[0] == edge_count) begin
        int bin;
        bin = flight_bin.pop_front();
        void'(flight_edge.pop_front());
        if (expected_bins[bin] == COUNT_MAX) saturated_counts++;
        else expected_bins[bin]++;
      end

      if (clear_lands) begin
        if (in_valid && run && !clear_pending && !clear_running) dropped_at_landing++;
        clear_pending = 1'b1;
      end

      // Entry of the sample of this word
      slot = aligned_words % SYMBOLS;
      if (in_valid && run && !blocked) begin
        int bin;
        bin = bin_of(in_decision[slot], int'($signed(in_z[slot])));
        flight_bin.push_back(bin);
        flight_edge.push_back(edge_count + 2);
        note_entry(bin);
      end
      if (in_valid) aligned_words++;
    end
    if (!dp_rst_n) aligned_words = 0;

    expected_busy = sample_in_flight(edge_count + 1) || clear_pending || clear_running;
    clear <= clear_lands && rst_n;
    clear_lands = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Clock and checks
  // --------------------------------------------------------------------------
  bit          read_sent;
  int unsigned response_expected;
  int          response_bin;

  task automatic fail(input string message);
    errors++;
    $error("edge %0d: %s", edge_count, message);
  endtask

  // A read is sent in the clock before the edge at which the RAM is read, and
  // its bin must be on the response in the clock after that edge.
  task automatic send_read(input int bin);
    read_request.valid = 1'b1;
    read_request.bin   = HIST_BIN_IDX_W'(bin);
    read_sent          = 1'b1;
    response_bin       = bin;
    response_expected  = expected_bins[bin];
  endtask

  task automatic tick();
    @(negedge clk);
    if (rst_n && busy !== expected_busy) begin
      fail($sformatf("busy %b, expected %b", busy, expected_busy));
    end
    if (read_response.valid !== read_sent) begin
      fail($sformatf("response valid %b, expected %b", read_response.valid, read_sent));
    end else if (read_sent && read_response.data !== response_expected) begin
      fail($sformatf(
           "bin %0d reads %0d, expected %0d", response_bin, read_response.data, response_expected));
    end
    read_sent          = 1'b0;
    read_request.valid = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  int hot_bin[HOT_BINS];

  function automatic int random_bin();
    return $urandom_range(0, HIST_BINS - 1);
  endfunction

  function automatic int z_for(input int bin);
    int index;
    index = bin % LEVEL_BINS;
    // Values past the 8-bit range land in the end bins
    if (index == 0 && $urandom_range(0, 1) == 1) return -$urandom_range(129, 256);
    if (index == LEVEL_BINS - 1 && $urandom_range(0, 1) == 1) return $urandom_range(128, 255);
    return index - 128;
  endfunction

  task automatic drive_word(input bit valid, input int bin);
    int slot;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      in_decision[symbol] = decision_t'($urandom);
      in_z[symbol]        = Z_W'($urandom);
    end
    slot              = aligned_words % SYMBOLS;
    in_decision[slot] = decision_t'(bin / LEVEL_BINS);
    in_z[slot]        = Z_W'(z_for(bin));
    in_valid          = valid && dp_rst_n;
  endtask

  task automatic drive_idle();
    drive_word(1'b0, 0);
  endtask

  task automatic sample (input int bin);
    drive_word(1'b1, bin);
    tick();
  endtask

  task automatic wait_idle();
    run = 1'b0;
    while (expected_busy) begin
      drive_word($urandom_range(0, 1) == 1, random_bin());
      tick();
    end
  endtask

  // Reads every bin through the read port, with words passing while RUN is 0
  task automatic sweep_bins();
    wait_idle();
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      drive_word($urandom_range(0, 1) == 1, random_bin());
      send_read(bin);
      tick();
      drive_idle();
      tick();
    end
  endtask

  task automatic read_bins(input int first, input int last);
    wait_idle();
    for (int bin = first; bin <= last; bin++) begin
      send_read(bin);
      tick();
      tick();
    end
  endtask

  task automatic system_reset(input int clocks);
    rst_n    = 1'b0;
    dp_rst_n = 1'b0;
    drive_idle();
    repeat (clocks) tick();
    rst_n    = 1'b1;
    dp_rst_n = 1'b1;
  endtask

  task automatic datapath_reset(input int clocks);
    dp_rst_n = 1'b0;
    drive_idle();
    repeat (clocks) tick();
    dp_rst_n = 1'b1;
  endtask

  // Counts near saturation are written into the macro model while idle
  task automatic preload(input int bin, input int unsigned value);
    int word;
    int half;
    word = (bin % LEVEL_BINS) / 2;
    half = bin % 2;
    case (bin / LEVEL_BINS)
      0:
      u_dut.g_ram[0].u_ram.g_macro.g_bank[0].g_column[0].u_macro.memory[word][32*half+:32] = value;
      1:
      u_dut.g_ram[1].u_ram.g_macro.g_bank[0].g_column[0].u_macro.memory[word][32*half+:32] = value;
      2:
      u_dut.g_ram[2].u_ram.g_macro.g_bank[0].g_column[0].u_macro.memory[word][32*half+:32] = value;
      default:
      u_dut.g_ram[3].u_ram.g_macro.g_bank[0].g_column[0].u_macro.memory[word][32*half+:32] = value;
    endcase
    expected_bins[bin] = value;
  endtask

  // Related bins: the same word, the next word, and the same word of another RAM
  function automatic int neighbour(input int bin, input int kind);
    case (kind)
      0: return bin ^ 1;
      1: return bin ^ 2;
      default: return bin ^ LEVEL_BINS * $urandom_range(1, LEVELS - 1);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------
  // Repeats of one bin at every spacing, with the clocks between them holding
  // no word, a word with RUN low, or samples of related bins
  task automatic repeats_at_spacings();
    for (int spacing = 1; spacing <= SPACINGS + 1; spacing++) begin
      for (int filler = 0; filler < 5; filler++) begin
        int target;
        target = random_bin();
        run    = 1'b1;
        for (int repeat_index = 0; repeat_index < 7; repeat_index++) begin
          sample (target);
          for (int gap = 1; gap < spacing; gap++) begin
            case (filler)
              0: begin
                drive_idle();
                tick();
              end
              1: begin
                run = 1'b0;
                sample (random_bin());
                run = 1'b1;
              end
              default: sample (neighbour(target, filler - 2));
            endcase
          end
        end
      end
    end
    read_bins(0, HIST_BINS - 1);
  endtask

  // X,X and X,Y,X on one word, and adjacent bins in turn
  task automatic word_patterns();
    int target;
    run = 1'b1;
    for (int kind = 0; kind < 3; kind++) begin
      target = random_bin();
      sample (target);
      sample (target);
      sample (neighbour(target, kind));
      sample (target);
      sample (neighbour(target, kind));
      sample (neighbour(target, kind));
      sample (target);
    end
    target = random_bin() & ~1;
    for (int index = 0; index < 24; index++) sample (target + index % 2);
    for (int index = 0; index < 24; index++) sample (target + (index / 2) % 2);
    sweep_bins();
  endtask

  task automatic saturation();
    int target;
    wait_idle();
    target = random_bin();
    preload(target, COUNT_MAX - 3);
    preload(target ^ 1, COUNT_MAX - 1);
    preload(target ^ 2, COUNT_MAX);
    preload(target ^ LEVEL_BINS, COUNT_MAX - 2);
    run = 1'b1;
    for (int index = 0; index < 8; index++) sample (target);
    for (int index = 0; index < 4; index++) begin
      sample (target ^ 1);
      sample (target);
    end
    for (int spacing = 1; spacing <= SPACINGS; spacing++) begin
      for (int index = 0; index < 3; index++) begin
        sample (target ^ 2);
        repeat (spacing - 1) sample (target ^ LEVEL_BINS);
      end
    end
    read_bins(target & ~3, target | 3);
    read_bins(target ^ LEVEL_BINS, target ^ LEVEL_BINS);
    if (expected_bins[target] != COUNT_MAX || expected_bins[target^LEVEL_BINS] != COUNT_MAX) begin
      fail("the saturation case did not reach the maximum");
    end
  endtask

  // A CLEAR lands at the edge after the next falling edge
  task automatic land_clear();
    clear_lands = 1'b1;
  endtask

  // RUN changes at each offset from a clear landing and from the end of its walk
  task automatic run_phases();
    for (int offset = -3; offset <= CLEAR_CLOCKS + 4; offset++) begin
      if (offset > 6 && offset < CLEAR_CLOCKS - 4) continue;
      for (int level = 0; level < 2; level++) begin
        run = level == 1;
        for (int clock = -6; clock <= CLEAR_CLOCKS + 8; clock++) begin
          if (clock == 0) land_clear();
          if (clock == offset) run = ~run;
          drive_word($urandom_range(0, 5) != 0, hot_bin[$urandom_range(0, HOT_BINS-1)]);
          tick();
        end
      end
    end
    sweep_bins();
  endtask

  // Clears during collection, while one is pending, and at points of a walk
  task automatic clears_while_busy();
    int walk_points[7] = '{1, 2, 3, 64, CLEAR_CLOCKS - 2, CLEAR_CLOCKS - 1, CLEAR_CLOCKS};
    run = 1'b1;
    for (int clock = 0; clock < 40; clock++) begin
      if (clock == 10 || clock == 11 || clock == 13) land_clear();
      sample (hot_bin[$urandom_range(0, HOT_BINS-1)]);
    end

    // The last point lands in the clock after the walk ends
    foreach (walk_points[point]) begin
      int word;
      word = (walk_points[point] < CLEAR_CLOCKS) ? walk_points[point] : CLEAR_CLOCKS - 1;
      while (!(clear_running && clear_word == word)) begin
        if (!clear_pending && !clear_running && $urandom_range(0, 3) == 0) land_clear();
        sample (hot_bin[$urandom_range(0, HOT_BINS-1)]);
      end
      if (walk_points[point] == CLEAR_CLOCKS) sample (hot_bin[$urandom_range(0, HOT_BINS-1)]);
      land_clear();
      sample (hot_bin[$urandom_range(0, HOT_BINS-1)]);
    end
    while (clear_pending || clear_running) sample (random_bin());
    for (int clock = 0; clock < 20; clock++) sample (hot_bin[$urandom_range(0, HOT_BINS-1)]);
    sweep_bins();
  endtask

  // Resets during traffic
  task automatic resets_in_traffic();
    run = 1'b1;
    for (int round = 0; round < 4; round++) begin
      repeat ($urandom_range(1, 6)) sample (hot_bin[$urandom_range(0, HOT_BINS-1)]);
      datapath_reset($urandom_range(1, 3));
    end
    repeat (30) sample (random_bin());
    sweep_bins();
    run = 1'b1;
    repeat (20) sample (hot_bin[$urandom_range(0, HOT_BINS-1)]);
    system_reset(3);
    run = 1'b1;
    repeat (40) sample (hot_bin[$urandom_range(0, HOT_BINS-1)]);
    sweep_bins();
  endtask

  // --------------------------------------------------------------------------
  // Random traffic
  // --------------------------------------------------------------------------
  task automatic random_traffic();
    for (int clock = 1; clock <= RANDOM_CLOCKS; clock++) begin
      int roll;
      roll = $urandom_range(0, 9999);
      if (roll < 3) begin
        datapath_reset($urandom_range(1, 4));
      end else if (roll == 3) begin
        system_reset($urandom_range(1, 3));
      end else if (roll < 40 && !clear_lands) begin
        land_clear();
      end
      if ($urandom_range(0, 49) == 0) run = ~run;
      if ($urandom_range(0, 2) != 0) begin
        drive_word($urandom_range(0, 9) != 0, hot_bin[$urandom_range(0, HOT_BINS-1)]);
      end else begin
        drive_word($urandom_range(0, 9) != 0, random_bin());
      end
      tick();
      if (clock % SWEEP_EVERY == 0) begin
        sweep_bins();
        for (int index = 0; index < HOT_BINS; index++) hot_bin[index] = random_bin();
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // RAM wrapper banks
  // --------------------------------------------------------------------------
  // Every histogram RAM fits one macro, so a wrapper two macros deep checks
  // the bank select against a reference array. A read never meets a write to
  // its own row, whose outcome the macro model only assumes.
  localparam int BANK_DEPTH = 256;
  localparam int BANK_WIDTH = 64;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int BANK_CLOCKS = 2000;

  logic                   bank_read_enable = 1'b0;
  logic [BANK_ADDR_W-1:0] bank_read_address = '0;
  logic [ BANK_WIDTH-1:0] bank_read_data;
  logic                   bank_write_enable = 1'b0;
  logic [BANK_ADDR_W-1:0] bank_write_address = '0;
  logic [ BANK_WIDTH-1:0] bank_write_data = '0;
  logic [ BANK_WIDTH-1:0] bank_rows                [BANK_DEPTH];
  int                     bank_reads;

  fr_ram_1r1w #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(BANK_WIDTH)
  ) u_banks (
      .clk          (clk),
      .read_enable  (bank_read_enable),
      .read_address (bank_read_address),
      .read_data    (bank_read_data),
      .write_enable (bank_write_enable),
      .write_address(bank_write_address),
      .write_data   (bank_write_data)
  );

  function automatic logic [BANK_WIDTH-1:0] bank_word();
    return {$urandom, $urandom};
  endfunction

  task automatic ram_banks();
    bit                    read_sent;
    logic [BANK_WIDTH-1:0] read_expected;

    // Fill, then random reads and writes on both banks
    for (int row = 0; row < BANK_DEPTH; row++) begin
      @(negedge clk);
      bank_write_enable  = 1'b1;
      bank_write_address = BANK_ADDR_W'(row);
      bank_write_data    = bank_word();
      bank_rows[row]     = bank_write_data;
    end

    read_sent = 1'b0;
    for (int clock = 0; clock < BANK_CLOCKS; clock++) begin
      @(negedge clk);
      if (read_sent) begin
        bank_reads++;
        if (bank_read_data !== read_expected) begin
          fail($sformatf("bank RAM reads %h, expected %h", bank_read_data, read_expected));
        end
      end
      read_sent          = $urandom_range(0, 3) != 0;
      bank_read_enable   = read_sent;
      bank_read_address  = BANK_ADDR_W'($urandom);
      read_expected      = bank_rows[bank_read_address];
      bank_write_enable  = $urandom_range(0, 1);
      bank_write_address = BANK_ADDR_W'($urandom);
      if (read_sent && bank_write_address == bank_read_address) begin
        bank_write_address = bank_write_address ^ BANK_ADDR_W'(1 << (BANK_ADDR_W - 1));
      end
      bank_write_data = bank_word();
      if (bank_write_enable) bank_rows[bank_write_address] = bank_write_data;
    end

    @(negedge clk);
    bank_read_enable  = 1'b0;
    bank_write_enable = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Sequence and verdict
  // --------------------------------------------------------------------------
  initial begin
    fork
      begin
        repeat (TIMEOUT_CLOCKS) @(posedge clk);
        $error("tb_hist timed out");
        $fatal(1);
      end
    join_none
  end

  initial begin
    int seed;
    bit reached;
    // Resets with a real falling edge, before the first clock edge
    #1;
    rst_n    = 1'b0;
    dp_rst_n = 1'b0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (last_entry_edge[bin]) last_entry_edge[bin] = -100;
    hot_bin[0] = random_bin();
    for (int index = 1; index < HOT_BINS; index++) begin
      hot_bin[index] = neighbour(hot_bin[$urandom_range(0, index-1)], $urandom_range(0, 2));
    end

    repeat (2) tick();
    system_reset(3);
    sweep_bins();

    repeats_at_spacings();
    word_patterns();
    saturation();
    clears_while_busy();
    run_phases();
    resets_in_traffic();
    random_traffic();
    sweep_bins();
    ram_banks();

    reached = saturated_counts > 0 && restarted_clears > 0 && dropped_at_landing > 0 &&
        bank_reads > 0;
    for (int spacing = 1; spacing <= SPACINGS; spacing++) begin
      reached &= same_bin_spacing[spacing] > 0 && same_word_spacing[spacing] > 0;
    end
    $display("samples %0d, same bin at spacing 1-4: %0d %0d %0d %0d", samples, same_bin_spacing[1],
             same_bin_spacing[2], same_bin_spacing[3], same_bin_spacing[4]);
    $display("same word at spacing 1-4: %0d %0d %0d %0d, saturated %0d, restarted clears %0d",
             same_word_spacing[1], same_word_spacing[2], same_word_spacing[3],
             same_word_spacing[4], saturated_counts, restarted_clears);
    if (errors == 0 && reached) begin
      $display("PASS tb_hist %0d", SYMBOLS);
    end else begin
      $display("FAIL tb_hist %0d: %0d errors%s", SYMBOLS, errors,
               reached ? "" : ", a case was not reached");
      $fatal(1);
    end
    $finish;
  end

endmodule
