# ============================================================================
# system.mk
# Receiver and calibration engine on one AFE
# ============================================================================

# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
# The receiver at 16 symbols and the engine at its small build share one ADC
# word. Both file lists hold the receiver's package and reset wrapper, so the
# bench reads one list made of both with every repeated line dropped. The
# receiver model gives the channel and AFE, and the engine model the engine's
# expected outputs, both linked as libraries.
CAL_SYSTEM_DIR   := $(CAL_BUILD)/system
CAL_SYSTEM_FILES := $(CAL_SYSTEM_DIR)/files.f
CAL_SYSTEM_LIST  := dv/cal/system/system.f
CAL_SYSTEM_SV    := dv/cal/system/tb_cal_system.sv
CAL_SYSTEM_BIN   := $(CAL_SYSTEM_DIR)/Vtb_cal_system
CAL_SYSTEM_BUILT := $(CAL_SYSTEM_DIR)/built
CAL_SYSTEM_OPT   ?= -O1

CAL_SYSTEM_VERILATE = $(VERILATOR) --binary --timing --assert -j 1 -Wno-fatal \
                      --x-assign unique --x-initial unique --top-module tb_cal_system \
                      -Mdir $(CAL_SYSTEM_DIR) -o Vtb_cal_system $(LINT_WAIVE) $(CAL_WAIVE) \
                      -f $(CAL_SYSTEM_FILES) $(MACRO_MODELS) -f $(CAL_SYSTEM_LIST) \
                      $(abspath $(MODEL_LIB)) $(abspath $(CAL_MODEL_LIB)) -LDFLAGS -lm \
                      $(call VERILATOR_OPT,$(CAL_SYSTEM_OPT))

$(CAL_SYSTEM_FILES): $(call RTL_LIST,16) $(call CAL_LIST,16)
	@mkdir -p $(@D)
	@awk '!/^[ \t]*(\/\/|$$)/ && !seen[$$0]++' $^ > $@

# A failed build leaves no binary, so its runs fail too
$(CAL_SYSTEM_BUILT): $(MODEL_LIB) $(CAL_MODEL_LIB) $(CAL_SYSTEM_FILES) $(CAL_SYSTEM_SV) \
                     $(CAL_SYSTEM_LIST) $(wildcard rtl/*.sv rtl/*.svh)
	@rm -f $(CAL_SYSTEM_BIN); start=$$(date +%s); \
	if $(CAL_SYSTEM_VERILATE) > $(CAL_SYSTEM_DIR)/build.log 2>&1; then \
	  printf '  %-40s %-4s %5d s\n' "build cal system" done $$(( $$(date +%s) - start )); \
	else \
	  echo "  build cal system failed, see $(CAL_SYSTEM_DIR)/build.log"; \
	  tail -20 $(CAL_SYSTEM_DIR)/build.log; \
	fi; \
	touch $@

CAL_TEST_BUILDS += $(CAL_SYSTEM_BUILT)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# Verilator takes a seed of 0 as a request for a fresh one, so the seeds
# start at 1
CAL_SYSTEM_SEEDS ?= 1 2

$(foreach seed,$(CAL_SYSTEM_SEEDS),$(eval $(call CAL_TEST_RULE,system/cal_system:$(seed),\
  $(CAL_SYSTEM_BUILT),TEST PASSED cal_system $(seed),\
  $(CAL_SYSTEM_BIN) +test=cal_system +seed=$(seed) +verilator+seed+$(seed) \
  +verilator+rand+reset+2 $(call CAL_COVER_RUN,system/cal_system:$(seed)))))
