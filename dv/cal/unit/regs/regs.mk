# ============================================================================
# regs.mk
# Calibration register unit testbench at 16 and 8 symbols
# ============================================================================

CAL_REGS_LIST    := dv/cal/unit/regs/regs_unit.f
CAL_REGS_SOURCES := $(shell sed -n 's#^\(rtl\|dv\)/#&#p' $(CAL_REGS_LIST))
CAL_REGS_SIZES   := 16 8
CAL_REGS_SEEDS   := 1 2 3 4
CAL_REGS_BIN      = $(CAL_BUILD)/unit/regs$(1)/Vtb_cal_regs

CAL_REGS_DEFINES_16 := FR_SYMBOLS=16
CAL_REGS_DEFINES_8  := FR_SYMBOLS=8 FR_GROUPS=4

# A run takes under a second, so the build skips C++ optimization
define CAL_REGS_BUILD
$(call CAL_REGS_BIN,$(1)): $(CAL_REGS_SOURCES) $(CAL_REGS_LIST) $(CAL_WAIVE)
	@mkdir -p $$(@D)
	@if ! $(VERILATOR) --binary --timing --assert -Wno-fatal \
	    --x-assign unique --x-initial unique $(addprefix +define+,$(CAL_REGS_DEFINES_$(1))) \
	    --top-module tb_cal_regs -Mdir $$(@D) -o Vtb_cal_regs \
	    $(CAL_WAIVE) -f $(CAL_REGS_LIST) $(call VERILATOR_OPT,-O0) \
	    > $$(@D)/build.log 2>&1; then \
	  tail -20 $$(@D)/build.log; \
	  exit 1; \
	fi

CAL_TEST_BUILDS += $(call CAL_REGS_BIN,$(1))
endef

$(foreach size,$(CAL_REGS_SIZES),$(eval $(call CAL_REGS_BUILD,$(size))))

# Verilator runs both sizes on every seed from a random initial state, and
# the simulator runs the small size once in four states.
CAL_REGS_RUN = $(call CAL_REGS_BIN,$(1)) +seed=$(2) +verilator+seed+$(2) \
               +verilator+rand+reset+2 $(call CAL_COVER_RUN,unit/regs$(1):$(2))

$(foreach size,$(CAL_REGS_SIZES),$(foreach seed,$(CAL_REGS_SEEDS),$(eval $(call CAL_TEST_RULE,unit/regs$(size):$(seed),$(call CAL_REGS_BIN,$(size)),PASS tb_cal_regs,$(call CAL_REGS_RUN,$(size),$(seed))))))

$(eval $(call CAL_TEST_RULE,sim/regs16:1,$(CAL_REGS_SOURCES) $(CAL_REGS_LIST),PASS tb_cal_regs,$(call SIM_UNIT,tb_cal_regs,$(CAL_REGS_LIST),,,$(CAL_REGS_DEFINES_16),1,+seed=1)))
