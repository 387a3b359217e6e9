# ============================================================================
# lock_unit.mk
# Marker lock unit testbench at four and two lanes
# ============================================================================

# Each size is built once and run on every seed. A run passes when it exits
# 0 and prints its PASS line. The simulator then runs the four-lane bench
# once in four states.
FEC_LOCK_UNIT_LIST    := dv/fec/unit/lock/lock_unit.f
FEC_LOCK_UNIT_DIR      = $(BUILD)/fec/unit/lock$(1)
FEC_LOCK_UNIT_SEEDS   ?= 1 2
FEC_LOCK_UNIT_SOURCES := $(shell sed -n 's#^\(rtl\|dv\)/#&#p' $(FEC_LOCK_UNIT_LIST))

VERILATOR_FEC_LOCK = $(VERILATOR) --binary --timing --assert -Wno-fatal \
                     --x-assign unique --x-initial unique +define+FR_FEC_LANES=$(1) \
                     $(call FEC_COVER_OPTS,unit_lock$(1)) \
                     -f $(FEC_LOCK_UNIT_LIST) --top-module tb_lock \
                     -Mdir $(call FEC_LOCK_UNIT_DIR,$(1)) -o Vtb_lock \
                     $(call VERILATOR_OPT,$(UNIT_OPT))

FEC_LOCK_UNIT_LABELS := $(foreach size,$(FEC_SIZES),\
                          $(foreach seed,$(FEC_LOCK_UNIT_SEEDS),unit/lock$(size):$(seed))) \
                        sim/lock4:1
FEC_LOCK_UNIT_RUNS   := $(addprefix fec-unit-run/,$(subst :,.,$(FEC_LOCK_UNIT_LABELS)))

.PHONY: fec-test-lock-summary

FEC_PREPARE_fec-test-lock = $(call FEC_STEP_START,unit/lock); $(call FEC_STEP_START,sim/lock)
FEC_BUILDS_fec-test-lock := $(foreach size,$(FEC_SIZES),$(call FEC_LOCK_UNIT_DIR,$(size))/Vtb_lock)
FEC_RUNS_fec-test-lock   := $(FEC_LOCK_UNIT_RUNS)

fec-test-lock-summary:
	@$(call FEC_STEP_SUMMARY,fec lock,$(FEC_LOCK_UNIT_LABELS))

# A build that fails shows its log and fails its runs
define FEC_LOCK_UNIT_RULES
$(call FEC_LOCK_UNIT_DIR,$(1))/Vtb_lock: $(FEC_LOCK_UNIT_SOURCES) $(FEC_LOCK_UNIT_LIST)
	@mkdir -p $$(@D)
	@if ! $(call VERILATOR_FEC_LOCK,$(1)) > $$(@D)/build.log 2>&1; then \
	  tail -20 $$(@D)/build.log; \
	  exit 1; \
	fi

fec-unit-run/unit/lock$(1).%: $(call FEC_LOCK_UNIT_DIR,$(1))/Vtb_lock
	@$$(call FEC_STEP_RUN,unit/lock$(1):$$*,PASS tb_lock,\
	  $$< +seed=$$* +verilator+seed+$$* +verilator+rand+reset+2 \
	  $(call FEC_COVER_RUN,unit/lock$(1):$$*))
endef

$(foreach size,$(FEC_SIZES),$(eval $(call FEC_LOCK_UNIT_RULES,$(size))))

fec-unit-run/sim/lock4.1:
	@$(call FEC_STEP_RUN,sim/lock4:1,PASS tb_lock,\
	  $(call SIM_UNIT,tb_lock,$(FEC_LOCK_UNIT_LIST),,,FR_FEC_LANES=4,1,+seed=1))
