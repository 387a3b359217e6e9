// ============================================================================
// fr_regs.sv
// APB4 register slave, decode and read mux
// ============================================================================

module fr_regs
  import fr_pkg::*;
  import fr_regs_pkg::*;
#(
    parameter type req_t       = fr_pkg::fr_apb_req_t,
    parameter type rsp_t       = fr_pkg::fr_apb_rsp_t,
    parameter type hist_read_t = fr_pkg::fr_hist_read_t,
    parameter type hist_data_t = fr_pkg::fr_hist_data_t
) (
    input  logic          clk,
    input  logic          rst_n,
    input  req_t          apb_req,
    output rsp_t          apb_rsp,
    output fr_cfg_t       cfg,
    output logic          dp_reset,
    output logic          dp_reset_landing,
    output fr_cmd_t       cmd,
    input  fr_status_t    status,
    input  fr_count_inc_t count_inc,
    input  logic          adapt_update,
    input  fr_adapt_en_t  adapt_mask,
    input  fr_adapt_set_t adapt_value,
    output hist_read_t    hist_read,
    input  hist_data_t    hist_data
);

  // --------------------------------------------------------------------------
  // Transfer
  // --------------------------------------------------------------------------
  logic     ready;
  logic     access;
  logic     read_access;
  address_t address;

  // The synchronized reset is the ready flag itself, so the first transfer
  // can land at the edge after release.
  assign ready       = rst_n;
  assign access      = apb_req.psel & apb_req.penable & ready;
  assign read_access = access & ~apb_req.pwrite;
  assign address     = {apb_req.paddr[APB_ADDR_W-1:2], 2'b00};

  logic unused_request_bits;
  assign unused_request_bits = ^{apb_req.paddr[1:0], apb_req.pprot};

  // --------------------------------------------------------------------------
  // Shadow and counter snapshots
  // --------------------------------------------------------------------------
  fr_dp_cfg_t                    shadow;
  level_set_t                    shadow_level;

  logic       [     COUNT_W-1:0] snap_words;
  logic       [     COUNT_W-1:0] snap_ffe_sat;
  logic       [     COUNT_W-1:0] snap_prbs_err;
  logic       [BITS_COUNT_W-1:0] snap_prbs_bits;
  logic       [     COUNT_W-1:0] snap_prbs_reseed;
  logic       [     COUNT_W-1:0] snap_slip_forward;
  logic       [     COUNT_W-1:0] snap_slip_backward;
  logic       [     COUNT_W-1:0] snap_dropped;

  // --------------------------------------------------------------------------
  // Read values
  // --------------------------------------------------------------------------
  word_t                         param_value;
  word_t                         ctrl_value;
  word_t                         status_value;
  word_t                         mode_value;
  word_t                         align_value;
  word_t                         order_value;
  word_t                         agc_value;
  word_t      [      GROUPS-1:0] trim_value;
  word_t                         ffe_tap_lo_value;
  word_t                         ffe_tap_hi_value;
  word_t                         ffe_ctrl_value;
  word_t                         dfe_value;
  word_t                         thresh_value;
  word_t                         mlse_value;
  word_t                         detect_value;
  word_t                         cdr_manual_value;
  word_t                         prbs_ctrl_value;
  word_t                         cdr_ctrl_value;
  word_t                         cdr_fd_value;
  word_t                         cdr_lock_value;
  word_t                         afe_latency_value;
  word_t                         cdr_phase_value;
  word_t                         cdr_freq_value;
  word_t                         level_value;
  word_t                         adapt_ctrl_value;
  word_t                         adapt_step_value;
  word_t                         live_tap_lo_value;
  word_t                         live_tap_hi_value;
  word_t                         live_dfe_value;
  word_t                         live_mlse_value;
  word_t                         live_thresh_value;
  word_t                         live_level_value;
  word_t                         live_agc_value;
  word_t                         hist_ctrl_value;
  word_t                         hist_status_value;

  always_comb begin
    param_value = {8'(RX_LATENCY), 8'(MLSE_BLOCKS), 8'(GROUPS), 8'(SYMBOLS)};

    ctrl_value = '0;
    ctrl_value[CTRL_DP_RESET_BIT] = dp_reset;

    status_value = '0;
    status_value[STATUS_DP_IN_RESET_BIT] = status.dp_in_reset;
    status_value[STATUS_PRBS_LOCKED_BIT] = status.prbs_locked;
    status_value[STATUS_CDR_LOCKED_BIT] = status.cdr_locked;

    mode_value = '0;
    mode_value[MODE_NRZ_BIT] = shadow.mode.nrz;
    mode_value[MODE_MLSE_BIT] = shadow.mode.mlse;
    mode_value[MODE_GRAY_BIT] = shadow.mode.gray;
    mode_value[MODE_PRECODE_BIT] = shadow.mode.precode;

    align_value = APB_DATA_W'(cfg.align);

    order_value = order_word(shadow.order);

    agc_value = APB_DATA_W'(shadow.agc_gain);

    for (int g = 0; g < GROUPS; g++) begin
      trim_value[g] = '0;
      trim_value[g][TRIM_OFFSET_LSB+:SAMPLE_W] = shadow.trim_offset[g];
      trim_value[g][TRIM_GAIN_LSB+:GAIN_W] = shadow.trim_gain[g];
    end

    for (int k = 0; k < FFE_TAPS_PER_WORD; k++) begin
      ffe_tap_lo_value[COEF_W*k+:COEF_W] = shadow.ffe_tap[k];
      ffe_tap_hi_value[COEF_W*k+:COEF_W] = shadow.ffe_tap[k+FFE_TAPS_PER_WORD];
    end

    ffe_ctrl_value = '0;
    ffe_ctrl_value[FFE_SHIFT_LSB+:FFE_SHIFT_W] = shadow.ffe_shift;
    ffe_ctrl_value[FFE_CURSOR_LSB+:CURSOR_W] = shadow.ffe_cursor;

    dfe_value = APB_DATA_W'(shadow.dfe_h1);

    thresh_value = '0;
    for (int j = 0; j < THRESHOLDS; j++) begin
      thresh_value[SAMPLE_W*j+:SAMPLE_W] = shadow.thresh[j];
    end

    mlse_value = APB_DATA_W'(shadow.mlse_a);

    detect_value = APB_DATA_W'(DETECT_WORDS);

    cdr_manual_value = APB_DATA_W'(cfg.manual_code);

    prbs_ctrl_value = '0;
    prbs_ctrl_value[WORD_ERRORS_LSB+:WORD_ERRORS_W] = cfg.prbs_word_errors;
    prbs_ctrl_value[BAD_WORDS_LSB+:BAD_WORDS_W] = cfg.prbs_bad_words;

    cdr_ctrl_value = '0;
    cdr_ctrl_value[CDR_LOOP_BIT] = cfg.cdr_loop;
    cdr_ctrl_value[CDR_KP_LSB+:SHIFT_W] = cfg.cdr_kp;
    cdr_ctrl_value[CDR_KI_LSB+:SHIFT_W] = cfg.cdr_ki;

    cdr_fd_value = '0;
    cdr_fd_value[FD_STEP_LSB+:FD_STEP_W] = cfg.cdr_fd_step;
    cdr_fd_value[OPEN_MIN_LSB+:OPEN_MIN_W] = cfg.cdr_open_min;
    cdr_fd_value[CLOSE_WORDS_LSB+:CLOSE_WORDS_W] = cfg.cdr_close_words;
    cdr_fd_value[KI_OPEN_BIT] = cfg.cdr_ki_open;
    cdr_fd_value[PAM4_ONLY_BIT] = cfg.cdr_pam4_only;

    cdr_lock_value = '0;
    cdr_lock_value[LOCK_WORDS_LSB+:LOCK_WORDS_W] = cfg.cdr_lock_words;
    cdr_lock_value[VOTE_WORDS_LSB+:VOTE_WORDS_W] = cfg.cdr_vote_words;

    afe_latency_value = APB_DATA_W'(cfg.afe_latency);

    cdr_phase_value = APB_DATA_W'(status.cdr_phase);

    cdr_freq_value = APB_DATA_W'(signed'(status.cdr_freq));

    level_value = shadow_level;

    adapt_ctrl_value = adapt_ctrl_word(cfg.adapt_en);

    adapt_step_value = adapt_step_word(cfg.adapt_step);

    for (int k = 0; k < FFE_TAPS_PER_WORD; k++) begin
      live_tap_lo_value[COEF_W*k+:COEF_W] = cfg.dp.ffe_tap[k];
      live_tap_hi_value[COEF_W*k+:COEF_W] = cfg.dp.ffe_tap[k+FFE_TAPS_PER_WORD];
    end

    live_dfe_value = APB_DATA_W'(cfg.dp.dfe_h1);

    live_mlse_value = APB_DATA_W'(cfg.dp.mlse_a);

    live_thresh_value = '0;
    for (int j = 0; j < THRESHOLDS; j++) begin
      live_thresh_value[SAMPLE_W*j+:SAMPLE_W] = cfg.dp.thresh[j];
    end

    live_level_value = cfg.level;

    live_agc_value = APB_DATA_W'(cfg.dp.agc_gain);

    hist_ctrl_value = '0;
    hist_ctrl_value[HIST_RUN_BIT] = cfg.hist_run;

    hist_status_value = '0;
    hist_status_value[HIST_BUSY_BIT] = status.hist_busy;
  end

  // --------------------------------------------------------------------------
  // Address decode and read mux
  // --------------------------------------------------------------------------
  logic                     mapped;
  logic                     read_only;
  logic                     trim_hit;
  logic  [TRIM_INDEX_W-1:0] trim_index;
  logic                     hist_hit;
  word_t                    read_value;

  assign trim_index = address[2+:TRIM_INDEX_W];
  assign trim_hit   = (address[APB_ADDR_W-1:2+TRIM_INDEX_W] ==
                       TRIM_OFFSET[APB_ADDR_W-1:2+TRIM_INDEX_W])
                    && ({1'b0, trim_index} < (TRIM_INDEX_W + 1)'(GROUPS));

  // The bins fill the upper half of the address space
  assign hist_hit   = address[APB_ADDR_W-1:2+HIST_BIN_IDX_W] ==
                      HIST_BASE[APB_ADDR_W-1:2+HIST_BIN_IDX_W];

  always_comb begin
    mapped     = 1'b1;
    read_only  = 1'b0;
    read_value = '0;
    case (address)
      ID_OFFSET: begin
        read_only  = 1'b1;
        read_value = ID_VALUE;
      end
      PARAM_OFFSET: begin
        read_only  = 1'b1;
        read_value = param_value;
      end
      CTRL_OFFSET:        read_value = ctrl_value;
      STATUS_OFFSET: begin
        read_only  = 1'b1;
        read_value = status_value;
      end
      MODE_OFFSET:        read_value = mode_value;
      ALIGN_OFFSET:       read_value = align_value;
      ORDER_OFFSET:       read_value = order_value;
      AGC_OFFSET:         read_value = agc_value;
      FFE_TAP_LO_OFFSET:  read_value = ffe_tap_lo_value;
      FFE_TAP_HI_OFFSET:  read_value = ffe_tap_hi_value;
      FFE_CTRL_OFFSET:    read_value = ffe_ctrl_value;
      DFE_OFFSET:         read_value = dfe_value;
      THRESH_OFFSET:      read_value = thresh_value;
      MLSE_OFFSET:        read_value = mlse_value;
      CDR_MANUAL_OFFSET:  read_value = cdr_manual_value;
      CDR_CTRL_OFFSET:    read_value = cdr_ctrl_value;
      CDR_FD_OFFSET:      read_value = cdr_fd_value;
      CDR_LOCK_OFFSET:    read_value = cdr_lock_value;
      PRBS_CTRL_OFFSET:   read_value = prbs_ctrl_value;
      CNT_CTRL_OFFSET:    read_value = '0;
      CNT_WORDS_OFFSET: begin
        read_only  = 1'b1;
        read_value = snap_words;
      end
      CNT_FFE_SAT_OFFSET: begin
        read_only  = 1'b1;
        read_value = snap_ffe_sat;
      end
      CNT_PRBS_ERR_OFFSET: begin
        read_only  = 1'b1;
        read_value = snap_prbs_err;
      end
      CNT_PRBS_BITS_LO_OFFSET: begin
        read_only  = 1'b1;
        read_value = snap_prbs_bits[COUNT_W-1:0];
      end
      CNT_PRBS_BITS_HI_OFFSET: begin
        read_only  = 1'b1;
        read_value = APB_DATA_W'(snap_prbs_bits[BITS_COUNT_W-1:COUNT_W]);
      end
      CNT_PRBS_RESEED_OFFSET: begin
        read_only  = 1'b1;
        read_value = snap_prbs_reseed;
      end
      CNT_SLIP_FWD_OFFSET: begin
        read_only  = 1'b1;
        read_value = snap_slip_forward;
      end
      CNT_SLIP_BWD_OFFSET: begin
        read_only  = 1'b1;
        read_value = snap_slip_backward;
      end
      CNT_DROPPED_OFFSET: begin
        read_only  = 1'b1;
        read_value = snap_dropped;
      end
      AFE_LATENCY_OFFSET: read_value = afe_latency_value;
      CDR_PHASE_OFFSET: begin
        read_only  = 1'b1;
        read_value = cdr_phase_value;
      end
      CDR_FREQ_OFFSET: begin
        read_only  = 1'b1;
        read_value = cdr_freq_value;
      end
      DETECT_OFFSET: begin
        read_only  = 1'b1;
        read_value = detect_value;
      end
      LEVEL_OFFSET:       read_value = level_value;
      ADAPT_CTRL_OFFSET:  read_value = adapt_ctrl_value;
      ADAPT_STEP_OFFSET:  read_value = adapt_step_value;
      LIVE_TAP_LO_OFFSET: begin
        read_only  = 1'b1;
        read_value = live_tap_lo_value;
      end
      LIVE_TAP_HI_OFFSET: begin
        read_only  = 1'b1;
        read_value = live_tap_hi_value;
      end
      LIVE_DFE_OFFSET: begin
        read_only  = 1'b1;
        read_value = live_dfe_value;
      end
      LIVE_MLSE_OFFSET: begin
        read_only  = 1'b1;
        read_value = live_mlse_value;
      end
      LIVE_THRESH_OFFSET: begin
        read_only  = 1'b1;
        read_value = live_thresh_value;
      end
      LIVE_LEVEL_OFFSET: begin
        read_only  = 1'b1;
        read_value = live_level_value;
      end
      LIVE_AGC_OFFSET: begin
        read_only  = 1'b1;
        read_value = live_agc_value;
      end
      HIST_CTRL_OFFSET:   read_value = hist_ctrl_value;
      HIST_STATUS_OFFSET: begin
        read_only  = 1'b1;
        read_value = hist_status_value;
      end
      default: begin
        if (trim_hit) begin
          read_value = trim_value[trim_index[GROUP_IDX_W-1:0]];
        end else if (hist_hit) begin
          read_only = 1'b1;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Write checks
  // --------------------------------------------------------------------------
  word_t write_value;
  word_t order_merged;
  logic [ALIGN_W-1:0] align_merged;
  logic [AFE_LAT_W-1:0] afe_latency_merged;
  logic order_invalid;
  logic align_invalid;
  logic afe_latency_invalid;
  logic error;
  logic write;

  assign write_value = merge_bytes(read_value, apb_req.pwdata, apb_req.pstrb);

  // ORDER, ALIGN and AFE_LATENCY are checked on their own merged values to
  // keep the read data mux out of the write-enable path.
  assign order_merged = merge_bytes(order_value, apb_req.pwdata, apb_req.pstrb);
  assign align_merged = apb_req.pstrb[0] ? apb_req.pwdata[ALIGN_W-1:0] : cfg.align;
  assign afe_latency_merged = apb_req.pstrb[0] ? apb_req.pwdata[AFE_LAT_W-1:0] : cfg.afe_latency;

  assign order_invalid = (address == ORDER_OFFSET) && !is_permutation(order_merged);
  assign align_invalid = (address == ALIGN_OFFSET)
                      && ({1'b0, align_merged} >= (ALIGN_W + 1)'(SYMBOLS));
  assign afe_latency_invalid = (address == AFE_LATENCY_OFFSET)
                            && ((afe_latency_merged < AFE_LAT_W'(AFE_LATENCY_MIN))
                            || (afe_latency_merged > AFE_LAT_W'(AFE_LAT_MAX)));

  // --------------------------------------------------------------------------
  // Histogram reads
  // --------------------------------------------------------------------------
  // A served bin read holds pready low in its first access clock and takes
  // the RAM data in the second. Nothing can start a sample or a clear while
  // the transfer waits, so the decision of the first clock still holds.
  logic hist_served;
  logic hist_request;
  logic hist_waiting;
  logic hist_refused;

  assign hist_served  = !cfg.hist_run && !status.hist_busy;
  assign hist_request = read_access && hist_hit && hist_served && !hist_waiting;
  assign hist_refused = hist_hit && !hist_waiting && (apb_req.pwrite || !hist_served);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_waiting <= 1'b0;
    end else begin
      hist_waiting <= hist_request;
    end
  end

  always_comb begin
    hist_read       = '0;
    hist_read.valid = hist_request;
    hist_read.bin   = address[2+:HIST_BIN_IDX_W];
  end

  assign error = !mapped || hist_refused || (apb_req.pwrite
              && (read_only || order_invalid || align_invalid || afe_latency_invalid));
  assign write = access && apb_req.pwrite && !error;

  // --------------------------------------------------------------------------
  // Write enables and commands
  // --------------------------------------------------------------------------
  fr_regs_write_t write_enable;
  logic           ctrl_write;
  logic           ctrl_dp_reset;
  logic           write_cnt_ctrl;
  logic           apply;
  logic           hist_clear_request;
  logic           prbs_reseed_request;
  logic           snapshot;
  logic           clear;

  // CTRL is always writable, so its enable skips the error checks and the
  // read mux. That keeps APPLY and the DP_RESET landing short on their way
  // through the adaptation mask into the active set.
  assign ctrl_write = access && apb_req.pwrite && (address == CTRL_OFFSET);

  always_comb begin
    write_enable             = '0;
    write_enable.ctrl        = ctrl_write;
    write_enable.mode        = write && (address == MODE_OFFSET);
    write_enable.align       = write && (address == ALIGN_OFFSET);
    write_enable.order       = write && (address == ORDER_OFFSET);
    write_enable.agc         = write && (address == AGC_OFFSET);
    write_enable.ffe_tap_lo  = write && (address == FFE_TAP_LO_OFFSET);
    write_enable.ffe_tap_hi  = write && (address == FFE_TAP_HI_OFFSET);
    write_enable.ffe_ctrl    = write && (address == FFE_CTRL_OFFSET);
    write_enable.dfe         = write && (address == DFE_OFFSET);
    write_enable.thresh      = write && (address == THRESH_OFFSET);
    write_enable.mlse        = write && (address == MLSE_OFFSET);
    write_enable.cdr_manual  = write && (address == CDR_MANUAL_OFFSET);
    write_enable.prbs_ctrl   = write && (address == PRBS_CTRL_OFFSET);
    write_enable.cdr_ctrl    = write && (address == CDR_CTRL_OFFSET);
    write_enable.cdr_fd      = write && (address == CDR_FD_OFFSET);
    write_enable.cdr_lock    = write && (address == CDR_LOCK_OFFSET);
    write_enable.afe_latency = write && (address == AFE_LATENCY_OFFSET);
    write_enable.level       = write && (address == LEVEL_OFFSET);
    write_enable.adapt_ctrl  = write && (address == ADAPT_CTRL_OFFSET);
    write_enable.adapt_step  = write && (address == ADAPT_STEP_OFFSET);
    write_enable.hist_ctrl   = write && (address == HIST_CTRL_OFFSET);
    for (int g = 0; g < GROUPS; g++) begin
      write_enable.trim[g] = write && trim_hit && (trim_index == TRIM_INDEX_W'(g));
    end
  end

  // Command bits read 0, so they are set only by written bytes
  assign ctrl_dp_reset       = apb_req.pstrb[0] ? apb_req.pwdata[CTRL_DP_RESET_BIT] : dp_reset;
  assign write_cnt_ctrl      = write && (address == CNT_CTRL_OFFSET);
  assign apply               = ctrl_write && apb_req.pstrb[0] && apb_req.pwdata[CTRL_APPLY_BIT];
  assign dp_reset_landing    = ctrl_write && ctrl_dp_reset;
  assign prbs_reseed_request = write_enable.prbs_ctrl && write_value[PRBS_RESEED_BIT];
  assign snapshot            = write_cnt_ctrl && write_value[CNT_SNAPSHOT_BIT];
  assign clear               = write_cnt_ctrl && write_value[CNT_CLEAR_BIT];
  assign hist_clear_request  = write_enable.hist_ctrl && write_value[HIST_CLEAR_BIT];

  // --------------------------------------------------------------------------
  // Settings registers
  // --------------------------------------------------------------------------
  fr_regs_file u_file (
      .clk                (clk),
      .rst_n              (rst_n),
      .write_enable       (write_enable),
      .write_value        (write_value),
      .write_bytes        (|apb_req.pstrb),
      .apply              (apply),
      .prbs_reseed_request(prbs_reseed_request),
      .hist_clear_request (hist_clear_request),
      .adapt_update       (adapt_update),
      .adapt_mask         (adapt_mask),
      .adapt_value        (adapt_value),
      .shadow             (shadow),
      .shadow_level       (shadow_level),
      .cfg                (cfg),
      .dp_reset           (dp_reset),
      .cmd                (cmd)
  );

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  fr_counters #(
      .COUNT_W     (COUNT_W),
      .BITS_COUNT_W(BITS_COUNT_W)
  ) u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .count_inc    (count_inc),
      .snapshot     (snapshot),
      .clear        (clear),
      .words        (snap_words),
      .ffe_sat      (snap_ffe_sat),
      .prbs_err     (snap_prbs_err),
      .prbs_bits    (snap_prbs_bits),
      .prbs_reseed  (snap_prbs_reseed),
      .slip_forward (snap_slip_forward),
      .slip_backward(snap_slip_backward),
      .dropped      (snap_dropped)
  );

  // --------------------------------------------------------------------------
  // Response
  // --------------------------------------------------------------------------
  always_comb begin
    apb_rsp = '0;
    if (read_access && hist_waiting) begin
      apb_rsp.prdata = hist_data.data;
    end else if (read_access && mapped) begin
      apb_rsp.prdata = read_value;
    end
    apb_rsp.pready  = ready && !hist_request;
    apb_rsp.pslverr = access && error;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (GROUPS <= (1 << TRIM_INDEX_W) && GROUP_IDX_W <= ORDER_FIELD_W)
    else $error("fr_regs maps at most eight groups");
    assert (SYMBOLS <= (1 << ALIGN_W))
    else $error("fr_regs needs SYMBOLS to fit the ALIGN field");
  end

  // State that reads and rejected writes leave alone, and its value at the
  // edge before
  typedef struct packed {
    fr_dp_cfg_t shadow;
    level_set_t shadow_level;
    fr_cfg_t    cfg;
    logic       dp_reset;
  } kept_state_t;

  kept_state_t kept_state;
  kept_state_t past_kept_state;
  logic        response_known;

  assign kept_state     = '{shadow, shadow_level, cfg, dp_reset};
  assign response_known = !$isunknown({apb_rsp.pready, apb_rsp.pslverr});

  always_ff @(posedge clk) begin
    past_kept_state <= kept_state;
  end

  // APB response
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_rsp.pready);

  a_error_in_access :
  assert property (@(posedge clk) apb_rsp.pslverr |-> access);

  a_rdata_idle :
  assert property (@(posedge clk) !read_access |-> apb_rsp.prdata == '0);

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) response_known);

  // Reads and rejected writes change nothing but what the adaptation moves
  a_read_keeps_state :
  assert property (@(posedge clk) disable iff (!rst_n) read_access && adapt_mask == '0 |=>
      kept_state === past_kept_state && !cmd.prbs_reseed && !cmd.hist_clear);

  a_error_keeps_state :
  assert property (@(posedge clk) disable iff (!rst_n) access && error && adapt_mask == '0 |=>
      kept_state === past_kept_state && !cmd.prbs_reseed && !cmd.hist_clear);

  a_error_no_command :
  assert property (@(posedge clk) access && error |->
      !apply && !snapshot && !clear && !hist_clear_request && !dp_reset_landing);

  // Bin reads
  a_hist_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_request |=> !hist_request && apb_rsp.pready);

  a_hist_response :
  assert property (@(posedge clk) disable iff (!rst_n) hist_waiting |-> hist_data.valid);

  a_hist_refused_in_first_clock :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && hist_hit && !hist_request && !hist_waiting |-> apb_rsp.pslverr);

  a_ctrl_write_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_write == (write && address == CTRL_OFFSET));
`endif

endmodule
