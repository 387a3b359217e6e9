# ============================================================================
# regs.mk
# FEC register unit testbench at both lane counts
# ============================================================================

FEC_REGS_LIST    := dv/fec/unit/regs/regs_unit.f
FEC_REGS_SOURCES := $(shell sed -n 's#^\(rtl\|dv\)/#&#p' $(FEC_REGS_LIST))
FEC_REGS_SEEDS   := 1 2
FEC_REGS_DIR      = $(FEC_BUILD)/unit_regs$(1)

# Verilator runs both lane counts on two seeds, and the simulator runs the
# product size in four states.
FEC_REGS_RUNS := $(foreach size,$(FEC_SIZES),\
                   $(foreach seed,$(FEC_REGS_SEEDS),fec-unit-regs-$(size)-$(seed))) \
                 fec-sim-regs-4-1

FEC_TEST_STEPS += fec-test-regs

.PHONY: fec-test-regs

fec-test-regs:
	@rm -rf $(FEC_STEP_DIR); mkdir -p $(FEC_STEP_DIR); : > $(FEC_STEP_RESULTS)
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(FEC_REGS_RUNS); \
	status=$$?; \
	passed=$$(grep -c ' pass$$' $(FEC_STEP_RESULTS)); \
	failed=$$(( $(words $(FEC_REGS_RUNS)) - passed )); \
	echo "fec regs: $$passed passed, $$failed failed"; \
	[ $$status -eq 0 ] && [ $$failed -eq 0 ]

define FEC_REGS_RULES
$(call FEC_REGS_DIR,$(1))/Vtb_fec_regs: $(FEC_REGS_SOURCES) $(FEC_REGS_LIST) $(FEC_WAIVE)
	@mkdir -p $$(@D)
	@if ! $(VERILATOR) --binary --timing --assert -Wno-fatal \
	    --x-assign unique --x-initial unique +define+FR_FEC_LANES=$(1) \
	    --top-module tb_fec_regs -Mdir $$(@D) -o Vtb_fec_regs \
	    $(FEC_WAIVE) -f $(FEC_REGS_LIST) > $$(@D)/build.log 2>&1; then \
	  tail -20 $$(@D)/build.log; \
	  exit 1; \
	fi

fec-unit-regs-$(1)-%: $(call FEC_REGS_DIR,$(1))/Vtb_fec_regs
	@$$(call FEC_STEP_RUN,unit/regs$(1):$$*,PASS tb_fec_regs,\
	  $$< +seed=$$* +verilator+seed+$$* +verilator+rand+reset+2)
endef

$(foreach size,$(FEC_SIZES),$(eval $(call FEC_REGS_RULES,$(size))))

fec-sim-regs-%:
	@size=$(firstword $(subst -, ,$*)); seed=$(lastword $(subst -, ,$*)); \
	$(call FEC_STEP_RUN,sim/regs$(subst -,:,$*),PASS tb_fec_regs,\
	  $(call SIM_UNIT,tb_fec_regs,$(FEC_REGS_LIST),,,FR_FEC_LANES=$$size,$$seed,+seed=$$seed))
