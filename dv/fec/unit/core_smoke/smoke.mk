# ============================================================================
# smoke.mk
# Decoder core smoke test at four and two lanes
# ============================================================================

FEC_SMOKE_LIST      := dv/fec/unit/core_smoke/core_smoke.f
FEC_SMOKE_SOURCES   := $(shell sed -n 's#^\(rtl\|dv\)/#&#p' $(FEC_SMOKE_LIST)) rtl/fr_fec_alpha.svh
FEC_SMOKE_SIZES     := 4 2
FEC_SMOKE_SEEDS     := 1 2 3 4
FEC_SMOKE_SIM_SEEDS := 1
FEC_SMOKE_DIR        = $(BUILD)/fec/core_smoke$(1)
FEC_SMOKE_RESULTS   := $(BUILD)/fec/core_smoke.results
FEC_SMOKE_RUNS      := $(foreach size,$(FEC_SMOKE_SIZES),$(foreach seed,$(FEC_SMOKE_SEEDS),\
                         unit/core_smoke$(size):$(seed)) \
                       $(foreach seed,$(FEC_SMOKE_SIM_SEEDS),sim/core_smoke$(size):$(seed)))
FEC_SMOKE_TESTS     := $(foreach size,$(FEC_SMOKE_SIZES),\
                         $(foreach seed,$(FEC_SMOKE_SEEDS),fec-smoke-$(size)-$(seed)) \
                         $(foreach seed,$(FEC_SMOKE_SIM_SEEDS),fec-smoke-sim-$(size)-$(seed)))

.PHONY: fec-test-smoke-summary $(FEC_SMOKE_TESTS)

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
define FEC_SMOKE_BUILD
$(call FEC_SMOKE_DIR,$(1))/Vtb_core_smoke: $(FEC_SMOKE_SOURCES) $(FEC_SMOKE_LIST)
	@mkdir -p $$(@D)
	@if ! $(VERILATOR) --binary --timing --assert -Wno-fatal \
	    --x-assign unique --x-initial unique $(call FEC_COVER_OPTS,unit_core_smoke$(1)) \
	    +define+FR_FEC_LANES=$(1) --top-module tb_core_smoke \
	    -Mdir $$(@D) -o Vtb_core_smoke -f $(FEC_SMOKE_LIST) \
	    $(call FEC_UNIT_BUILD,$(UNIT_OPT)) > $$(@D)/build.log 2>&1; then \
	  tail -20 $$(@D)/build.log; \
	  exit 1; \
	fi
endef

$(foreach size,$(FEC_SMOKE_SIZES),$(eval $(call FEC_SMOKE_BUILD,$(size))))

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# record LABEL LOG COMMAND..: a run passes when the command exits 0 and prints
# the PASS line of the bench
FEC_SMOKE_RECORD = record() { \
                     label=$$1; log=$$2; shift 2; \
                     start=$$(date +%s); \
                     if "$$@" > $$log 2>&1 && grep -q '^PASS tb_core_smoke' $$log; then \
                       result=pass; \
                     else \
                       result=fail; \
                     fi; \
                     echo "$$label $$result" >> $(FEC_SMOKE_RESULTS); \
                     printf '  %-24s %-4s %5d s\n' $$label $$result $$(( $$(date +%s) - start )); \
                     [ $$result = pass ]; \
                   }

# Verilator runs every seed from a random start state, each with its own
# coverage data. The simulator runs the first seed of each size in four
# states.
define FEC_SMOKE_RUN
fec-smoke-$(1)-$(2): $(call FEC_SMOKE_DIR,$(1))/Vtb_core_smoke
	@mkdir -p $(FEC_COVER_DATA)
	@$$(FEC_SMOKE_RECORD); record unit/core_smoke$(1):$(2) $(call FEC_SMOKE_DIR,$(1))/run_$(2).log \
	  $$< +seed=$(2) +verilator+seed+$(2) +verilator+rand+reset+2 \
	  $(call FEC_COVER_RUN,unit/core_smoke$(1):$(2))
endef

define FEC_SMOKE_SIM_RUN
fec-smoke-sim-$(1)-$(2):
	@mkdir -p $(call FEC_SMOKE_DIR,$(1))
	@$$(FEC_SMOKE_RECORD); record sim/core_smoke$(1):$(2) $(call FEC_SMOKE_DIR,$(1))/sim_$(2).log \
	  $(call SIM_UNIT,tb_core_smoke,$(FEC_SMOKE_LIST),,,FR_FEC_LANES=$(1),$(2),+seed=$(2))
endef

$(foreach size,$(FEC_SMOKE_SIZES),$(foreach seed,$(FEC_SMOKE_SEEDS),\
  $(eval $(call FEC_SMOKE_RUN,$(size),$(seed)))))
$(foreach size,$(FEC_SMOKE_SIZES),$(foreach seed,$(FEC_SMOKE_SIM_SEEDS),\
  $(eval $(call FEC_SMOKE_SIM_RUN,$(size),$(seed)))))

# ----------------------------------------------------------------------------
# Step
# ----------------------------------------------------------------------------
# A run that left no result counts as failed, and so does a step with no run
FEC_PREPARE_fec-test-smoke = mkdir -p $(BUILD)/fec $(FEC_COVER_DATA); : > $(FEC_SMOKE_RESULTS)
FEC_BUILDS_fec-test-smoke := $(foreach size,$(FEC_SMOKE_SIZES),$(call FEC_SMOKE_DIR,$(size))/Vtb_core_smoke)
FEC_RUNS_fec-test-smoke   := $(FEC_SMOKE_TESTS)

fec-test-smoke-summary:
	@passed=0; failed=0; \
	for label in $(FEC_SMOKE_RUNS); do \
	  if grep -qx "$$label pass" $(FEC_SMOKE_RESULTS); then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    echo "FAILED: $$label"; \
	  fi; \
	done; \
	echo "fec smoke: $$passed passed, $$failed failed"; \
	[ $$passed -gt 0 ] && [ $$failed -eq 0 ]
