// ============================================================================
// tb_fec_regs.sv
// FEC register slave against the register map
// ============================================================================

`timescale 1ns / 1ps

module tb_fec_regs;
  import fr_fec_pkg::*;

  // The narrow slave saturates within a short run. The shipped widths see
  // the same stimulus and never saturate here.
  localparam int NARROW_COUNT_W = 8;
  localparam int NARROW_BITS_W = 12;
  localparam int WIDE_COUNT_W = 32;
  localparam int WIDE_BITS_W = 48;
  localparam int SLAVES = 2;

  localparam int HIST_BINS = 17;
  localparam int AM_MIN = (LANES == 4) ? 19 : (LANES == 2) ? 10 : 5;

  typedef longint unsigned value_t;
  typedef logic [31:0] word_t;
  typedef logic [12:0] address_t;

  // --------------------------------------------------------------------------
  // Register map, as the specification gives it
  // --------------------------------------------------------------------------
  localparam address_t CTRL = 13'h000;
  localparam address_t AM_PERIOD = 13'h004;
  localparam address_t MARKER = 13'h008;
  localparam address_t ALIGN = 13'h00C;
  localparam address_t STATUS = 13'h010;
  localparam address_t CNT_CTRL = 13'h014;

  function automatic address_t lane_status(int p);
    return address_t'(32'h020 + 4 * p);
  endfunction

  // Counters in the order of the map
  localparam int C_PAIRS = 0;
  localparam int C_CORRECTED = 1;
  localparam int C_UNCORRECTABLE = 2;
  localparam int C_SYMBOLS = 3;
  localparam int C_BITS = 4;
  localparam int C_ALIGN_LOSS = 5;
  localparam int C_SKEW_ERR = 6;
  localparam int C_LANE_SYMBOLS = 7;
  localparam int C_MISMATCH = C_LANE_SYMBOLS + LANES;
  localparam int C_LOCK_LOSS = C_MISMATCH + LANES;
  localparam int C_HIST = C_LOCK_LOSS + LANES;
  localparam int COUNTERS = C_HIST + HIST_BINS;

  function automatic address_t counter_address(int counter);
    if (counter < C_BITS) return address_t'(32'h100 + 4 * counter);
    if (counter == C_BITS) return 13'h110;
    if (counter == C_ALIGN_LOSS) return 13'h118;
    if (counter == C_SKEW_ERR) return 13'h11C;
    if (counter < C_MISMATCH) return address_t'(32'h120 + 4 * (counter - C_LANE_SYMBOLS));
    if (counter < C_LOCK_LOSS) return address_t'(32'h140 + 4 * (counter - C_MISMATCH));
    if (counter < C_HIST) return address_t'(32'h160 + 4 * (counter - C_LOCK_LOSS));
    return address_t'(32'h180 + 4 * (counter - C_HIST));
  endfunction

  function automatic value_t limit(int slave, int counter);
    int width;
    if (counter == C_BITS) width = (slave == 0) ? NARROW_BITS_W : WIDE_BITS_W;
    else width = (slave == 0) ? NARROW_COUNT_W : WIDE_COUNT_W;
    return (value_t'(1) << width) - 1;
  endfunction

  // --------------------------------------------------------------------------
  // Slaves
  // --------------------------------------------------------------------------
  logic                                                clk = 1'b0;
  logic                                                rst_n = 1'b1;
  logic                                                sys_rst_n;
  fr_pkg::fr_apb_req_t                                 apb_req = '0;
  fr_pkg::fr_apb_rsp_t                                 apb_rsp           [SLAVES];
  fr_fec_cfg_t                                         cfg               [SLAVES];
  logic                                                dp_reset          [SLAVES];
  logic                                                restart           [SLAVES];

  fr_fec_lock_state_e                                  lane_state        [ LANES];
  logic                [LANE_NUMBER_W-1:0]             lane_number       [ LANES];
  logic                [        LANES-1:0]             mismatch = '0;
  logic                [        LANES-1:0]             lock_loss = '0;
  fr_fec_lock_status_t                                 lock_status       [ LANES];
  logic                                                aligned = 1'b0;
  logic                [        LANES-1:0][SKEW_W-1:0] skew = '0;
  logic                                                align_loss = 1'b0;
  logic                                                skew_error = 1'b0;
  fr_fec_pair_event_t                                  pair_event = '0;

  always #5 clk = ~clk;

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      lock_status[p]             = '0;
      lock_status[p].state       = lane_state[p];
      lock_status[p].lane_number = lane_number[p];
      lock_status[p].mismatch    = mismatch[p];
      lock_status[p].lock_loss   = lock_loss[p];
      lock_status[p].slip        = lock_loss[p] && (p % 2 == 1);
    end
  end

  fr_reset_sync #(
      .STAGES(2)
  ) u_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(sys_rst_n)
  );

  fr_fec_regs #(
      .COUNT_W     (NARROW_COUNT_W),
      .BITS_COUNT_W(NARROW_BITS_W)
  ) u_narrow (
      .clk        (clk),
      .rst_n      (sys_rst_n),
      .apb_req    (apb_req),
      .apb_rsp    (apb_rsp[0]),
      .cfg        (cfg[0]),
      .dp_reset   (dp_reset[0]),
      .restart    (restart[0]),
      .lock_status(lock_status),
      .aligned    (aligned),
      .skew       (skew),
      .align_loss (align_loss),
      .skew_error (skew_error),
      .pair_event (pair_event)
  );

  fr_fec_regs u_wide (
      .clk        (clk),
      .rst_n      (sys_rst_n),
      .apb_req    (apb_req),
      .apb_rsp    (apb_rsp[1]),
      .cfg        (cfg[1]),
      .dp_reset   (dp_reset[1]),
      .restart    (restart[1]),
      .lock_status(lock_status),
      .aligned    (aligned),
      .skew       (skew),
      .align_loss (align_loss),
      .skew_error (skew_error),
      .pair_event (pair_event)
  );

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;

  function automatic void check(logic condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("tb_fec_regs: %0t: %s", $time, what);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Counter reference
  // --------------------------------------------------------------------------
  // Counts landing at an edge are those of the events at the edge before.
  // A snapshot copies the counts as they stood before its edge, and a clear
  // restarts from the counts landing at its edge. Unsaturated counts are
  // kept, and each slave's width is applied when a snapshot is read.
  value_t live            [COUNTERS];
  value_t landing         [COUNTERS];
  value_t snap            [COUNTERS];
  logic   event_on = 1'b0;

  function automatic void reference_reset();
    for (int counter = 0; counter < COUNTERS; counter++) begin
      live[counter]    = 0;
      landing[counter] = 0;
      snap[counter]    = 0;
    end
  endfunction

  function automatic void sample_events();
    for (int counter = 0; counter < COUNTERS; counter++) landing[counter] = 0;
    if (pair_event.valid) begin
      landing[C_PAIRS] = 1;
      for (int c = 0; c < 2; c++) begin
        landing[C_CORRECTED] += value_t'(pair_event.corrected[c]);
        landing[C_UNCORRECTABLE] += value_t'(pair_event.uncorrectable[c]);
        landing[C_SYMBOLS] += value_t'(pair_event.symbols[c]);
        if (pair_event.uncorrectable[c]) landing[C_HIST+16] += 1;
        else landing[C_HIST+int'(pair_event.symbols[c])] += 1;
      end
      landing[C_BITS] = value_t'(pair_event.bits);
      for (int l = 0; l < LANES; l++)
      landing[C_LANE_SYMBOLS+l] = value_t'(pair_event.lane_symbols[l]);
    end
    landing[C_ALIGN_LOSS] = value_t'(align_loss);
    landing[C_SKEW_ERR]   = value_t'(skew_error);
    for (int p = 0; p < LANES; p++) begin
      landing[C_MISMATCH+p]  = value_t'(mismatch[p]);
      landing[C_LOCK_LOSS+p] = value_t'(lock_loss[p]);
    end
  endfunction

  // CNT_CTRL never refuses a write, so its landing is read off the bus
  always @(posedge clk) begin
    logic land_snapshot;
    logic land_clear;
    if (!sys_rst_n) begin
      reference_reset();
    end else begin
      land_snapshot = apb_req.psel && apb_req.penable && apb_req.pwrite
                   && apb_req.paddr[12:2] == CNT_CTRL[12:2] && apb_req.pstrb[0]
                   && apb_req.pwdata[0];
      land_clear = apb_req.psel && apb_req.penable && apb_req.pwrite
                && apb_req.paddr[12:2] == CNT_CTRL[12:2] && apb_req.pstrb[0] && apb_req.pwdata[1];
      for (int counter = 0; counter < COUNTERS; counter++) begin
        if (land_snapshot) snap[counter] = live[counter];
        live[counter] = land_clear ? landing[counter] : live[counter] + landing[counter];
      end
      sample_events();
    end
  end

  // Restart command pulse, checked at every edge from the first in reset
  always @(posedge clk) begin
    logic restart_due;
    restart_due = sys_rst_n && apb_req.psel && apb_req.penable && apb_req.pwrite
               && apb_req.paddr[12:2] == CTRL[12:2] && apb_req.pstrb[0] && apb_req.pwdata[1];
    #1;
    for (int slave = 0; slave < SLAVES; slave++) begin
      check(restart[slave] == restart_due, $sformatf(
            "slave %0d: restart %b, expected %b", slave, restart[slave], restart_due));
    end
  end

  // --------------------------------------------------------------------------
  // Event stimulus
  // --------------------------------------------------------------------------
  // A pair's fields follow the decoder's rules: an uncorrectable codeword
  // corrects no symbol, and the lanes share out the symbols corrected.
  int rate = 8;

  // One set of events sampled at directed_edge, counted by the edge counter
  int edge_count = 0;
  int directed_edge = -1;

  always @(posedge clk) edge_count++;

  function automatic fr_fec_pair_event_t directed_pair();
    fr_fec_pair_event_t pair;
    pair                  = '0;
    pair.valid            = 1'b1;
    pair.corrected[0]     = 1'b1;
    pair.symbols[0]       = COUNT_SYMBOLS_W'(3);
    pair.uncorrectable[1] = 1'b1;
    pair.lane_symbols[0]  = 3;
    pair.bits             = BITS_PAIR_W'(5);
    return pair;
  endfunction

  function automatic fr_fec_pair_event_t random_pair();
    fr_fec_pair_event_t pair;
    int                 total;
    pair       = '0;
    pair.valid = 1'b1;
    for (int c = 0; c < 2; c++) begin
      pair.uncorrectable[c] = $urandom_range(0, 3) == 0;
      if (!pair.uncorrectable[c]) pair.symbols[c] = COUNT_SYMBOLS_W'($urandom_range(0, T));
      pair.corrected[c] = !pair.uncorrectable[c] && pair.symbols[c] != 0;
    end
    total = int'(pair.symbols[0]) + int'(pair.symbols[1]);
    for (int s = 0; s < total; s++) begin
      int l = $urandom_range(0, LANES - 1);
      pair.lane_symbols[l] = pair.lane_symbols[l] + 1'b1;
    end
    pair.bits = BITS_PAIR_W'(total == 0 ? 0 : $urandom_range(total, SYMBOL_W * total));
    return pair;
  endfunction

  always @(negedge clk) begin
    pair_event <= '0;
    mismatch   <= '0;
    lock_loss  <= '0;
    align_loss <= 1'b0;
    skew_error <= 1'b0;
    if (event_on) begin
      if ($urandom_range(0, rate - 1) == 0) pair_event <= random_pair();
      for (int p = 0; p < LANES; p++) begin
        mismatch[p]  <= $urandom_range(0, rate - 1) == 0;
        lock_loss[p] <= $urandom_range(0, 2 * rate - 1) == 0;
      end
      align_loss <= $urandom_range(0, rate - 1) == 0;
      skew_error <= $urandom_range(0, 2 * rate - 1) == 0;
    end
    if (edge_count + 1 == directed_edge) begin
      pair_event  <= directed_pair();
      mismatch[0] <= 1'b1;
      align_loss  <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // APB transfers
  // --------------------------------------------------------------------------
  // Setup and access phase at falling edges. The response is sampled in the
  // access phase and the transfer lands at the rising edge that ends it.
  word_t read_data  [SLAVES];
  logic  slave_error[SLAVES];

  task automatic transfer(input logic write, input address_t address, input word_t data,
                          input logic [3:0] strobe);
    @(negedge clk);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = address | address_t'($urandom_range(0, 3));
    apb_req.pwdata  = data;
    apb_req.pstrb   = write ? strobe : 4'b0000;
    apb_req.pprot   = 3'($urandom);
    @(negedge clk);
    apb_req.penable = 1'b1;
    #1;
    for (int slave = 0; slave < SLAVES; slave++) begin
      check(apb_rsp[slave].pready, $sformatf("slave %0d: pready low at 0x%03h", slave, address));
      read_data[slave]   = apb_rsp[slave].prdata;
      slave_error[slave] = apb_rsp[slave].pslverr;
    end
    @(posedge clk);
    #1;
    apb_req = '0;
  endtask

  task automatic write_register(input address_t address, input word_t data,
                                input logic [3:0] strobe = 4'hF, input logic refused = 1'b0);
    transfer(1'b1, address, data, strobe);
    for (int slave = 0; slave < SLAVES; slave++) begin
      check(slave_error[slave] == refused, $sformatf(
            "slave %0d: write 0x%08h to 0x%03h strobe %b: pslverr %b, expected %b",
            slave,
            data,
            address,
            strobe,
            slave_error[slave],
            refused
            ));
      check(read_data[slave] == '0, $sformatf("slave %0d: prdata on a write", slave));
    end
  endtask

  task automatic read_register(input address_t address, input word_t expected[SLAVES],
                               input logic refused = 1'b0);
    transfer(1'b0, address, '0, 4'h0);
    for (int slave = 0; slave < SLAVES; slave++) begin
      check(slave_error[slave] == refused, $sformatf(
            "slave %0d: read of 0x%03h: pslverr %b, expected %b",
            slave,
            address,
            slave_error[slave],
            refused
            ));
      check(read_data[slave] == expected[slave], $sformatf(
            "slave %0d: read of 0x%03h: 0x%08h, expected 0x%08h",
            slave,
            address,
            read_data[slave],
            expected[slave]
            ));
    end
  endtask

  task automatic read_both(input address_t address, input word_t expected,
                           input logic refused = 1'b0);
    word_t both[SLAVES];
    both = '{expected, expected};
    read_register(address, both, refused);
  endtask

  // --------------------------------------------------------------------------
  // Reads of the counters
  // --------------------------------------------------------------------------
  int saturated = 0;

  task automatic check_counters(string when);
    value_t copy          [COUNTERS];
    int     errors_before;
    errors_before = errors;
    copy = snap;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      word_t expected[SLAVES];
      word_t high[SLAVES];
      for (int slave = 0; slave < SLAVES; slave++) begin
        value_t shown;
        shown = copy[counter] > limit(slave, counter) ? limit(slave, counter) : copy[counter];
        if (slave == 0 && shown == limit(slave, counter)) saturated++;
        expected[slave] = shown[31:0];
        high[slave] = shown[63:32];
      end
      read_register(counter_address(counter), expected);
      if (counter == C_BITS) read_register(13'h114, high);
    end
    if (errors != errors_before) $display("tb_fec_regs: counter mismatches %s", when);
  endtask

  task automatic snapshot_and_check(string when);
    write_register(CNT_CTRL, 32'h1, 4'h1);
    check_counters(when);
  endtask

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  function automatic void check_taken(int am_period, int tolerance, int confirm, int loss, int run,
                                      string when);
    for (int slave = 0; slave < SLAVES; slave++) begin
      check(
          int'(cfg[slave].am_period) == am_period && int'(cfg[slave].tolerance) == tolerance
            && int'(cfg[slave].confirm) == confirm && int'(cfg[slave].loss) == loss
            && int'(cfg[slave].uncorrectable_run) == run,
          $sformatf(
          "slave %0d: alignment settings %0d %0d %0d %0d %0d %s, expected %0d %0d %0d %0d %0d",
          slave,
          cfg[slave].am_period,
          cfg[slave].tolerance,
          cfg[slave].confirm,
          cfg[slave].loss,
          cfg[slave].uncorrectable_run,
          when,
          am_period,
          tolerance,
          confirm,
          loss,
          run
          ));
    end
  endfunction

  function automatic void check_modes(logic correct, logic indicate, string when);
    for (int slave = 0; slave < SLAVES; slave++) begin
      check(cfg[slave].correct == correct && cfg[slave].indicate == indicate, $sformatf(
            "slave %0d: CORRECT %b INDICATE %b %s",
            slave,
            cfg[slave].correct,
            cfg[slave].indicate,
            when
            ));
    end
  endfunction

  task automatic reset_block();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    for (int slave = 0; slave < SLAVES; slave++) begin
      check(!apb_rsp[slave].pready, $sformatf("slave %0d: pready high in reset", slave));
    end
    #2 rst_n = 1'b1;
    // The release is synchronized in two stages, so the first two edges
    // after it still see pready low
    for (int edge_count = 1; edge_count <= 3; edge_count++) begin
      #1;
      for (int slave = 0; slave < SLAVES; slave++) begin
        check(apb_rsp[slave].pready == (edge_count == 3), $sformatf(
              "slave %0d: pready %b at release edge %0d", slave, apb_rsp[slave].pready, edge_count
              ));
      end
      @(posedge clk);
    end
  endtask

  task automatic check_reset_values();
    read_both(CTRL, 32'h0000_000C);
    read_both(AM_PERIOD, 32'h0000_0400);
    read_both(MARKER, 32'h0003_0203);
    read_both(ALIGN, 32'h0000_0008);
    read_both(STATUS, 32'h0);
    read_both(CNT_CTRL, 32'h0);
    for (int p = 0; p < LANES; p++) read_both(lane_status(p), 32'h0);
    for (int counter = 0; counter < COUNTERS; counter++) begin
      read_both(counter_address(counter), 32'h0);
    end
    read_both(13'h114, 32'h0);
    check_taken(1024, 3, 2, 3, 8, "after reset");
    check_modes(1'b1, 1'b1, "after reset");
    for (int slave = 0; slave < SLAVES; slave++) begin
      check(!dp_reset[slave] && !restart[slave], $sformatf("slave %0d: command after reset", slave
            ));
    end
  endtask

  // Addresses outside the map, including the slots above the lanes and bins
  address_t unmapped[] = '{
      13'h018,
      13'h01C,
      13'h040,
      13'h0FC,
      13'h120 + 13'h004 * 13'(LANES),
      13'h13C,
      13'h15C,
      13'h17C,
      13'h1C4,
      13'h1FC,
      13'h200,
      13'h1000,
      13'h1FFC,
      13'h020 + 13'h004 * 13'(LANES),
      13'h140 + 13'h004 * 13'(LANES),
      13'h160 + 13'h004 * 13'(LANES),
      13'h03C
  };

  // --------------------------------------------------------------------------
  // Requests that meet
  // --------------------------------------------------------------------------
  // One pair and two lane events land one edge before, at and one edge after
  // the edge of a snapshot, or of a snapshot with a clear. The reference
  // lands every count one edge after its events are sampled.
  task automatic test_count_at_snapshot(input logic clear);
    value_t pairs;
    pairs = live[C_PAIRS];
    for (int lead = -1; lead <= 1; lead++) begin
      string  when;
      word_t  expected[SLAVES];
      value_t kept;
      when = $sformatf(
          "with a count landing %0d edges from a %s",
          lead,
          clear ? "snapshot and clear" : "snapshot"
      );

      // The write lands three edges on
      @(posedge clk);
      #1;
      directed_edge = edge_count + 3 + lead - 1;
      @(posedge clk);
      #1;
      write_register(CNT_CTRL, clear ? 32'h3 : 32'h1, 4'h1);
      expected = '{word_t'(pairs + (lead < 0 ? 1 : 0)), word_t'(pairs + (lead < 0 ? 1 : 0))};
      read_register(counter_address(C_PAIRS), expected);
      check_counters(when);

      // The count is kept, or is the first after the clear
      repeat (3) @(posedge clk);
      kept = clear ? value_t'(lead >= 0) : pairs + 1;
      write_register(CNT_CTRL, 32'h1, 4'h1);
      expected = '{word_t'(kept), word_t'(kept)};
      read_register(counter_address(C_PAIRS), expected);
      check_counters({when, ", at the next snapshot"});
      pairs = kept;
    end
    directed_edge = -1;
  endtask

  // Every status input changes at one edge, placed from two edges before to
  // one edge after the edge at which a read lands. A read whole from one side
  // is accepted for the edge just before, because the status can be seen
  // through a register stage.
  localparam logic [LANE_NUMBER_W-1:0] MOVED_NUMBER = 8'h3C;
  localparam int STATUS_SKEW = 5;

  function automatic void drive_status(input bit changed);
    aligned = !changed;
    for (int p = 0; p < LANES; p++) begin
      lane_state[p]  = LOCK_LOCKED;
      lane_number[p] = LANE_NUMBER_W'(LANES - 1 - p);
      skew[p]        = SKEW_W'(STATUS_SKEW);
    end
    if (changed) begin
      lane_state[0]  = LOCK_CONFIRM;
      lane_number[0] = MOVED_NUMBER;
    end
  endfunction

  task automatic test_read_at_change();
    address_t address[2];
    word_t    expected_before[2];
    word_t    expected_after [2];
    address = '{STATUS, lane_status(0)};
    expected_before = '{32'h7, (32'(STATUS_SKEW) << 16) | (32'(LANES - 1) << 8) | 32'h2};
    expected_after = '{32'h0, (32'(STATUS_SKEW) << 16) | (32'(MOVED_NUMBER) << 8) | 32'h1};
    for (int target = 0; target < 2; target++) begin
      for (int change = -2; change <= 1; change++) begin
        drive_status(1'b0);
        repeat (4) @(posedge clk);
        #1;
        fork
          begin
            repeat (change + 2) @(posedge clk);
            #0.5;
            drive_status(1'b1);
          end
          transfer(1'b0, address[target], '0, 4'h0);
        join
        for (int slave = 0; slave < SLAVES; slave++) begin
          word_t seen;
          logic  allowed;
          seen = read_data[slave];
          if (change >= 0) allowed = seen == expected_before[target];
          else if (change == -1)
            allowed = seen == expected_before[target] || seen == expected_after[target];
          else allowed = seen == expected_after[target];
          if (change == -1 && slave == 0) begin
            $display(
                "tb_fec_regs: read of 0x%03h with a change one edge before it shows the %s value",
                address[target], seen == expected_after[target] ? "new" : "old");
          end
          check(allowed && !slave_error[slave], $sformatf(
                "slave %0d: read of 0x%03h, change %0d edges away: 0x%08h, old 0x%08h, new 0x%08h",
                slave,
                address[target],
                change,
                seen,
                expected_before[target],
                expected_after[target]
                ));
        end
      end
    end
    drive_status(1'b0);
    aligned = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reference_reset();
    for (int p = 0; p < LANES; p++) begin
      lane_state[p]  = LOCK_SEARCH;
      lane_number[p] = '0;
    end

    // A falling edge of rst_n before the first clock edge, so that the
    // synchronizer clears on it
    #2 rst_n = 1'b0;

    // Reset values
    reset_block();
    check_reset_values();

    // Reserved bits and byte strobes
    write_register(ALIGN, 32'hFFFF_FFFF);
    read_both(ALIGN, 32'h0000_00FF);
    write_register(MARKER, 32'hFFFF_FFFF);
    read_both(MARKER, 32'h000F_0F0F);
    write_register(AM_PERIOD, 32'hFFFF_FFFF);
    read_both(AM_PERIOD, 32'h0000_0FFF);
    write_register(AM_PERIOD, 32'h0000_0004, 4'b0001);
    read_both(AM_PERIOD, 32'h0000_0F04);
    write_register(AM_PERIOD, 32'h0000_0400, 4'b0010);
    read_both(AM_PERIOD, 32'h0000_0404);
    write_register(AM_PERIOD, 32'h0000_0000, 4'b0000);
    read_both(AM_PERIOD, 32'h0000_0404);
    write_register(MARKER, 32'h0000_0007, 4'b0001);
    read_both(MARKER, 32'h000F_0F07);
    write_register(ALIGN, 32'h0000_0000, 4'b1110);
    read_both(ALIGN, 32'h0000_00FF);

    // Merged values below their limits are refused and change nothing
    write_register(AM_PERIOD, 32'h0000_0000, 4'b0010, 1'b1);
    read_both(AM_PERIOD, 32'h0000_0404);
    write_register(AM_PERIOD, 32'(AM_MIN - 1), 4'hF, 1'b1);
    write_register(AM_PERIOD, 32'h0000_1000 | 32'(AM_MIN - 1), 4'hF, 1'b1);
    read_both(AM_PERIOD, 32'h0000_0404);
    write_register(AM_PERIOD, 32'(AM_MIN));
    read_both(AM_PERIOD, 32'(AM_MIN));
    write_register(MARKER, 32'h0003_0003, 4'hF, 1'b1);
    write_register(MARKER, 32'h0000_0203, 4'hF, 1'b1);
    write_register(MARKER, 32'h0000_0000, 4'b0010, 1'b1);
    write_register(MARKER, 32'h0000_0000, 4'b0100, 1'b1);
    read_both(MARKER, 32'h000F_0F07);
    write_register(MARKER, 32'h0000_0000, 4'b0001);
    read_both(MARKER, 32'h000F_0F00);
    write_register(MARKER, 32'h0001_0100);
    read_both(MARKER, 32'h0001_0100);

    // Unmapped addresses and read-only registers
    foreach (unmapped[index]) begin
      read_both(unmapped[index], 32'h0, 1'b1);
      write_register(unmapped[index], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    write_register(STATUS, 32'hFFFF_FFFF, 4'hF, 1'b1);
    for (int p = 0; p < LANES; p++) write_register(lane_status(p), 32'hFFFF_FFFF, 4'hF, 1'b1);
    for (int counter = 0; counter < COUNTERS; counter++) begin
      write_register(counter_address(counter), 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    write_register(13'h114, 32'hFFFF_FFFF, 4'hF, 1'b1);
    for (int counter = 0; counter < COUNTERS; counter++) begin
      read_both(counter_address(counter), 32'h0);
    end
    read_both(AM_PERIOD, 32'(AM_MIN));
    read_both(MARKER, 32'h0001_0100);
    read_both(ALIGN, 32'h0000_00FF);
    read_both(CTRL, 32'h0000_000C);
    check_taken(1024, 3, 2, 3, 8, "before a restart");

    // RESTART takes the alignment settings, and only under its strobe
    write_register(CTRL, 32'h0000_0002, 4'b0010);
    for (int slave = 0; slave < SLAVES; slave++) begin
      check(!restart[slave], $sformatf("slave %0d: restart without its strobe", slave));
    end
    check_taken(1024, 3, 2, 3, 8, "after a restart without its strobe");
    write_register(AM_PERIOD, 32'd500);
    write_register(MARKER, 32'h0005_0406);
    write_register(ALIGN, 32'd3);
    check_taken(1024, 3, 2, 3, 8, "after plain writes");
    write_register(CTRL, 32'h0000_000E, 4'b0001);
    for (int slave = 0; slave < SLAVES; slave++) begin
      check(restart[slave], $sformatf("slave %0d: no restart pulse", slave));
    end
    check_taken(500, 6, 4, 5, 3, "after RESTART");
    @(posedge clk);
    #1;
    for (int slave = 0; slave < SLAVES; slave++) begin
      check(!restart[slave], $sformatf("slave %0d: restart longer than a clock", slave));
    end
    read_both(CTRL, 32'h0000_000C);
    write_register(AM_PERIOD, 32'd600);
    check_taken(500, 6, 4, 5, 3, "after a write following RESTART");

    // CORRECT and INDICATE act from the edge after their write lands
    write_register(CTRL, 32'h0000_0008);
    check_modes(1'b0, 1'b1, "after clearing CORRECT");
    write_register(CTRL, 32'h0000_0004);
    check_modes(1'b1, 1'b0, "after clearing INDICATE");
    read_both(CTRL, 32'h0000_0004);
    write_register(CTRL, 32'h0000_000C);
    check_modes(1'b1, 1'b1, "after setting both");

    // DP_RESET keeps the registers reachable and takes the settings at its
    // release, also when written with RESTART
    write_register(CTRL, 32'h0000_000D);
    for (int slave = 0; slave < SLAVES; slave++) begin
      check(dp_reset[slave], $sformatf("slave %0d: no datapath reset", slave));
    end
    read_both(CTRL, 32'h0000_000D);
    write_register(AM_PERIOD, 32'd777);
    write_register(ALIGN, 32'd0);
    write_register(CTRL, 32'h0000_000C);
    check_taken(777, 6, 4, 5, 0, "after the datapath reset");
    write_register(AM_PERIOD, 32'd100);
    check_taken(777, 6, 4, 5, 0, "after a write following the datapath reset");
    write_register(CTRL, 32'h0000_000F);
    write_register(AM_PERIOD, 32'd888);
    write_register(CTRL, 32'h0000_000C);
    check_taken(888, 6, 4, 5, 0, "after a datapath reset written with RESTART");

    // Status
    aligned = 1'b1;
    for (int p = 0; p < LANES; p++) begin
      lane_state[p]  = LOCK_LOCKED;
      lane_number[p] = LANE_NUMBER_W'(LANES - 1 - p);
      skew[p]        = SKEW_W'(7 * p + 1);
    end
    read_both(STATUS, 32'h0000_0007);
    for (int p = 0; p < LANES; p++) begin
      read_both(lane_status(p), (32'(7 * p + 1) << 16) | (32'(LANES - 1 - p) << 8) | 32'h2);
    end
    lane_number[0] = lane_number[LANES-1];
    read_both(STATUS, 32'h0000_0003);
    lane_number[0] = LANE_NUMBER_W'(LANES - 1);
    lane_state[LANES-1] = LOCK_CONFIRM;
    aligned = 1'b0;
    read_both(STATUS, 32'h0000_0000);
    read_both(lane_status(LANES - 1), (32'(7 * (LANES - 1) + 1) << 16) | 32'h1);
    lane_state[LANES-1]  = LOCK_SEARCH;
    lane_number[LANES-1] = 8'hA5;
    read_both(lane_status(LANES - 1), 32'(7 * (LANES - 1) + 1) << 16);

    // Counters, snapshots and clears under traffic, with long runs to
    // saturation in the narrow slave
    event_on = 1'b1;
    for (int round = 0; round < 40; round++) begin
      rate = (round % 10 < 5) ? 2 : 8;
      repeat ($urandom_range(20, 400)) @(posedge clk);
      case ($urandom_range(
          0, 5
      ))
        0: write_register(CNT_CTRL, 32'h3, 4'h1);
        1: write_register(CNT_CTRL, 32'h2, 4'h1);
        2: write_register(CNT_CTRL, 32'h3, 4'h2);
        default: ;
      endcase
      snapshot_and_check($sformatf("in round %0d", round));
    end

    // A reset in mid-run clears every counter. The lock units would be in
    // reset too, so their status returns to search.
    reset_block();
    event_on = 1'b0;
    aligned  = 1'b0;
    for (int p = 0; p < LANES; p++) begin
      lane_state[p] = LOCK_SEARCH;
      skew[p]       = '0;
    end
    repeat (2) @(posedge clk);
    check_reset_values();

    // Counts against a snapshot, and reads against a status change
    test_count_at_snapshot(1'b0);
    test_count_at_snapshot(1'b1);
    test_read_at_change();

    if (errors == 0 && saturated > 0) begin
      $display("PASS tb_fec_regs seed %0d lanes %0d, %0d checks, %0d saturated reads", seed, LANES,
               checks, saturated);
    end else begin
      $display("FAIL tb_fec_regs seed %0d lanes %0d: %0d of %0d checks failed, %0d saturated reads",
               seed, LANES, errors, checks, saturated);
    end
    $finish;
  end


endmodule
