# ============================================================================
# fec.mk
# Lint, elaboration and verification steps of the FEC decoder
# ============================================================================

FEC_TOP     := fr_fec_top
FEC_SIZES   := 4 2
FEC_BUILD   := $(BUILD)/fec
FEC_LIST     = rtl/fr_fec_top_$(1).f
FEC_WAIVE   := rtl/fr_fec_lint.vlt

# The makefile that was read first, which the inner make calls read again
FEC_MAKEFILE := $(firstword $(MAKEFILE_LIST))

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
# Each verification folder defines its steps as targets of their own and adds
# their names to these lists. A step with nothing in its list fails. The test
# steps are listed under Test graph below.
FEC_COVERAGE_STEPS :=
FEC_FORMAL_STEPS   :=
FEC_MUTANT_STEPS   :=
FEC_MODEL_STEPS    :=

# $(call FEC_STEP_RUN,LABEL,LINE,COMMAND): runs the command into its own log and
# records the label with its result in FEC_STEP_RESULTS. A run passes when
# the command exits 0 and a line of its log begins with LINE.
FEC_STEP_DIR     := $(FEC_BUILD)/step
FEC_STEP_RESULTS := $(FEC_STEP_DIR)/results

FEC_STEP_RUN = mkdir -p $(FEC_STEP_DIR); \
          log=$(FEC_STEP_DIR)/$(subst /,_,$(subst :,_,$(1))).log; \
          start=$$(date +%s); \
          if $(3) > $$log 2>&1 && grep -q '^$(2)' $$log; then \
            echo "$(1) pass" >> $(FEC_STEP_RESULTS); \
            printf '  %-36s %-4s %5d s\n' "$(1)" pass $$(( $$(date +%s) - start )); \
          else \
            echo "$(1) fail" >> $(FEC_STEP_RESULTS); echo "  $(1) FAILED, see $$log"; exit 1; \
          fi

# $(call FEC_STEP_START,PREFIX): drops the results of an earlier run of a
# step, whose labels begin with PREFIX
FEC_STEP_START = mkdir -p $(FEC_STEP_DIR) $(FEC_COVER_DATA); touch $(FEC_STEP_RESULTS); \
                 sed -i '\|^$(1)|d' $(FEC_STEP_RESULTS)

# $(call FEC_STEP_SUMMARY,NAME,LABELS): fails unless every label passed
FEC_STEP_SUMMARY = passed=0; failed=0; \
                   for label in $(2); do \
                     if grep -qx "$$label pass" $(FEC_STEP_RESULTS); then passed=$$((passed + 1)); \
                     else failed=$$((failed + 1)); echo "FAILED: $$label"; fi; \
                   done; \
                   echo "$(1): $$passed passed, $$failed failed"; \
                   [ $$passed -gt 0 ] && [ $$failed -eq 0 ]

# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------
# The benches of FEC_COVER_BUILDS are compiled with FEC_COVER_OPTS, and each
# of their runs writes its data to FEC_COVER_DATA under its own label, with
# / and : written as _ (tb2_fec_smoke_1.dat for tb2/fec_smoke:1).
#
# The four-lane top level is left out. Coverage made its runs about twice as
# slow, and its data added no line or branch to those of the two-lane top
# level and the four-lane unit benches.
FEC_COVER_DATA   := $(FEC_BUILD)/coverage
FEC_COVER_BUILDS := tb2 fec_unit_lanes4 fec_unit_lanes2 unit_regs4 unit_regs2 \
                    unit_core_smoke4 unit_core_smoke2 unit_lock4 unit_lock2 \
                    unit_gearbox4 unit_gearbox2 unit_deskew
FEC_COVER_OPTS    = $(if $(filter $(1),$(FEC_COVER_BUILDS)),--coverage-line --coverage-user \
                      dv/fec/cover/fr_fec_cover.vlt)
FEC_COVER_RUN     = +verilator+coverage+file+$(FEC_COVER_DATA)/$(subst :,_,$(subst /,_,$(1))).dat

# ----------------------------------------------------------------------------
# Unit bench builds
# ----------------------------------------------------------------------------
# $(call FEC_UNIT_BUILD,OPT): the build settings of every FEC unit bench, with
# OPT for the generated model. Verilator gets -j 1, so that a build takes one
# job slot of the test graph and compiles the generated C++ as one file of
# each kind, which took 8% to 13% less processor time than the separate files
# of the lock and register benches. Functions are split at 2000 statements,
# as in the top-level benches, which took 3% off the decoder core's build.
# The runtime library is compiled at the level of the receiver's benches,
# which the compiler cache then serves.
FEC_UNIT_BUILD = -j 1 --output-split-cfuncs 2000 -MAKEFLAGS OPT_FAST=$(1) \
                 -MAKEFLAGS OPT_GLOBAL=$(UNIT_OPT)

# ----------------------------------------------------------------------------
# Seeded unit benches
# ----------------------------------------------------------------------------
# $(call FEC_SEEDED_UNIT,NAME,SEEDS): the testbench tb_NAME of
# dv/fec/unit/NAME, built once at each lane count and run on every seed from
# a random start state, and run once at four lanes in the simulator in four
# states. Its step is fec-test-NAME, and a run passes when it exits 0 and
# prints its PASS line.
fec_seeded_list = dv/fec/unit/$(1)/$(1)_unit.f
fec_seeded_dir  = $(BUILD)/fec/unit/$(1)$(2)

FEC_SEEDED_VERILATE = $(VERILATOR) --binary --timing --assert -Wno-fatal \
                      --x-assign unique --x-initial unique +define+FR_FEC_LANES=$(2) \
                      $(call FEC_COVER_OPTS,unit_$(1)$(2)) \
                      -f $(call fec_seeded_list,$(1)) --top-module tb_$(1) \
                      -Mdir $(call fec_seeded_dir,$(1),$(2)) -o Vtb_$(1) \
                      $(call FEC_UNIT_BUILD,$(UNIT_OPT))

# A build that fails shows its log and fails its runs
define FEC_SEEDED_SIZE
$(call fec_seeded_dir,$(1),$(2))/Vtb_$(1): $(FEC_SEEDED_SOURCES_$(1)) $(call fec_seeded_list,$(1))
	@mkdir -p $$(@D)
	@if ! $(call FEC_SEEDED_VERILATE,$(1),$(2)) > $$(@D)/build.log 2>&1; then \
	  tail -20 $$(@D)/build.log; \
	  exit 1; \
	fi

fec-unit-run/unit/$(1)$(2).%: $(call fec_seeded_dir,$(1),$(2))/Vtb_$(1)
	@$$(call FEC_STEP_RUN,unit/$(1)$(2):$$*,PASS tb_$(1),\
	  $$< +seed=$$* +verilator+seed+$$* +verilator+rand+reset+2 \
	  $(call FEC_COVER_RUN,unit/$(1)$(2):$$*))
endef

define FEC_SEEDED_UNIT
FEC_SEEDED_SOURCES_$(1) := $(shell sed -n 's#^\(rtl\|dv\)/#&#p' $(call fec_seeded_list,$(1)))
FEC_SEEDED_LABELS_$(1)  := $(foreach size,$(FEC_SIZES),$(foreach seed,$(2),unit/$(1)$(size):$(seed))) \
                           sim/$(1)4:1

FEC_PREPARE_fec-test-$(1) = $$(call FEC_STEP_START,unit/$(1)); $$(call FEC_STEP_START,sim/$(1))
FEC_BUILDS_fec-test-$(1) := $(foreach size,$(FEC_SIZES),$(call fec_seeded_dir,$(1),$(size))/Vtb_$(1))
FEC_RUNS_fec-test-$(1)   := $$(addprefix fec-unit-run/,$$(subst :,.,$$(FEC_SEEDED_LABELS_$(1))))

.PHONY: fec-test-$(1)-summary

fec-test-$(1)-summary:
	@$$(call FEC_STEP_SUMMARY,fec $(1),$$(FEC_SEEDED_LABELS_$(1)))

$$(foreach size,$(FEC_SIZES),$$(eval $$(call FEC_SEEDED_SIZE,$(1),$$(size))))

fec-unit-run/sim/$(1)4.1:
	@$$(call FEC_STEP_RUN,sim/$(1)4:1,PASS tb_$(1),\
	  $$(call SIM_UNIT,tb_$(1),$(call fec_seeded_list,$(1)),,,FR_FEC_LANES=4,1,+seed=1))
endef

-include dv/fec/tb/tests.mk
-include dv/fec/unit/unit.mk
-include dv/fec/unit/regs/regs.mk
-include dv/fec/unit/lock/lock_unit.mk
-include dv/fec/unit/gearbox/gearbox_unit.mk
-include dv/fec/unit/deskew/deskew.mk
-include dv/fec/unit/core_smoke/smoke.mk
-include dv/fec/system/system.mk
-include dv/fec/formal/formal.mk
-include dv/fec/formal/gearbox/gearbox.mk
-include dv/fec/formal/kes/kes.mk
-include dv/fec/cover/cover.mk
-include dv/fec/mutants/mutants.mk
-include dv/fec/murphi/murphi.mk

FEC_FORMAL_STEPS += fec-formal-gearbox

# $(call FEC_SEQUENCE,NAME,STEPS): runs the steps one after another, each
# with the full job count, and fails when any fails or there is none
FEC_SEQUENCE = status=0; \
               for step in $(2); do \
                 echo "$$step"; \
                 $(MAKE) --no-print-directory $$step || status=1; \
               done; \
               if [ -z "$(strip $(2))" ]; then echo "error: no FEC $(1) to run" >&2; status=1; fi; \
               exit $$status

fec-coverage:
	@$(call FEC_SEQUENCE,coverage,$(FEC_COVERAGE_STEPS))

fec-formal:
	@$(call FEC_SEQUENCE,proofs,$(FEC_FORMAL_STEPS))

fec-mutants:
	@$(call FEC_SEQUENCE,mutants,$(FEC_MUTANT_STEPS))

fec-model:
	@$(call FEC_SEQUENCE,models,$(FEC_MODEL_STEPS))

# ----------------------------------------------------------------------------
# Test graph
# ----------------------------------------------------------------------------
# Every test step S of FEC_TEST_STEPS gives its own
#   FEC_PREPARE_S  commands that drop its results of an earlier run
#   FEC_BUILDS_S   its bench builds
#   FEC_RUNS_S     its runs, each waiting for its own build
#   S-summary      a target that fails unless every run of S passed
# make S runs one step alone. make fec-test runs the builds and runs of every
# step as jobs of one make -j graph, so that all of them share the job slots
# and a run waits for its own build alone.
FEC_TEST_STEPS := fec-test-top fec-test-unit fec-test-regs fec-test-smoke fec-test-lock \
                  fec-test-gearbox fec-unit-deskew fec-test-system

FEC_MAKE = $(MAKE) --no-print-directory -f $(FEC_MAKEFILE)

# $(call FEC_GRAPH,TARGETS,SUMMARIES): makes the targets with at most JOBS
# jobs, then every summary, and fails when any of them fails
FEC_GRAPH = $(FEC_MAKE) -k -j $(JOBS) $(1); \
            status=$$?; \
            $(FEC_MAKE) -k $(2) && exit $$status

# The builds start first, those of the steps with the most runs first, then
# the system runs, the longest of all, and the longest top-level runs, so
# that none of them is left to end alone.
FEC_BUILD_ORDER := fec-test-unit fec-test-top fec-test-smoke fec-unit-deskew fec-test-regs \
                   fec-test-lock fec-test-gearbox

fec_unique = $(if $(1),$(firstword $(1)) $(call fec_unique,$(filter-out $(firstword $(1)),$(1))))

FEC_TEST_ORDER := $(call fec_unique,$(foreach step,$(FEC_BUILD_ORDER) $(FEC_TEST_STEPS),$(FEC_BUILDS_$(step))) \
                    $(FEC_SYSTEM_UNKNOWN_TARGETS) $(FEC_SYSTEM_SIM_TARGETS) $(FEC_LONG_RUNS) \
                    $(foreach step,$(FEC_TEST_STEPS),$(FEC_RUNS_$(step))))

.PHONY: fec-test-graph $(FEC_TEST_STEPS)

fec-test-graph: $(FEC_TEST_ORDER)

# In the graph every build and run waits for the C libraries that some of
# them link. Make queues each job that it finds ready in the order found, so
# otherwise the builds and runs that need no library would be queued while
# the libraries compile, and the builds that link them would start last.
FEC_TEST_LIBRARIES := $(FEC_MODEL_LIB) $(FEC_UNIT_REF_LIB) $(FEC_SYSTEM_FILES)

ifneq ($(filter fec-test-graph,$(MAKECMDGOALS)),)
$(filter-out $(FEC_TEST_LIBRARIES),$(FEC_TEST_ORDER)): | $(FEC_TEST_LIBRARIES)
endif

# The system step keeps a recipe of its own, so that it also runs from
# system.mk alone
$(filter-out fec-test-system,$(FEC_TEST_STEPS)):
	@$(FEC_PREPARE_$@)
	@$(call FEC_GRAPH,$(FEC_BUILDS_$@) $(FEC_RUNS_$@),$@-summary)

# The data and results of an earlier run go first, so that the coverage
# step reads this run alone
fec-test:
	@rm -rf $(FEC_COVER_DATA) $(FEC_STEP_DIR); mkdir -p $(FEC_COVER_DATA)
	@$(foreach step,$(FEC_TEST_STEPS),$(FEC_PREPARE_$(step));) true
	@$(call FEC_GRAPH,fec-test-graph,$(addsuffix -summary,$(FEC_TEST_STEPS)))
