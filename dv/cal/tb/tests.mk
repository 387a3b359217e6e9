# ============================================================================
# tests.mk
# Calibration engine top-level testbench builds and runs
# ============================================================================

# ----------------------------------------------------------------------------
# Benches
# ----------------------------------------------------------------------------
CAL_TB_TOP    := fr_cal_tb
CAL_TB_LIST   := dv/cal/tb/tb.f
CAL_TB_SRC    := $(wildcard dv/cal/tb/*.sv dv/cal/tb/*.svh)
CAL_TB_SIZES  := 128 16
CAL_TB_DIR     = $(CAL_BUILD)/tb$(1)
CAL_TB_BINARY  = $(CAL_BUILD)/tb$(1)/Vtb
CAL_TB_STAMP   = $(CAL_TEST_DIR)/tb$(1).built

# The runtime library is compiled at the receiver's level, so that the
# compiler cache serves the repeats
CAL_TB_OPT ?= -O1

CAL_VERILATE = $(VERILATOR) --binary --timing --assert -j 1 -Wno-fatal \
               --x-assign unique --x-initial unique --top-module $(CAL_TB_TOP) \
               -Mdir $(call CAL_TB_DIR,$(1)) -o Vtb $(call CAL_COVER_OPTS,tb$(1)) \
               $(CAL_WAIVE) -f $(call CAL_LIST,$(1)) -f $(CAL_TB_LIST) \
               $(abspath $(CAL_MODEL_LIB)) $(abspath $(MODEL_LIB)) -LDFLAGS -lm \
               -MAKEFLAGS OPT_FAST=$(CAL_TB_OPT) -MAKEFLAGS OPT_GLOBAL=-O1

# A build that fails is shown with its log, and its runs then fail for want
# of the binary
define CAL_TB_BUILD
$(call CAL_TB_STAMP,$(1)): $(CAL_MODEL_LIB) $(MODEL_LIB) $(CAL_TB_SRC) $(call CAL_LIST,$(1))
	@mkdir -p $(CAL_TEST_DIR)
	@rm -f $(call CAL_TB_BINARY,$(1)); start=$$$$(date +%s); \
	if $$(call CAL_VERILATE,$(1)) > $(CAL_TEST_DIR)/build_tb$(1).log 2>&1; then \
	  printf '  %-40s %-4s %5d s\n' "build cal tb$(1)" done $$$$(( $$$$(date +%s) - start )); \
	else \
	  echo "  build cal tb$(1) failed, see $(CAL_TEST_DIR)/build_tb$(1).log"; \
	  tail -20 $(CAL_TEST_DIR)/build_tb$(1).log; \
	fi; \
	touch $$@
CAL_TEST_BUILDS += $(call CAL_TB_STAMP,$(1))
endef

$(foreach size,$(CAL_TB_SIZES),$(eval $(call CAL_TB_BUILD,$(size))))

# ----------------------------------------------------------------------------
# Test lists
# ----------------------------------------------------------------------------
CAL_TB_SEEDS := 1 2 3 4 5 6 7 8

CAL_TB_FUNCTIONAL := cal_smoke cal_enable cal_code_write cal_order cal_guard_noise \
                     cal_guard_stuck cal_guard_period cal_guard_edges cal_saturation \
                     cal_common_mode cal_snapshot cal_offsets cal_drift cal_settings \
                     cal_dp_reset cal_rst_n cal_random cal_meet cal_decide_edges cal_long_block

# The bit-exact run on eight seeds at both sizes, every other test on two
# seeds at 128 symbols and four at 16
CAL_TB_TESTS_128 := $(foreach seed,$(CAL_TB_SEEDS),cal_bitexact:$(seed)) \
                    $(foreach test,$(CAL_TB_FUNCTIONAL),$(test):1 $(test):2)
CAL_TB_TESTS_16  := $(foreach seed,$(CAL_TB_SEEDS),cal_bitexact:$(seed)) \
                    $(foreach test,$(CAL_TB_FUNCTIONAL),$(foreach seed,1 2 3 4,$(test):$(seed)))

# Runs in the simulator at 16 symbols, from random two-state values
CAL_TB_TESTS_SIM := cal_meet:3 cal_rst_n:3

# ----------------------------------------------------------------------------
# Recorded runs
# ----------------------------------------------------------------------------
cal_tb_test = $(firstword $(subst :, ,$(1)))
cal_tb_seed = $(lastword $(subst :, ,$(1)))
cal_tb_args = +test=$(call cal_tb_test,$(1)) +seed=$(call cal_tb_seed,$(1))
cal_tb_pass = TEST PASSED $(call cal_tb_test,$(1)) $(call cal_tb_seed,$(1))

# $(call CAL_TB_RUN,SIZE,TEST:SEED)
CAL_TB_RUN = $(call CAL_TEST_RULE,cal$(1)/$(2),$(call CAL_TB_STAMP,$(1)),$(call cal_tb_pass,$(2)),\
               $(call CAL_TB_BINARY,$(1)) $(call cal_tb_args,$(2)) \
               +verilator+seed+$(call cal_tb_seed,$(2)) +verilator+rand+reset+2 \
               $(call CAL_COVER_RUN,cal$(1)/$(2)))

# $(call CAL_TB_SIM_RUN,TEST:SEED)
CAL_TB_SIM_RUN = $(call CAL_TEST_RULE,calsim16/$(1),$(CAL_MODEL_SO) $(MODEL_SO),$(call cal_tb_pass,$(1)),\
                   $(call SIM_UNIT_RANDOM,$(CAL_TB_TOP),$(CAL_TOP),$(call CAL_LIST,16) $(CAL_TB_LIST),\
                   $(call SIM_LIB,$(MODEL_SO)) $(call SIM_LIB,$(CAL_MODEL_SO)),,,$(call cal_tb_seed,$(1)),\
                   $(call cal_tb_args,$(1))))

$(foreach size,$(CAL_TB_SIZES),$(foreach word,$(CAL_TB_TESTS_$(size)),$(eval $(call CAL_TB_RUN,$(size),$(word)))))
$(foreach word,$(CAL_TB_TESTS_SIM),$(eval $(call CAL_TB_SIM_RUN,$(word))))
