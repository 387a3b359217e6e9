// ============================================================================
// tb_cal_regs.sv
// Calibration register file against the register map
// ============================================================================

`timescale 1ns / 1ps

module tb_cal_regs;
  import fr_cal_pkg::*;

  typedef logic [31:0] word_t;
  typedef logic [12:0] address_t;
  typedef logic [3:0] strobe_t;
  typedef longint unsigned value_t;

  localparam int ADDRESSES = 2048;
  localparam int COUNTERS = 5;
  localparam value_t COUNTER_MAX = 64'h0000_0000_FFFF_FFFF;
  localparam int SPEC_COUNT_W = 16 + $clog2(SYMBOLS / GROUPS);
  localparam int MAPPED_REGISTERS = 15 + 4 * GROUPS;

  // --------------------------------------------------------------------------
  // Register map, as the specification gives it
  // --------------------------------------------------------------------------
  localparam address_t CTRL = 13'h000;
  localparam address_t STATUS = 13'h004;
  localparam address_t ORDER = 13'h008;
  localparam address_t SETTLE = 13'h00C;
  localparam address_t ACQ = 13'h010;
  localparam address_t TRACK = 13'h014;
  localparam address_t DEADBAND = 13'h018;
  localparam address_t GUARD = 13'h01C;
  localparam address_t CNT_CTRL = 13'h020;
  localparam address_t PARAM = 13'h024;
  localparam address_t CODE_BASE = 13'h040;
  localparam address_t THRESH_BASE = 13'h060;
  localparam address_t SNAP_C_BASE = 13'h080;
  localparam address_t SNAP_D_BASE = 13'h0A0;
  localparam address_t CNT_BASE = 13'h0C0;

  localparam word_t ENABLE = 32'h1;
  localparam word_t FREEZE = 32'h2;
  localparam word_t DP_RESET = 32'h4;
  localparam word_t SNAPSHOT = 32'h1;
  localparam word_t CLEAR = 32'h2;

  // Counters in the order of the map
  localparam int C_BLOCKS = 0;
  localparam int C_SKIPPED = 1;
  localparam int C_ACQ = 2;
  localparam int C_TRACK = 3;
  localparam int C_SATURATIONS = 4;

  function automatic address_t entry(address_t base, int index);
    return base + address_t'(4 * index);
  endfunction

  function automatic address_t counter_address(int counter);
    return entry(CNT_BASE, counter);
  endfunction

  // Writable registers other than CODE and CNT_CTRL
  localparam int RW_REGS = 7;
  localparam int R_CTRL = 0;
  localparam int R_ORDER = 1;

  function automatic address_t rw_address(int slot);
    case (slot)
      0:       return CTRL;
      1:       return ORDER;
      2:       return SETTLE;
      3:       return ACQ;
      4:       return TRACK;
      5:       return DEADBAND;
      default: return GUARD;
    endcase
  endfunction

  function automatic int rw_slot(address_t address);
    for (int slot = 0; slot < RW_REGS; slot++) begin
      if (rw_address(slot) == address) return slot;
    end
    return -1;
  endfunction

  function automatic word_t identity_word();
    word_t value = '0;
    for (int g = 0; g < GROUPS; g++) value[4*g+:4] = 4'(g);
    return value;
  endfunction

  function automatic word_t rw_mask(int slot);
    word_t mask = '0;
    case (slot)
      0: mask = 32'h0000_0007;
      1: for (int g = 0; g < GROUPS; g++) mask[4*g+:4] = 4'h7;
      2: mask = 32'h0000_00FF;
      3: mask = 32'h00FF_0F0F;
      4: mask = 32'h0000_0F0F;
      5: mask = 32'hFFFF_FFFF;
      default: mask = 32'h0000_FFFF;
    endcase
    return mask;
  endfunction

  function automatic word_t rw_reset(int slot);
    case (slot)
      0:       return 32'h0000_0000;
      1:       return identity_word();
      2:       return 32'h0000_0010;
      3:       return 32'h0040_040A;
      4:       return 32'h0000_010E;
      5:       return 32'h0000_0000;
      default: return 32'h0000_F090;
    endcase
  endfunction

  function automatic word_t merge(word_t current, word_t written, strobe_t strobe);
    word_t merged;
    for (int lane = 0; lane < 4; lane++)
    merged[8*lane+:8] = strobe[lane] ? written[8*lane+:8] : current[8*lane+:8];
    return merged;
  endfunction

  function automatic logic permutation(word_t value);
    logic [7:0] seen = '0;
    for (int g = 0; g < GROUPS; g++) begin
      int field = int'(value[4*g+:3]);
      if (field >= GROUPS || seen[field]) return 1'b0;
      seen[field] = 1'b1;
    end
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Register file
  // --------------------------------------------------------------------------
  logic                clk = 1'b0;
  // High until the first reset, which is then a falling edge
  logic                rst_n = 1'b1;
  logic                sys_rst_n;
  fr_pkg::fr_apb_req_t apb_req = '0;
  fr_pkg::fr_apb_rsp_t apb_rsp;
  fr_cal_cfg_t         cfg;
  logic                dp_reset;
  logic                dp_in_reset = 1'b0;
  fr_cal_code_write_t  code_write;
  code_set_t           skew_code;
  thresh_set_t         thresh = '0;
  fr_cal_status_t      status = '0;
  fr_cal_decide_t      decide = '0;
  code_set_t           decided_code = '0;

  always #5 clk = ~clk;

  fr_reset_sync #(
      .STAGES(2)
  ) u_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(sys_rst_n)
  );

  fr_cal_regs dut (
      .clk        (clk),
      .rst_n      (sys_rst_n),
      .apb_req    (apb_req),
      .apb_rsp    (apb_rsp),
      .cfg        (cfg),
      .dp_reset   (dp_reset),
      .dp_in_reset(dp_in_reset),
      .code_write (code_write),
      .skew_code  (skew_code),
      .thresh     (thresh),
      .status     (status),
      .decide     (decide)
  );

  // The code registers of the controller, which take a code write at its
  // edge and the codes of an update at its decide edge
  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      skew_code <= '0;
    end else if (code_write.valid) begin
      skew_code[code_write.group] <= code_write.value;
    end else if (decide.applied_acq || decide.applied_track) begin
      skew_code <= decided_code;
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;

  function automatic void check(logic condition, string what);
    checks++;
    if (condition !== 1'b1) begin
      errors++;
      if (errors <= 20) $display("tb_cal_regs: %0t: %s", $time, what);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  // The state after the last edge, stepped at every edge from the inputs that
  // the edge samples. The register file leaves reset two edges after rst_n
  // rises, and the third edge is the first at which anything lands.
  word_t                   rw_word            [ RW_REGS];
  logic       [CODE_W-1:0] ref_code           [  GROUPS];
  value_t                  live               [COUNTERS];
  value_t                  snap               [COUNTERS];
  count_set_t              last_count;
  diff_set_t               last_diff;
  count_set_t              snap_count;
  diff_set_t               snap_diff;
  int                      released_edges = 0;
  int                      edge_count = 0;

  function automatic logic ref_ready();
    return rst_n && released_edges >= 2;
  endfunction

  function automatic logic ref_enable();
    return rw_word[R_CTRL][0];
  endfunction

  function automatic void reference_reset();
    for (int slot = 0; slot < RW_REGS; slot++) rw_word[slot] = rw_reset(slot);
    for (int g = 0; g < GROUPS; g++) ref_code[g] = '0;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      live[counter] = 0;
      snap[counter] = 0;
    end
    last_count = '0;
    last_diff  = '0;
    snap_count = '0;
    snap_diff  = '0;
  endfunction

  function automatic word_t status_word();
    word_t value = '0;
    value[0]   = dp_in_reset;
    value[2:1] = status.phase;
    value[3]   = status.tracking;
    for (int g = 0; g < GROUPS; g++) value[8+g] = status.rail[g];
    value[23:16] = status.updates;
    return value;
  endfunction

  // Entry of a per-sub-ADC array, or -1
  function automatic int array_entry(address_t address, address_t base);
    if (address < base || address >= base + 13'h020) return -1;
    return (int'(address) - int'(base)) / 4;
  endfunction

  function automatic void lookup(input address_t address, output logic mapped,
                                 output logic writable, output word_t value);
    int slot;
    int index;
    mapped   = 1'b1;
    writable = 1'b0;
    value    = '0;
    slot     = rw_slot(address);
    if (slot >= 0) begin
      writable = 1'b1;
      value    = rw_word[slot];
    end else if (address == STATUS) begin
      value = status_word();
    end else if (address == CNT_CTRL) begin
      writable = 1'b1;
    end else if (address == PARAM) begin
      value = word_t'(SYMBOLS) | (word_t'(GROUPS) << 8) | (word_t'(8) << 16);
    end else if (array_entry(
            address, CNT_BASE
        ) >= 0 && array_entry(
            address, CNT_BASE
        ) < COUNTERS) begin
      value = word_t'(snap[array_entry(address, CNT_BASE)]);
    end else if (array_entry(address, CODE_BASE) >= 0) begin
      index    = array_entry(address, CODE_BASE);
      mapped   = index < GROUPS;
      writable = 1'b1;
      if (mapped) value = word_t'(ref_code[index]);
    end else if (array_entry(address, THRESH_BASE) >= 0) begin
      index  = array_entry(address, THRESH_BASE);
      mapped = index < GROUPS;
      if (mapped) value = word_t'(thresh[index]) & 32'h0000_0FFF;
    end else if (array_entry(address, SNAP_C_BASE) >= 0) begin
      index  = array_entry(address, SNAP_C_BASE);
      mapped = index < GROUPS;
      if (mapped) value = word_t'(snap_count[index]) & word_t'((64'd1 << SPEC_COUNT_W) - 1);
    end else if (array_entry(address, SNAP_D_BASE) >= 0) begin
      index  = array_entry(address, SNAP_D_BASE);
      mapped = index < GROUPS;
      if (mapped) value = word_t'(snap_diff[index]) & word_t'((64'd1 << (SPEC_COUNT_W + 1)) - 1);
    end else begin
      mapped = 1'b0;
    end
  endfunction

  function automatic logic refused(address_t address, logic write, word_t data, strobe_t strobe);
    logic  mapped;
    logic  writable;
    word_t value;
    lookup(address, mapped, writable, value);
    if (!mapped) return 1'b1;
    if (!write) return 1'b0;
    if (!writable) return 1'b1;
    if (address == ORDER && !permutation(merge(value, data, strobe))) return 1'b1;
    if (array_entry(address, CODE_BASE) >= 0 && ref_enable()) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [CODE_W-1:0] merged_code(int g, word_t data, strobe_t strobe);
    return CODE_W'(merge(word_t'(ref_code[g]), data, strobe));
  endfunction

  function automatic void reference_edge();
    address_t address;
    logic     landing;
    logic     land_snapshot;
    logic     land_clear;
    value_t   increment     [COUNTERS];
    int       slot;

    address       = {apb_req.paddr[12:2], 2'b00};
    landing       = apb_req.psel && apb_req.penable;
    land_snapshot = 1'b0;
    land_clear    = 1'b0;

    if (landing && apb_req.pwrite && !refused(address, 1'b1, apb_req.pwdata, apb_req.pstrb)) begin
      slot = rw_slot(address);
      if (slot >= 0) begin
        rw_word[slot] = merge(rw_word[slot], apb_req.pwdata, apb_req.pstrb) & rw_mask(slot);
      end else if (address == CNT_CTRL) begin
        land_snapshot = apb_req.pstrb[0] && apb_req.pwdata[0];
        land_clear    = apb_req.pstrb[0] && apb_req.pwdata[1];
      end else begin
        ref_code[array_entry(address, CODE_BASE)] =
            merged_code(array_entry(address, CODE_BASE), apb_req.pwdata, apb_req.pstrb);
      end
    end

    if (decide.applied_acq || decide.applied_track) begin
      for (int g = 0; g < GROUPS; g++) ref_code[g] = decided_code[g];
    end

    increment[C_BLOCKS]      = value_t'(decide.decided);
    increment[C_SKIPPED]     = value_t'(decide.skipped);
    increment[C_ACQ]         = value_t'(decide.applied_acq);
    increment[C_TRACK]       = value_t'(decide.applied_track);
    increment[C_SATURATIONS] = value_t'(decide.saturations);

    for (int counter = 0; counter < COUNTERS; counter++) begin
      value_t sum;
      if (land_snapshot) snap[counter] = live[counter];
      sum           = land_clear ? increment[counter] : live[counter] + increment[counter];
      live[counter] = sum > COUNTER_MAX ? COUNTER_MAX : sum;
    end
    if (land_snapshot) begin
      snap_count = last_count;
      snap_diff  = last_diff;
    end
    if (decide.decided) begin
      last_count = decide.count;
      last_diff  = decide.diff;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_reset();
      released_edges = 0;
    end else begin
      if (released_edges >= 2) reference_edge();
      if (released_edges < 2) released_edges++;
    end
  end

  always @(posedge clk) edge_count++;

  function automatic fr_cal_cfg_t expected_cfg();
    fr_cal_cfg_t value;
    value.enable = rw_word[0][0];
    value.freeze = rw_word[0][1];
    for (int g = 0; g < GROUPS; g++) value.order[g] = GROUP_IDX_W'(rw_word[1][4*g+:3]);
    value.settle           = rw_word[2][7:0];
    value.acq.block_log2   = rw_word[3][3:0];
    value.acq.step         = rw_word[3][11:8];
    value.acq_updates      = rw_word[3][23:16];
    value.track.block_log2 = rw_word[4][3:0];
    value.track.step       = rw_word[4][11:8];
    value.acq.deadband     = rw_word[5][15:0];
    value.track.deadband   = rw_word[5][31:16];
    value.guard_low        = rw_word[6][7:0];
    value.guard_high       = rw_word[6][15:8];
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  // Every clock, in its second half: the response to the bus as driven, the
  // code write and the settings
  int reads_checked = 0;
  int code_writes_seen = 0;

  always @(negedge clk) begin
    address_t address;
    logic     in_access;
    logic     mapped;
    logic     writable;
    word_t    value;
    logic     error_due;
    word_t    data_due;
    logic     code_due;
    #2;
    address   = {apb_req.paddr[12:2], 2'b00};
    in_access = ref_ready() && apb_req.psel && apb_req.penable;
    lookup(address, mapped, writable, value);
    error_due = in_access && refused(address, apb_req.pwrite, apb_req.pwdata, apb_req.pstrb);
    data_due = (in_access && !apb_req.pwrite && mapped) ? value : '0;
    code_due = in_access && apb_req.pwrite && array_entry(address, CODE_BASE) >= 0 &&
        array_entry(address, CODE_BASE) < GROUPS && !ref_enable();

    check(apb_rsp.pready === ref_ready(), $sformatf(
          "pready %b, expected %b", apb_rsp.pready, ref_ready()));
    check(apb_rsp.pslverr === error_due, $sformatf(
          "%s of 0x%03h data 0x%08h strobe %b: pslverr %b, expected %b",
          apb_req.pwrite ? "write" : "read",
          address,
          apb_req.pwdata,
          apb_req.pstrb,
          apb_rsp.pslverr,
          error_due
          ));
    check(apb_rsp.prdata === data_due, $sformatf(
          "read of 0x%03h: prdata 0x%08h, expected 0x%08h", address, apb_rsp.prdata, data_due));
    if (in_access && !apb_req.pwrite && mapped) reads_checked++;

    check(code_write.valid === code_due, $sformatf(
          "code_write.valid %b, expected %b at 0x%03h", code_write.valid, code_due, address));
    if (code_due) begin
      automatic int g = array_entry(address, CODE_BASE);
      code_writes_seen++;
      check(int'(code_write.group) == g && code_write.value === merged_code(
            g, apb_req.pwdata, apb_req.pstrb), $sformatf(
            "code write to %0d: group %0d value 0x%03h, expected 0x%03h",
            g,
            code_write.group,
            code_write.value,
            merged_code(
                g, apb_req.pwdata, apb_req.pstrb
            )
            ));
    end

    check(cfg === expected_cfg(), $sformatf("cfg 0x%h, expected 0x%h", cfg, expected_cfg()));
    check(dp_reset === rw_word[0][2], $sformatf("dp_reset %b, expected %b", dp_reset, rw_word[0][2]
          ));
  end

  // --------------------------------------------------------------------------
  // Controller stimulus
  // --------------------------------------------------------------------------
  // Driven just after each edge, as the controller's registers would be. A
  // block is decided only while ENABLE is set, as in the controller.
  int             status_rate = 0;
  int             decide_rate = 0;
  int             directed_edge = -1;
  fr_cal_decide_t directed_decide = '0;

  function automatic fr_cal_decide_t random_decide();
    fr_cal_decide_t value;
    value         = '0;
    value.decided = 1'b1;
    case ($urandom_range(
        0, 3
    ))
      0:       value.skipped = 1'b1;
      1:       value.applied_acq = 1'b1;
      2:       value.applied_track = 1'b1;
      default: ;
    endcase
    if ((value.applied_acq || value.applied_track) && $urandom_range(0, 2) == 0) begin
      value.saturations = SAT_COUNT_W'($urandom_range(1, GROUPS));
    end
    for (int k = 0; k < GROUPS; k++) begin
      value.count[k] = count_t'($urandom);
      value.diff[k]  = diff_t'($urandom);
    end
    return value;
  endfunction

  always @(posedge clk) begin
    #1;
    if (status_rate > 0 && $urandom_range(0, 99) < status_rate) begin
      dp_in_reset     = 1'($urandom);
      status.phase    = phase_t'($urandom_range(0, 3));
      status.tracking = 1'($urandom);
      status.updates  = UPDATES_W'($urandom);
      status.rail     = GROUPS'($urandom);
      for (int g = 0; g < GROUPS; g++) thresh[g] = thresh_t'($urandom);
    end
    decide = '0;
    if (edge_count + 1 == directed_edge) begin
      decide = directed_decide;
    end else if (decide_rate > 0 && ref_ready() && ref_enable() && $urandom_range(
            0, 99
        ) < decide_rate) begin
      decide = random_decide();
    end
    for (int g = 0; g < GROUPS; g++) decided_code[g] = code_t'($urandom);
  end

  // --------------------------------------------------------------------------
  // APB transfers
  // --------------------------------------------------------------------------
  // Setup and access phase start at falling edges, and the transfer lands at
  // the rising edge that ends the access phase, two edges after the edge
  // before its setup.
  word_t read_data;
  logic  slave_error;

  task automatic transfer(input logic write, input address_t address, input word_t data,
                          input strobe_t strobe);
    @(negedge clk);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = address | address_t'($urandom_range(0, 3));
    apb_req.pwdata  = write ? data : word_t'($urandom);
    apb_req.pstrb   = write ? strobe : 4'b0000;
    apb_req.pprot   = 3'($urandom);
    @(negedge clk);
    apb_req.penable = 1'b1;
    #3;
    read_data   = apb_rsp.prdata;
    slave_error = apb_rsp.pslverr;
    @(posedge clk);
    #1;
    apb_req = '0;
  endtask

  task automatic write_register(input address_t address, input word_t data,
                                input strobe_t strobe = 4'hF, input logic refused_due = 1'b0);
    transfer(1'b1, address, data, strobe);
    check(slave_error == refused_due, $sformatf(
          "write 0x%08h to 0x%03h strobe %b: pslverr %b, expected %b",
          data,
          address,
          strobe,
          slave_error,
          refused_due
          ));
  endtask

  task automatic read_register(input address_t address, input word_t expected,
                               input logic refused_due = 1'b0);
    transfer(1'b0, address, '0, 4'h0);
    check(slave_error == refused_due && read_data == expected, $sformatf(
          "read of 0x%03h: 0x%08h pslverr %b, expected 0x%08h pslverr %b",
          address,
          read_data,
          slave_error,
          expected,
          refused_due
          ));
  endtask

  // A read whose value the monitor checks against the reference
  task automatic read_any(input address_t address);
    transfer(1'b0, address, '0, 4'h0);
  endtask

  task automatic idle(input int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // pready is counted low at the edges after rst_n rises, with a write held in
  // its access phase throughout. It must land at the third edge.
  task automatic reset_and_release();
    int low_edges;
    #3 rst_n = 1'b0;
    status_rate = 0;
    decide_rate = 0;
    dp_in_reset = 1'b0;
    status      = '0;
    thresh      = '0;
    idle(2);
    apb_req.psel   = 1'b1;
    apb_req.pwrite = 1'b1;
    apb_req.paddr  = SETTLE;
    apb_req.pwdata = 32'h0000_00A5;
    apb_req.pstrb  = 4'hF;
    @(negedge clk);
    apb_req.penable = 1'b1;
    rst_n           = 1'b1;
    low_edges       = 0;
    forever begin
      #3;
      if (apb_rsp.pready) break;
      check(!apb_rsp.pslverr && apb_rsp.prdata == '0 && !code_write.valid,
            "response while pready is low");
      @(posedge clk);
      low_edges++;
      #1;
      check(cfg.settle == 8'h10, "write landed while pready was low");
      @(negedge clk);
    end
    check(low_edges == 2, $sformatf("pready low for %0d edges after release", low_edges));
    @(posedge clk);
    #1;
    apb_req = '0;
    check(cfg.settle == 8'hA5, "write held over release did not land at the third edge");
    write_register(SETTLE, 32'h0000_0010);
  endtask

  task automatic check_reset_values();
    word_t param_due;
    param_due = word_t'(SYMBOLS) | (word_t'(GROUPS) << 8) | (word_t'(8) << 16);
    read_register(CTRL, 32'h0000_0000);
    read_register(STATUS, 32'h0000_0000);
    read_register(ORDER, GROUPS == 8 ? 32'h7654_3210 : 32'h0000_3210);
    read_register(SETTLE, 32'h0000_0010);
    read_register(ACQ, 32'h0040_040A);
    read_register(TRACK, 32'h0000_010E);
    read_register(DEADBAND, 32'h0000_0000);
    read_register(GUARD, 32'h0000_F090);
    read_register(CNT_CTRL, 32'h0000_0000);
    read_register(PARAM, param_due);
    for (int g = 0; g < GROUPS; g++) begin
      read_register(entry(CODE_BASE, g), '0);
      read_register(entry(THRESH_BASE, g), '0);
      read_register(entry(SNAP_C_BASE, g), '0);
      read_register(entry(SNAP_D_BASE, g), '0);
    end
    for (int counter = 0; counter < COUNTERS; counter++)
      read_register(counter_address(counter), '0);
    check(
        cfg.order == identity_order() && cfg.settle == 8'd16 && cfg.acq.block_log2 == 4'd10
          && cfg.acq.step == 4'd4 && cfg.acq_updates == 8'd64 && cfg.track.block_log2 == 4'd14
          && cfg.track.step == 4'd1 && cfg.guard_low == 8'd144 && cfg.guard_high == 8'd240
          && !cfg.enable && !cfg.freeze && !dp_reset,
        "settings out of reset");
  endtask

  // --------------------------------------------------------------------------
  // Address sweep
  // --------------------------------------------------------------------------
  // Every word address is read, and every address that holds no writable
  // register is written with random data, which must be refused and change
  // nothing. The monitor checks each response.
  task automatic sweep();
    int mapped_seen;
    mapped_seen = 0;
    for (int word = 0; word < ADDRESSES; word++) begin
      address_t address = address_t'(4 * word);
      read_any(address);
      if (!slave_error) mapped_seen++;
    end
    check(mapped_seen == MAPPED_REGISTERS, $sformatf(
          "%0d addresses answered a read, expected %0d", mapped_seen, MAPPED_REGISTERS));
    for (int word = 0; word < ADDRESSES; word++) begin
      address_t address = address_t'(4 * word);
      logic     mapped;
      logic     writable;
      word_t    value;
      lookup(address, mapped, writable, value);
      if (!writable || !mapped) begin
        write_register(address, word_t'($urandom), 4'($urandom), 1'b1);
      end
    end
    for (int word = 0; word < ADDRESSES; word++) read_any(address_t'(4 * word));
  endtask

  // --------------------------------------------------------------------------
  // Refused writes
  // --------------------------------------------------------------------------
  function automatic word_t order_value(int rotate);
    word_t value = '0;
    for (int g = 0; g < GROUPS; g++) value[4*g+:4] = 4'((g + rotate) % GROUPS);
    return value;
  endfunction

  task automatic refused_writes();
    word_t start_order;
    word_t duplicate;

    // Unmapped addresses, also inside the arrays above the last sub-ADC
    write_register(13'h028, 32'hFFFF_FFFF, 4'hF, 1'b1);
    write_register(13'h03C, 32'hFFFF_FFFF, 4'hF, 1'b1);
    write_register(13'h0D4, 32'hFFFF_FFFF, 4'hF, 1'b1);
    write_register(13'h1FFC, 32'hFFFF_FFFF, 4'hF, 1'b1);
    read_register(13'h0FC, '0, 1'b1);
    if (GROUPS < 8) begin
      write_register(entry(CODE_BASE, GROUPS), 32'h0000_0055, 4'hF, 1'b1);
      read_register(entry(CODE_BASE, GROUPS), '0, 1'b1);
      read_register(entry(THRESH_BASE, GROUPS), '0, 1'b1);
      read_register(entry(SNAP_C_BASE, 7), '0, 1'b1);
      read_register(entry(SNAP_D_BASE, GROUPS), '0, 1'b1);
    end

    // Read-only registers
    write_register(STATUS, 32'hFFFF_FFFF, 4'hF, 1'b1);
    write_register(PARAM, 32'hFFFF_FFFF, 4'hF, 1'b1);
    write_register(entry(THRESH_BASE, 0), 32'hFFFF_FFFF, 4'hF, 1'b1);
    write_register(entry(SNAP_C_BASE, GROUPS - 1), 32'hFFFF_FFFF, 4'hF, 1'b1);
    write_register(entry(SNAP_D_BASE, 0), 32'hFFFF_FFFF, 4'hF, 1'b1);
    for (int counter = 0; counter < COUNTERS; counter++) begin
      write_register(counter_address(counter), 32'hFFFF_FFFF, 4'h0, 1'b1);
    end

    // ORDER whose merged value is no permutation
    write_register(ORDER, order_value(1));
    read_register(ORDER, order_value(1));
    duplicate = order_value(1);
    duplicate[3:0] = duplicate[7:4];
    write_register(ORDER, duplicate, 4'hF, 1'b1);
    read_register(ORDER, order_value(1));
    if (GROUPS < 8) begin
      write_register(ORDER, order_value(1) | 32'h0000_4000, 4'hF, 1'b1);
    end

    // Only the merged value counts: a permutation written under one strobe
    // can merge into duplicates, and a byte that would duplicate a field is
    // left out by its clear strobe
    start_order = order_value(1);
    write_register(ORDER, order_value(2), 4'b0001, 1'b1);
    write_register(ORDER, {start_order[31:8], 8'h00}, 4'b1110);
    read_register(ORDER, start_order);
    write_register(ORDER, order_value(2) | 32'h8888_8888, 4'hF);
    read_register(ORDER, order_value(2));
    write_register(ORDER, 32'hFFFF_FFFF, 4'h0);
    read_register(ORDER, order_value(2));
    write_register(ORDER, identity_word());

    // CODE while ENABLE is set
    write_register(entry(CODE_BASE, 0), 32'h0000_0123);
    read_register(entry(CODE_BASE, 0), 32'h0000_0123);
    write_register(CTRL, ENABLE);
    for (int g = 0; g < GROUPS; g++) begin
      write_register(entry(CODE_BASE, g), 32'h0000_0077, 4'hF, 1'b1);
      write_register(entry(CODE_BASE, g), 32'h0000_0077, 4'h0, 1'b1);
    end
    read_register(entry(CODE_BASE, 0), 32'h0000_0123);
    write_register(CTRL, FREEZE | ENABLE);
    write_register(entry(CODE_BASE, GROUPS - 1), 32'h0000_0077, 4'hF, 1'b1);
    write_register(CTRL, 32'h0000_0000);
    write_register(entry(CODE_BASE, GROUPS - 1), 32'h0000_01FF);
    read_register(entry(CODE_BASE, GROUPS - 1), 32'h0000_01FF);
    write_register(entry(CODE_BASE, GROUPS - 1), 32'hFFFF_FE00, 4'b0001);
    read_register(entry(CODE_BASE, GROUPS - 1), 32'h0000_0100);
    write_register(entry(CODE_BASE, GROUPS - 1), 32'hFFFF_FE55, 4'b1110);
    read_register(entry(CODE_BASE, GROUPS - 1), 32'h0000_0000);
    write_register(entry(CODE_BASE, 0), 32'h0000_0000);
  endtask

  // --------------------------------------------------------------------------
  // Read-back with random strobes
  // --------------------------------------------------------------------------
  int order_taken = 0;
  int order_refused = 0;

  function automatic word_t random_order();
    int    position[8];
    word_t value;
    for (int g = 0; g < GROUPS; g++) position[g] = g;
    for (int g = GROUPS - 1; g > 0; g--) begin
      int other = $urandom_range(0, g);
      int swap = position[g];
      position[g] = position[other];
      position[other] = swap;
    end
    value = word_t'($urandom) & 32'h8888_8888;
    for (int g = 0; g < GROUPS; g++) value[4*g+:3] = 3'(position[g]);
    return value;
  endfunction

  task automatic random_access();
    int       choice;
    address_t address;
    word_t    data;
    strobe_t  strobe;
    choice = $urandom_range(0, 11);
    strobe = 4'($urandom);
    data   = word_t'($urandom);
    if (choice < 7) begin
      address = rw_address(choice);
      // ENABLE is kept mostly clear so that code writes are taken, and
      // DP_RESET is left to the directed cases
      if (choice == R_CTRL)
        data = data & ($urandom_range(0, 3) == 0 ? 32'hFFFF_FFFB : 32'hFFFF_FFFA);
      if (choice == R_ORDER && $urandom_range(0, 3) != 0) data = random_order();
    end else if (choice < 9) begin
      address = entry(CODE_BASE, $urandom_range(0, GROUPS - 1));
    end else begin
      address = address_t'(4 * $urandom_range(0, 63));
    end
    if ($urandom_range(0, 1) == 0) begin
      if (address == ORDER) begin
        if (refused(address, 1'b1, data, strobe)) order_refused++;
        else if (strobe != 4'hF && strobe != 4'h0) order_taken++;
      end
      transfer(1'b1, address, data, strobe);
    end
    read_any(address);
  endtask

  // --------------------------------------------------------------------------
  // Status, thresholds and codes
  // --------------------------------------------------------------------------
  task automatic status_fields();
    word_t rail_due;
    status_rate = 0;
    @(posedge clk);
    #2;
    dp_in_reset           = 1'b1;
    status.phase          = PHASE_DECIDE;
    status.tracking       = 1'b1;
    status.updates        = 8'hA5;
    status.rail           = '0;
    status.rail[0]        = 1'b1;
    status.rail[GROUPS-1] = 1'b1;
    thresh[0]             = -12'sd1;
    thresh[GROUPS-1]      = -12'sd2048;
    rail_due              = (32'h1 | (32'h1 << (GROUPS - 1))) << 8;
    read_register(STATUS, 32'h00A5_000F | rail_due);
    read_register(entry(THRESH_BASE, 0), 32'h0000_0FFF);
    read_register(entry(THRESH_BASE, GROUPS - 1), 32'h0000_0800);
    dp_in_reset     = 1'b0;
    status.phase    = PHASE_GATHER;
    status.tracking = 1'b0;
    status.updates  = 8'hFF;
    status.rail     = '1;
    read_register(STATUS, 32'h00FF_0004 | (((32'h1 << GROUPS) - 1) << 8));
    status.phase = PHASE_SETTLE;
    status.rail  = '0;
    read_register(STATUS, 32'h00FF_0002);

    // Random values changing at most once a clock
    status_rate = 50;
    repeat (200) begin
      read_any(STATUS);
      read_any(entry(THRESH_BASE, $urandom_range(0, GROUPS - 1)));
    end
    status_rate = 0;
  endtask

  // --------------------------------------------------------------------------
  // Snapshot and clear around a decide edge
  // --------------------------------------------------------------------------
  function automatic fr_cal_decide_t block(int seed_value, logic skipped, logic applied,
                                           int saturations);
    fr_cal_decide_t value;
    value             = '0;
    value.decided     = 1'b1;
    value.skipped     = skipped;
    value.applied_acq = applied;
    value.saturations = SAT_COUNT_W'(saturations);
    for (int k = 0; k < GROUPS; k++) begin
      value.count[k] = count_t'(seed_value * 1000 + 37 * k);
      value.diff[k]  = diff_t'(-(seed_value * 100 + k));
    end
    return value;
  endfunction

  // A decide edge at landing + offset and a CNT_CTRL write of command at
  // landing
  task automatic command_beside_decide(input word_t command, input int offset,
                                       input fr_cal_decide_t outcome);
    int landing;
    @(negedge clk);
    landing         = edge_count + 3;
    directed_decide = outcome;
    directed_edge   = landing + offset;
    transfer(1'b1, CNT_CTRL, command, 4'h1);
    check(!slave_error, "CNT_CTRL refused");
    idle(offset > 0 ? offset + 3 : 3);
    directed_edge = -1;
  endtask

  task automatic read_counters(input int blocks, input int skipped, input int acq, input int track,
                               input int saturations, string when);
    int errors_before = errors;
    read_register(counter_address(C_BLOCKS), word_t'(blocks));
    read_register(counter_address(C_SKIPPED), word_t'(skipped));
    read_register(counter_address(C_ACQ), word_t'(acq));
    read_register(counter_address(C_TRACK), word_t'(track));
    read_register(counter_address(C_SATURATIONS), word_t'(saturations));
    if (errors != errors_before) $display("tb_cal_regs: counters wrong after %s", when);
  endtask

  task automatic read_last(input fr_cal_decide_t outcome);
    for (int k = 0; k < GROUPS; k++) begin
      read_register(entry(SNAP_C_BASE, k), word_t'(outcome.count[k]));
      read_register(entry(SNAP_D_BASE, k),
                    word_t'(outcome.diff[k]) & word_t'((64'd1 << (SPEC_COUNT_W + 1)) - 1));
    end
  endtask

  task automatic snapshot_timing();
    fr_cal_decide_t first_block;
    fr_cal_decide_t second_block;
    first_block  = block(1, 1'b0, 1'b1, 2);
    second_block = block(2, 1'b1, 1'b0, 0);
    decide_rate  = 0;
    write_register(CTRL, ENABLE);

    for (int offset = -1; offset <= 1; offset++) begin
      for (int variant = 0; variant < 3; variant++) begin
        word_t command;
        logic  counted;
        command = variant == 0 ? SNAPSHOT : variant == 1 ? CLEAR : SNAPSHOT | CLEAR;
        counted = offset < 0;

        // Known start: one updating block counted, and a snapshot of it
        write_register(CNT_CTRL, CLEAR);
        command_beside_decide(32'h0, 5, first_block);
        write_register(CNT_CTRL, SNAPSHOT);
        read_counters(1, 0, 1, 0, 2, "the first block");
        read_last(first_block);

        command_beside_decide(command, offset, second_block);

        // The snapshot taken with the command
        if (variant != 1) begin
          read_counters(counted ? 2 : 1, counted ? 1 : 0, 1, 0, 2, $sformatf(
                        "a snapshot, decide at offset %0d", offset));
          read_last(counted ? second_block : first_block);
        end

        // The counters after the command
        write_register(CNT_CTRL, SNAPSHOT);
        if (variant == 0) begin
          read_counters(2, 1, 1, 0, 2, "a snapshot");
        end else if (offset < 0) begin
          read_counters(0, 0, 0, 0, 0, $sformatf("a clear, decide at offset %0d", offset));
        end else begin
          read_counters(1, 1, 0, 0, 0, $sformatf("a clear, decide at offset %0d", offset));
        end
        read_last(second_block);
      end
    end

    // A clear without its byte strobe does nothing
    write_register(CNT_CTRL, CLEAR, 4'b1110);
    write_register(CNT_CTRL, SNAPSHOT | CLEAR, 4'b0000);
    write_register(CNT_CTRL, SNAPSHOT);
    read_counters(1, 1, 0, 0, 0, "a clear without strobe");
    read_register(CNT_CTRL, '0);
    write_register(CTRL, '0);
  endtask

  // --------------------------------------------------------------------------
  // Saturation
  // --------------------------------------------------------------------------
  // The live counters are preloaded by a force from the testbench alone, as
  // 2^32 decide edges are out of reach. The reference takes the same values.
  // Each preload follows a clear at the edge before, which is the one place
  // where the counters' own assertions let a count fall.
  int                        saturated_reads = 0;
  logic [COUNTERS-1:0][31:0] preset;

  task automatic preload(input value_t value[COUNTERS]);
    write_register(CNT_CTRL, CLEAR);
    @(negedge clk);
    for (int counter = 0; counter < COUNTERS; counter++) begin
      preset[counter] = 32'(value[counter]);
      live[counter]   = value[counter];
    end
    force dut.counter_live = preset;
    #1;
    release dut.counter_live;
  endtask

  task automatic saturation();
    value_t value[COUNTERS];
    write_register(CTRL, ENABLE);

    // Carries far up the counter without reaching the top, some of them
    // stopped by a clear bit below a long run of ones
    decide_rate = 100;
    repeat (16) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        int run = $urandom_range(8, 31);
        value[counter] = (value_t'(1) << run) - value_t'($urandom_range(1, 3));
        if ($urandom_range(0, 1) == 0) begin
          value[counter] = value[counter] & ~(value_t'(1) << $urandom_range(4, run - 1));
        end
      end
      preload(value);
      repeat (3) begin
        write_register(CNT_CTRL, SNAPSHOT);
        for (int counter = 0; counter < COUNTERS; counter++) read_any(counter_address(counter));
      end
    end

    // Up to the top and held there
    for (int counter = 0; counter < COUNTERS; counter++) begin
      value[counter] = COUNTER_MAX - value_t'($urandom_range(0, 6));
    end
    preload(value);
    idle(200);
    write_register(CNT_CTRL, SNAPSHOT);
    for (int counter = 0; counter < COUNTERS; counter++) begin
      read_register(counter_address(counter), 32'hFFFF_FFFF);
      if (read_data == 32'hFFFF_FFFF) saturated_reads++;
    end
    idle(50);
    write_register(CNT_CTRL, SNAPSHOT);
    for (int counter = 0; counter < COUNTERS; counter++) begin
      read_register(counter_address(counter), 32'hFFFF_FFFF);
    end

    // A clear restarts from the top
    write_register(CNT_CTRL, CLEAR);
    decide_rate = 0;
    write_register(CNT_CTRL, SNAPSHOT);
    for (int counter = 0; counter < COUNTERS; counter++) read_any(counter_address(counter));
    write_register(CTRL, '0);
  endtask

  // --------------------------------------------------------------------------
  // Random traffic
  // --------------------------------------------------------------------------
  task automatic random_traffic(input int transfers);
    status_rate = 20;
    decide_rate = 30;
    for (int t = 0; t < transfers; t++) begin
      if ($urandom_range(0, 15) == 0) begin
        write_register(CNT_CTRL, word_t'($urandom_range(0, 3)), 4'($urandom));
      end
      random_access();
      if ($urandom_range(0, 7) == 0) begin
        for (int counter = 0; counter < COUNTERS; counter++) read_any(counter_address(counter));
        read_any(entry(SNAP_C_BASE, $urandom_range(0, GROUPS - 1)));
        read_any(entry(SNAP_D_BASE, $urandom_range(0, GROUPS - 1)));
      end
    end
    status_rate = 0;
    decide_rate = 0;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reference_reset();

    check(COUNT_W == SPEC_COUNT_W, "COUNT_W differs from the specification");

    reset_and_release();
    check_reset_values();
    sweep();
    refused_writes();
    repeat (400) random_access();
    status_fields();
    snapshot_timing();
    saturation();
    random_traffic(1500);

    // DP_RESET reads back and leaves everything else alone
    write_register(CTRL, DP_RESET | ENABLE);
    read_register(CTRL, DP_RESET | ENABLE);
    write_register(CTRL, DP_RESET);
    write_register(entry(CODE_BASE, 0), 32'h0000_0042);
    read_register(entry(CODE_BASE, 0), 32'h0000_0042);
    write_register(CTRL, '0);

    // Reset in mid-run, away from an edge
    random_traffic(100);
    reset_and_release();
    check_reset_values();
    random_traffic(300);

    check(order_taken > 0 && order_refused > 0, $sformatf(
          "ORDER writes: %0d merged from partial strobes, %0d refused", order_taken, order_refused
          ));
    check(code_writes_seen > 20, $sformatf("%0d code writes seen", code_writes_seen));
    check(saturated_reads == COUNTERS, "not every counter read saturated");

    if (errors == 0) begin
      $display("PASS tb_cal_regs seed %0d, %0d checks, %0d reads, %0d code writes", seed, checks,
               reads_checked, code_writes_seen);
    end else begin
      $display("FAIL tb_cal_regs seed %0d: %0d of %0d checks failed", seed, errors, checks);
    end
    $finish;
  end

endmodule
