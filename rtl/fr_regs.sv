// ============================================================================
// fr_regs.sv
// APB4 register file with shadow and counters
// ============================================================================

module fr_regs
  import fr_pkg::*;
#(
    parameter type req_t = fr_pkg::fr_apb_req_t,
    parameter type rsp_t = fr_pkg::fr_apb_rsp_t
) (
    input  logic          clk,
    input  logic          rst_n,
    input  req_t          apb_req,
    output rsp_t          apb_rsp,
    output fr_cfg_t       cfg,
    output logic          dp_reset,
    output fr_cmd_t       cmd,
    input  fr_status_t    status,
    input  fr_count_inc_t count_inc
);

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [APB_ADDR_W-1:0] address_t;
  typedef logic [APB_DATA_W/8-1:0] strobe_t;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam address_t ID_OFFSET = 13'h000;
  localparam address_t PARAM_OFFSET = 13'h004;
  localparam address_t CTRL_OFFSET = 13'h008;
  localparam address_t STATUS_OFFSET = 13'h00C;
  localparam address_t MODE_OFFSET = 13'h010;
  localparam address_t ALIGN_OFFSET = 13'h014;
  localparam address_t ORDER_OFFSET = 13'h018;
  localparam address_t AGC_OFFSET = 13'h01C;
  localparam address_t TRIM_OFFSET = 13'h020;
  localparam address_t FFE_TAP_LO_OFFSET = 13'h040;
  localparam address_t FFE_TAP_HI_OFFSET = 13'h044;
  localparam address_t FFE_CTRL_OFFSET = 13'h048;
  localparam address_t DFE_OFFSET = 13'h04C;
  localparam address_t THRESH_OFFSET = 13'h050;
  localparam address_t CDR_MANUAL_OFFSET = 13'h060;
  localparam address_t PRBS_CTRL_OFFSET = 13'h070;
  localparam address_t CNT_CTRL_OFFSET = 13'h080;
  localparam address_t CNT_WORDS_OFFSET = 13'h084;
  localparam address_t CNT_FFE_SAT_OFFSET = 13'h088;
  localparam address_t CNT_PRBS_ERR_OFFSET = 13'h08C;
  localparam address_t CNT_PRBS_BITS_LO_OFFSET = 13'h090;
  localparam address_t CNT_PRBS_BITS_HI_OFFSET = 13'h094;
  localparam address_t CNT_PRBS_RESEED_OFFSET = 13'h098;

  localparam word_t ID_VALUE = 32'h4652_0001;

  localparam word_t ORDER_RESET = 32'h7654_3210;
  localparam word_t AGC_RESET = 32'h0000_0080;
  localparam word_t TRIM_RESET = 32'h0000_8000;
  localparam word_t FFE_TAP_LO_RESET = 32'h0000_0040;
  localparam word_t FFE_TAP_HI_RESET = 32'h0000_0000;
  localparam word_t FFE_CTRL_RESET = 32'h0000_0006;
  localparam word_t DFE_RESET = 32'h0000_0000;
  localparam word_t THRESH_RESET = 32'h0030_00D0;
  localparam word_t PRBS_CTRL_RESET = 32'h0004_0000 | word_t'(SYMBOLS / 2);

  // Field positions
  localparam int CTRL_DP_RESET_BIT = 0;
  localparam int CTRL_APPLY_BIT = 1;
  localparam int STATUS_DP_IN_RESET_BIT = 0;
  localparam int STATUS_PRBS_LOCKED_BIT = 1;
  localparam int MODE_NRZ_BIT = 0;
  localparam int MODE_GRAY_BIT = 2;
  localparam int MODE_PRECODE_BIT = 3;
  localparam int ORDER_FIELD_W = 3;
  localparam int ORDER_NIBBLE_W = 4;
  localparam int TRIM_INDEX_W = 3;
  localparam int TRIM_OFFSET_LSB = 0;
  localparam int TRIM_GAIN_LSB = 8;
  localparam int FFE_TAPS_PER_WORD = 4;
  localparam int FFE_SHIFT_LSB = 0;
  localparam int FFE_CURSOR_LSB = 8;
  localparam int WORD_ERRORS_LSB = 0;
  localparam int WORD_ERRORS_W = 9;
  localparam int BAD_WORDS_LSB = 16;
  localparam int BAD_WORDS_W = 8;
  localparam int PRBS_RESEED_BIT = 31;
  localparam int CNT_SNAPSHOT_BIT = 0;
  localparam int CNT_CLEAR_BIT = 1;

  localparam int COUNT_W = 32;
  localparam int BITS_COUNT_W = 48;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic word_t merge_bytes(input word_t current, input word_t written,
                                        input strobe_t strobe);
    word_t merged;
    for (int lane = 0; lane < APB_DATA_W / 8; lane++) begin
      merged[8*lane+:8] = strobe[lane] ? written[8*lane+:8] : current[8*lane+:8];
    end
    return merged;
  endfunction

  // Every slot must be taken once, so the fields form a permutation exactly
  // when their decoded slots cover all groups.
  function automatic logic is_permutation(input word_t value);
    logic [GROUPS-1:0] taken;
    logic [ORDER_FIELD_W-1:0] field;
    taken = '0;
    for (int g = 0; g < GROUPS; g++) begin
      field = value[ORDER_NIBBLE_W*g+:ORDER_FIELD_W];
      for (int slot = 0; slot < GROUPS; slot++) begin
        if (field == ORDER_FIELD_W'(slot)) taken[slot] = 1'b1;
      end
    end
    return &taken;
  endfunction

  function automatic word_t order_word(input logic [GROUPS-1:0][GROUP_IDX_W-1:0] order);
    word_t value;
    value = '0;
    for (int g = 0; g < GROUPS; g++) begin
      value[ORDER_NIBBLE_W*g+:ORDER_FIELD_W] = ORDER_FIELD_W'(order[g]);
    end
    return value;
  endfunction

  function automatic fr_dp_cfg_t dp_reset_value();
    fr_dp_cfg_t value;
    value = '0;
    for (int g = 0; g < GROUPS; g++) begin
      value.order[g]       = ORDER_RESET[ORDER_NIBBLE_W*g+:GROUP_IDX_W];
      value.trim_offset[g] = TRIM_RESET[TRIM_OFFSET_LSB+:SAMPLE_W];
      value.trim_gain[g]   = TRIM_RESET[TRIM_GAIN_LSB+:GAIN_W];
    end
    value.agc_gain = AGC_RESET[GAIN_W-1:0];
    for (int k = 0; k < FFE_TAPS_PER_WORD; k++) begin
      value.ffe_tap[k]                   = FFE_TAP_LO_RESET[COEF_W*k+:COEF_W];
      value.ffe_tap[k+FFE_TAPS_PER_WORD] = FFE_TAP_HI_RESET[COEF_W*k+:COEF_W];
    end
    value.ffe_shift  = FFE_CTRL_RESET[FFE_SHIFT_LSB+:FFE_SHIFT_W];
    value.ffe_cursor = FFE_CTRL_RESET[FFE_CURSOR_LSB+:CURSOR_W];
    value.dfe_h1     = DFE_RESET[COEF_W-1:0];
    for (int j = 0; j < THRESHOLDS; j++) begin
      value.thresh[j] = THRESH_RESET[SAMPLE_W*j+:SAMPLE_W];
    end
    return value;
  endfunction

  localparam fr_dp_cfg_t DP_CFG_RESET = dp_reset_value();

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
  // State
  // --------------------------------------------------------------------------
  fr_dp_cfg_t                     shadow;
  fr_dp_cfg_t                     active;
  logic                           dp_reset_bit;
  logic       [      ALIGN_W-1:0] align;
  logic       [       CODE_W-1:0] manual_code;
  logic       [WORD_ERRORS_W-1:0] prbs_word_errors;
  logic       [  BAD_WORDS_W-1:0] prbs_bad_words;
  logic                           prbs_reseed_pulse;

  logic       [      COUNT_W-1:0] snap_words;
  logic       [      COUNT_W-1:0] snap_ffe_sat;
  logic       [      COUNT_W-1:0] snap_prbs_err;
  logic       [ BITS_COUNT_W-1:0] snap_prbs_bits;
  logic       [      COUNT_W-1:0] snap_prbs_reseed;

  // --------------------------------------------------------------------------
  // Read values
  // --------------------------------------------------------------------------
  word_t                          param_value;
  word_t                          ctrl_value;
  word_t                          status_value;
  word_t                          mode_value;
  word_t                          align_value;
  word_t                          order_value;
  word_t                          agc_value;
  word_t      [       GROUPS-1:0] trim_value;
  word_t                          ffe_tap_lo_value;
  word_t                          ffe_tap_hi_value;
  word_t                          ffe_ctrl_value;
  word_t                          dfe_value;
  word_t                          thresh_value;
  word_t                          cdr_manual_value;
  word_t                          prbs_ctrl_value;

  always_comb begin
    param_value = {8'(RX_LATENCY), 8'(MLSE_BLOCKS), 8'(GROUPS), 8'(SYMBOLS)};

    ctrl_value = '0;
    ctrl_value[CTRL_DP_RESET_BIT] = dp_reset_bit;

    status_value = '0;
    status_value[STATUS_DP_IN_RESET_BIT] = status.dp_in_reset;
    status_value[STATUS_PRBS_LOCKED_BIT] = status.prbs_locked;

    mode_value = '0;
    mode_value[MODE_NRZ_BIT] = shadow.mode.nrz;
    mode_value[MODE_GRAY_BIT] = shadow.mode.gray;
    mode_value[MODE_PRECODE_BIT] = shadow.mode.precode;

    align_value = APB_DATA_W'(align);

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

    cdr_manual_value = APB_DATA_W'(manual_code);

    prbs_ctrl_value = '0;
    prbs_ctrl_value[WORD_ERRORS_LSB+:WORD_ERRORS_W] = prbs_word_errors;
    prbs_ctrl_value[BAD_WORDS_LSB+:BAD_WORDS_W] = prbs_bad_words;
  end

  // --------------------------------------------------------------------------
  // Address decode and read mux
  // --------------------------------------------------------------------------
  logic                     mapped;
  logic                     read_only;
  logic                     trim_hit;
  logic  [TRIM_INDEX_W-1:0] trim_index;
  word_t                    read_value;

  assign trim_index = address[2+:TRIM_INDEX_W];
  assign trim_hit   = (address[APB_ADDR_W-1:2+TRIM_INDEX_W] ==
                       TRIM_OFFSET[APB_ADDR_W-1:2+TRIM_INDEX_W])
                    && ({1'b0, trim_index} < (TRIM_INDEX_W + 1)'(GROUPS));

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
      CTRL_OFFSET:       read_value = ctrl_value;
      STATUS_OFFSET: begin
        read_only  = 1'b1;
        read_value = status_value;
      end
      MODE_OFFSET:       read_value = mode_value;
      ALIGN_OFFSET:      read_value = align_value;
      ORDER_OFFSET:      read_value = order_value;
      AGC_OFFSET:        read_value = agc_value;
      FFE_TAP_LO_OFFSET: read_value = ffe_tap_lo_value;
      FFE_TAP_HI_OFFSET: read_value = ffe_tap_hi_value;
      FFE_CTRL_OFFSET:   read_value = ffe_ctrl_value;
      DFE_OFFSET:        read_value = dfe_value;
      THRESH_OFFSET:     read_value = thresh_value;
      CDR_MANUAL_OFFSET: read_value = cdr_manual_value;
      PRBS_CTRL_OFFSET:  read_value = prbs_ctrl_value;
      CNT_CTRL_OFFSET:   read_value = '0;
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
      default: begin
        if (trim_hit) begin
          read_value = trim_value[trim_index[GROUP_IDX_W-1:0]];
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
  logic order_invalid;
  logic align_invalid;
  logic error;
  logic write;

  assign write_value = merge_bytes(read_value, apb_req.pwdata, apb_req.pstrb);

  // ORDER and ALIGN are checked on their own merged values to keep the read
  // data mux out of the write-enable path.
  assign order_merged = merge_bytes(order_value, apb_req.pwdata, apb_req.pstrb);
  assign align_merged = apb_req.pstrb[0] ? apb_req.pwdata[ALIGN_W-1:0] : align;

  assign order_invalid = (address == ORDER_OFFSET) && !is_permutation(order_merged);
  assign align_invalid = (address == ALIGN_OFFSET)
                      && ({1'b0, align_merged} >= (ALIGN_W + 1)'(SYMBOLS));

  assign error = !mapped || (apb_req.pwrite && (read_only || order_invalid || align_invalid));
  assign write = access && apb_req.pwrite && !error;

  // --------------------------------------------------------------------------
  // Write enables and commands
  // --------------------------------------------------------------------------
  logic              write_ctrl;
  logic              write_mode;
  logic              write_align;
  logic              write_order;
  logic              write_agc;
  logic [GROUPS-1:0] write_trim;
  logic              write_ffe_tap_lo;
  logic              write_ffe_tap_hi;
  logic              write_ffe_ctrl;
  logic              write_dfe;
  logic              write_thresh;
  logic              write_cdr_manual;
  logic              write_prbs_ctrl;
  logic              write_cnt_ctrl;

  logic              apply;
  logic              prbs_reseed_request;
  logic              snapshot;
  logic              clear;

  assign write_ctrl       = write && (address == CTRL_OFFSET);
  assign write_mode       = write && (address == MODE_OFFSET);
  assign write_align      = write && (address == ALIGN_OFFSET);
  assign write_order      = write && (address == ORDER_OFFSET);
  assign write_agc        = write && (address == AGC_OFFSET);
  assign write_ffe_tap_lo = write && (address == FFE_TAP_LO_OFFSET);
  assign write_ffe_tap_hi = write && (address == FFE_TAP_HI_OFFSET);
  assign write_ffe_ctrl   = write && (address == FFE_CTRL_OFFSET);
  assign write_dfe        = write && (address == DFE_OFFSET);
  assign write_thresh     = write && (address == THRESH_OFFSET);
  assign write_cdr_manual = write && (address == CDR_MANUAL_OFFSET);
  assign write_prbs_ctrl  = write && (address == PRBS_CTRL_OFFSET);
  assign write_cnt_ctrl   = write && (address == CNT_CTRL_OFFSET);

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      write_trim[g] = write && trim_hit && (trim_index == TRIM_INDEX_W'(g));
    end
  end

  assign apply               = write_ctrl && write_value[CTRL_APPLY_BIT];
  assign prbs_reseed_request = write_prbs_ctrl && write_value[PRBS_RESEED_BIT];
  assign snapshot            = write_cnt_ctrl && write_value[CNT_SNAPSHOT_BIT];
  assign clear               = write_cnt_ctrl && write_value[CNT_CLEAR_BIT];

  // --------------------------------------------------------------------------
  // Plain registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_reset_bit      <= 1'b1;
      align             <= '0;
      manual_code       <= '0;
      prbs_word_errors  <= PRBS_CTRL_RESET[WORD_ERRORS_LSB+:WORD_ERRORS_W];
      prbs_bad_words    <= PRBS_CTRL_RESET[BAD_WORDS_LSB+:BAD_WORDS_W];
      prbs_reseed_pulse <= 1'b0;
    end else begin
      if (write_ctrl) begin
        dp_reset_bit <= write_value[CTRL_DP_RESET_BIT];
      end

      if (write_align) begin
        align <= write_value[ALIGN_W-1:0];
      end

      if (write_cdr_manual) begin
        manual_code <= write_value[CODE_W-1:0];
      end

      if (write_prbs_ctrl) begin
        prbs_word_errors <= write_value[WORD_ERRORS_LSB+:WORD_ERRORS_W];
        prbs_bad_words   <= write_value[BAD_WORDS_LSB+:BAD_WORDS_W];
      end

      prbs_reseed_pulse <= prbs_reseed_request;
    end
  end

  // --------------------------------------------------------------------------
  // Shadow
  // --------------------------------------------------------------------------
  // MODE.MLSE is reserved, so the shadow bit keeps its reset value of zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= DP_CFG_RESET;
    end else begin
      if (write_mode) begin
        shadow.mode.nrz     <= write_value[MODE_NRZ_BIT];
        shadow.mode.gray    <= write_value[MODE_GRAY_BIT];
        shadow.mode.precode <= write_value[MODE_PRECODE_BIT];
      end

      if (write_order) begin
        for (int g = 0; g < GROUPS; g++) begin
          shadow.order[g] <= write_value[ORDER_NIBBLE_W*g+:GROUP_IDX_W];
        end
      end

      if (write_agc) begin
        shadow.agc_gain <= write_value[GAIN_W-1:0];
      end

      for (int g = 0; g < GROUPS; g++) begin
        if (write_trim[g]) begin
          shadow.trim_offset[g] <= write_value[TRIM_OFFSET_LSB+:SAMPLE_W];
          shadow.trim_gain[g]   <= write_value[TRIM_GAIN_LSB+:GAIN_W];
        end
      end

      for (int k = 0; k < FFE_TAPS_PER_WORD; k++) begin
        if (write_ffe_tap_lo) begin
          shadow.ffe_tap[k] <= write_value[COEF_W*k+:COEF_W];
        end
        if (write_ffe_tap_hi) begin
          shadow.ffe_tap[k+FFE_TAPS_PER_WORD] <= write_value[COEF_W*k+:COEF_W];
        end
      end

      if (write_ffe_ctrl) begin
        shadow.ffe_shift  <= write_value[FFE_SHIFT_LSB+:FFE_SHIFT_W];
        shadow.ffe_cursor <= write_value[FFE_CURSOR_LSB+:CURSOR_W];
      end

      if (write_dfe) begin
        shadow.dfe_h1 <= write_value[COEF_W-1:0];
      end

      if (write_thresh) begin
        for (int j = 0; j < THRESHOLDS; j++) begin
          shadow.thresh[j] <= write_value[SAMPLE_W*j+:SAMPLE_W];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Active set
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= DP_CFG_RESET;
    end else if (apply) begin
      active <= shadow;
    end
  end

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  fr_counters #(
      .COUNT_W     (COUNT_W),
      .BITS_COUNT_W(BITS_COUNT_W)
  ) u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_inc  (count_inc),
      .snapshot   (snapshot),
      .clear      (clear),
      .words      (snap_words),
      .ffe_sat    (snap_ffe_sat),
      .prbs_err   (snap_prbs_err),
      .prbs_bits  (snap_prbs_bits),
      .prbs_reseed(snap_prbs_reseed)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  always_comb begin
    cfg                  = '0;
    cfg.dp               = active;
    cfg.align            = align;
    cfg.manual_code      = manual_code;
    cfg.prbs_word_errors = prbs_word_errors;
    cfg.prbs_bad_words   = prbs_bad_words;
  end

  assign dp_reset = dp_reset_bit;

  always_comb begin
    cmd             = '0;
    cmd.prbs_reseed = prbs_reseed_pulse;
  end

  always_comb begin
    apb_rsp         = '0;
    apb_rsp.prdata  = (read_access && mapped) ? read_value : '0;
    apb_rsp.pready  = ready;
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

  // APB response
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

  // Reads and rejected writes change nothing
  a_read_keeps_state :
  assert property (@(posedge clk) disable iff (!rst_n) read_access |=> $stable(
      {shadow, active, dp_reset_bit, align, manual_code, prbs_word_errors, prbs_bad_words}
  ) && !prbs_reseed_pulse);

  a_error_keeps_state :
  assert property (@(posedge clk) disable iff (!rst_n) access && error |=> $stable(
      {shadow, active, dp_reset_bit, align, manual_code, prbs_word_errors, prbs_bad_words}
  ) && !prbs_reseed_pulse);

  a_error_no_command :
  assert property (@(posedge clk) access && error |-> !apply && !snapshot && !clear);

  // Active set moves only with APPLY
  a_apply_loads_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) apply |=> active == $past(shadow));

  a_active_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !apply |=> $stable(active));

  // Reseed pulse is high for the one clock after its write
  a_reseed_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) prbs_reseed_request |=> cmd.prbs_reseed ##1
      !cmd.prbs_reseed);

  a_reseed_cause :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.prbs_reseed |-> $past(
      prbs_reseed_request
  ));

  // Legal settings only
  a_mlse_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow.mode.mlse && !active.mode.mlse);

  a_order_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) is_permutation(
      order_word(shadow.order)
  ) && is_permutation(
      order_word(active.order)
  ));

  a_align_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, align} < (ALIGN_W + 1)'(SYMBOLS));
`endif

endmodule
