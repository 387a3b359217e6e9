// ============================================================================
// fr_cal_tb_pkg.sv
// Calibration engine testbench imports, register map and classes
// ============================================================================

`timescale 1ns / 1ps

package fr_cal_tb_pkg;
  import fr_pkg::APB_ADDR_W;
  import fr_pkg::APB_DATA_W;
  import fr_cal_pkg::*;

  // ==========================================================================
  // Channel model
  // ==========================================================================
  import "DPI-C" function chandle fr_model_new(
    input int symbols,
    input int groups,
    input int seed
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
  import "DPI-C" function void fr_afe_skew_code(
    input chandle model,
    input int     group,
    input int     code
  );
  import "DPI-C" function int fr_afe_skew_applied(
    input chandle model,
    input int     group
  );
  import "DPI-C" function real fr_afe_instant(
    input chandle model,
    input int     group
  );

  // ==========================================================================
  // Engine model
  // ==========================================================================
  import "DPI-C" function chandle fr_cal_new(
    input int symbols,
    input int groups
  );
  import "DPI-C" function void fr_cal_reset(input chandle model);
  import "DPI-C" function void fr_cal_sample(
    input chandle model,
    input int     group,
    input int     index,
    input int     value
  );
  import "DPI-C" function void fr_cal_edge(
    input chandle model,
    input int     rst_n,
    input int     psel,
    input int     penable,
    input int     pwrite,
    input int     paddr,
    input int     pwdata,
    input int     pstrb
  );
  import "DPI-C" function int fr_cal_respond(
    input  chandle model,
    input  int     psel,
    input  int     penable,
    input  int     pwrite,
    input  int     paddr,
    input  int     pwdata,
    input  int     pstrb,
    output int     prdata,
    output int     pslverr
  );
  import "DPI-C" function int fr_cal_code(
    input chandle model,
    input int     group
  );
  import "DPI-C" function int fr_cal_peek(
    input chandle model,
    input int     addr
  );
  import "DPI-C" function int fr_cal_phase(input chandle model);
  import "DPI-C" function int fr_cal_updates(input chandle model);
  import "DPI-C" function int fr_cal_thresh(
    input chandle model,
    input int     group
  );

  // What the last edge decided (bit 0 decided, 1 skipped, 2 frozen, 3
  // updated, 4 tracking, 5 block start) and the last block's counts
  import "DPI-C" function int fr_cal_event_bits(input chandle model);
  import "DPI-C" function int fr_cal_last_count(
    input chandle model,
    input int     position
  );

  // ==========================================================================
  // Register map
  // ==========================================================================
  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] data_t;
  typedef logic [APB_DATA_W/8-1:0] strb_t;

  // verilog_format: off
  localparam addr_t FR_CAL_CTRL              = 13'h000;
  localparam addr_t FR_CAL_STATUS            = 13'h004;
  localparam addr_t FR_CAL_ORDER             = 13'h008;
  localparam addr_t FR_CAL_SETTLE            = 13'h00C;
  localparam addr_t FR_CAL_ACQ               = 13'h010;
  localparam addr_t FR_CAL_TRACK             = 13'h014;
  localparam addr_t FR_CAL_DEADBAND          = 13'h018;
  localparam addr_t FR_CAL_GUARD             = 13'h01C;
  localparam addr_t FR_CAL_CNT_CTRL          = 13'h020;
  localparam addr_t FR_CAL_PARAM             = 13'h024;
  localparam addr_t FR_CAL_CODE              = 13'h040;
  localparam addr_t FR_CAL_THRESH            = 13'h060;
  localparam addr_t FR_CAL_SNAP_C            = 13'h080;
  localparam addr_t FR_CAL_SNAP_D            = 13'h0A0;
  localparam addr_t FR_CAL_CNT_BLOCKS        = 13'h0C0;
  localparam addr_t FR_CAL_CNT_SKIPPED       = 13'h0C4;
  localparam addr_t FR_CAL_CNT_UPDATES_ACQ   = 13'h0C8;
  localparam addr_t FR_CAL_CNT_UPDATES_TRACK = 13'h0CC;
  localparam addr_t FR_CAL_CNT_SATURATIONS   = 13'h0D0;

  localparam data_t CTRL_ENABLE              = 32'h0000_0001;
  localparam data_t CTRL_FREEZE              = 32'h0000_0002;
  localparam data_t CTRL_DP_RESET            = 32'h0000_0004;
  localparam data_t CNT_CTRL_SNAPSHOT        = 32'h0000_0001;
  localparam data_t CNT_CTRL_CLEAR           = 32'h0000_0002;
  localparam data_t STATUS_DP_IN_RESET       = 32'h0000_0001;
  localparam data_t STATUS_TRACKING          = 32'h0000_0008;

  localparam int    COUNTERS                 = 5;
  localparam int    STEP_MAX                 = 15;
  // verilog_format: on

  function automatic addr_t code_addr(int g);
    return FR_CAL_CODE + addr_t'(4 * g);
  endfunction

  function automatic addr_t thresh_addr(int g);
    return FR_CAL_THRESH + addr_t'(4 * g);
  endfunction

  function automatic addr_t snap_c_addr(int k);
    return FR_CAL_SNAP_C + addr_t'(4 * k);
  endfunction

  function automatic addr_t snap_d_addr(int k);
    return FR_CAL_SNAP_D + addr_t'(4 * k);
  endfunction

  function automatic addr_t counter_addr(int index);
    return FR_CAL_CNT_BLOCKS + addr_t'(4 * index);
  endfunction

  // Every mapped address
  function automatic void mapped_addresses(ref addr_t list[$]);
    list.delete();
    for (addr_t a = FR_CAL_CTRL; a <= FR_CAL_PARAM; a += 4) list.push_back(a);
    for (int g = 0; g < GROUPS; g++) list.push_back(code_addr(g));
    for (int g = 0; g < GROUPS; g++) list.push_back(thresh_addr(g));
    for (int k = 0; k < GROUPS; k++) list.push_back(snap_c_addr(k));
    for (int k = 0; k < GROUPS; k++) list.push_back(snap_d_addr(k));
    for (int i = 0; i < COUNTERS; i++) list.push_back(counter_addr(i));
  endfunction

  function automatic int int_abs(int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic real real_abs(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic int sign_extend(data_t value, int width);
    data_t sign;
    sign = data_t'(1) << (width - 1);
    value &= (sign << 1) - 1;
    return int'(value ^ sign) - int'(sign);
  endfunction

  function automatic data_t strobe_mask(strb_t strb);
    data_t mask;
    mask = '0;
    for (int b = 0; b < 4; b++) if (strb[b]) mask[8*b+:8] = 8'hFF;
    return mask;
  endfunction

  // ==========================================================================
  // Settings
  // ==========================================================================
  class fr_cal_tb_settings;
    int settle;
    int acq_block_log2;
    int acq_step;
    int acq_updates;
    int track_block_log2;
    int track_step;
    int acq_deadband;
    int track_deadband;
    int guard_low;
    int guard_high;

    function new();
      reset_values();
    endfunction

    function void reset_values();
      settle           = 16;
      acq_block_log2   = 10;
      acq_step         = 4;
      acq_updates      = 64;
      track_block_log2 = 14;
      track_step       = 1;
      acq_deadband     = 0;
      track_deadband   = 0;
      guard_low        = 144;
      guard_high       = 240;
    endfunction

    function data_t acq_word();
      return data_t'({8'h0, 8'(acq_updates), 4'h0, 4'(acq_step), 4'h0, 4'(acq_block_log2)});
    endfunction

    function data_t track_word();
      return data_t'({16'h0, 4'h0, 4'(track_step), 4'h0, 4'(track_block_log2)});
    endfunction

    function data_t deadband_word();
      return data_t'({16'(track_deadband), 16'(acq_deadband)});
    endfunction

    function data_t guard_word();
      return data_t'({16'h0, 8'(guard_high), 8'(guard_low)});
    endfunction

    function int block_length(bit tracking);
      return 1 << (tracking ? track_block_log2 : acq_block_log2);
    endfunction

    function int cycle_length(bit tracking);
      return block_length(tracking) + settle + DECIDE_LATENCY;
    endfunction
  endclass

  // ==========================================================================
  // Random source
  // ==========================================================================
  // A generator of its own, so that a seed gives the same test in every
  // simulator
  class fr_cal_tb_random;
    local longint unsigned state;

    function new(int unsigned seed);
      state = 64'h6A09_E667_F3BC_C909 ^ {32'h0, seed};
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

    // Uniform over low..high, both included
    function int range(int low, int high);
      longint unsigned span;
      if (high <= low) return low;
      span = longint'(high) - longint'(low) + 1;
      return int'(longint'(low) + longint'(next64() % span));
    endfunction

    // Uniform over low..high in steps of 1/1000000
    function real uniform(real low, real high);
      return low + (high - low) * range(0, 1_000_000) / 1_000_000.0;
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    function void permutation(ref int values[GROUPS]);
      for (int g = 0; g < GROUPS; g++) values[g] = g;
      for (int g = GROUPS - 1; g > 0; g--) begin
        int pick;
        int swap;
        pick         = range(0, g);
        swap         = values[g];
        values[g]    = values[pick];
        values[pick] = swap;
      end
    endfunction
  endclass

  // ==========================================================================
  // APB transfer
  // ==========================================================================
  class fr_cal_tb_apb_item;
    bit          write;
    addr_t       addr;
    data_t       wdata;
    strb_t       strb;
    logic  [2:0] prot;
    int          land_edge;
    data_t       rdata;
    bit          slverr;
    int          edge_landed;
    bit          done;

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

  `include "fr_cal_tb_env.svh"
  `include "fr_cal_tb_tests.svh"

endpackage
