# ============================================================================
# regs.mk
# FEC register unit testbench at both lane counts
# ============================================================================

FEC_REGS_LIST    := dv/fec/unit/regs/regs_unit.f
FEC_REGS_SOURCES := $(shell sed -n 's#^\(rtl\|dv\)/#&#p' $(FEC_REGS_LIST))
FEC_REGS_SEEDS   := 1 2
FEC_REGS_DIR      = $(FEC_BUILD)/unit_regs$(1)

# A run takes about a second even without optimization, which takes about a
# quarter off each build
FEC_REGS_OPT     := -O0

# Verilator runs both lane counts on two seeds, and the simulator runs the
# product size in four states.
FEC_REGS_RUNS := $(foreach size,$(FEC_SIZES),\
                   $(foreach seed,$(FEC_REGS_SEEDS),fec-unit-regs-$(size)-$(seed))) \
                 fec-sim-regs-4-1

FEC_REGS_LABELS := $(foreach size,$(FEC_SIZES),$(foreach seed,$(FEC_REGS_SEEDS),unit/regs$(size):$(seed))) \
                   sim/regs4:1

.PHONY: fec-test-regs-summary

FEC_PREPARE_fec-test-regs = $(call FEC_STEP_START,unit/regs); $(call FEC_STEP_START,sim/regs)
FEC_BUILDS_fec-test-regs := $(foreach size,$(FEC_SIZES),$(call FEC_REGS_DIR,$(size))/Vtb_fec_regs)
FEC_RUNS_fec-test-regs   := $(FEC_REGS_RUNS)

fec-test-regs-summary:
	@$(call FEC_STEP_SUMMARY,fec regs,$(FEC_REGS_LABELS))

define FEC_REGS_RULES
$(call FEC_REGS_DIR,$(1))/Vtb_fec_regs: $(FEC_REGS_SOURCES) $(FEC_REGS_LIST) $(FEC_WAIVE)
	@mkdir -p $$(@D)
	@if ! $(VERILATOR) --binary --timing --assert -Wno-fatal \
	    --x-assign unique --x-initial unique +define+FR_FEC_LANES=$(1) \
	    $(call FEC_COVER_OPTS,unit_regs$(1)) \
	    --top-module tb_fec_regs -Mdir $$(@D) -o Vtb_fec_regs \
	    $(FEC_WAIVE) -f $(FEC_REGS_LIST) $(call FEC_UNIT_BUILD,$(FEC_REGS_OPT)) \
	    > $$(@D)/build.log 2>&1; then \
	  tail -20 $$(@D)/build.log; \
	  exit 1; \
	fi

fec-unit-regs-$(1)-%: $(call FEC_REGS_DIR,$(1))/Vtb_fec_regs
	@$$(call FEC_STEP_RUN,unit/regs$(1):$$*,PASS tb_fec_regs,\
	  $$< +seed=$$* +verilator+seed+$$* +verilator+rand+reset+2 \
	  $(call FEC_COVER_RUN,unit/regs$(1):$$*))
endef

$(foreach size,$(FEC_SIZES),$(eval $(call FEC_REGS_RULES,$(size))))

fec-sim-regs-%:
	@size=$(firstword $(subst -, ,$*)); seed=$(lastword $(subst -, ,$*)); \
	$(call FEC_STEP_RUN,sim/regs$(subst -,:,$*),PASS tb_fec_regs,\
	  $(call SIM_UNIT,tb_fec_regs,$(FEC_REGS_LIST),,,FR_FEC_LANES=$$size,$$seed,+seed=$$seed))
