// ============================================================================
// fr_fec_regs.sv
// FEC APB4 register slave, status and statistics
// ============================================================================

module fr_fec_regs
  import fr_fec_pkg::*;
  import fr_fec_regs_pkg::*;
#(
    parameter type req_t = fr_pkg::fr_apb_req_t,
    parameter type rsp_t = fr_pkg::fr_apb_rsp_t,
    parameter int COUNT_W = 32,
    parameter int BITS_COUNT_W = 48
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  req_t                                        apb_req,
    output rsp_t                                        apb_rsp,
    output fr_fec_cfg_t                                 cfg,
    output logic                                        dp_reset,
    output logic                                        restart,
    input  fr_fec_lock_status_t                         lock_status[LANES],
    input  logic                                        aligned,
    input  logic                [LANES-1:0][SKEW_W-1:0] skew,
    input  logic                                        align_loss,
    input  logic                                        skew_error,
    input  fr_fec_pair_event_t                          pair_event
);

  localparam int BIN_W = $clog2(HIST_BINS);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BITS_COUNT_W-1:0] bits_count_t;

  // --------------------------------------------------------------------------
  // Transfer
  // --------------------------------------------------------------------------
  // The synchronized reset is the ready flag, so pready stays low through the
  // two synchronizer edges after rst_n rises.
  logic     ready;
  logic     access;
  logic     read_access;
  address_t address;

  assign ready       = rst_n;
  assign access      = apb_req.psel & apb_req.penable & ready;
  assign read_access = access & ~apb_req.pwrite;
  assign address     = {apb_req.paddr[APB_ADDR_W-1:2], 2'b00};

  logic unused_request_bits;
  assign unused_request_bits = ^{apb_req.paddr[1:0], apb_req.pprot};

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  logic all_locked;
  logic lanes_distinct;
  logic map_ok;

  always_comb begin
    all_locked     = 1'b1;
    lanes_distinct = 1'b1;
    for (int p = 0; p < LANES; p++) begin
      if (lock_status[p].state != LOCK_LOCKED) all_locked = 1'b0;
      for (int q = p + 1; q < LANES; q++) begin
        if (lock_status[p].lane_number == lock_status[q].lane_number) lanes_distinct = 1'b0;
      end
    end
    map_ok = all_locked && lanes_distinct;
  end

  // --------------------------------------------------------------------------
  // Counter increments
  // --------------------------------------------------------------------------
  // Every increment passes one register, so a pair's counts land one edge
  // after its event and a lane event's count one edge after the event.
  logic [   COUNTERS-1:0][INCREMENT_W-1:0] increment_next;
  logic [   COUNTERS-1:0][INCREMENT_W-1:0] increment;
  logic [BITS_PAIR_W-1:0]                  bits_increment_next;
  logic [BITS_PAIR_W-1:0]                  bits_increment;
  logic [            1:0][      BIN_W-1:0] bin;

  always_comb begin
    increment_next      = '0;
    bits_increment_next = '0;

    for (int c = 0; c < 2; c++) begin
      bin[c] = pair_event.uncorrectable[c] ? BIN_W'(HIST_BINS - 1) : BIN_W'(pair_event.symbols[c]);
    end

    if (pair_event.valid) begin
      increment_next[SLOT_PAIRS] = INCREMENT_W'(1);
      increment_next[SLOT_CW_CORRECTED] =
          INCREMENT_W'(pair_event.corrected[0]) + INCREMENT_W'(pair_event.corrected[1]);
      increment_next[SLOT_CW_UNCORRECTABLE] =
          INCREMENT_W'(pair_event.uncorrectable[0]) + INCREMENT_W'(pair_event.uncorrectable[1]);
      increment_next[SLOT_SYMBOLS] =
          INCREMENT_W'(pair_event.symbols[0]) + INCREMENT_W'(pair_event.symbols[1]);
      for (int l = 0; l < LANES; l++) begin
        increment_next[SLOT_LANE_SYMBOLS+l] = INCREMENT_W'(pair_event.lane_symbols[l]);
      end
      for (int b = 0; b < HIST_BINS; b++) begin
        increment_next[SLOT_HIST+b] = INCREMENT_W'(bin[0] == BIN_W'(b))
                                    + INCREMENT_W'(bin[1] == BIN_W'(b));
      end
      bits_increment_next = pair_event.bits;
    end

    increment_next[SLOT_ALIGN_LOSS] = INCREMENT_W'(align_loss);
    increment_next[SLOT_SKEW_ERR]   = INCREMENT_W'(skew_error);
    for (int p = 0; p < LANES; p++) begin
      increment_next[SLOT_MISMATCH+p]  = INCREMENT_W'(lock_status[p].mismatch);
      increment_next[SLOT_LOCK_LOSS+p] = INCREMENT_W'(lock_status[p].lock_loss);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      increment      <= '0;
      bits_increment <= '0;
    end else begin
      increment      <= increment_next;
      bits_increment <= bits_increment_next;
    end
  end

  // --------------------------------------------------------------------------
  // Read values
  // --------------------------------------------------------------------------
  fr_fec_cfg_t                    settings;
  count_t      [    COUNTERS-1:0] count;
  bits_count_t                    bits_count;
  logic        [2*APB_DATA_W-1:0] bits_value;

  word_t                          ctrl_value;
  word_t                          am_period_value;
  word_t                          marker_value;
  word_t                          align_value;
  word_t                          status_value;
  word_t       [       LANES-1:0] lane_status_value;

  assign bits_value = (2 * APB_DATA_W)'(bits_count);

  always_comb begin
    ctrl_value                                      = '0;
    ctrl_value[CTRL_DP_RESET_BIT]                   = dp_reset;
    ctrl_value[CTRL_CORRECT_BIT]                    = settings.correct;
    ctrl_value[CTRL_INDICATE_BIT]                   = settings.indicate;

    am_period_value                                 = '0;
    am_period_value[AM_PERIOD_LSB+:AM_PERIOD_W]     = settings.am_period;

    marker_value                                    = '0;
    marker_value[MARKER_TOLERANCE_LSB+:TOLERANCE_W] = settings.tolerance;
    marker_value[MARKER_CONFIRM_LSB+:CONFIRM_W]     = settings.confirm;
    marker_value[MARKER_LOSS_LSB+:LOSS_W]           = settings.loss;

    align_value                                     = '0;
    align_value[ALIGN_RUN_LSB+:RUN_W]               = settings.uncorrectable_run;

    status_value                                    = '0;
    status_value[STATUS_ALIGNED_BIT]                = aligned;
    status_value[STATUS_ALL_LOCKED_BIT]             = all_locked;
    status_value[STATUS_MAP_OK_BIT]                 = map_ok;

    for (int p = 0; p < LANES; p++) begin
      lane_status_value[p] = '0;
      lane_status_value[p][LANE_STATE_LSB+:LANE_STATE_W] = lock_status[p].state;
      if (lock_status[p].state != LOCK_SEARCH) begin
        lane_status_value[p][LANE_NUMBER_LSB+:LANE_NUMBER_W] = lock_status[p].lane_number;
      end
      lane_status_value[p][LANE_SKEW_LSB+:SKEW_W] = skew[p];
    end
  end

  // --------------------------------------------------------------------------
  // Address decode and read mux
  // --------------------------------------------------------------------------
  localparam int LANE_GROUP_LSB = 2 + LANE_SLOTS_W;
  localparam int HIST_GROUP_LSB = 2 + HIST_SLOTS_W;

  logic  [LANE_SLOTS_W-1:0] lane_slot;
  logic  [HIST_SLOTS_W-1:0] hist_slot;
  logic                     mapped;
  logic                     read_only;
  word_t                    read_value;

  assign lane_slot = address[2+:LANE_SLOTS_W];
  assign hist_slot = address[2+:HIST_SLOTS_W];

  function automatic logic in_group(input address_t value, input address_t base,
                                    input int group_lsb);
    return (value >> group_lsb) == (base >> group_lsb);
  endfunction

  always_comb begin
    mapped     = 1'b1;
    read_only  = 1'b1;
    read_value = '0;
    case (address)
      CTRL_OFFSET: begin
        read_only  = 1'b0;
        read_value = ctrl_value;
      end
      AM_PERIOD_OFFSET: begin
        read_only  = 1'b0;
        read_value = am_period_value;
      end
      MARKER_OFFSET: begin
        read_only  = 1'b0;
        read_value = marker_value;
      end
      ALIGN_OFFSET: begin
        read_only  = 1'b0;
        read_value = align_value;
      end
      CNT_CTRL_OFFSET:             read_only = 1'b0;
      STATUS_OFFSET:               read_value = status_value;
      CNT_PAIRS_OFFSET:            read_value = APB_DATA_W'(count[SLOT_PAIRS]);
      CNT_CW_CORRECTED_OFFSET:     read_value = APB_DATA_W'(count[SLOT_CW_CORRECTED]);
      CNT_CW_UNCORRECTABLE_OFFSET: read_value = APB_DATA_W'(count[SLOT_CW_UNCORRECTABLE]);
      CNT_SYMBOLS_OFFSET:          read_value = APB_DATA_W'(count[SLOT_SYMBOLS]);
      CNT_BITS_LO_OFFSET:          read_value = bits_value[APB_DATA_W-1:0];
      CNT_BITS_HI_OFFSET:          read_value = bits_value[2*APB_DATA_W-1:APB_DATA_W];
      CNT_ALIGN_LOSS_OFFSET:       read_value = APB_DATA_W'(count[SLOT_ALIGN_LOSS]);
      CNT_SKEW_ERR_OFFSET:         read_value = APB_DATA_W'(count[SLOT_SKEW_ERR]);
      default: begin
        mapped = 1'b0;
        for (int p = 0; p < LANES; p++) begin
          if (lane_slot == LANE_SLOTS_W'(p)) begin
            if (in_group(address, LANE_STATUS_BASE, LANE_GROUP_LSB)) begin
              mapped     = 1'b1;
              read_value = lane_status_value[p];
            end
            if (in_group(address, CNT_LANE_SYMBOLS_BASE, LANE_GROUP_LSB)) begin
              mapped     = 1'b1;
              read_value = APB_DATA_W'(count[SLOT_LANE_SYMBOLS+p]);
            end
            if (in_group(address, CNT_MISMATCH_BASE, LANE_GROUP_LSB)) begin
              mapped     = 1'b1;
              read_value = APB_DATA_W'(count[SLOT_MISMATCH+p]);
            end
            if (in_group(address, CNT_LOCK_LOSS_BASE, LANE_GROUP_LSB)) begin
              mapped     = 1'b1;
              read_value = APB_DATA_W'(count[SLOT_LOCK_LOSS+p]);
            end
          end
        end
        for (int b = 0; b < HIST_BINS; b++) begin
          if (hist_slot == HIST_SLOTS_W'(b) && in_group(address, HIST_BASE, HIST_GROUP_LSB)) begin
            mapped     = 1'b1;
            read_value = APB_DATA_W'(count[SLOT_HIST+b]);
          end
        end
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Write checks
  // --------------------------------------------------------------------------
  // Writes merge with the value of the settings register addressed, and
  // AM_PERIOD and MARKER are checked on their own merged values, to keep the
  // read mux out of the write enables.
  word_t                   settings_value;
  word_t                   write_value;
  logic  [AM_PERIOD_W-1:0] am_period_merged;
  logic  [  CONFIRM_W-1:0] confirm_merged;
  logic  [     LOSS_W-1:0] loss_merged;
  logic                    am_period_invalid;
  logic                    marker_invalid;
  logic                    error;
  logic                    write;

  always_comb begin
    case (address)
      CTRL_OFFSET:      settings_value = ctrl_value;
      AM_PERIOD_OFFSET: settings_value = am_period_value;
      MARKER_OFFSET:    settings_value = marker_value;
      ALIGN_OFFSET:     settings_value = align_value;
      default:          settings_value = '0;
    endcase
  end

  assign write_value = merge_bytes(settings_value, apb_req.pwdata, apb_req.pstrb);

  assign am_period_merged = AM_PERIOD_W'(merge_bytes(
      am_period_value, apb_req.pwdata, apb_req.pstrb
  ) >> AM_PERIOD_LSB);
  assign confirm_merged = CONFIRM_W'(merge_bytes(
      marker_value, apb_req.pwdata, apb_req.pstrb
  ) >> MARKER_CONFIRM_LSB);
  assign loss_merged = LOSS_W'(merge_bytes(
      marker_value, apb_req.pwdata, apb_req.pstrb
  ) >> MARKER_LOSS_LSB);

  assign am_period_invalid = (address == AM_PERIOD_OFFSET)
      && (am_period_merged < AM_PERIOD_W'(AM_PERIOD_MIN));
  assign marker_invalid = (address == MARKER_OFFSET) && (confirm_merged == '0 || loss_merged == '0);

  assign error = !mapped || (apb_req.pwrite && (read_only || am_period_invalid || marker_invalid));
  assign write = access && apb_req.pwrite && !error;

  // --------------------------------------------------------------------------
  // Write enables and commands
  // --------------------------------------------------------------------------
  // CTRL and CNT_CTRL are always writable, so their enables skip the error
  // checks. That keeps the snapshot and clear short on their way to every
  // counter. Command bits read 0, so only a written byte holds them.
  word_t command_bits;
  logic  write_ctrl;
  logic  write_cnt_ctrl;
  logic  restart_request;
  logic  snapshot;
  logic  clear;

  assign command_bits    = merge_bytes('0, apb_req.pwdata, apb_req.pstrb);
  assign write_ctrl      = access && apb_req.pwrite && (address == CTRL_OFFSET);
  assign write_cnt_ctrl  = access && apb_req.pwrite && (address == CNT_CTRL_OFFSET);
  assign restart_request = write_ctrl && command_bits[CTRL_RESTART_BIT];
  assign snapshot        = write_cnt_ctrl && command_bits[CNT_SNAPSHOT_BIT];
  assign clear           = write_cnt_ctrl && command_bits[CNT_CLEAR_BIT];

  // --------------------------------------------------------------------------
  // Settings registers
  // --------------------------------------------------------------------------
  fr_fec_regs_file u_file (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_ctrl     (write_ctrl),
      .write_am_period(write && (address == AM_PERIOD_OFFSET)),
      .write_marker   (write && (address == MARKER_OFFSET)),
      .write_align    (write && (address == ALIGN_OFFSET)),
      .write_value    (write_value),
      .restart_request(restart_request),
      .settings       (settings),
      .cfg            (cfg),
      .dp_reset       (dp_reset),
      .restart        (restart)
  );

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  fr_fec_counters #(
      .COUNTERS   (COUNTERS),
      .WIDTH      (COUNT_W),
      .INCREMENT_W(INCREMENT_W)
  ) u_counters (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(increment),
      .snapshot (snapshot),
      .clear    (clear),
      .count    (count)
  );

  fr_fec_counters #(
      .COUNTERS   (1),
      .WIDTH      (BITS_COUNT_W),
      .INCREMENT_W(BITS_PAIR_W)
  ) u_bits_counter (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(bits_increment),
      .snapshot (snapshot),
      .clear    (clear),
      .count    (bits_count)
  );

  // --------------------------------------------------------------------------
  // Response
  // --------------------------------------------------------------------------
  always_comb begin
    apb_rsp = '0;
    if (read_access && mapped) begin
      apb_rsp.prdata = read_value;
    end
    apb_rsp.pready  = ready;
    apb_rsp.pslverr = access && error;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (LANES <= (1 << LANE_SLOTS_W) && HIST_BINS <= (1 << HIST_SLOTS_W))
    else $error("fr_fec_regs maps at most eight lanes and 32 histogram bins");
    assert (BITS_COUNT_W <= 2 * APB_DATA_W && COUNT_W <= APB_DATA_W)
    else $error("fr_fec_regs reads counters of at most 32 bits and CNT_BITS of at most 64");
  end

  fr_fec_cfg_t past_settings;
  logic        past_dp_reset;

  always_ff @(posedge clk) begin
    past_settings <= settings;
    past_dp_reset <= dp_reset;
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_rsp.pready);

  a_error_in_access :
  assert property (@(posedge clk) apb_rsp.pslverr |-> access);

  a_rdata_idle :
  assert property (@(posedge clk) !read_access |-> apb_rsp.prdata == '0);

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {apb_rsp.pready, apb_rsp.pslverr}
  ));

  // Reads and refused writes change no setting and give no command
  a_read_keeps_settings :
  assert property (@(posedge clk) disable iff (!rst_n) read_access || (access && error) |=>
      settings == past_settings && dp_reset == past_dp_reset && !restart);

  a_commands_never_refused :
  assert property (@(posedge clk) write_ctrl || write_cnt_ctrl |-> !error);

  a_error_no_command :
  assert property (@(posedge clk) access && error |-> !restart_request && !snapshot && !clear);
`endif

endmodule
