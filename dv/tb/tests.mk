# ============================================================================
# tests.mk
# Top-level testbench runs as test:seed words
# ============================================================================

# ----------------------------------------------------------------------------
# Directed tests
# ----------------------------------------------------------------------------
TB_DIRECTED := tb_smoke tb_registers tb_apb_errors tb_apply tb_ffe_saturation \
               tb_counters tb_prbs tb_prbs_status tb_dp_reset tb_rst_n tb_pi_code

TB_LINE_CODES := tb_pam4 tb_pam4_gray tb_pam4_precode tb_pam4_gray_precode \
                 tb_nrz tb_nrz_precode

# Clock recovery and slips, each on seeds 1 and 2 (odd and even pick the
# variant where a test has two)
TB_CDR := tb_loop_latency tb_wrap_full_scale tb_boundary_park tb_boundary_park_jitter \
          tb_manual_steps tb_drift_loss tb_bubbles tb_cdr_reset tb_cdr_registers \
          tb_close_words tb_lock_plus tb_lock_minus \
          tb_slip_after_dp_reset tb_slip_after_rst_n tb_apply_equalizer tb_freq_saturation

# The same tests at the smallest and largest AFE latency (suffix _afeN)
TB_CDR_AFE := $(foreach latency,1 8,tb_loop_latency_afe$(latency) \
                tb_wrap_full_scale_afe$(latency) tb_lock_plus_afe$(latency) \
                tb_lock_minus_afe$(latency) tb_slip_after_dp_reset_afe$(latency) \
                tb_slip_after_rst_n_afe$(latency))

TB_LOCK_SEEDS := 1 2 3 4 5 6 7 8

# MLSE and run-time modes
TB_MLSE_CODES := tb_mlse_pam4 tb_mlse_pam4_gray tb_mlse_pam4_precode tb_mlse_pam4_gray_precode \
                 tb_mlse_nrz tb_mlse_nrz_precode

TB_MODE := tb_mlse_ties tb_mlse_full_scale tb_mode_switch tb_mlse_bubbles tb_mlse_drift \
           tb_mlse_apply tb_mlse_spread

# Adaptation and histogram
TB_ADAPT_CONVERGE := tb_adapt_pam4 tb_adapt_pam4_mlse tb_adapt_nrz tb_adapt_nrz_mlse

# Lock from a mistuned set with every value adapting, each on eight seeds
TB_ADAPT_LOCK := tb_adapt_lock_plus tb_adapt_lock_minus

TB_ADAPT := tb_adapt_nrz_threshold tb_adapt_dp_reset tb_adapt_rst_n tb_adapt_disable \
            tb_adapt_apply tb_hist_hazard tb_hist_clear tb_hist_random tb_hist_eye

# Coverage holes
TB_COVER := tb_prbs_reseed_idle

# ----------------------------------------------------------------------------
# Layout size, 16 symbols a clock
# ----------------------------------------------------------------------------
TB_TESTS_16 := $(foreach test,$(TB_DIRECTED),$(test):1 $(test):2) \
               $(foreach test,$(TB_LINE_CODES),$(test):1) \
               $(foreach test,$(TB_CDR),$(test):1 $(test):2) \
               $(foreach test,$(TB_CDR_AFE),$(test):1 $(test):2) \
               tb_loop_latency_afe1:3 tb_loop_latency_afe8:4 \
               tb_manual_steps:4 tb_loop_latency:3 tb_loop_latency:4 tb_step_half_ui:1 \
               tb_close_words:3 \
               $(foreach seed,1 2 3 4 5 6 7 8,tb_random:$(seed)) \
               $(foreach seed,1 2 3 4 5 6 7 8,tb_random_reset:$(seed)) \
               $(foreach seed,1 2 3 4 5 6 7 8,tb_loss_channel:$(seed)) \
               $(foreach seed,1 2 3 4 5 6,tb_random_cdr:$(seed)) \
               $(foreach test,$(TB_MLSE_CODES),$(test):1) \
               $(foreach test,$(TB_MODE),$(test):1 $(test):2) \
               tb_mode_switch:3 tb_mode_switch:4 tb_mlse_ties:3 \
               $(foreach test,$(TB_ADAPT_CONVERGE),$(test):1 $(test):2) \
               $(foreach test,$(TB_ADAPT_LOCK),$(foreach seed,$(TB_LOCK_SEEDS),$(test):$(seed))) \
               $(foreach test,$(TB_ADAPT),$(test):1 $(test):2) \
               tb_adapt_loop:1 tb_adapt_loop:2 \
               $(foreach test,$(TB_COVER),$(test):1 $(test):2) \
               $(foreach seed,$(TB_LOCK_SEEDS),tb_cdr_line_code:$(seed)) \
               tb_cdr_line_code_toggle:1 tb_cdr_line_code_toggle:2

# ----------------------------------------------------------------------------
# Product size, 128 symbols a clock
# ----------------------------------------------------------------------------
# Most random runs are made at 16 symbols. The list below holds what the word
# width changes: the lock target on its eight seeds each way, every directed
# test once, the slip, wrap and loop latency cases in their variants and at
# AFE latencies of 1 and 8, the MLSE and mode tests over eight blocks, and two
# seeds of each random test.
TB_TESTS_128 := $(foreach test,$(TB_DIRECTED),$(test):3) \
                tb_pam4_gray_precode:3 tb_nrz_precode:3 \
                tb_random:11 tb_random:12 tb_random_reset:11 tb_random_reset:12 \
                tb_loss_channel:1 tb_loss_channel:2 \
                $(foreach seed,$(TB_LOCK_SEEDS),tb_lock_plus:$(seed) tb_lock_minus:$(seed)) \
                tb_manual_steps:3 tb_bubbles:3 tb_drift_loss:3 tb_random_cdr:11 tb_freq_saturation:3 \
                tb_loop_latency:1 tb_loop_latency:4 \
                tb_slip_after_dp_reset:3 tb_slip_after_dp_reset:4 \
                tb_slip_after_rst_n:3 tb_slip_after_rst_n:4 \
                tb_apply_equalizer:3 tb_apply_equalizer:4 \
                tb_loop_latency_afe1:1 tb_loop_latency_afe1:4 \
                tb_loop_latency_afe8:1 tb_loop_latency_afe8:4 \
                tb_wrap_full_scale_afe1:3 tb_wrap_full_scale_afe8:4 \
                tb_slip_after_dp_reset_afe8:4 tb_slip_after_rst_n_afe1:3 \
                tb_lock_plus_afe1:1 tb_lock_minus_afe1:2 \
                tb_lock_plus_afe8:1 tb_lock_minus_afe8:2 \
                tb_mlse_pam4_gray_precode:3 tb_mlse_nrz:3 \
                $(foreach test,$(TB_MODE),$(test):3) \
                tb_adapt_pam4_mlse:3 tb_adapt_loop:3 \
                $(foreach seed,$(TB_LOCK_SEEDS),tb_cdr_line_code:$(seed) tb_cdr_line_code_toggle:$(seed))

# ----------------------------------------------------------------------------
# Simulator, at 16 symbols
# ----------------------------------------------------------------------------
TB_TESTS_SIM := tb_smoke:2 tb_apb_errors:3 tb_dp_reset:2 tb_random:3 \
                tb_lock_minus:1 tb_bubbles:1 tb_manual_steps:1 tb_mlse_ties:1 tb_mode_switch:1 \
                tb_hist_hazard:1 tb_adapt_disable:1

# ----------------------------------------------------------------------------
# Unit rules against expected values of the testbench's own
# ----------------------------------------------------------------------------
# tb_rx_bit_order and tb_prbs_reference take their line code from the seed, 1 to 6
TB_UNIT := tb_trim_extremes tb_order_align tb_ffe_cursor_shift tb_apply_static \
           tb_slip_static tb_prbs_bad_words tb_reg_strobes tb_adapt_apply_mlse

TB_TESTS_16 += $(foreach test,$(TB_UNIT),$(test):1 $(test):2) \
               $(foreach seed,1 2 3 4 5 6,tb_rx_bit_order:$(seed) tb_prbs_reference:$(seed))

TB_TESTS_128 += tb_order_align:3 tb_ffe_cursor_shift:3 tb_apply_static:3 tb_slip_static:3 \
                tb_prbs_bad_words:3 tb_rx_bit_order:4 tb_rx_bit_order:5 tb_prbs_reference:3

TB_TESTS_SIM += tb_apply_static:1 tb_prbs_reference:2 tb_reg_strobes:1

# ----------------------------------------------------------------------------
# Clock recovery against the testbench's own reference
# ----------------------------------------------------------------------------
# Closed-loop tests on eight seeds, and the rules that the specification
# leaves open on two. Runs at 200 ppm take +200 on odd seeds and -200 on even.
TB_CDR_SPEC := tb_cdr_spec_lock_pam4 tb_cdr_spec_lock_nrz tb_cdr_spec_guards \
               tb_cdr_spec_closed_eye tb_cdr_spec_manual tb_cdr_spec_dp_reset \
               tb_cdr_spec_freq_saturation

TB_CDR_SPEC_OPEN := tb_cdr_spec_exit_sign tb_cdr_spec_close_lowered tb_cdr_spec_vote_off \
                    tb_cdr_spec_release

TB_TESTS_16 += $(foreach test,$(TB_CDR_SPEC),$(foreach seed,$(TB_LOCK_SEEDS),$(test):$(seed))) \
               $(foreach test,$(TB_CDR_SPEC_OPEN),$(test):1 $(test):2)

TB_TESTS_128 += tb_cdr_spec_lock_pam4:1

# ----------------------------------------------------------------------------
# Known failures
# ----------------------------------------------------------------------------
TB_KNOWN_FAIL :=
