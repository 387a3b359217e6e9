// ============================================================================
// fr_tb_pkg.sv
// Testbench model imports, register map and classes
// ============================================================================

`timescale 1ns / 1ps

package fr_tb_pkg;
  import fr_pkg::*;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  import "DPI-C" function chandle fr_model_new(
    input int symbols,
    input int groups,
    input int seed
  );
  import "DPI-C" function int fr_model_load(
    input chandle model,
    input string  path
  );
  import "DPI-C" function int fr_model_set(
    input chandle model,
    input string  key,
    input real    value
  );
  import "DPI-C" function void fr_afe_step(
    input chandle model,
    input int     code
  );
  import "DPI-C" function int fr_afe_sample(
    input chandle model,
    input int     group,
    input int     index
  );
  import "DPI-C" function void fr_rx_reset(input chandle model);
  import "DPI-C" function int fr_rx_apb(
    input  chandle model,
    input  int     write,
    input  int     addr,
    input  int     wdata,
    input  int     strb,
    output int     rdata
  );
  import "DPI-C" function void fr_rx_edge(input chandle model);
  import "DPI-C" function int fr_rx_valid(input chandle model);
  import "DPI-C" function int fr_rx_data(
    input chandle model,
    input int     chunk
  );
  import "DPI-C" function int fr_rx_code(input chandle model);
  import "DPI-C" function int fr_rx_pready(input chandle model);
  import "DPI-C" function int fr_rx_apb_wait(
    input chandle model,
    input int     write,
    input int     addr
  );

  // Symbol indices and phases, for the accounting and the lock figures
  import "DPI-C" function longint fr_afe_symbol(
    input chandle model,
    input int     slot
  );
  import "DPI-C" function longint fr_rx_symbol(
    input chandle model,
    input int     slot
  );
  import "DPI-C" function real fr_afe_phase_error(input chandle model);
  import "DPI-C" function real fr_afe_slot_phase_error(
    input chandle model,
    input int     slot
  );
  import "DPI-C" function real fr_model_true_phase(input chandle model);
  import "DPI-C" function longint fr_afe_lost(input chandle model);

  // ==========================================================================
  // Register map
  // ==========================================================================
  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] data_t;
  typedef logic [APB_DATA_W/8-1:0] strb_t;

  // verilog_format: off
  localparam addr_t FR_ID               = 13'h000;
  localparam addr_t FR_PARAM            = 13'h004;
  localparam addr_t FR_CTRL             = 13'h008;
  localparam addr_t FR_STATUS           = 13'h00C;
  localparam addr_t FR_MODE             = 13'h010;
  localparam addr_t FR_ALIGN            = 13'h014;
  localparam addr_t FR_ORDER            = 13'h018;
  localparam addr_t FR_AGC              = 13'h01C;
  localparam addr_t FR_TRIM             = 13'h020;
  localparam addr_t FR_FFE_TAP_LO       = 13'h040;
  localparam addr_t FR_FFE_TAP_HI       = 13'h044;
  localparam addr_t FR_FFE_CTRL         = 13'h048;
  localparam addr_t FR_DFE              = 13'h04C;
  localparam addr_t FR_THRESH           = 13'h050;
  localparam addr_t FR_MLSE             = 13'h054;
  localparam addr_t FR_LEVEL            = 13'h058;
  localparam addr_t FR_CDR_MANUAL       = 13'h060;
  localparam addr_t FR_CDR_CTRL         = 13'h064;
  localparam addr_t FR_CDR_FD           = 13'h068;
  localparam addr_t FR_CDR_LOCK         = 13'h06C;
  localparam addr_t FR_PRBS_CTRL        = 13'h070;
  localparam addr_t FR_CNT_CTRL         = 13'h080;
  localparam addr_t FR_CNT_WORDS        = 13'h084;
  localparam addr_t FR_CNT_FFE_SAT      = 13'h088;
  localparam addr_t FR_CNT_PRBS_ERR     = 13'h08C;
  localparam addr_t FR_CNT_PRBS_BITS_LO = 13'h090;
  localparam addr_t FR_CNT_PRBS_BITS_HI = 13'h094;
  localparam addr_t FR_CNT_PRBS_RESEED  = 13'h098;
  localparam addr_t FR_CNT_SLIP_FWD     = 13'h09C;
  localparam addr_t FR_CNT_SLIP_BWD     = 13'h0A0;
  localparam addr_t FR_CNT_DROPPED      = 13'h0A4;
  localparam addr_t FR_AFE_LATENCY      = 13'h0B4;
  localparam addr_t FR_CDR_PHASE        = 13'h0C0;
  localparam addr_t FR_CDR_FREQ         = 13'h0C4;
  localparam addr_t FR_DETECT           = 13'h0C8;
  localparam addr_t FR_ADAPT_CTRL       = 13'h100;
  localparam addr_t FR_ADAPT_STEP       = 13'h104;
  localparam addr_t FR_LIVE_TAP_LO      = 13'h110;
  localparam addr_t FR_LIVE_TAP_HI      = 13'h114;
  localparam addr_t FR_LIVE_DFE         = 13'h118;
  localparam addr_t FR_LIVE_MLSE        = 13'h11C;
  localparam addr_t FR_LIVE_THRESH      = 13'h120;
  localparam addr_t FR_LIVE_LEVEL       = 13'h124;
  localparam addr_t FR_LIVE_AGC         = 13'h128;
  localparam addr_t FR_HIST_CTRL        = 13'h140;
  localparam addr_t FR_HIST_STATUS      = 13'h144;
  localparam addr_t FR_HIST             = 13'h1000;

  localparam data_t FR_ID_VALUE         = 32'h4652_0001;

  localparam data_t CTRL_DP_RESET       = 32'h0000_0001;
  localparam data_t CTRL_APPLY          = 32'h0000_0002;
  localparam data_t STATUS_DP_IN_RESET  = 32'h0000_0001;
  localparam data_t STATUS_PRBS_LOCKED  = 32'h0000_0002;
  localparam data_t STATUS_CDR_LOCKED   = 32'h0000_0004;
  localparam data_t CDR_CTRL_LOOP       = 32'h0000_0001;
  localparam data_t MODE_NRZ            = 32'h0000_0001;
  localparam data_t MODE_MLSE           = 32'h0000_0002;
  localparam data_t MODE_GRAY           = 32'h0000_0004;
  localparam data_t MODE_PRECODE        = 32'h0000_0008;
  localparam data_t PRBS_CTRL_RESEED    = 32'h8000_0000;
  localparam data_t CNT_CTRL_SNAPSHOT   = 32'h0000_0001;
  localparam data_t CNT_CTRL_CLEAR      = 32'h0000_0002;
  localparam data_t ADAPT_H1_EN         = 32'h0000_0100;
  localparam data_t ADAPT_A_EN          = 32'h0000_0200;
  localparam data_t ADAPT_LEVEL_EN      = 32'h0000_0400;
  localparam data_t ADAPT_AGC_EN        = 32'h0000_0800;
  localparam data_t ADAPT_ALL_EN        = 32'h0000_0FFF;
  localparam data_t LEVEL_RESET         = 32'h4818_E8B8;
  localparam data_t THRESH_RESET        = 32'h0030_00D0;
  localparam data_t HIST_CTRL_RUN       = 32'h0000_0001;
  localparam data_t HIST_CTRL_CLEAR     = 32'h0000_0002;
  localparam data_t HIST_STATUS_BUSY    = 32'h0000_0001;

  // Detector delay in aligned words
  localparam int    DETECT_DELAY        = 52;

  // Adaptation and histogram timing, in edges from the capture of a word
  localparam int    ADAPT_LATENCY       = 9;
  localparam int    HIST_ENTRY          = 6;
  localparam int    HIST_COUNT          = 8;
  localparam int    HIST_CLEAR_EDGES    = 128;
  localparam int    HIST_BIN_COUNT      = 1024;
  // verilog_format: on

  // One row per mapped register: reset value, bits that read back what was
  // written, and whether a write is refused
  typedef struct {
    addr_t addr;
    string name;
    data_t reset;
    data_t writable;
    bit    read_only;
  } reg_row_t;

  function automatic data_t param_value();
    return data_t'({8'(RX_LATENCY), 8'(MLSE_BLOCKS), 8'(GROUPS), 8'(SYMBOLS)});
  endfunction

  // Loop gains by build size: KP = log2(S) - 3, KI = log2(S) - 2
  function automatic data_t cdr_ctrl_reset();
    int kp;
    int ki;
    kp = $clog2(SYMBOLS) - 3;
    ki = $clog2(SYMBOLS) - 2;
    return data_t'({20'h0, 4'(ki), 4'(kp), 4'h0});
  endfunction

  // Vote settings by build size: words of 32 symbols and more open at
  // 11 S/16, close after 6 words, step by 0x8000 and guard PAM4 only.
  // Narrower words open at 3 S/4, close after 11 words and step by 0x1000.
  // Both integrate open words only, wide words vote from passages of 8 open
  // words and narrow words from 24.
  function automatic data_t cdr_fd_reset();
    if (SYMBOLS >= 32) return data_t'({4'h3, 4'd6, 8'(11 * SYMBOLS / 16), 16'h8000});
    return data_t'({4'h1, 4'd11, 8'(3 * SYMBOLS / 4), 16'h1000});
  endfunction

  function automatic data_t cdr_lock_reset();
    return SYMBOLS >= 32 ? 32'h0008_0200 : 32'h0018_0100;
  endfunction

  function automatic data_t cdr_ctrl_word(bit loop, int kp, int ki);
    return data_t'({20'h0, 4'(ki), 4'(kp), 3'h0, loop});
  endfunction

  function automatic void register_table(ref reg_row_t rows[$]);
    rows.delete();
    rows.push_back('{FR_ID, "ID", FR_ID_VALUE, '0, 1'b1});
    rows.push_back('{FR_PARAM, "PARAM", param_value(), '0, 1'b1});
    rows.push_back('{FR_CTRL, "CTRL", 32'h0000_0001, 32'h0000_0001, 1'b0});
    rows.push_back('{FR_STATUS, "STATUS", 32'h0000_0001, '0, 1'b1});
    rows.push_back('{FR_MODE, "MODE", 32'h0000_0000, 32'h0000_000F, 1'b0});
    rows.push_back('{FR_ALIGN, "ALIGN", 32'h0000_0000, 32'h0000_007F, 1'b0});
    rows.push_back('{FR_ORDER, "ORDER", 32'h7654_3210, 32'h7777_7777, 1'b0});
    rows.push_back('{FR_AGC, "AGC", 32'h0000_0080, 32'h0000_00FF, 1'b0});
    for (int g = 0; g < GROUPS; g++) begin
      rows.push_back('{FR_TRIM + addr_t'(4 * g), $sformatf("TRIM[%0d]", g), 32'h0000_8000,
                     32'h0000_FFFF, 1'b0});
    end
    rows.push_back('{FR_FFE_TAP_LO, "FFE_TAP_LO", 32'h0000_0040, 32'hFFFF_FFFF, 1'b0});
    rows.push_back('{FR_FFE_TAP_HI, "FFE_TAP_HI", 32'h0000_0000, 32'hFFFF_FFFF, 1'b0});
    rows.push_back('{FR_FFE_CTRL, "FFE_CTRL", 32'h0000_0006, 32'h0000_070F, 1'b0});
    rows.push_back('{FR_DFE, "DFE", 32'h0000_0000, 32'h0000_00FF, 1'b0});
    rows.push_back('{FR_THRESH, "THRESH", 32'h0030_00D0, 32'h00FF_FFFF, 1'b0});
    rows.push_back('{FR_MLSE, "MLSE", 32'h0000_0000, 32'h0000_00FF, 1'b0});
    rows.push_back('{FR_LEVEL, "LEVEL", LEVEL_RESET, 32'hFFFF_FFFF, 1'b0});
    rows.push_back('{FR_CDR_MANUAL, "CDR_MANUAL", 32'h0000_0000, 32'h0000_007F, 1'b0});
    rows.push_back('{FR_CDR_CTRL, "CDR_CTRL", cdr_ctrl_reset(), 32'h0000_0FF1, 1'b0});
    rows.push_back('{FR_CDR_FD, "CDR_FD", cdr_fd_reset(), 32'h3FFF_FFFF, 1'b0});
    rows.push_back('{FR_CDR_LOCK, "CDR_LOCK", cdr_lock_reset(), 32'h003F_03FF, 1'b0});
    rows.push_back('{FR_AFE_LATENCY, "AFE_LATENCY", 32'h0000_0002, 32'h0000_000F, 1'b0});
    rows.push_back('{FR_CDR_PHASE, "CDR_PHASE", 32'h0, '0, 1'b1});
    rows.push_back('{FR_CDR_FREQ, "CDR_FREQ", 32'h0, '0, 1'b1});
    rows.push_back('{FR_DETECT, "DETECT", data_t'(DETECT_DELAY), '0, 1'b1});
    rows.push_back('{FR_PRBS_CTRL, "PRBS_CTRL", 32'h0004_0000 | fr_pkg::SYMBOLS / 2, 32'h00FF_01FF,
                   1'b0});
    rows.push_back('{FR_CNT_CTRL, "CNT_CTRL", 32'h0000_0000, 32'h0000_0000, 1'b0});
    rows.push_back('{FR_CNT_WORDS, "CNT_WORDS", 32'h0, '0, 1'b1});
    rows.push_back('{FR_CNT_FFE_SAT, "CNT_FFE_SAT", 32'h0, '0, 1'b1});
    rows.push_back('{FR_CNT_PRBS_ERR, "CNT_PRBS_ERR", 32'h0, '0, 1'b1});
    rows.push_back('{FR_CNT_PRBS_BITS_LO, "CNT_PRBS_BITS_LO", 32'h0, '0, 1'b1});
    rows.push_back('{FR_CNT_PRBS_BITS_HI, "CNT_PRBS_BITS_HI", 32'h0, '0, 1'b1});
    rows.push_back('{FR_CNT_PRBS_RESEED, "CNT_PRBS_RESEED", 32'h0, '0, 1'b1});
    rows.push_back('{FR_CNT_SLIP_FWD, "CNT_SLIP_FWD", 32'h0, '0, 1'b1});
    rows.push_back('{FR_CNT_SLIP_BWD, "CNT_SLIP_BWD", 32'h0, '0, 1'b1});
    rows.push_back('{FR_CNT_DROPPED, "CNT_DROPPED", 32'h0, '0, 1'b1});
    rows.push_back('{FR_ADAPT_CTRL, "ADAPT_CTRL", 32'h0, 32'h0000_0FFF, 1'b0});
    rows.push_back('{FR_ADAPT_STEP, "ADAPT_STEP", 32'h0006_6666, 32'h000F_FFFF, 1'b0});
    rows.push_back('{FR_LIVE_TAP_LO, "LIVE_TAP_LO", 32'h0000_0040, '0, 1'b1});
    rows.push_back('{FR_LIVE_TAP_HI, "LIVE_TAP_HI", 32'h0, '0, 1'b1});
    rows.push_back('{FR_LIVE_DFE, "LIVE_DFE", 32'h0, '0, 1'b1});
    rows.push_back('{FR_LIVE_MLSE, "LIVE_MLSE", 32'h0, '0, 1'b1});
    rows.push_back('{FR_LIVE_THRESH, "LIVE_THRESH", THRESH_RESET, '0, 1'b1});
    rows.push_back('{FR_LIVE_LEVEL, "LIVE_LEVEL", LEVEL_RESET, '0, 1'b1});
    rows.push_back('{FR_LIVE_AGC, "LIVE_AGC", 32'h0000_0080, '0, 1'b1});
    rows.push_back('{FR_HIST_CTRL, "HIST_CTRL", 32'h0, 32'h0000_0001, 1'b0});
    rows.push_back('{FR_HIST_STATUS, "HIST_STATUS", HIST_STATUS_BUSY, '0, 1'b1});
  endfunction

  // HIST[b] fills the upper half of the address space
  function automatic bit is_hist(addr_t addr);
    return addr >= FR_HIST;
  endfunction

  function automatic addr_t hist_addr(int bin);
    return FR_HIST + addr_t'(4 * bin);
  endfunction

  function automatic bit is_mapped(addr_t addr);
    reg_row_t rows[$];
    if (is_hist(addr)) return 1'b1;
    register_table(rows);
    foreach (rows[i]) if (rows[i].addr == {addr[APB_ADDR_W-1:2], 2'b00}) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Random source
  // ==========================================================================
  // A generator of its own, so that a seed gives the same test in every
  // simulator
  class fr_tb_random;
    local longint unsigned state;

    function new(int unsigned seed);
      state = 64'h2545_F491_4F6C_DD1D ^ {32'h0, seed};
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
      longint unsigned z;
      z = next64();
      return z[63:32];
    endfunction

    // Uniform over lo..hi, both included
    function int range(int lo, int hi);
      longint unsigned span;
      span = longint'(hi) - longint'(lo) + 1;
      return int'(longint'(lo) + longint'(next64() % span));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    function void permutation(ref int values[GROUPS]);
      int pick;
      int swap;
      for (int g = 0; g < GROUPS; g++) values[g] = g;
      for (int g = GROUPS - 1; g > 0; g--) begin
        pick = range(0, g);
        swap = values[g];
        values[g] = values[pick];
        values[pick] = swap;
      end
    endfunction
  endclass

  // Counter snapshot as read over APB
  typedef struct {
    longint words;
    longint ffe_sat;
    longint prbs_err;
    longint prbs_bits;
    longint prbs_reseed;
    longint slip_forward;
    longint slip_backward;
    longint dropped;
  } counts_t;

  // ==========================================================================
  // APB transfer
  // ==========================================================================
  localparam int UNCHECKED = -1;

  class fr_tb_apb_item;
    bit          write;
    addr_t       addr;
    data_t       wdata;
    strb_t       strb;
    logic  [2:0] prot;
    int          idle;

    // Expectations taken from the specification, beside the model's
    int          expect_error;
    data_t       expect_data;
    data_t       expect_mask;

    // Outcome
    bit          done;
    data_t       rdata;
    logic        slverr;
    int          edge_landed;
    int          waits;
    int          twin_rdata;

    function new(bit write, addr_t addr, data_t wdata, strb_t strb);
      this.write        = write;
      this.addr         = addr;
      this.wdata        = wdata;
      this.strb         = write ? strb : '0;
      this.prot         = '0;
      this.idle         = 0;
      this.expect_error = UNCHECKED;
      this.expect_data  = '0;
      this.expect_mask  = '0;
      this.done         = 1'b0;
      this.waits        = 0;
    endfunction

    function string describe();
      if (write) return $sformatf("write 0x%04h = 0x%08h strb %b", addr, wdata, strb);
      return $sformatf("read 0x%04h", addr);
    endfunction
  endclass

  // ==========================================================================
  // Datapath configuration
  // ==========================================================================
  class fr_tb_config;
    bit nrz;
    bit mlse;
    bit gray;
    bit precode;
    int order      [    GROUPS];
    int agc;
    int trim_gain  [    GROUPS];
    int trim_offset[    GROUPS];
    int tap        [  FFE_TAPS];
    int shift;
    int cursor;
    int h1;
    int thresh     [THRESHOLDS];
    int mlse_a;

    function new();
      reset_values();
    endfunction

    function void reset_values();
      nrz     = 1'b0;
      mlse    = 1'b0;
      gray    = 1'b0;
      precode = 1'b0;
      agc     = 128;
      for (int g = 0; g < GROUPS; g++) begin
        order[g]       = g;
        trim_gain[g]   = 128;
        trim_offset[g] = 0;
      end
      foreach (tap[k]) tap[k] = 0;
      tap[0]    = 64;
      shift     = 6;
      cursor    = 0;
      h1        = 0;
      thresh[0] = -48;
      thresh[1] = 0;
      thresh[2] = 48;
      mlse_a    = 0;
    endfunction

    function fr_tb_config copy();
      fr_tb_config twin_set;
      twin_set = new this;
      return twin_set;
    endfunction

    // Settings that keep decisions close to nominal on a mild channel
    function void nominal(fr_tb_random rng, const ref int afe_order[GROUPS]);
      reset_values();
      order = afe_order;
      agc   = rng.range(120, 136);
      for (int g = 0; g < GROUPS; g++) begin
        trim_gain[g]   = rng.range(120, 136);
        trim_offset[g] = rng.range(-6, 6);
      end
      cursor = rng.range(0, FFE_TAPS - 1);
      foreach (tap[k]) tap[k] = rng.range(-6, 6);
      tap[cursor] = rng.range(58, 70);
      h1          = rng.range(-8, 24);
      thresh[0]   = rng.range(-54, -42);
      thresh[1]   = rng.range(-6, 6);
      thresh[2]   = rng.range(42, 54);
      mlse        = rng.chance(30);
      mlse_a      = h1 + rng.range(-8, 8);
    endfunction

    // Any legal value in every field
    function void wild(fr_tb_random rng, const ref int afe_order[GROUPS]);
      nrz     = rng.chance(50);
      mlse    = rng.chance(50);
      gray    = rng.chance(50);
      precode = rng.chance(50);
      if (rng.chance(70)) order = afe_order;
      else rng.permutation(order);
      agc = rng.range(0, 255);
      for (int g = 0; g < GROUPS; g++) begin
        trim_gain[g]   = rng.range(0, 255);
        trim_offset[g] = rng.range(-128, 127);
      end
      foreach (tap[k]) tap[k] = rng.range(-128, 127);
      shift  = rng.range(0, 15);
      cursor = rng.range(0, FFE_TAPS - 1);
      h1     = rng.range(-128, 127);
      foreach (thresh[j]) thresh[j] = rng.range(-128, 127);
      mlse_a = rng.range(-128, 127);
    endfunction

    function data_t mode_word();
      return (nrz ? MODE_NRZ : 0) | (mlse ? MODE_MLSE : 0) | (gray ? MODE_GRAY : 0) |
          (precode ? MODE_PRECODE : 0);
    endfunction

    function data_t order_word();
      data_t word = '0;
      for (int g = 0; g < GROUPS; g++) word[4*g+:4] = 4'(order[g]);
      return word;
    endfunction

    function data_t trim_word(int g);
      return {16'h0, 8'(trim_gain[g]), 8'(trim_offset[g])};
    endfunction

    function data_t tap_word(int half);
      data_t word = '0;
      for (int k = 0; k < 4; k++) word[8*k+:8] = 8'(tap[4*half+k]);
      return word;
    endfunction

    function data_t ffe_ctrl_word();
      return {21'h0, 3'(cursor), 4'h0, 4'(shift)};
    endfunction

    function data_t thresh_word();
      return {8'h0, 8'(thresh[2]), 8'(thresh[1]), 8'(thresh[0])};
    endfunction

    // Shadow registers as address and value pairs
    function void shadow_writes(ref addr_t addrs[$], ref data_t values[$]);
      addrs.delete();
      values.delete();
      addrs.push_back(FR_MODE);
      values.push_back(mode_word());
      addrs.push_back(FR_ORDER);
      values.push_back(order_word());
      addrs.push_back(FR_AGC);
      values.push_back(data_t'(8'(agc)));
      for (int g = 0; g < GROUPS; g++) begin
        addrs.push_back(FR_TRIM + addr_t'(4 * g));
        values.push_back(trim_word(g));
      end
      addrs.push_back(FR_FFE_TAP_LO);
      values.push_back(tap_word(0));
      addrs.push_back(FR_FFE_TAP_HI);
      values.push_back(tap_word(1));
      addrs.push_back(FR_FFE_CTRL);
      values.push_back(ffe_ctrl_word());
      addrs.push_back(FR_DFE);
      values.push_back(data_t'(8'(h1)));
      addrs.push_back(FR_THRESH);
      values.push_back(thresh_word());
      addrs.push_back(FR_MLSE);
      values.push_back(data_t'(8'(mlse_a)));
    endfunction
  endclass

  // ==========================================================================
  // Word comparison
  // ==========================================================================
  function automatic int symbol_of(data_word_t word, int index);
    return int'(word[2*index+:2]);
  endfunction

  // A few symbols from the first one that differs
  function automatic string word_difference(data_word_t expected, data_word_t seen);
    int    first;
    string text_expected;
    string text_seen;
    first = 0;
    while (first < SYMBOLS && symbol_of(expected, first) == symbol_of(seen, first)) first++;
    text_expected = "";
    text_seen     = "";
    for (int i = first; i < first + 4 && i < SYMBOLS; i++) begin
      text_expected = {text_expected, $sformatf(" %0d", symbol_of(expected, i))};
      text_seen     = {text_seen, $sformatf(" %0d", symbol_of(seen, i))};
    end
    return $sformatf("symbols %0d.. expected%s seen%s", first, text_expected, text_seen);
  endfunction

  // One valid output word with the settings tags of its aligned word and of
  // the words either side of it
  typedef struct {
    int         at_edge;
    int         index;
    int         tag_before;
    int         tag;
    int         tag_after;
    longint     first_symbol;
    data_word_t data;
  } output_record_t;

  `include "fr_tb_env.svh"
  `include "fr_tb_tests.svh"
  `include "fr_tb_cdr_tests.svh"
  `include "fr_tb_mode_tests.svh"
  `include "fr_tb_adapt_tests.svh"
  `include "fr_tb_unit_tests.svh"
  `include "fr_tb_cdr_spec.svh"

endpackage
