// ============================================================================
// fr_cal_regs.sv
// Calibration engine APB4 register file and counters
// ============================================================================

module fr_cal_regs
  import fr_cal_pkg::*;
  import fr_cal_regs_pkg::*;
#(
    parameter type req_t = fr_pkg::fr_apb_req_t,
    parameter type rsp_t = fr_pkg::fr_apb_rsp_t
) (
    input  logic               clk,
    input  logic               rst_n,
    input  req_t               apb_req,
    output rsp_t               apb_rsp,
    output fr_cal_cfg_t        cfg,
    output logic               dp_reset,
    input  logic               dp_in_reset,
    output fr_cal_code_write_t code_write,
    input  code_set_t          skew_code,
    input  thresh_set_t        thresh,
    input  fr_cal_status_t     status,
    input  fr_cal_decide_t     decide
);

  // --------------------------------------------------------------------------
  // Transfer
  // --------------------------------------------------------------------------
  // The synchronized reset is the ready flag, so pready stays low through the
  // two synchronizer edges after rst_n rises.
  logic     ready;
  logic     access;
  logic     read_access;
  logic     write_access;
  address_t address;

  assign ready        = rst_n;
  assign access       = apb_req.psel & apb_req.penable & ready;
  assign read_access  = access & ~apb_req.pwrite;
  assign write_access = access & apb_req.pwrite;
  assign address      = {apb_req.paddr[APB_ADDR_W-1:2], 2'b00};

  logic unused_request_bits;
  assign unused_request_bits = ^{apb_req.paddr[1:0], apb_req.pprot};

  // --------------------------------------------------------------------------
  // Snapshot registers
  // --------------------------------------------------------------------------
  counter_set_t                counter_snap;
  count_set_t                  count_snap;
  diff_set_t                   diff_snap;

  // --------------------------------------------------------------------------
  // Read values
  // --------------------------------------------------------------------------
  word_t                       ctrl_value;
  word_t                       status_value;
  word_t                       order_value;
  word_t                       settle_value;
  word_t                       acq_value;
  word_t                       track_value;
  word_t                       deadband_value;
  word_t                       guard_value;
  word_t                       param_value;
  word_t        [  GROUPS-1:0] code_value;
  word_t        [  GROUPS-1:0] thresh_value;
  word_t        [  GROUPS-1:0] snap_c_value;
  word_t        [  GROUPS-1:0] snap_d_value;
  word_t        [COUNTERS-1:0] counter_value;

  always_comb begin
    ctrl_value                                     = '0;
    ctrl_value[CTRL_ENABLE_BIT]                    = cfg.enable;
    ctrl_value[CTRL_FREEZE_BIT]                    = cfg.freeze;
    ctrl_value[CTRL_DP_RESET_BIT]                  = dp_reset;

    status_value                                   = '0;
    status_value[STATUS_DP_IN_RESET_BIT]           = dp_in_reset;
    status_value[STATUS_PHASE_LSB+:$bits(phase_t)] = status.phase;
    status_value[STATUS_TRACKING_BIT]              = status.tracking;
    status_value[STATUS_RAIL_LSB+:GROUPS]          = status.rail;
    status_value[STATUS_UPDATES_LSB+:UPDATES_W]    = status.updates;

    order_value                                    = order_word(cfg.order);

    settle_value                                   = '0;
    settle_value[SETTLE_LSB+:SETTLE_W]             = cfg.settle;

    acq_value                                      = '0;
    acq_value[MODE_BLOCK_LOG2_LSB+:BLOCK_LOG2_W]   = cfg.acq.block_log2;
    acq_value[MODE_STEP_LSB+:STEP_W]               = cfg.acq.step;
    acq_value[ACQ_UPDATES_LSB+:UPDATES_W]          = cfg.acq_updates;

    track_value                                    = '0;
    track_value[MODE_BLOCK_LOG2_LSB+:BLOCK_LOG2_W] = cfg.track.block_log2;
    track_value[MODE_STEP_LSB+:STEP_W]             = cfg.track.step;

    deadband_value                                 = '0;
    deadband_value[DEADBAND_ACQ_LSB+:DEADBAND_W]   = cfg.acq.deadband;
    deadband_value[DEADBAND_TRACK_LSB+:DEADBAND_W] = cfg.track.deadband;

    guard_value                                    = '0;
    guard_value[GUARD_LOW_LSB+:GUARD_W]            = cfg.guard_low;
    guard_value[GUARD_HIGH_LSB+:GUARD_W]           = cfg.guard_high;

    param_value                                    = '0;
    param_value[PARAM_SYMBOLS_LSB+:PARAM_FIELD_W]  = PARAM_FIELD_W'(SYMBOLS);
    param_value[PARAM_GROUPS_LSB+:PARAM_FIELD_W]   = PARAM_FIELD_W'(GROUPS);
    param_value[PARAM_DECIDE_LSB+:PARAM_FIELD_W]   = PARAM_FIELD_W'(DECIDE_LATENCY);

    for (int g = 0; g < GROUPS; g++) begin
      code_value[g]   = APB_DATA_W'(unsigned'(skew_code[g]));
      thresh_value[g] = APB_DATA_W'(unsigned'(thresh[g]));
      snap_c_value[g] = APB_DATA_W'(count_snap[g]);
      snap_d_value[g] = APB_DATA_W'(unsigned'(diff_snap[g]));
    end

    for (int counter = 0; counter < COUNTERS; counter++) begin
      counter_value[counter] = APB_DATA_W'(counter_snap[counter]);
    end
  end

  // --------------------------------------------------------------------------
  // Address decode and read mux
  // --------------------------------------------------------------------------
  localparam int ARRAY_W = APB_ADDR_W - ARRAY_LSB;

  typedef logic [ARRAY_W-1:0] array_t;

  localparam array_t CODE_ARRAY = CODE_BASE[APB_ADDR_W-1:ARRAY_LSB];
  localparam array_t THRESH_ARRAY = THRESH_BASE[APB_ADDR_W-1:ARRAY_LSB];
  localparam array_t SNAP_C_ARRAY = SNAP_C_BASE[APB_ADDR_W-1:ARRAY_LSB];
  localparam array_t SNAP_D_ARRAY = SNAP_D_BASE[APB_ADDR_W-1:ARRAY_LSB];

  array_t               array;
  logic   [ENTRY_W-1:0] entry;
  logic                 entry_mapped;
  logic                 code_hit;
  logic                 mapped;
  logic                 read_only;
  word_t                read_value;

  assign array        = address[APB_ADDR_W-1:ARRAY_LSB];
  assign entry        = address[ENTRY_LSB+:ENTRY_W];
  assign entry_mapped = {1'b0, entry} < (ENTRY_W + 1)'(GROUPS);
  assign code_hit     = array == CODE_ARRAY && entry_mapped;

  always_comb begin
    mapped     = 1'b1;
    read_only  = 1'b1;
    read_value = '0;
    case (address)
      CTRL_OFFSET: begin
        read_only  = 1'b0;
        read_value = ctrl_value;
      end
      STATUS_OFFSET:            read_value = status_value;
      ORDER_OFFSET: begin
        read_only  = 1'b0;
        read_value = order_value;
      end
      SETTLE_OFFSET: begin
        read_only  = 1'b0;
        read_value = settle_value;
      end
      ACQ_OFFSET: begin
        read_only  = 1'b0;
        read_value = acq_value;
      end
      TRACK_OFFSET: begin
        read_only  = 1'b0;
        read_value = track_value;
      end
      DEADBAND_OFFSET: begin
        read_only  = 1'b0;
        read_value = deadband_value;
      end
      GUARD_OFFSET: begin
        read_only  = 1'b0;
        read_value = guard_value;
      end
      CNT_CTRL_OFFSET:          read_only = 1'b0;
      PARAM_OFFSET:             read_value = param_value;
      CNT_BLOCKS_OFFSET:        read_value = counter_value[COUNT_BLOCKS];
      CNT_SKIPPED_OFFSET:       read_value = counter_value[COUNT_SKIPPED];
      CNT_UPDATES_ACQ_OFFSET:   read_value = counter_value[COUNT_UPDATES_ACQ];
      CNT_UPDATES_TRACK_OFFSET: read_value = counter_value[COUNT_UPDATES_TRACK];
      CNT_SATURATIONS_OFFSET:   read_value = counter_value[COUNT_SATURATIONS];
      default: begin
        mapped = 1'b0;
        for (int g = 0; g < GROUPS; g++) begin
          if (entry == ENTRY_W'(g)) begin
            if (array == CODE_ARRAY) begin
              mapped     = 1'b1;
              read_only  = 1'b0;
              read_value = code_value[g];
            end
            if (array == THRESH_ARRAY) begin
              mapped     = 1'b1;
              read_value = thresh_value[g];
            end
            if (array == SNAP_C_ARRAY) begin
              mapped     = 1'b1;
              read_value = snap_c_value[g];
            end
            if (array == SNAP_D_ARRAY) begin
              mapped     = 1'b1;
              read_value = snap_d_value[g];
            end
          end
        end
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Write checks
  // --------------------------------------------------------------------------
  // ORDER and CODE are merged from their own values, which keeps the read
  // mux out of the permutation check and out of the code write.
  word_t order_merged;
  code_t code_current;
  code_t code_merged;
  word_t write_value;
  logic  order_invalid;
  logic  code_refused;
  logic  error;
  logic  write;

  assign order_merged = merge_bytes(order_value, apb_req.pwdata, apb_req.pstrb);

  assign code_current = skew_code[entry[GROUP_IDX_W-1:0]];

  always_comb begin
    for (int b = 0; b < CODE_W; b++) begin
      code_merged[b] = apb_req.pstrb[b/8] ? apb_req.pwdata[b] : code_current[b];
    end
  end

  assign write_value = merge_bytes(read_value, apb_req.pwdata, apb_req.pstrb);

  assign order_invalid = (address == ORDER_OFFSET) && !is_permutation(order_merged);
  assign code_refused = code_hit && cfg.enable;

  assign error = !mapped || (apb_req.pwrite && (read_only || order_invalid || code_refused));
  assign write = write_access && !error;

  // --------------------------------------------------------------------------
  // Code write
  // --------------------------------------------------------------------------
  // The code registers sit in the controller, which takes this write at the
  // edge that it lands.
  always_comb begin
    code_write       = '0;
    code_write.valid = write_access && code_hit && !cfg.enable;
    code_write.group = entry[GROUP_IDX_W-1:0];
    code_write.value = code_merged;
  end

  // --------------------------------------------------------------------------
  // Settings registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg      <= CFG_RESET;
      dp_reset <= 1'b0;
    end else if (write) begin
      case (address)
        CTRL_OFFSET: begin
          cfg.enable <= write_value[CTRL_ENABLE_BIT];
          cfg.freeze <= write_value[CTRL_FREEZE_BIT];
          dp_reset   <= write_value[CTRL_DP_RESET_BIT];
        end
        ORDER_OFFSET:  cfg.order <= order_of(order_merged);
        SETTLE_OFFSET: cfg.settle <= write_value[SETTLE_LSB+:SETTLE_W];
        ACQ_OFFSET: begin
          cfg.acq.block_log2 <= write_value[MODE_BLOCK_LOG2_LSB+:BLOCK_LOG2_W];
          cfg.acq.step       <= write_value[MODE_STEP_LSB+:STEP_W];
          cfg.acq_updates    <= write_value[ACQ_UPDATES_LSB+:UPDATES_W];
        end
        TRACK_OFFSET: begin
          cfg.track.block_log2 <= write_value[MODE_BLOCK_LOG2_LSB+:BLOCK_LOG2_W];
          cfg.track.step       <= write_value[MODE_STEP_LSB+:STEP_W];
        end
        DEADBAND_OFFSET: begin
          cfg.acq.deadband   <= write_value[DEADBAND_ACQ_LSB+:DEADBAND_W];
          cfg.track.deadband <= write_value[DEADBAND_TRACK_LSB+:DEADBAND_W];
        end
        GUARD_OFFSET: begin
          cfg.guard_low  <= write_value[GUARD_LOW_LSB+:GUARD_W];
          cfg.guard_high <= write_value[GUARD_HIGH_LSB+:GUARD_W];
        end
        default:       ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Counter commands
  // --------------------------------------------------------------------------
  // Command bits read 0, so only a written byte can carry them
  word_t command_bits;
  logic  write_cnt_ctrl;
  logic  snapshot;
  logic  clear;

  assign command_bits   = merge_bytes('0, apb_req.pwdata, apb_req.pstrb);
  assign write_cnt_ctrl = write && (address == CNT_CTRL_OFFSET);
  assign snapshot       = write_cnt_ctrl && command_bits[CNT_SNAPSHOT_BIT];
  assign clear          = write_cnt_ctrl && command_bits[CNT_CLEAR_BIT];

  // --------------------------------------------------------------------------
  // Saturating counters
  // --------------------------------------------------------------------------
  // Only the low bits take a real add. The upper bits step by its carry
  // through an AND prefix of the register alone, so the late decide outcome
  // passes a narrow add and a select on its way in.
  localparam int UPPER_W = COUNTER_W - SAT_COUNT_W;

  typedef logic [UPPER_W-1:0] upper_t;

  function automatic upper_t ones_prefix(input upper_t bits);
    upper_t prefix;
    upper_t next;
    prefix = bits;
    for (int distance = 1; distance < UPPER_W; distance *= 2) begin
      next = prefix;
      for (int bit_index = distance; bit_index < UPPER_W; bit_index++) begin
        next[bit_index] = prefix[bit_index] & prefix[bit_index-distance];
      end
      prefix = next;
    end
    return prefix;
  endfunction

  function automatic counter_t add_saturating(input counter_t value, input increment_t step);
    logic   [SAT_COUNT_W:0] low_sum;
    upper_t                 upper;
    upper_t                 ones_below;
    upper_t                 carry;
    low_sum    = {1'b0, value[SAT_COUNT_W-1:0]} + {1'b0, step};
    upper      = value[COUNTER_W-1:SAT_COUNT_W];
    ones_below = ones_prefix(upper);
    carry      = {ones_below[UPPER_W-2:0], 1'b1} & {UPPER_W{low_sum[SAT_COUNT_W]}};
    if (low_sum[SAT_COUNT_W] && ones_below[UPPER_W-1]) return '1;
    return {upper ^ carry, low_sum[SAT_COUNT_W-1:0]};
  endfunction

  increment_set_t increment;
  counter_set_t   counter_live;

  always_comb begin
    increment                      = '0;
    increment[COUNT_BLOCKS]        = increment_t'(decide.decided);
    increment[COUNT_SKIPPED]       = increment_t'(decide.skipped);
    increment[COUNT_UPDATES_ACQ]   = increment_t'(decide.applied_acq);
    increment[COUNT_UPDATES_TRACK] = increment_t'(decide.applied_track);
    increment[COUNT_SATURATIONS]   = decide.saturations;
  end

  // A clear restarts each counter from the count landing at its own edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_live <= '0;
    end else begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        counter_live[counter] <= clear ? COUNTER_W'(increment[counter]) :
            add_saturating(counter_live[counter], increment[counter]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Last block and snapshot
  // --------------------------------------------------------------------------
  // These sit on the system reset, so a datapath reset keeps them
  count_set_t count_last;
  diff_set_t  diff_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_last <= '0;
      diff_last  <= '0;
    end else if (decide.decided) begin
      count_last <= decide.count;
      diff_last  <= decide.diff;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_snap <= '0;
      count_snap   <= '0;
      diff_snap    <= '0;
    end else if (snapshot) begin
      counter_snap <= counter_live;
      count_snap   <= count_last;
      diff_snap    <= diff_last;
    end
  end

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
    assert (GROUPS <= (1 << ENTRY_W) && GROUP_IDX_W <= ORDER_FIELD_W)
    else $error("fr_cal_regs maps at most eight sub-ADCs");
    assert (SYMBOLS < (1 << PARAM_FIELD_W) && DIFF_W <= APB_DATA_W && UPPER_W >= 2)
    else $error("fr_cal_regs field widths do not fit this build");
  end

  fr_cal_cfg_t  past_cfg;
  logic         past_dp_reset;
  counter_set_t past_live;
  logic         past_clear;

  always_ff @(posedge clk) begin
    past_cfg      <= cfg;
    past_dp_reset <= dp_reset;
    past_live     <= counter_live;
    past_clear    <= clear;
  end

  // APB response
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_rsp.pready);

  a_error_in_access :
  assert property (@(posedge clk) apb_rsp.pslverr |-> access);

  a_rdata_idle :
  assert property (@(posedge clk) !read_access |-> apb_rsp.prdata == '0);

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {apb_rsp.pready, apb_rsp.pslverr, code_write.valid}
  ));

  // Reads and refused writes change no setting and give no command
  a_read_keeps_settings :
  assert property (@(posedge clk) disable iff (!rst_n) read_access || (access && error) |=>
      cfg == past_cfg && dp_reset == past_dp_reset);

  a_error_no_command :
  assert property (@(posedge clk) access && error |-> !snapshot && !clear && !code_write.valid);

  a_order_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) is_permutation(order_word(cfg.order)));

  // Code writes
  a_code_write_in_access :
  assert property (@(posedge clk) code_write.valid |-> write && code_hit);

  a_code_write_disabled :
  assert property (@(posedge clk) code_write.valid |-> !cfg.enable);

  a_code_write_no_decide :
  assert property (@(posedge clk) disable iff (!rst_n) code_write.valid |-> !decide.decided);

  // Decide outcome from the controller
  a_decide_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      (decide.skipped || decide.applied_acq || decide.applied_track) |-> decide.decided);

  a_decide_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {decide.skipped, decide.applied_acq, decide.applied_track}
  ));

  a_decide_saturations :
  assert property (@(posedge clk) disable iff (!rst_n) decide.saturations != '0 |->
      (decide.applied_acq || decide.applied_track) && decide.saturations <= SAT_COUNT_W'(GROUPS));

  // Counters never wrap, and only a clear lowers one
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    a_counter_never_wraps :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && !past_clear |-> counter_live[counter] >= past_live[counter]);
  end

  a_snapshot_copies :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot |=> counter_snap == past_live);

  a_last_copies :
  assert property (@(posedge clk) disable iff (!rst_n) decide.decided |=> count_last == $past(
      decide.count
  ) && diff_last == $past(
      decide.diff
  ));

  a_snapshot_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !snapshot |=> $stable(
      counter_snap
  ) && $stable(
      count_snap
  ) && $stable(
      diff_snap
  ));

  a_last_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !decide.decided |=> $stable(
      count_last
  ) && $stable(
      diff_last
  ));
`endif

endmodule
