// ============================================================================
// fr_tb_tests.svh
// Directed and random tests of fr_tb
// ============================================================================

class fr_tb_tests extends fr_tb_env;

  function new(string test_name, int unsigned seed, string cases_dir);
    super.new(test_name, seed, cases_dir);
  endfunction

  // Settings that decide a clean channel without error
  function fr_tb_config clean_config(bit nrz, bit gray, bit precode);
    fr_tb_config config_set;
    config_set = new();
    config_set.order = afe_order;
    config_set.nrz = nrz;
    config_set.gray = gray;
    config_set.precode = precode;
    config_set.agc = rng.range(126, 130);
    for (int g = 0; g < GROUPS; g++) begin
      config_set.trim_gain[g]   = rng.range(126, 130);
      config_set.trim_offset[g] = rng.range(-2, 2);
    end
    config_set.cursor = rng.range(0, FFE_TAPS - 1);
    foreach (config_set.tap[k]) config_set.tap[k] = 0;
    config_set.tap[config_set.cursor] = 64;
    config_set.h1 = rng.range(-4, 4);
    config_set.thresh[0] = rng.range(-52, -44);
    config_set.thresh[1] = rng.range(-4, 4);
    config_set.thresh[2] = rng.range(44, 52);
    return config_set;
  endfunction

  function data_t random_order_word();
    int    order[GROUPS];
    data_t word;
    rng.permutation(order);
    word = '0;
    for (int g = 0; g < GROUPS; g++) word[4*g+:3] = 3'(order[g]);
    return word;
  endfunction

  function int bits_per_word(bit nrz);
    return nrz ? SYMBOLS : 2 * SYMBOLS;
  endfunction

  // Clean link check
  // The checker is reseeded first because at 16 symbols the seeding word
  // after a release still holds decisions made from the zeroed FFE history,
  // and no 32-bit word can reach the reset WORD_ERRORS of 64.
  task check_clean_link(bit nrz, int run_cycles);
    counts_t counts;
    data_t   status;
    write(FR_PRBS_CTRL, PRBS_CTRL_RESEED | 32'h0004_0040, 4'hF, 0);
    cycles(8);
    clear_counters();
    cycles(run_cycles);
    check_snapshot(counts);
    read(FR_STATUS, status, 0);
    require((status & STATUS_PRBS_LOCKED) != 0, $sformatf(
            "edge %0d: PRBS not locked on a clean link", edge_count));
    require(counts.prbs_err == 0, $sformatf(
            "edge %0d: %0d PRBS errors on a clean link", edge_count, counts.prbs_err));
    require(
        counts.words > 0 && counts.prbs_bits == counts.words * bits_per_word(nrz), $sformatf(
        "edge %0d: %0d PRBS bits checked in %0d words", edge_count, counts.prbs_bits, counts.words
        ));
    require(counts.prbs_reseed == 0, $sformatf(
            "edge %0d: %0d reseeds on a clean link", edge_count, counts.prbs_reseed));
  endtask

  // ==========================================================================
  // Smoke
  // ==========================================================================
  task test_smoke();
    fr_tb_config config_set;
    reset_block(rng.range(2, 6));
    config_set = new();
    config_set.order = afe_order;
    load_config(config_set);
    set_dp_reset(1'b0);
    cycles(100);
    check_clean_link(1'b0, 300);
    drain();
    pass(350);
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================
  task check_reset_values();
    reg_row_t rows[$];
    register_table(rows);
    foreach (rows[i]) begin
      if (rows[i].addr == FR_HIST_STATUS) check_hist_busy_after_reset();
      else read_expect(rows[i].addr, rows[i].reset);
    end
  endtask

  // The clear that rst_n leaves runs from the first edge at which a transfer
  // can land, so BUSY reads 1 for the transfers landing in the 128 edges
  // from there
  task check_hist_busy_after_reset();
    fr_tb_apb_item item;
    bit            busy;
    item = post(1'b0, FR_HIST_STATUS, '0, '0, 0);
    finish(item);
    busy = item.edge_landed < ready_edge + HIST_CLEAR_EDGES;
    require(item.rdata == (busy ? HIST_STATUS_BUSY : 0), $sformatf(
            "edge %0d: HIST_STATUS 0x%08h, %0d edges after the first ready edge %0d",
            item.edge_landed,
            item.rdata,
            item.edge_landed - ready_edge,
            ready_edge
            ));
  endtask

  // Signed byte k of a register word
  function int byte_of(data_t word, int k);
    return int'(signed'(word[8*k+:8]));
  endfunction

  task test_registers();
    reg_row_t rows[$];
    data_t    value;
    reset_block(rng.range(2, 6));
    register_table(rows);

    // Reset values, and paddr[1:0] ignored
    check_reset_values();
    for (int low = 1; low < 4; low++) read_expect(FR_ID | addr_t'(low), FR_ID_VALUE);

    // Every writable bit reads back, reserved bits read 0
    for (int pass_index = 0; pass_index < 4; pass_index++) begin
      foreach (rows[i]) begin
        if (rows[i].read_only) continue;
        case (pass_index)
          0: value = '1;
          1: value = '0;
          default: value = rng.next32();
        endcase
        if (rows[i].addr == FR_ORDER) value = (value & 32'h8888_8888) | random_order_word();
        if (rows[i].addr == FR_ALIGN) value[6:0] = 7'(rng.range(0, SYMBOLS - 1));
        if (rows[i].addr == FR_CTRL) value[1] = 1'b0;
        if (rows[i].addr == FR_CDR_MANUAL) value[6:0] = 7'(rng.range(0, 40));
        if (rows[i].addr == FR_AFE_LATENCY) value[3:0] = 4'(rng.range(1, AFE_LAT_MAX));
        write(rows[i].addr, value, 4'hF, 0);
        read_expect(rows[i].addr, value & rows[i].writable);
        if (rows[i].addr == FR_CDR_MANUAL) write(FR_CDR_MANUAL, 0, 4'hF, 0);
      end
    end

    // Byte strobes change only their own bytes
    for (int trial = 0; trial < 24; trial++) begin
      reg_row_t row;
      data_t    old_value;
      data_t    merged;
      strb_t    strb;
      do
      row = rows[rng.range(0, rows.size()-1)];
      while (row.read_only || row.addr == FR_ORDER || row.addr == FR_ALIGN || row.addr == FR_CTRL ||
             row.addr == FR_CNT_CTRL || row.addr == FR_CDR_MANUAL || row.addr == FR_PRBS_CTRL ||
             row.addr == FR_AFE_LATENCY);
      read(row.addr, old_value, 0);
      value = rng.next32();
      strb  = 4'(rng.range(0, 15));
      for (int b = 0; b < 4; b++) merged[8*b+:8] = strb[b] ? value[8*b+:8] : old_value[8*b+:8];
      write(row.addr, value, strb, 0);
      read_expect(row.addr, merged & row.writable);
    end

    check_live_apply();

    // rst_n brings every register back
    reset_block(rng.range(1, 4));
    check_reset_values();
    drain();
    pass(0, 300);
  endtask

  // The datapath is held in reset, so no update moves the active set and the
  // LIVE_ registers show exactly what each APPLY copied
  task check_live_apply();
    addr_t shadow_addrs[7];
    addr_t live_addrs  [7];
    data_t masks       [7];
    data_t live        [7];
    data_t written     [7];
    data_t enables;
    shadow_addrs = '{FR_FFE_TAP_LO, FR_FFE_TAP_HI, FR_DFE, FR_MLSE, FR_THRESH, FR_LEVEL, FR_AGC};
    live_addrs = '{FR_LIVE_TAP_LO, FR_LIVE_TAP_HI, FR_LIVE_DFE, FR_LIVE_MLSE, FR_LIVE_THRESH,
                   FR_LIVE_LEVEL, FR_LIVE_AGC};
    masks = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFF, 32'hFF, 32'h00FF_FFFF, 32'hFFFF_FFFF, 32'hFF};
    set_dp_reset(1'b1);

    // Adaptation off: every written register reaches the active set
    write(FR_ADAPT_CTRL, 0, 4'hF, 0);
    foreach (live[i]) begin
      live[i] = rng.next32() & masks[i];
      write(shadow_addrs[i], live[i], 4'hF, 0);
    end
    apply();
    foreach (live[i]) read_expect(live_addrs[i], live[i]);

    // Enabled fields keep their live values through an APPLY
    for (int round = 0; round < 6; round++) begin
      bit marked[7];
      enables = data_t'(rng.next32()) & ADAPT_ALL_EN;
      if (round == 0) enables = ADAPT_ALL_EN;
      if (round == 1) enables = 0;
      write(FR_ADAPT_CTRL, enables, 4'hF, 0);
      foreach (written[i]) begin
        written[i] = rng.next32() & masks[i];
        marked[i]  = rng.chance(80);
        if (marked[i]) write(shadow_addrs[i], written[i], 4'hF, 0);
      end
      apply();
      foreach (written[i]) begin
        if (!marked[i]) continue;
        case (i)
          0, 1: begin
            for (int k = 0; k < 4; k++) begin
              if (!enables[4*i+k]) live[i][8*k+:8] = written[i][8*k+:8];
            end
          end
          2: if ((enables & ADAPT_H1_EN) == 0) live[i] = written[i];
          3: if ((enables & ADAPT_A_EN) == 0) live[i] = written[i];
          4, 5: if ((enables & ADAPT_LEVEL_EN) == 0) live[i] = written[i];
          default: if ((enables & ADAPT_AGC_EN) == 0) live[i] = written[i];
        endcase
      end
      foreach (live[i]) read_expect(live_addrs[i], live[i]);
    end

    // Nothing written since the last APPLY, then a write that changes nothing
    write(FR_ADAPT_CTRL, 0, 4'hF, 0);
    apply();
    foreach (live[i]) read_expect(live_addrs[i], live[i]);
    foreach (shadow_addrs[i]) begin
      data_t shadow;
      read(shadow_addrs[i], shadow, 0);
      write(shadow_addrs[i], shadow, 4'hF, 0);
      live[i] = shadow;
    end
    apply();
    foreach (live[i]) read_expect(live_addrs[i], live[i]);
  endtask

  // ==========================================================================
  // APB errors
  // ==========================================================================
  task expect_no_effect(addr_t addr, data_t data, strb_t strb);
    data_t old_value;
    data_t new_value;
    read(addr, old_value);
    write(addr, data, strb, 1);
    read(addr, new_value);
    require(new_value == old_value, $sformatf(
            "refused write 0x%08h to 0x%03h changed it from 0x%08h to 0x%08h",
            data,
            addr,
            old_value,
            new_value
            ));
  endtask

  task test_apb_errors();
    reg_row_t rows[$];
    data_t    value;
    addr_t    addr;
    reset_block(rng.range(2, 6));
    register_table(rows);

    // Unmapped addresses, including the histogram window of a later release
    for (int trial = 0; trial < 200; trial++) begin
      addr = addr_t'(rng.range(0, 2 ** APB_ADDR_W - 1));
      if (is_mapped(addr)) continue;
      if (rng.chance(50)) write(addr, rng.next32(), 4'(rng.range(0, 15)), 1);
      else read_expect(addr, 0, '1, 1);
    end
    foreach (rows[i]) begin
      addr = rows[i].addr + 4;
      if (!is_mapped(addr)) read_expect(addr, 0, '1, 1);
    end
    for (addr_t a = 13'h054; a < 13'h060; a += 4) if (!is_mapped(a)) write(a, '1, 4'hF, 1);
    for (addr_t a = 13'h074; a < 13'h080; a += 4) write(a, '1, 4'hF, 1);
    for (addr_t a = 13'h0A8; a < 13'h0B4; a += 4) read_expect(a, 0, '1, 1);
    write(13'h0B0, '1, 4'hF, 1);
    for (addr_t a = 13'h0B8; a < 13'h0C0; a += 4) read_expect(a, 0, '1, 1);
    for (addr_t a = 13'h0C8; a < 13'h100; a += 4) if (!is_mapped(a)) read_expect(a, 0, '1, 1);
    for (addr_t a = 13'h100; a < 13'h148; a += 4) begin
      if (!is_mapped(a)) begin
        write(a, '1, 4'hF, 1);
        read_expect(a, 0, '1, 1);
      end
    end
    for (int trial = 0; trial < 40; trial++) begin
      addr = addr_t'(rng.range(13'h148, 13'hFFF));
      if (rng.chance(50)) write(addr, rng.next32(), 4'(rng.range(0, 15)), 1);
      else read_expect(addr, 0, '1, 1);
    end

    // Writes to read-only registers, full and partial strobes
    foreach (rows[i]) begin
      if (!rows[i].read_only) continue;
      expect_no_effect(rows[i].addr, rng.next32(), 4'hF);
      expect_no_effect(rows[i].addr | addr_t'(rng.range(0, 3)), rng.next32(), 4'(rng.range(1, 15)));
    end

    // ORDER that is not a permutation, whole and by partial strobes
    write(FR_ORDER, 32'h7654_3210, 4'hF, 0);
    expect_no_effect(FR_ORDER, 32'h7654_3211, 4'hF);
    expect_no_effect(FR_ORDER, 32'h0000_0000, 4'hF);
    expect_no_effect(FR_ORDER, 32'h7654_3200, 4'b0001);
    expect_no_effect(FR_ORDER, 32'h0000_1000, 4'b0010);
    expect_no_effect(FR_ORDER, 32'h7777_7777, 4'b1000);
    for (int trial = 0; trial < 16; trial++) begin
      int order  [GROUPS];
      int first;
      int second;
      rng.permutation(order);
      first = rng.range(0, GROUPS - 1);
      do second = rng.range(0, GROUPS - 1); while (second == first);
      order[second] = order[first];
      value = '0;
      for (int g = 0; g < GROUPS; g++) value[4*g+:3] = 3'(order[g]);
      expect_no_effect(FR_ORDER, value, 4'hF);
    end
    write(FR_ORDER, 32'h7654_3201, 4'b0001, 0);
    read_expect(FR_ORDER, 32'h7654_3201);
    write(FR_ORDER, 32'h7654_3210, 4'b0001, 0);

    // ALIGN of SYMBOLS or more
    if (SYMBOLS < 128) begin
      expect_no_effect(FR_ALIGN, SYMBOLS, 4'hF);
      expect_no_effect(FR_ALIGN, 127, 4'hF);
      expect_no_effect(FR_ALIGN, data_t'(rng.range(SYMBOLS, 127)), 4'b0001);
    end
    write(FR_ALIGN, SYMBOLS - 1, 4'hF, 0);
    read_expect(FR_ALIGN, SYMBOLS - 1);
    write(FR_ALIGN, 0, 4'hF, 0);

    // AFE_LATENCY outside 1..8, by the merged field as for ALIGN
    expect_no_effect(FR_AFE_LATENCY, 0, 4'hF);
    expect_no_effect(FR_AFE_LATENCY, 9, 4'hF);
    expect_no_effect(FR_AFE_LATENCY, 15, 4'b0001);
    expect_no_effect(FR_AFE_LATENCY, 32'hFFFF_FF10, 4'hF);
    expect_no_effect(FR_AFE_LATENCY, data_t'(rng.range(9, 15)), 4'b0011);
    write(FR_AFE_LATENCY, 32'hFFFF_FF00, 4'b1110, 0);
    read_expect(FR_AFE_LATENCY, 2);
    write(FR_AFE_LATENCY, 32'h0000_0038, 4'hF, 0);
    read_expect(FR_AFE_LATENCY, 8);
    write(FR_AFE_LATENCY, 1, 4'hF, 0);
    read_expect(FR_AFE_LATENCY, 1);
    write(FR_AFE_LATENCY, 2, 4'hF, 0);

    // Command bits act only under their strobe and read 0
    write(FR_CTRL, CTRL_DP_RESET | CTRL_APPLY, 4'hF, 0);
    read_expect(FR_CTRL, CTRL_DP_RESET);
    write(FR_CTRL, CTRL_APPLY, 4'b1110, 0);
    read_expect(FR_CTRL, CTRL_DP_RESET);
    write(FR_PRBS_CTRL, 32'hFFFF_FFFF, 4'b0111, 0);
    read_expect(FR_PRBS_CTRL, 32'h00FF_01FF);
    write(FR_PRBS_CTRL, 32'h8004_0040, 4'hF, 0);
    read_expect(FR_PRBS_CTRL, 32'h0004_0040);
    write(FR_CNT_CTRL, 32'hFFFF_FFFF, 4'b1110, 0);
    read_expect(FR_CNT_CTRL, 0);
    write(FR_CNT_CTRL, CNT_CTRL_SNAPSHOT | CNT_CTRL_CLEAR, 4'hF, 0);
    read_expect(FR_CNT_CTRL, 0);

    // Nothing refused has changed a register
    foreach (rows[i]) begin
      if (rows[i].addr != FR_ORDER && rows[i].addr != FR_PRBS_CTRL &&
          rows[i].addr != FR_HIST_STATUS) begin
        read_expect(rows[i].addr, rows[i].reset);
      end
    end

    check_hist_access();
    drain();
    pass(0, 300);
  endtask

  // One histogram transfer with the outcome the specification gives
  task hist_transfer(bit write, int bin, bit refused, int low_bits = 0, strb_t strb = 4'hF);
    fr_tb_apb_item item;
    item = post(write, hist_addr(bin) | addr_t'(low_bits), rng.next32(), strb, refused);
    if (!write && !refused) begin
      item.expect_data = 0;
      item.expect_mask = '1;
    end
    finish(item);
    require(item.waits == (write || refused ? 0 : 1), $sformatf(
            "edge %0d: %s took %0d wait states, the specification gives %0d",
            item.edge_landed,
            item.describe(),
            item.waits,
            write || refused ? 0 : 1
            ));
  endtask

  task wait_hist_idle();
    data_t status;
    do read(FR_HIST_STATUS, status, 0); while ((status & HIST_STATUS_BUSY) != 0);
  endtask

  // The datapath stays in reset, so no sample enters and every bin holds 0
  task check_hist_access();
    data_t status;

    // Refused while the clear after rst_n runs, writes refused always
    reset_block(rng.range(1, 4));
    for (int i = 0; i < 12; i++) hist_transfer(rng.chance(30), rng.range(0, HIST_BIN_COUNT - 1), 1);
    check_hist_busy_after_reset();
    wait_hist_idle();
    for (int i = 0; i < 24; i++) begin
      bit write;
      write = rng.chance(25);
      hist_transfer(write, rng.range(0, HIST_BIN_COUNT - 1), write, rng.range(0, 3),
                    4'(rng.range(0, 15)));
    end
    hist_transfer(1'b0, 0, 1'b0);
    hist_transfer(1'b0, HIST_BIN_COUNT - 1, 1'b0);

    // Refused while RUN is 1, even with nothing to count
    write(FR_HIST_CTRL, HIST_CTRL_RUN, 4'hF, 0);
    read_expect(FR_HIST_CTRL, HIST_CTRL_RUN);
    for (int i = 0; i < 6; i++) hist_transfer(rng.chance(30), rng.range(0, HIST_BIN_COUNT - 1), 1);
    write(FR_HIST_CTRL, 0, 4'hF, 0);
    hist_transfer(1'b0, rng.range(0, HIST_BIN_COUNT - 1), 1'b0);

    // CLEAR acts only under its strobe and reads 0
    write(FR_HIST_CTRL, HIST_CTRL_CLEAR | HIST_CTRL_RUN, 4'b1110, 0);
    read_expect(FR_HIST_CTRL, 0);
    read_expect(FR_HIST_STATUS, 0);
    hist_transfer(1'b0, rng.range(0, HIST_BIN_COUNT - 1), 1'b0);

    // A commanded clear refuses reads until it ends
    write(FR_HIST_CTRL, HIST_CTRL_CLEAR, 4'h1, 0);
    read_expect(FR_HIST_CTRL, 0);
    read_expect(FR_HIST_STATUS, HIST_STATUS_BUSY);
    for (int i = 0; i < 4; i++) hist_transfer(1'b0, rng.range(0, HIST_BIN_COUNT - 1), 1'b1);
    wait_hist_idle();
    hist_transfer(1'b0, rng.range(0, HIST_BIN_COUNT - 1), 1'b0);

    // RUN and CLEAR together: RUN reads back, and reads stay refused
    write(FR_HIST_CTRL, HIST_CTRL_CLEAR | HIST_CTRL_RUN, 4'hF, 0);
    read_expect(FR_HIST_CTRL, HIST_CTRL_RUN);
    read(FR_HIST_STATUS, status, 0);
    hist_transfer(1'b0, rng.range(0, HIST_BIN_COUNT - 1), 1'b1);
    write(FR_HIST_CTRL, 0, 4'hF, 0);
    wait_hist_idle();
    hist_transfer(1'b0, rng.range(0, HIST_BIN_COUNT - 1), 1'b0);
  endtask

  // ==========================================================================
  // Line codes
  // ==========================================================================
  // The receiver is switched through every mode under traffic and comes back
  // to the transmitter's, where the link must be clean again
  function void set_line_code(bit nrz, bit gray, bit precode);
    start("tb_clean.scn");
    set_transmitter(nrz, gray, precode);
  endfunction

  task test_line_code(bit nrz, bit gray, bit precode);
    fr_tb_config config_set;
    data_t       mode;
    reset_block(rng.range(2, 6));
    config_set = clean_config(nrz, gray, precode);
    load_config(config_set);
    set_dp_reset(1'b0);
    cycles(60 + DETECT_DELAY);
    check_clean_link(nrz, 200);

    for (int other = 0; other < 8; other++) begin
      mode = data_t'(other[0]) | (other[1] ? MODE_GRAY : 0) | (other[2] ? MODE_PRECODE : 0);
      write(FR_MODE, mode, 4'hF, 0);
      apply();
      cycles(rng.range(1, 40));
    end

    // Back to the transmitter's mode, with Gray toggled where NRZ ignores it
    config_set.gray = nrz ? !gray : gray;
    write(FR_MODE, config_set.mode_word(), 4'hF, 0);
    apply();
    write(FR_PRBS_CTRL, PRBS_CTRL_RESEED | 32'h0004_0040, 4'hF, 0);
    cycles(60 + DETECT_DELAY);
    check_clean_link(nrz, 200);
    drain();
    pass(500);
  endtask

  // ==========================================================================
  // Settings applied under traffic
  // ==========================================================================
  task test_apply();
    fr_tb_config   config_set;
    fr_tb_apb_item item;
    addr_t         addrs      [$];
    data_t         values     [$];
    reset_block(rng.range(2, 6));
    config_set = new();
    config_set.nominal(rng, afe_order);
    load_config(config_set);
    set_dp_reset(1'b0);
    cycles(30);

    for (int round = 0; round < 24; round++) begin
      if (rng.chance(80)) config_set.nominal(rng, afe_order);
      else config_set.wild(rng, afe_order);
      config_set.shadow_writes(addrs, values);
      case (rng.range(
          0, 3
      ))
        // Taps and thresholds only, then one apply
        0: begin
          write(FR_FFE_TAP_LO, config_set.tap_word(0), 4'hF, 0);
          write(FR_FFE_TAP_HI, config_set.tap_word(1), 4'hF, 0);
          write(FR_FFE_CTRL, config_set.ffe_ctrl_word(), 4'hF, 0);
          write(FR_THRESH, config_set.thresh_word(), 4'hF, 0);
          apply();
        end
        // Back-to-back applies around a shadow write
        1: begin
          void'(post(1'b1, FR_CTRL, CTRL_APPLY, 4'hF, 0, 0));
          void'(post(1'b1, FR_THRESH, config_set.thresh_word(), 4'hF, 0, 0));
          void'(post(1'b1, FR_CTRL, CTRL_APPLY, 4'hF, 0, 0));
          void'(post(1'b1, FR_FFE_TAP_LO, config_set.tap_word(0), 4'hF, 0, 0));
          item = post(1'b1, FR_CTRL, CTRL_APPLY, 4'hF, 0, 0);
          finish(item);
        end
        // Whole set, applied at a random point of the writes
        2: begin
          int apply_at;
          apply_at = rng.range(0, addrs.size());
          foreach (addrs[i]) begin
            if (i == apply_at) apply();
            write(addrs[i], values[i], 4'hF, 0);
          end
          apply();
        end
        // Shadow written by byte strobes, then applied
        default: begin
          foreach (addrs[i]) begin
            if (addrs[i] == FR_ORDER) write(addrs[i], values[i], 4'hF, 0);
            else for (int b = 0; b < 4; b++) write(addrs[i], values[i], strb_t'(1 << b), 0);
          end
          apply();
        end
      endcase
      cycles(rng.range(0, 30));
    end
    drain();
    pass(400);
  endtask

  // ==========================================================================
  // FFE saturation
  // ==========================================================================
  task test_ffe_saturation();
    fr_tb_config config_set;
    counts_t     counts;
    reset_block(rng.range(2, 6));

    // Unity path: trimmed samples fit, so the FFE output never saturates
    config_set = new();
    config_set.order = afe_order;
    load_config(config_set);
    set_dp_reset(1'b0);
    clear_counters();
    cycles(150);
    check_snapshot(counts);
    require(counts.words > 0 && counts.ffe_sat == 0, $sformatf(
            "%0d saturated outputs in %0d words through a unity FFE", counts.ffe_sat, counts.words
            ));

    // Large taps of both signs, at every shift
    for (int round = 0; round < 12; round++) begin
      foreach (config_set.tap[k]) config_set.tap[k] = rng.chance(50) ? 127 : -128;
      if (round == 0) begin
        foreach (config_set.tap[k]) config_set.tap[k] = 0;
        config_set.tap[0] = 127;
      end
      config_set.shift  = round < 2 ? 6 : rng.range(0, 15);
      config_set.cursor = rng.range(0, FFE_TAPS - 1);
      write(FR_FFE_TAP_LO, config_set.tap_word(0), 4'hF, 0);
      write(FR_FFE_TAP_HI, config_set.tap_word(1), 4'hF, 0);
      write(FR_FFE_CTRL, config_set.ffe_ctrl_word(), 4'hF, 0);
      apply();
      cycles(8 + DETECT_DELAY);
      clear_counters();
      cycles(60);
      check_snapshot(counts);
      if (config_set.shift <= 7) begin
        require(
            counts.ffe_sat > 0, $sformatf(
            "no saturated output in %0d full-scale words, shift %0d", counts.words, config_set.shift
            ));
      end
    end
    drain();
    pass(600);
  endtask

  // ==========================================================================
  // Counter snapshot and clear
  // ==========================================================================
  task test_counters();
    fr_tb_config   config_set;
    fr_tb_apb_item item;
    fr_tb_apb_item second;
    counts_t       counts;
    int            expected;
    data_t         first_read;
    data_t         second_read;
    reset_block(rng.range(2, 6));
    config_set = clean_config(1'b0, 1'b0, 1'b0);
    load_config(config_set);
    set_dp_reset(1'b0);
    count_from = 0;
    cycles(DETECT_DELAY + rng.range(20, 60));

    // Snapshot alone, then with a clear, at random points
    for (int round = 0; round < 10; round++) begin
      check_snapshot(counts, rng.chance(50));
      cycles(rng.range(0, 25));
    end

    // Clear alone, then a snapshot
    item = post(1'b1, FR_CNT_CTRL, CNT_CTRL_CLEAR, 4'hF, 0);
    finish(item);
    count_from = item.edge_landed - COUNT_LATENCY;
    cycles(rng.range(0, 20));
    check_snapshot(counts);

    // Back-to-back snapshots and clears
    for (int round = 0; round < 6; round++) begin
      void'(post(1'b1, FR_CNT_CTRL, CNT_CTRL_SNAPSHOT, 4'hF, 0, 0));
      item = post(1'b1, FR_CNT_CTRL, CNT_CTRL_SNAPSHOT | CNT_CTRL_CLEAR, 4'hF, 0, 0);
      finish(item);
      count_from = item.edge_landed - COUNT_LATENCY;
      check_snapshot(counts);
    end

    // The snapshot stays while the counters move on
    check_snapshot(counts);
    read(FR_CNT_WORDS, first_read, 0);
    cycles(50);
    read(FR_CNT_WORDS, second_read, 0);
    require(first_read == second_read && first_read == data_t'(counts.words), $sformatf(
            "CNT_WORDS read %0d then %0d after one snapshot", first_read, second_read));

    // Commands without their strobe do nothing
    write(FR_CNT_CTRL, CNT_CTRL_SNAPSHOT | CNT_CTRL_CLEAR, 4'b1110, 0);
    read_expect(FR_CNT_WORDS, data_t'(counts.words));

    // A datapath reset drops the words in flight but keeps the counts
    clear_counters();
    cycles(30);
    set_dp_reset(1'b1);
    cycles(rng.range(0, 10));
    check_snapshot(counts);
    set_dp_reset(1'b0);
    cycles(40 + DETECT_DELAY);
    check_snapshot(counts);
    expected = int'(counts.words);
    item = post_dp_reset(1'b1, 1'b0, 0);
    second = post_dp_reset(1'b0, 1'b0, 0);
    note_dp_reset(item, 1'b1);
    note_dp_reset(second, 1'b0);
    cycles(30 + DETECT_DELAY);
    check_snapshot(counts);
    require(counts.words > longint'(expected), "counts lost across a datapath reset");
    drain();
    pass(300);
  endtask

  // ==========================================================================
  // PRBS checker
  // ==========================================================================
  task test_prbs();
    fr_tb_config config_set;
    counts_t     counts;
    reset_block(rng.range(2, 6));
    config_set = clean_config(1'b0, 1'b0, 1'b0);
    load_config(config_set);
    set_dp_reset(1'b0);
    cycles(40 + DETECT_DELAY);
    check_clean_link(1'b0, 100);

    // Errors from a wrong middle threshold, with reseeds after bad words
    write(FR_PRBS_CTRL, {8'h0, 8'd3, 7'h0, 9'd1}, 4'hF, 0);
    config_set.thresh[1] = 30;
    write(FR_THRESH, config_set.thresh_word(), 4'hF, 0);
    apply();
    cycles(10 + DETECT_DELAY);
    clear_counters();
    cycles(150);
    check_snapshot(counts);
    require(counts.prbs_err > 0 && counts.prbs_reseed > 0, $sformatf(
            "wrong threshold gave %0d errors and %0d reseeds", counts.prbs_err, counts.prbs_reseed
            ));

    // BAD_WORDS of 0 never reseeds
    write(FR_PRBS_CTRL, {8'h0, 8'd0, 7'h0, 9'd1}, 4'hF, 0);
    cycles(10);
    clear_counters();
    cycles(100);
    check_snapshot(counts);
    require(counts.prbs_reseed == 0, $sformatf("%0d reseeds with BAD_WORDS 0", counts.prbs_reseed));

    // WORD_ERRORS above the word size makes no word bad
    write(FR_PRBS_CTRL, {8'h0, 8'd1, 7'h0, 9'd511}, 4'hF, 0);
    cycles(10);
    clear_counters();
    cycles(100);
    check_snapshot(counts);
    require(counts.prbs_reseed == 0, $sformatf(
            "%0d reseeds with WORD_ERRORS 511", counts.prbs_reseed));

    // Good threshold and a commanded reseed relock the checker
    config_set.thresh[1] = 0;
    write(FR_THRESH, config_set.thresh_word(), 4'hF, 0);
    apply();
    cycles(10 + DETECT_DELAY);
    for (int round = 0; round < 4; round++) begin
      write(FR_PRBS_CTRL, PRBS_CTRL_RESEED | 32'h0004_0040, 4'hF, 0);
      for (int i = 0; i < 6; i++) read_any();
    end
    write(FR_PRBS_CTRL, PRBS_CTRL_RESEED | 32'h0004_0040, 4'b0111, 0);
    cycles(20);
    check_clean_link(1'b0, 150);
    drain();
    pass(600);
  endtask

  // ==========================================================================
  // PRBS lock status
  // ==========================================================================
  // STATUS is read back to back through every change of the lock state
  task read_status_burst(int reads);
    fr_tb_apb_item item;
    for (int i = 0; i < reads; i++) item = post(1'b0, FR_STATUS, 0, 0, 0, 0);
    finish(item);
  endtask

  task test_prbs_status();
    fr_tb_config config_set;
    reset_block(rng.range(2, 6));
    config_set = clean_config(1'b0, 1'b0, 1'b0);
    load_config(config_set);

    // First lock after a release
    note_dp_reset(post_dp_reset(1'b0, 1'b0, 0), 1'b0);
    cycles(DETECT_DELAY);
    read_status_burst(16);
    cycles(20);

    // Commanded reseed
    for (int round = 0; round < 3; round++) begin
      void'(post(1'b1, FR_PRBS_CTRL, PRBS_CTRL_RESEED | 32'h0004_0040, 4'hF, 0, 0));
      read_status_burst(10);
    end

    // Reseeds after every bad word
    void'(post(1'b1, FR_PRBS_CTRL, {8'h0, 8'd1, 7'h0, 9'd1}, 4'hF, 0, 0));
    read_status_burst(10);
    config_set.thresh[1] = 30;
    write(FR_THRESH, config_set.thresh_word(), 4'hF, 0);
    void'(post(1'b1, FR_CTRL, CTRL_APPLY, 4'hF, 0, 0));
    cycles(DETECT_DELAY);
    read_status_burst(24);
    config_set.thresh[1] = 0;
    write(FR_THRESH, config_set.thresh_word(), 4'hF, 0);
    void'(post(1'b1, FR_CTRL, CTRL_APPLY, 4'hF, 0, 0));
    cycles(DETECT_DELAY);
    read_status_burst(24);

    // NRZ, where seeding takes more than one word at 16 symbols
    write(FR_MODE, MODE_NRZ, 4'hF, 0);
    void'(post(1'b1, FR_CTRL, CTRL_APPLY, 4'hF, 0, 0));
    cycles(DETECT_DELAY);
    read_status_burst(24);
    void'(post(1'b1, FR_PRBS_CTRL, PRBS_CTRL_RESEED | 32'h0004_0040, 4'hF, 0, 0));
    read_status_burst(16);
    drain();
    pass(100);
  endtask

  // ==========================================================================
  // Datapath reset
  // ==========================================================================
  task test_dp_reset();
    fr_tb_config   config_set;
    fr_tb_apb_item status_read;
    fr_tb_apb_item release_write;
    int            release_edge;
    int            first_valid;
    int            align;
    reset_block(rng.range(2, 6));
    config_set = new();
    config_set.nominal(rng, afe_order);
    load_config(config_set);

    for (int round = 0; round < 10; round++) begin
      // New alignment and settings while held
      align = round == 0 ? 0 : round == 1 ? SYMBOLS - 1 : rng.range(0, SYMBOLS - 1);
      write(FR_ALIGN, align, 4'hF, 0);
      if (rng.chance(50)) begin
        config_set.nominal(rng, afe_order);
        load_config(config_set);
      end
      if (rng.chance(50)) move_code(20);

      // Release, with STATUS read two and three edges after it
      release_write = post_dp_reset(1'b0, rng.chance(30));
      status_read = post(1'b0, FR_STATUS, 0, 0, 0, round % 2);
      status_read.expect_data = round % 2 == 0 ? STATUS_DP_IN_RESET : 0;
      status_read.expect_mask = STATUS_DP_IN_RESET;
      note_dp_reset(release_write, 1'b0);
      release_edge = dp_release_edge;
      finish(status_read);
      require(status_read.edge_landed == release_edge + 2 + round % 2, "STATUS read off its edge");

      // First valid word RELEASE_LATENCY + RX_LATENCY + DETECT_DELAY after
      // the release
      cycles(RELEASE_LATENCY + RX_LATENCY + DETECT_DELAY + 2);
      first_valid = 0;
      foreach (valid_edges[i])
      if (first_valid == 0 && valid_edges[i] > release_edge) first_valid = valid_edges[i];
      require(first_valid == release_edge + RELEASE_LATENCY + RX_LATENCY + DETECT_DELAY, $sformatf(
              "release at edge %0d gave its first word at edge %0d", release_edge, first_valid));

      // Traffic with changes, then a datapath reset in the middle of it
      for (int i = 0; i < rng.range(2, 8); i++) begin
        if (rng.chance(30)) move_code(16);
        if (rng.chance(30)) begin
          config_set.nominal(rng, afe_order);
          load_config(config_set);
        end
        read_any();
      end
      set_dp_reset(1'b1, rng.chance(30));
      cycles(3);
      require(valid_edges[$] < dp_set_edge, $sformatf(
              "DP_RESET landed at edge %0d, rx_valid still high at edge %0d",
              dp_set_edge,
              valid_edges[$]
              ));
      if (rng.chance(40)) apply();
      cycles(rng.range(0, 12));
    end

    // Set and cleared back to back
    set_dp_reset(1'b0);
    cycles(20);
    release_write = post_dp_reset(1'b1, 1'b0, 0);
    status_read   = post_dp_reset(1'b0, 1'b1, 0);
    note_dp_reset(release_write, 1'b1);
    note_dp_reset(status_read, 1'b0);
    cycles(30 + DETECT_DELAY);
    drain();
    pass(200);
  endtask

  // ==========================================================================
  // rst_n under traffic
  // ==========================================================================
  task test_rst_n();
    fr_tb_config   config_set;
    fr_tb_apb_item pending;
    int            released;
    reset_block(rng.range(2, 6));
    config_set = new();

    for (int round = 0; round < 8; round++) begin
      if (rng.chance(70)) config_set.nominal(rng, afe_order);
      else config_set.wild(rng, afe_order);
      write(FR_ALIGN, rng.range(0, SYMBOLS - 1), 4'hF, 0);
      load_config(config_set);
      set_dp_reset(1'b0);
      for (int i = 0; i < rng.range(2, 10); i++) begin
        if (rng.chance(40)) move_code(16);
        else read_any();
      end
      cycles(DETECT_DELAY + rng.range(20, 60));

      // A transfer waits through the reset, held in its access phase
      pending = null;
      if (rng.chance(50)) begin
        pending = post(1'b0, FR_ID, 0, 0, 0, 0);
        pending.expect_data = FR_ID_VALUE;
        pending.expect_mask = '1;
      end
      rst_request = 1'b0;
      cycles(rng.range(1, 5));
      rst_request    = 1'b1;
      released       = edge_count + 2;
      dp_reset_state = 1'b1;
      wait_ready();
      require(edge_count == released + 1, $sformatf(
              "rst_n released for edge %0d, pready high after edge %0d", released, edge_count));
      if (pending != null) begin
        finish(pending);
        require(pending.edge_landed == released + 2, $sformatf(
                "transfer held through rst_n landed at edge %0d, not at the first ready edge %0d",
                pending.edge_landed,
                released + 2
                ));
      end
      check_reset_values();
    end
    drain();
    pass(200);
  endtask

  // ==========================================================================
  // Phase code
  // ==========================================================================
  task test_pi_code();
    fr_tb_config   config_set;
    fr_tb_apb_item item;
    code_t         old_value;
    int            codes      [$];
    reset_block(rng.range(2, 6));
    config_set = clean_config(1'b0, 1'b0, 1'b0);
    load_config(config_set);
    set_dp_reset(1'b0);

    // Dither across 127/0 and steps in both directions
    codes = '{1, 0, 127, 126, 127, 0, 1, 2, 1, 0, 127, 0, 10, 20, 30, 40, 30, 0, 100, 96, 127};
    foreach (codes[i]) begin
      old_value = code_now;
      item = post(1'b1, FR_CDR_MANUAL, codes[i], 4'hF, 0, rng.range(0, 3));
      finish(item);
      require(code_now == old_value, $sformatf(
              "pi_code moved at the edge its write landed (%0d)", item.edge_landed));
      cycles(1);
      require(code_now == code_t'(codes[i]), $sformatf(
              "write of %0d landed at edge %0d, pi_code %0d one edge later",
              codes[i],
              item.edge_landed,
              code_now
              ));
      cycles(rng.range(0, 6));
    end

    // Held through a datapath reset
    set_dp_reset(1'b1);
    old_value = code_now;
    write(FR_CDR_MANUAL, 30, 4'hF, 0);
    cycles(6);
    require(code_now == old_value, "pi_code moved while the datapath was in reset");
    set_dp_reset(1'b0);
    cycles(4);
    require(code_now == 30, "pi_code did not take the code written during the datapath reset");

    for (int i = 0; i < 30; i++) move_code(24);
    drain();
    pass(150);
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  task random_traffic(int actions, bit with_resets);
    fr_tb_config config_set;
    data_t       value;
    config_set = new();
    config_set.nominal(rng, afe_order);
    write(FR_ALIGN, rng.range(0, SYMBOLS - 1), 4'hF, 0);
    load_config(config_set);
    set_dp_reset(1'b0);

    for (int action = 0; action < actions; action++) begin
      case (rng.range(
          0, 16
      ))
        0, 1: begin
          if (rng.chance(75)) config_set.nominal(rng, afe_order);
          else config_set.wild(rng, afe_order);
          load_config(config_set);
        end
        2: begin
          write(FR_FFE_TAP_LO | addr_t'(rng.range(0, 1) * 4), rng.next32(), 4'(rng.range(0, 15)));
          if (rng.chance(50)) apply();
        end
        3: write(FR_THRESH, rng.next32(), 4'(rng.range(0, 15)));
        4: move_code(16);
        5: snapshot(rng.chance(50));
        6: write(FR_PRBS_CTRL, rng.next32() & 32'h80FF_01FF | 32'h0000_0004, 4'hF);
        7: cycles(rng.range(1, 40));
        8: begin
          if (with_resets) begin
            set_dp_reset(1'b1, rng.chance(30));
            if (rng.chance(50)) write(FR_ALIGN, rng.range(0, SYMBOLS - 1), 4'hF, 0);
            cycles(rng.range(0, 10));
            set_dp_reset(1'b0, rng.chance(30));
          end else apply();
        end
        9: begin
          if (with_resets && rng.chance(25)) begin
            rst_request = 1'b0;
            cycles(rng.range(1, 4));
            rst_request = 1'b1;
            dp_reset_state = 1'b1;
            wait_ready();
            load_config(config_set);
            set_dp_reset(1'b0);
          end else read_any();
        end
        10: begin
          value = rng.next32();
          write(FR_MODE, value, 4'(rng.range(0, 15)));
          if (rng.chance(70)) apply();
        end
        11: begin
          write(FR_MLSE, rng.next32(), 4'(rng.range(0, 15)));
          if (rng.chance(50)) write(FR_MODE, rng.next32() | MODE_MLSE, 4'h1);
          if (rng.chance(70)) apply();
        end
        12: begin
          value = rng.chance(30) ? rng.next32() : rng.next32() & rng.next32() & rng.next32();
          write(FR_ADAPT_CTRL, value, 4'(rng.range(0, 15)));
        end
        13: begin
          value = 0;
          for (int field = 0; field < 5; field++) value[4*field+:4] = 4'(rng.range(0, 10));
          write(FR_ADAPT_STEP, value, 4'(rng.range(0, 15)));
        end
        14: begin
          write(FR_LEVEL, rng.next32(), 4'(rng.range(0, 15)));
          if (rng.chance(50)) write(FR_AGC, rng.range(100, 160), 4'hF);
          if (rng.chance(60)) apply();
        end
        15: begin
          case (rng.range(0, 3))
            0: write(FR_HIST_CTRL, rng.next32(), 4'(rng.range(0, 15)));
            1: read(FR_HIST_STATUS, value);
            default: begin
              for (int i = 0; i < rng.range(1, 4); i++) begin
                fr_tb_apb_item item;
                item = post(rng.chance(10), hist_addr(rng.range(0, HIST_BIN_COUNT - 1)) |
                            addr_t'(rng.range(0, 3)), rng.next32(), 4'(rng.range(0, 15)));
                finish(item);
              end
            end
          endcase
        end
        16: begin
          for (int i = 0; i < rng.range(1, 4); i++) begin
            read(rng.chance(50) ? FR_LIVE_TAP_LO + addr_t'(4 * rng.range(0, 6)) : FR_HIST_STATUS,
                 value);
          end
        end
        default: begin
          for (int i = 0; i < rng.range(1, 6); i++) read_any();
        end
      endcase
    end
    drain();
  endtask

  // ==========================================================================
  // Loss-target channel
  // ==========================================================================
  // The channel, taps and h1 of the implementation-loss target, near its SER
  // of 1e-4, so that the RTL is held bit-exact on the target's own setting.
  task test_loss_channel();
    reset_block(rng.range(2, 6));
    write(FR_FFE_TAP_LO, 32'h004F_F801, 4'hF, 0);
    write(FR_FFE_TAP_HI, 32'hFFFF_08F0, 4'hF, 0);
    write(FR_FFE_CTRL, 32'h0000_0206, 4'hF, 0);
    write(FR_DFE, 32'h0000_003D, 4'hF, 0);
    apply();
    set_dp_reset(1'b0);
    cycles(3000);
    drain();
    pass(2900);
  endtask

  task test_random(bit with_resets);
    reset_block(rng.range(2, 6));
    random_traffic(with_resets ? 1500 : 2000, with_resets);
    pass(with_resets ? 4000 : 10000);
  endtask

  // ==========================================================================
  // Reseed without words
  // ==========================================================================
  // A commanded reseed that lands after a release and before the first word
  // reaches the checker, so it meets no word of its own
  task test_prbs_reseed_idle();
    fr_tb_config config_set;
    data_t       status;
    reset_block(rng.range(2, 6));
    config_set = clean_config(1'b0, 1'b0, 1'b0);
    load_config(config_set);
    set_dp_reset(1'b0);
    cycles(40 + DETECT_DELAY);
    check_clean_link(1'b0, 100);

    set_dp_reset(1'b1);
    cycles(rng.range(4, 12));
    set_dp_reset(1'b0);
    cycles(rng.range(2, 10));
    write(FR_PRBS_CTRL, PRBS_CTRL_RESEED | 32'h0004_0040, 4'hF, 0);
    read(FR_STATUS, status, 0);
    require((status & STATUS_PRBS_LOCKED) == 0, $sformatf(
            "edge %0d: PRBS locked before the first word after a release", edge_count));
    cycles(40 + DETECT_DELAY);
    check_clean_link(1'b0, 100);
    drain();
    check_accounting(1'b0);
    pass(300);
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================
  // Channel and transmitter, set before the first clock
  function void setup();
    case (test_name)
      "tb_pam4":              set_line_code(1'b0, 1'b0, 1'b0);
      "tb_pam4_gray":         set_line_code(1'b0, 1'b1, 1'b0);
      "tb_pam4_precode":      set_line_code(1'b0, 1'b0, 1'b1);
      "tb_pam4_gray_precode": set_line_code(1'b0, 1'b1, 1'b1);
      "tb_nrz":               set_line_code(1'b1, 1'b0, 1'b0);
      "tb_nrz_precode":       set_line_code(1'b1, 1'b0, 1'b1);
      "tb_apply", "tb_rst_n": begin
        start("tb_isi.scn");
        set_mismatch();
      end
      "tb_dp_reset":          start("tb_isi.scn");
      "tb_ffe_saturation":    start("tb_full_scale.scn");
      "tb_loss_channel": begin
        start("target_loss.scn");
        model_set("snr_db", 21.0);
      end
      "tb_random", "tb_random_reset": begin
        start("tb_isi.scn");
        set_mismatch();
        set_transmitter(rng.chance(30), rng.chance(50), rng.chance(50));
        model_set("tx_random", rng.chance(30));
        apb_idle_max     = rng.range(1, 8);
        apb_busy_percent = rng.range(10, 90);
        watchdog_limit   = 60000;
      end
      default:                start("tb_clean.scn");
    endcase
  endfunction

  task run();
    case (test_name)
      "tb_smoke":             test_smoke();
      "tb_registers":         test_registers();
      "tb_apb_errors":        test_apb_errors();
      "tb_pam4":              test_line_code(1'b0, 1'b0, 1'b0);
      "tb_pam4_gray":         test_line_code(1'b0, 1'b1, 1'b0);
      "tb_pam4_precode":      test_line_code(1'b0, 1'b0, 1'b1);
      "tb_pam4_gray_precode": test_line_code(1'b0, 1'b1, 1'b1);
      "tb_nrz":               test_line_code(1'b1, 1'b0, 1'b0);
      "tb_nrz_precode":       test_line_code(1'b1, 1'b0, 1'b1);
      "tb_apply":             test_apply();
      "tb_ffe_saturation":    test_ffe_saturation();
      "tb_counters":          test_counters();
      "tb_prbs":              test_prbs();
      "tb_prbs_status":       test_prbs_status();
      "tb_dp_reset":          test_dp_reset();
      "tb_rst_n":             test_rst_n();
      "tb_pi_code":           test_pi_code();
      "tb_loss_channel":      test_loss_channel();
      "tb_random":            test_random(1'b0);
      "tb_random_reset":      test_random(1'b1);
      "tb_prbs_reseed_idle":  test_prbs_reseed_idle();
      default:                fail($sformatf("no test named %s", test_name));
    endcase
  endtask

endclass
