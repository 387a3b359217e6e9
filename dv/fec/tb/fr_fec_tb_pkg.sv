// ============================================================================
// fr_fec_tb_pkg.sv
// FEC testbench model imports, register map and classes
// ============================================================================

`timescale 1ns / 1ps

`ifndef FR_FEC_TB_COUNT_W
`define FR_FEC_TB_COUNT_W 32
`endif

package fr_fec_tb_pkg;
  import fr_pkg::fr_apb_req_t;
  import fr_pkg::fr_apb_rsp_t;
  import fr_pkg::APB_ADDR_W;
  import fr_pkg::APB_DATA_W;
  import fr_fec_pkg::*;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  import "DPI-C" function chandle fec_model_new(
    input int lanes,
    input int skew_words,
    input int decode_latency,
    input int seed
  );
  import "DPI-C" function int fec_model_set(
    input chandle model,
    input string  key,
    input int     index,
    input int     value
  );
  import "DPI-C" function int fec_model_add(
    input chandle model,
    input string  kind,
    input int     a,
    input int     b,
    input int     c,
    input int     d
  );
  import "DPI-C" function void fec_model_start_lanes(input chandle model);
  import "DPI-C" function int fec_model_lane_valid(
    input chandle model,
    input int     lane
  );
  import "DPI-C" function int fec_model_lane_data(
    input chandle model,
    input int     lane,
    input int     chunk
  );
  import "DPI-C" function int fec_model_apb(
    input chandle model,
    input int     write,
    input int     addr,
    input int     wdata,
    input int     strb,
    input int     prdata,
    input int     pslverr
  );
  import "DPI-C" function void fec_model_edge(
    input chandle model,
    input int     rst_n
  );
  import "DPI-C" function int fec_model_pready(input chandle model);
  import "DPI-C" function int fec_model_quiet(
    input chandle model,
    input int     edges
  );
  import "DPI-C" function int fec_model_failures(input chandle model);
  import "DPI-C" function string fec_model_message(input chandle model);
  import "DPI-C" function int fec_model_get(
    input chandle model,
    input string  key,
    input int     index
  );
  import "DPI-C" function int fec_model_pairs(input chandle model);
  import "DPI-C" function int fec_model_pair_info(
    input chandle model,
    input int     index,
    input string  field
  );
  import "DPI-C" function int fec_model_pair_chunk(
    input chandle model,
    input int     index,
    input int     word,
    input int     mode,
    input int     chunk
  );
  import "DPI-C" function int fec_model_mode(
    input chandle model,
    input int     first_edge
  );
  import "DPI-C" function void fec_model_accept(
    input chandle model,
    input int     index,
    input int     first_edge
  );
  import "DPI-C" function void fec_model_drop(input chandle model);
  import "DPI-C" function void fec_model_discard(
    input chandle model,
    input int     index
  );

  // ==========================================================================
  // Sizes and guards
  // ==========================================================================
  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] data_t;
  typedef logic [APB_DATA_W/8-1:0] strb_t;

  localparam int CHUNKS = (DECODER_BITS + 31) / 32;
  localparam int LANE_CHUNKS = LANE_BITS / 32;
  localparam int COUNTER_W = `FR_FEC_TB_COUNT_W;
  localparam int BITS_COUNTER_W = COUNTER_W == 32 ? 48 : COUNTER_W + 8;

  // Clocks the block may take beyond the model's timing, as in the model
  localparam int LANE_GUARD = 24;
  localparam int RESTART_GUARD = 8;
  localparam int DP_RESET_GUARD = 4;
  localparam int LATENCY_LIMIT = DECODE_LATENCY + 2 * LANE_GUARD;
  localparam int SETTLE_CLOCKS = LATENCY_LIMIT + PAIR_WORDS + 8;

  // Longest time from the word that completes a marker window to its tag
  localparam int TAG_LIMIT = FIFO_DEPTH - SKEW_WORDS - 2;

  // Edges from that word to the counts of its lane events
  localparam int LANE_COUNT_LATENCY = 6;

  // ==========================================================================
  // Register map
  // ==========================================================================
  // verilog_format: off
  localparam addr_t CTRL                 = 13'h000;
  localparam addr_t AM_PERIOD            = 13'h004;
  localparam addr_t MARKER               = 13'h008;
  localparam addr_t ALIGN                = 13'h00C;
  localparam addr_t STATUS               = 13'h010;
  localparam addr_t CNT_CTRL             = 13'h014;
  localparam addr_t LANE_STATUS          = 13'h020;
  localparam addr_t CNT_PAIRS            = 13'h100;
  localparam addr_t CNT_CW_CORRECTED     = 13'h104;
  localparam addr_t CNT_CW_UNCORRECTABLE = 13'h108;
  localparam addr_t CNT_SYMBOLS          = 13'h10C;
  localparam addr_t CNT_BITS_LO          = 13'h110;
  localparam addr_t CNT_BITS_HI          = 13'h114;
  localparam addr_t CNT_ALIGN_LOSS       = 13'h118;
  localparam addr_t CNT_SKEW_ERR         = 13'h11C;
  localparam addr_t CNT_LANE_SYMBOLS     = 13'h120;
  localparam addr_t CNT_MISMATCH         = 13'h140;
  localparam addr_t CNT_LOCK_LOSS        = 13'h160;
  localparam addr_t HIST                 = 13'h180;

  localparam data_t CTRL_DP_RESET        = 32'h0000_0001;
  localparam data_t CTRL_RESTART         = 32'h0000_0002;
  localparam data_t CTRL_CORRECT         = 32'h0000_0004;
  localparam data_t CTRL_INDICATE        = 32'h0000_0008;
  localparam data_t CNT_CTRL_SNAPSHOT    = 32'h0000_0001;
  localparam data_t CNT_CTRL_CLEAR       = 32'h0000_0002;
  localparam data_t STATUS_ALIGNED       = 32'h0000_0001;
  localparam data_t STATUS_ALL_LOCKED    = 32'h0000_0002;
  localparam data_t STATUS_MAP_OK        = 32'h0000_0004;
  // verilog_format: on

  localparam int HIST_BINS = 17;

  // Every mapped address, the counters last
  function automatic void mapped_addresses(ref addr_t list[$]);
    list = '{CTRL, AM_PERIOD, MARKER, ALIGN, STATUS, CNT_CTRL};
    for (int p = 0; p < LANES; p++) list.push_back(LANE_STATUS + addr_t'(4 * p));
    counter_addresses(list);
  endfunction

  function automatic void counter_addresses(ref addr_t list[$]);
    for (addr_t a = CNT_PAIRS; a <= CNT_SKEW_ERR; a += 4) list.push_back(a);
    for (int l = 0; l < LANES; l++) list.push_back(CNT_LANE_SYMBOLS + addr_t'(4 * l));
    for (int p = 0; p < LANES; p++) list.push_back(CNT_MISMATCH + addr_t'(4 * p));
    for (int p = 0; p < LANES; p++) list.push_back(CNT_LOCK_LOSS + addr_t'(4 * p));
    for (int b = 0; b < HIST_BINS; b++) list.push_back(HIST + addr_t'(4 * b));
  endfunction

  function automatic bit is_mapped(addr_t addr);
    addr_t list[$];
    mapped_addresses(list);
    foreach (list[i]) if (list[i] == {addr[APB_ADDR_W-1:2], 2'b00}) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Random source
  // ==========================================================================
  class fr_fec_tb_random;
    local longint unsigned state;

    function new(int unsigned seed);
      state = 64'h5DEE_CE66_D1CE_4E5B ^ {32'h0, seed};
    endfunction

    function longint unsigned next64();
      longint unsigned z;
      state += 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function int unsigned next32();
      return int'(next64() >> 32);
    endfunction

    // Uniform in [low, high]
    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next64() % longint'(high - low + 1));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    function void shuffle(ref int values[$]);
      for (int i = values.size() - 1; i > 0; i--) begin
        int j;
        int t;
        j         = range(0, i);
        t         = values[i];
        values[i] = values[j];
        values[j] = t;
      end
    endfunction
  endclass

  // ==========================================================================
  // APB transfer
  // ==========================================================================
  class fr_fec_tb_apb_item;
    bit    write;
    addr_t addr;
    data_t wdata;
    strb_t strb;
    logic [2:0] prot;
    int    land_edge;
    data_t rdata;
    bit    slverr;
    int    edge_landed;
    bit    done;

    function new(bit write, addr_t addr, data_t wdata, strb_t strb, logic [2:0] prot,
                 int land_edge);
      this.write     = write;
      this.addr      = addr;
      this.wdata     = wdata;
      this.strb      = strb;
      this.prot      = prot;
      this.land_edge = land_edge;
    endfunction

    function string describe();
      if (write) return $sformatf("write 0x%03h = 0x%08h strobes %b", addr, wdata, strb);
      return $sformatf("read 0x%03h", addr);
    endfunction
  endclass

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  // Output words are matched to the model's expected pairs in order. A pair
  // that the model marks optional may be left out, and a pair may end short
  // only across a reset.
  class fr_fec_tb_scoreboard;
    chandle                    model;
    string                     errors         [         $];
    bit                        trace;

    // Pair being presented
    int                        words;
    bit                        in_pair;
    logic   [DECODER_BITS-1:0] expected       [PAIR_WORDS];
    logic   [             1:0] expected_flags;
    int                        first_edge;
    int                        pair_id;
    int                        pair_complete;
    int                        pair_mode;
    int                        pair_alignment;
    int                        pair_tx;

    // Resets
    int                        cut_until;
    int                        drop_at;

    // Results
    int                        pairs;
    int                        cut_pairs;
    int                        skipped;
    int                        marker_pairs;
    int                        flagged        [         2];
    int                        modes_seen     [         4];
    int                        latency        [         $];
    int                        starts         [         $];
    int                        first_edges    [         $];
    int                        alignments     [         $];
    int                        tx_seen        [         $];
    logic   [             1:0] flags_list     [         $];
    bit                        closed[int];
    int                        words_seen;

    function new(chandle model);
      this.model = model;
      cut_until  = -1;
      drop_at    = -1;
    endfunction

    function void error(string text);
      errors.push_back(text);
    endfunction

    // A reset or datapath reset that acts at the given edge
    function void reset_at(int edge_at, int guard);
      cut_until = edge_at + guard;
      drop_at   = edge_at + guard + 1;
    endfunction

    function automatic logic [DECODER_BITS-1:0] model_word(int index, int word, int mode);
      logic [CHUNKS*32-1:0] value;
      for (int c = 0; c < CHUNKS; c++)
      value[32*c+:32] = fec_model_pair_chunk(model, index, word, mode, c);
      return value[DECODER_BITS-1:0];
    endfunction

    function automatic logic [1:0] flags_for(int index, int mode);
      int correctable;
      int nonzero;
      if (!mode[1]) return 2'b00;
      correctable = fec_model_pair_info(model, index, "correctable");
      nonzero     = fec_model_pair_info(model, index, "nonzero");
      if (mode[0]) return ~2'(correctable);
      return 2'(nonzero);
    endfunction

    function automatic string unit_difference(logic [DECODER_BITS-1:0] want,
                                              logic [DECODER_BITS-1:0] seen);
      int    count;
      string text;
      count = 0;
      text  = "";
      for (int u = 0; u < UNITS; u++) begin
        if (want[UNIT_BITS*u+:UNIT_BITS] !== seen[UNIT_BITS*u+:UNIT_BITS]) begin
          if (count < 3) begin
            text = {
              text,
              $sformatf(
                  " unit %0d expected %05h seen %05h",
                  u,
                  want[UNIT_BITS*u+:UNIT_BITS],
                  seen[UNIT_BITS*u+:UNIT_BITS]
              )
            };
          end
          count++;
        end
      end
      return $sformatf("%0d units differ:%s", count, text);
    endfunction

    // A new pair at first word: the oldest expected pair that matches,
    // with only optional pairs left out before it
    function automatic void start_pair(int edge_at, logic marker, logic [1:0] flags,
                                       logic [DECODER_BITS-1:0] data);
      int mode;
      int pending;
      int found;
      mode    = fec_model_mode(model, edge_at);
      pending = fec_model_pairs(model);
      found   = -1;
      for (int i = 0; i < pending; i++) begin
        if (model_word(i, 0, mode) === data) begin
          found = i;
          break;
        end
        if (fec_model_pair_info(model, i, "status") == 0) break;
      end
      if (found < 0) begin
        for (int i = 0; i < pending; i++) begin
          if (model_word(i, 0, mode) === data) begin
            found = i;
            break;
          end
        end
        if (found > 0) begin
          error($sformatf(
                "edge %0d: pair %0d presented, required pairs from %0d left out",
                edge_at,
                fec_model_pair_info(
                    model, found, "id"
                ),
                fec_model_pair_info(
                    model, 0, "id"
                )
                ));
        end
      end
      if (found < 0) begin
        if (pending == 0) begin
          error($sformatf("edge %0d: pair presented while the model expects none", edge_at));
        end else begin
          error($sformatf(
                "edge %0d: first word matches no expected pair, against pair %0d: %s",
                edge_at,
                fec_model_pair_info(
                    model, 0, "id"
                ),
                unit_difference(
                    model_word(0, 0, mode), data
                )
                ));
        end
        in_pair = 1'b0;
        return;
      end
      for (int i = 0; i < found; i++) begin
        closed[fec_model_pair_info(model, i, "group")] = 1'b1;
        skipped++;
      end
      if (closed.exists(
              fec_model_pair_info(model, found, "group")
          ) && fec_model_pair_info(
              model, found, "status"
          ) != 0) begin
        error($sformatf(
              "edge %0d: pair %0d presented after an earlier pair of its end was left out",
              edge_at,
              fec_model_pair_info(
                  model, found, "id"
              )
              ));
      end

      for (int w = 0; w < PAIR_WORDS; w++) expected[w] = model_word(found, w, mode);
      expected_flags = flags_for(found, mode);
      pair_id        = fec_model_pair_info(model, found, "id");
      pair_complete  = fec_model_pair_info(model, found, "edge");
      pair_alignment = fec_model_pair_info(model, found, "alignment");
      pair_tx        = fec_model_pair_info(model, found, "tx");
      if (marker !== 1'(fec_model_pair_info(model, found, "marker"))) begin
        error($sformatf(
              "edge %0d: pair %0d fec_marker %b, expected %0d",
              edge_at,
              pair_id,
              marker,
              fec_model_pair_info(
                  model, found, "marker"
              )
              ));
      end
      marker_pairs += fec_model_pair_info(model, found, "marker");
      fec_model_accept(model, found, edge_at);
      if (trace)
        $display(
            "edge %0d: pair %0d first word, flags %b, marker %b",
            edge_at,
            pair_id,
            expected_flags,
            marker
        );
      in_pair    = 1'b1;
      words      = 0;
      first_edge = edge_at;
      pair_mode  = mode;
      modes_seen[mode]++;
      starts.push_back(pair_id);
      first_edges.push_back(edge_at);
      alignments.push_back(pair_alignment);
      tx_seen.push_back(pair_tx);
      flags_list.push_back(expected_flags);
    endfunction

    function automatic void word(int edge_at, logic [DECODER_BITS-1:0] data, logic [1:0] flags);
      if (data !== expected[words]) begin
        error($sformatf(
              "edge %0d: pair %0d word %0d (mode %0d): %s",
              edge_at,
              pair_id,
              words,
              pair_mode,
              unit_difference(
                  expected[words], data
              )
              ));
      end
      if (flags !== expected_flags) begin
        error($sformatf(
              "edge %0d: pair %0d word %0d fec_uncorrectable %b, expected %b (mode %0d)",
              edge_at,
              pair_id,
              words,
              flags,
              expected_flags,
              pair_mode
              ));
      end
      words++;
      words_seen++;
      if (words == PAIR_WORDS) begin
        in_pair = 1'b0;
        pairs++;
        latency.push_back(edge_at - pair_complete);
        for (int c = 0; c < 2; c++) flagged[c] += expected_flags[c];
      end
    endfunction

    // Outputs presented at the given edge
    function automatic void observe(int edge_at, logic valid, logic start, logic marker,
                                    logic [1:0] flags, logic [DECODER_BITS-1:0] data);
      if (edge_at == drop_at) fec_model_drop(model);
      if (valid !== 1'b1) begin
        if (valid !== 1'b0) error($sformatf("edge %0d: fec_valid is %b", edge_at, valid));
        if (start !== 1'b0 || marker !== 1'b0 || flags !== 2'b00 || data !== '0) begin
          error($sformatf(
                "edge %0d: outputs not 0 with fec_valid low (start %b marker %b flags %b)",
                edge_at,
                start,
                marker,
                flags
                ));
        end
        if (in_pair) pair_ended(edge_at);
        return;
      end
      if (start === 1'b1) begin
        if (in_pair) pair_ended(edge_at);
        start_pair(edge_at, marker, flags, data);
        if (in_pair) word(edge_at, data, flags);
        return;
      end
      if (marker !== 1'b0)
        error($sformatf("edge %0d: fec_marker %b without fec_start", edge_at, marker));
      if (!in_pair) begin
        error($sformatf("edge %0d: fec_valid outside a pair", edge_at));
        return;
      end
      word(edge_at, data, flags);
    endfunction

    function automatic void pair_ended(int edge_at);
      if (edge_at <= cut_until) begin
        cut_pairs++;
      end else begin
        error($sformatf(
              "edge %0d: pair %0d ended after %0d of %0d words", edge_at, pair_id, words, PAIR_WORDS
              ));
      end
      in_pair = 1'b0;
    endfunction

    // Required pairs that the block should have presented by now
    function automatic void check_overdue(int edge_now);
      int pending;
      pending = fec_model_pairs(model);
      for (int i = 0; i < pending; i++) begin
        if (fec_model_pair_info(model, i, "status") != 0) continue;
        if (edge_now - fec_model_pair_info(model, i, "edge") > LATENCY_LIMIT) begin
          error($sformatf(
                "edge %0d: pair %0d, whole at edge %0d, never presented",
                edge_now,
                fec_model_pair_info(
                    model, i, "id"
                ),
                fec_model_pair_info(
                    model, i, "edge"
                )
                ));
          fec_model_discard(model, i);
          return;
        end
        return;
      end
    endfunction
  endclass

  `include "fr_fec_tb_env.svh"
  `include "fr_fec_tb_tests.svh"

endpackage
