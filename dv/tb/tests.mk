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

# ----------------------------------------------------------------------------
# Layout size, 16 symbols a clock
# ----------------------------------------------------------------------------
TB_TESTS_16 := $(foreach test,$(TB_DIRECTED),$(test):1 $(test):2) \
               $(foreach test,$(TB_LINE_CODES),$(test):1) \
               $(foreach seed,1 2 3 4 5 6 7 8,tb_random:$(seed)) \
               $(foreach seed,1 2 3 4 5 6 7 8,tb_random_reset:$(seed)) \
               $(foreach seed,1 2 3 4 5 6 7 8,tb_loss_channel:$(seed))

# ----------------------------------------------------------------------------
# Product size, 128 symbols a clock
# ----------------------------------------------------------------------------
TB_TESTS_128 := $(foreach test,$(TB_DIRECTED),$(test):3) \
                tb_pam4_gray_precode:3 tb_nrz_precode:3 \
                tb_random:11 tb_random:12 tb_random_reset:11 tb_random_reset:12 \
                tb_loss_channel:1 tb_loss_channel:2

# ----------------------------------------------------------------------------
# Simulator, at 16 symbols
# ----------------------------------------------------------------------------
TB_TESTS_SIM := tb_smoke:2 tb_apb_errors:3 tb_dp_reset:2 tb_random:3

# ----------------------------------------------------------------------------
# Known failures
# ----------------------------------------------------------------------------
# None at present
TB_KNOWN_FAIL :=
