# ============================================================================
# fec.mk
# Lint, elaboration and verification steps of the FEC decoder
# ============================================================================

FEC_TOP     := fr_fec_top
FEC_SIZES   := 4 2
FEC_BUILD   := $(BUILD)/fec
FEC_LIST     = rtl/fr_fec_top_$(1).f
FEC_WAIVE   := rtl/fr_fec_lint.vlt
FEC_RESULTS := $(FEC_BUILD)/test/results

.PHONY: fec-lint fec-elab fec-test fec-coverage fec-formal fec-mutants fec-model

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# Each tool and lane count is one job, and every job runs even when another
# fails.
FEC_LINT_STEPS := $(foreach size,$(FEC_SIZES),fec-lint-verilator-$(size) fec-lint-slang-$(size))

fec-lint:
	@$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target $(FEC_LINT_STEPS)

fec-lint-verilator-%:
	@echo "fec lint $*: verilator"
	@$(VERILATOR) --quiet --lint-only -Wall --top-module $(FEC_TOP) $(FEC_WAIVE) \
	  -f $(call FEC_LIST,$*) $(MACRO_MODELS)

fec-lint-slang-%:
	@echo "fec lint $*: slang"
	@$(SLANG) --quiet --top $(FEC_TOP) -Werror -f $(call FEC_LIST,$*) $(MACRO_MODELS)

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# The check names its top level by TOP
FEC_ELAB_STEPS := $(addprefix fec-elab-,$(FEC_SIZES))

fec-elab:
	@mkdir -p $(FEC_BUILD)/elab
	@$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target $(FEC_ELAB_STEPS)

fec-elab-%: TOP := $(FEC_TOP)
fec-elab-%:
	@echo "fec elab $*"
	@if ! $(call ELAB,$(call FEC_LIST,$*)) > $(FEC_BUILD)/elab/$*.log 2>&1; then \
	  cat $(FEC_BUILD)/elab/$*.log; \
	  exit 1; \
	fi

# ----------------------------------------------------------------------------
# Verification steps
# ----------------------------------------------------------------------------
# The verification folders add the targets of their steps to these lists.
# Top-level tests go to FEC_TB_TESTS and unit testbenches to FEC_UNIT_TESTS,
# and a test records its result with FEC_RUN. A list left empty fails its
# step.
FEC_TB_TESTS       :=
FEC_UNIT_TESTS     :=
FEC_COVERAGE_STEPS :=
FEC_FORMAL_STEPS   :=
FEC_MUTANT_STEPS   :=
FEC_MODEL_STEPS    :=

# $(call FEC_RUN,LABEL,LINE,COMMAND): runs the command into its own log and
# records the label with its result. A run passes when the command exits 0
# and a line of its log begins with LINE.
FEC_RUN = mkdir -p $(FEC_BUILD)/test; \
          log=$(FEC_BUILD)/test/$(subst /,_,$(subst :,_,$(1))).log; \
          if $(3) > $$log 2>&1 && grep -q '^$(2)' $$log; then \
            echo "$(1) pass" >> $(FEC_RESULTS); echo "  $(1) pass"; \
          else \
            echo "$(1) fail" >> $(FEC_RESULTS); echo "  $(1) FAILED, see $$log"; exit 1; \
          fi

-include dv/fec/tb/tests.mk
-include dv/fec/unit/unit.mk
include dv/fec/unit/regs/regs.mk
-include dv/fec/formal/formal.mk
-include dv/fec/mutants/mutants.mk
-include dv/fec/murphi/murphi.mk

# A step with nothing to run fails, and a missing test list counts as a
# failed test
fec-missing-%:
	@echo "error: no FEC $(subst -, ,$*) to run" >&2
	@exit 1

fec-test-missing-%:
	@echo "missing/$* fail" >> $(FEC_RESULTS)
	@echo "error: no FEC $(subst -, ,$*) to run" >&2
	@exit 1

FEC_STEPS = $(if $(strip $(1)),$(1),fec-$(3)missing-$(2))

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
fec-test:
	@rm -rf $(FEC_BUILD)/test; mkdir -p $(FEC_BUILD)/test; : > $(FEC_RESULTS)
	@$(MAKE) --no-print-directory -k -j $(JOBS) \
	  $(call FEC_STEPS,$(FEC_TB_TESTS),top-level-tests,test-) \
	  $(call FEC_STEPS,$(FEC_UNIT_TESTS),unit-tests,test-); \
	status=$$?; \
	passed=$$(grep -c ' pass$$' $(FEC_RESULTS)); \
	failed=$$(grep -c ' fail$$' $(FEC_RESULTS)); \
	echo "fec: $$passed passed, $$failed failed"; \
	[ $$status -eq 0 ] && [ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# ----------------------------------------------------------------------------
# Coverage, proofs, mutants and the protocol model
# ----------------------------------------------------------------------------
fec-coverage:
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(call FEC_STEPS,$(FEC_COVERAGE_STEPS),coverage)

fec-formal:
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(call FEC_STEPS,$(FEC_FORMAL_STEPS),proofs)

fec-mutants:
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(call FEC_STEPS,$(FEC_MUTANT_STEPS),mutants)

fec-model:
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(call FEC_STEPS,$(FEC_MODEL_STEPS),model)
