# ============================================================================
# cal.mk
# Lint, elaboration, tests and synthesis of the calibration engine
# ============================================================================

CAL_TOP    := fr_cal_top
CAL_SIZES  := 128 16
CAL_BUILD  := $(BUILD)/cal
CAL_LIST    = rtl/fr_cal_top_$(1).f
CAL_WAIVE  := rtl/fr_cal_lint.vlt

# The makefile that was read first, which the inner make calls read again
CAL_MAKEFILE := $(firstword $(MAKEFILE_LIST))
CAL_MAKE      = $(MAKE) --no-print-directory -f $(CAL_MAKEFILE)

.PHONY: cal-lint cal-elab cal-test cal-test-graph cal-test-summary cal-synth

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
CAL_LINT_STEPS := $(foreach size,$(CAL_SIZES),cal-lint-verilator-$(size) cal-lint-slang-$(size))

cal-lint:
	@$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target $(CAL_LINT_STEPS)

cal-lint-verilator-%:
	@echo "cal lint $*: verilator"
	@$(VERILATOR) --quiet --lint-only -Wall --top-module $(CAL_TOP) $(CAL_WAIVE) \
	  -f $(call CAL_LIST,$*)

cal-lint-slang-%:
	@echo "cal lint $*: slang"
	@$(SLANG) --quiet --top $(CAL_TOP) -Werror -f $(call CAL_LIST,$*)

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
CAL_ELAB_STEPS := $(addprefix cal-elab-,$(CAL_SIZES))

cal-elab:
	@mkdir -p $(CAL_BUILD)/elab
	@$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target $(CAL_ELAB_STEPS)

cal-elab-%: TOP := $(CAL_TOP)
cal-elab-%:
	@echo "cal elab $*"
	@if ! $(call ELAB,$(call CAL_LIST,$*)) > $(CAL_BUILD)/elab/$*.log 2>&1; then \
	  cat $(CAL_BUILD)/elab/$*.log; \
	  exit 1; \
	fi

# ----------------------------------------------------------------------------
# Test graph
# ----------------------------------------------------------------------------
# Each verification folder adds its builds to CAL_TEST_BUILDS and its runs by
# CAL_TEST_RULE. make cal-test runs every build and run as one make -j graph
# and then fails unless every run passed. A run passes when its command exits
# 0 and, unless LINE is empty, a line of its log begins with LINE.
CAL_TEST_DIR     := $(CAL_BUILD)/test
CAL_RESULTS      := $(CAL_TEST_DIR)/results
CAL_COVER_DATA   := $(CAL_BUILD)/coverage
CAL_TEST_BUILDS  :=
CAL_TEST_LABELS  :=
CAL_KNOWN_FAIL   :=

CAL_RECORD = $(call RECORDER,$(CAL_RESULTS),$(CAL_TEST_DIR))

# $(call CAL_TEST_RULE,LABEL,PREREQUISITES,LINE,COMMAND)
define CAL_TEST_RULE
cal-run/$(subst :,.,$(1)): $(2)
	@$$(CAL_RECORD); record $(1) "$(strip $(3))" $(4)
CAL_TEST_LABELS += $(1)
endef

# Coverage options of a build, for the builds that dv/cal/cover/cover.mk
# measures
CAL_COVER_OPTS = $(if $(filter $(1),$(CAL_COVER_BUILDS)),--coverage-line --coverage-user \
                   -f $(CAL_COVER_LIST))

# Each run names its own coverage file, which a build without coverage ignores
CAL_COVER_RUN = +verilator+coverage+file+$(CAL_COVER_DATA)/$(subst :,_,$(subst /,_,$(1))).dat

# $(call CAL_UNIT_BENCH,NAME,TOP,SEEDS): the unit testbench TOP of
# dv/cal/unit/NAME, listed in NAME_unit.f, built at 16 symbols and at 8
# symbols in 4 groups, run in Verilator on every seed from a random initial
# state and once in the simulator in four states at 16 symbols. A run passes
# on its line PASS TOP. Each run takes seconds, so the builds skip C++
# optimization.
cal_unit_list    = dv/cal/unit/$(1)/$(1)_unit.f
cal_unit_binary  = $(CAL_BUILD)/unit/$(1)$(2)/V$(3)
CAL_UNIT_DEFINES_16 := FR_SYMBOLS=16
CAL_UNIT_DEFINES_8  := FR_SYMBOLS=8 FR_GROUPS=4

define CAL_UNIT_SIZE
$(call cal_unit_binary,$(1),$(3),$(2)): $(shell sed -n 's#^\(rtl\|dv\)/#&#p' $(call cal_unit_list,$(1))) \
    $(call cal_unit_list,$(1)) $(CAL_WAIVE)
	@mkdir -p $$(@D)
	@if ! $(VERILATOR) --binary --timing --assert -j 1 -Wno-fatal \
	    --x-assign unique --x-initial unique $(addprefix +define+,$(CAL_UNIT_DEFINES_$(3))) \
	    --top-module $(2) -Mdir $$(@D) -o V$(2) $(call CAL_COVER_OPTS,unit_$(1)$(3)) \
	    $(CAL_WAIVE) -f $(call cal_unit_list,$(1)) $(call VERILATOR_OPT,-O0) \
	    > $$(@D)/build.log 2>&1; then \
	  tail -20 $$(@D)/build.log; \
	  exit 1; \
	fi
CAL_TEST_BUILDS += $(call cal_unit_binary,$(1),$(3),$(2))
$(foreach seed,$(4),$(eval $(call CAL_TEST_RULE,unit/$(1)$(3):$(seed),$(call cal_unit_binary,$(1),$(3),$(2)),\
  PASS $(2),$(call cal_unit_binary,$(1),$(3),$(2)) +seed=$(seed) +verilator+seed+$(seed) \
  +verilator+rand+reset+2 $(call CAL_COVER_RUN,unit/$(1)$(3):$(seed)))))
endef

CAL_UNIT_BENCH = $(foreach size,16 8,$(eval $(call CAL_UNIT_SIZE,$(1),$(2),$(size),$(3)))) \
  $(eval $(call CAL_TEST_RULE,sim/$(1)16:1,$(call cal_unit_list,$(1)),PASS $(2),\
    $(call SIM_UNIT,$(2),$(call cal_unit_list,$(1)),,,$(CAL_UNIT_DEFINES_16),1,+seed=1)))

-include dv/cal/cover/cover.mk
-include dv/cal/model/model.mk
-include dv/cal/targets/targets.mk
-include dv/cal/tb/tests.mk
-include dv/cal/system/system.mk
-include $(wildcard dv/cal/unit/*/*.mk)
-include dv/cal/pnr.mk
-include dv/cal/formal/formal.mk

cal-test-graph: $(CAL_TEST_BUILDS) $(addprefix cal-run/,$(subst :,.,$(CAL_TEST_LABELS)))

cal-test:
	@rm -rf $(CAL_TEST_DIR) $(CAL_COVER_DATA); mkdir -p $(CAL_TEST_DIR) $(CAL_COVER_DATA); : > $(CAL_RESULTS)
	@$(CAL_MAKE) -k -j $(JOBS) cal-test-graph; \
	status=$$?; \
	$(CAL_MAKE) cal-test-summary && exit $$status

# A known failure matches the whole label. A run that left no result fails,
# and so does an empty list.
cal-test-summary:
	@passed=0; failed=0; blocking=0; \
	for label in $(CAL_TEST_LABELS); do \
	  if ! grep -q "^$$label " $(CAL_RESULTS); then echo "FAILED: $$label (no result)"; blocking=$$((blocking + 1)); fi; \
	done; \
	while read label result seconds; do \
	  known=no; \
	  for entry in $(CAL_KNOWN_FAIL); do [ "$$entry" = "$$label" ] && known=yes; done; \
	  if [ $$result = pass ]; then \
	    passed=$$((passed + 1)); \
	    if [ $$known = yes ]; then echo "known failure passed: $$label"; fi; \
	  else \
	    failed=$$((failed + 1)); \
	    if [ $$known = yes ]; then echo "known failure: $$label"; \
	    else echo "FAILED: $$label"; blocking=$$((blocking + 1)); fi; \
	  fi; \
	done < $(CAL_RESULTS); \
	echo "cal: $$passed passed, $$failed failed"; \
	[ $$((passed + failed)) -gt 0 ] && [ $$blocking -eq 0 ]

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
CAL_SYNTH_SIZE ?= 128
CAL_SYNTH_DIR  := $(CAL_BUILD)/synth/$(CAL_SYNTH_SIZE)
CAL_SYNTH_UNITS := u_regs fr_cal_regs u_sign fr_cal_sign u_correlate fr_cal_correlate \
                   u_update fr_cal_update

cal-synth:
	@mkdir -p $(CAL_SYNTH_DIR)
	@if ! $(call SYNTH,$(CAL_TOP),$(CAL_SYNTH_UNITS),$(call CAL_LIST,$(CAL_SYNTH_SIZE)),$(SDC),$(CAL_SYNTH_DIR)) \
	    > $(CAL_SYNTH_DIR)/synth.log 2>&1; then \
	  tail -30 $(CAL_SYNTH_DIR)/synth.log; \
	  exit 1; \
	fi; \
	cat $(CAL_SYNTH_DIR)/report.txt
