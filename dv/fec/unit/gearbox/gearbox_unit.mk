# ============================================================================
# gearbox_unit.mk
# Gearbox unit testbench at four and two lanes
# ============================================================================

# Each size is built once and run on every seed. A run passes when it exits
# 0 and prints its PASS line. The simulator then runs the four-lane bench
# once in four states.
FEC_GEARBOX_UNIT_LIST    := dv/fec/unit/gearbox/gearbox_unit.f
FEC_GEARBOX_UNIT_DIR      = $(BUILD)/fec/unit/gearbox$(1)
FEC_GEARBOX_UNIT_SEEDS   ?= 1 2
FEC_GEARBOX_UNIT_SOURCES := $(shell sed -n 's#^\(rtl\|dv\)/#&#p' $(FEC_GEARBOX_UNIT_LIST))

VERILATOR_FEC_GEARBOX = $(VERILATOR) --binary --timing --assert -Wno-fatal \
                        --x-assign unique --x-initial unique +define+FR_FEC_LANES=$(1) \
                        $(call FEC_COVER_OPTS,unit_gearbox$(1)) \
                        -f $(FEC_GEARBOX_UNIT_LIST) --top-module tb_gearbox \
                        -Mdir $(call FEC_GEARBOX_UNIT_DIR,$(1)) -o Vtb_gearbox \
                        $(call VERILATOR_OPT,$(UNIT_OPT))

FEC_GEARBOX_UNIT_LABELS := $(foreach size,$(FEC_SIZES),\
                             $(foreach seed,$(FEC_GEARBOX_UNIT_SEEDS),unit/gearbox$(size):$(seed))) \
                           sim/gearbox4:1
FEC_GEARBOX_UNIT_RUNS   := $(addprefix fec-unit-run/,$(subst :,.,$(FEC_GEARBOX_UNIT_LABELS)))

.PHONY: fec-test-gearbox-summary

FEC_PREPARE_fec-test-gearbox = $(call FEC_STEP_START,unit/gearbox); $(call FEC_STEP_START,sim/gearbox)
FEC_BUILDS_fec-test-gearbox := $(foreach size,$(FEC_SIZES),$(call FEC_GEARBOX_UNIT_DIR,$(size))/Vtb_gearbox)
FEC_RUNS_fec-test-gearbox   := $(FEC_GEARBOX_UNIT_RUNS)

fec-test-gearbox-summary:
	@$(call FEC_STEP_SUMMARY,fec gearbox,$(FEC_GEARBOX_UNIT_LABELS))

# A build that fails shows its log and fails its runs
define FEC_GEARBOX_UNIT_RULES
$(call FEC_GEARBOX_UNIT_DIR,$(1))/Vtb_gearbox: $(FEC_GEARBOX_UNIT_SOURCES) $(FEC_GEARBOX_UNIT_LIST)
	@mkdir -p $$(@D)
	@if ! $(call VERILATOR_FEC_GEARBOX,$(1)) > $$(@D)/build.log 2>&1; then \
	  tail -20 $$(@D)/build.log; \
	  exit 1; \
	fi

fec-unit-run/unit/gearbox$(1).%: $(call FEC_GEARBOX_UNIT_DIR,$(1))/Vtb_gearbox
	@$$(call FEC_STEP_RUN,unit/gearbox$(1):$$*,PASS tb_gearbox,\
	  $$< +seed=$$* +verilator+seed+$$* +verilator+rand+reset+2 \
	  $(call FEC_COVER_RUN,unit/gearbox$(1):$$*))
endef

$(foreach size,$(FEC_SIZES),$(eval $(call FEC_GEARBOX_UNIT_RULES,$(size))))

fec-unit-run/sim/gearbox4.1:
	@$(call FEC_STEP_RUN,sim/gearbox4:1,PASS tb_gearbox,\
	  $(call SIM_UNIT,tb_gearbox,$(FEC_GEARBOX_UNIT_LIST),,,FR_FEC_LANES=4,1,+seed=1))
