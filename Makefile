# ============================================================================
# Makefile
# Lint, tests, proofs, synthesis and layout of Finfoot-RX
# ============================================================================

SHELL     := /bin/bash
TOP       := fr_top
BUILD     := build
SIZES     := 128 16
JOBS      ?= $(shell nproc)
FLOW_HOME ?= /opt/orfs/flow

VERILATOR := verilator
VERILATOR_COVERAGE := verilator_coverage
SLANG     := slang
SBY       := sby
CC        := gcc
CFLAGS    := -O2 -Wall

RTL_LIST   = rtl/$(TOP)_$(1).f
LINT_WAIVE := rtl/fr_lint.vlt
SDC        := syn/$(TOP).sdc

# Simulation models of the PDK macros. Lint and the testbenches read them, and
# synthesis takes the macros from their Liberty files instead.
MACRO_MODELS := dv/macro/fakeregfile_128x64.v

# ASAP7 RVT cells and the histogram's register file macro at the slow corner
ASAP7_LIB    := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBERTY := $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                $(ASAP7_LIB)/fakeregfile_128x64.lib

include tools/tools.mk

.PHONY: all lint test elab coverage formal synth clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint:
	@set -e; \
	for size in $(SIZES); do \
	  echo "lint $$size: verilator"; \
	  $(VERILATOR) --quiet --lint-only -Wall --top-module $(TOP) $(LINT_WAIVE) \
	    -f $(call RTL_LIST,$$size) $(MACRO_MODELS); \
	  echo "lint $$size: slang"; \
	  $(SLANG) --quiet --top $(TOP) -Werror -f $(call RTL_LIST,$$size) $(MACRO_MODELS); \
	done

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
elab:
	@set -e; mkdir -p $(BUILD)/elab; \
	for size in $(SIZES); do \
	  echo "elab $$size"; \
	  if ! $(call ELAB,$(call RTL_LIST,$$size)) > $(BUILD)/elab/$$size.log 2>&1; then \
	    cat $(BUILD)/elab/$$size.log; \
	    exit 1; \
	  fi; \
	done

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
-include dv/tb/tests.mk

TEST_DIR := $(BUILD)/test
RESULTS  := $(TEST_DIR)/results

# Testbench and model sources
TB_TOP     := fr_tb
TB_LIST    := dv/tb/tb.f
MODEL_C    := $(filter-out dv/model/fr_target_%.c,$(wildcard dv/model/*.c))
MODEL_H    := $(wildcard dv/model/*.h include/*.h)
C_INCLUDES := include dv/model
TARGETS    := fr_target_selftest fr_target_loss fr_target_ser fr_target_lock fr_target_mlse \
              fr_target_adapt

# The model is C, and Verilator would compile it as C++, so it is built here
# with gcc and linked into the testbench as a library.
MODEL_DIR := $(BUILD)/model
MODEL_OBJ := $(patsubst dv/model/%.c,$(MODEL_DIR)/%.o,$(MODEL_C))
MODEL_LIB := $(MODEL_DIR)/libfr_model.a

$(MODEL_DIR)/%.o: dv/model/%.c $(MODEL_H)
	@mkdir -p $(@D)
	$(CC) $(CFLAGS) -fPIC $(addprefix -I,$(C_INCLUDES)) -c -o $@ $<

$(MODEL_LIB): $(MODEL_OBJ)
	rm -f $@
	ar rcs $@ $^

# Coverage. The builds named in COVER_BUILDS carry line, branch and user
# coverage, so their runs in make test leave the data that make coverage
# merges. The 128-symbol top level is left out, because coverage made its runs
# about three times slower, and its units are measured at 128 in their own
# testbenches.
COVER_BUILDS ?= tb16 unit_dfe unit_slip16 unit_slip4 unit_slip128 unit_mlse16 unit_mlse128 \
                unit_adapt16 unit_adapt128 unit_hist16 unit_hist128 unit_counters
COVER_LIST   := dv/cover/cover.f
COVER_DATA   := $(BUILD)/test/coverage
COVER_OPTS    = $(if $(filter $(1),$(COVER_BUILDS)),--coverage-line --coverage-user -f $(COVER_LIST))

# Every Verilator run names its own data file, which a build without coverage
# ignores
COVER_RUN = +verilator+coverage+file+$(COVER_DATA)/$(subst :,_,$(subst /,_,$(1))).dat

VERILATOR_TB = $(VERILATOR) --binary --timing --assert -j $(JOBS) \
               -Wno-fatal --x-assign unique --x-initial unique \
               --top-module $(TB_TOP) -Mdir $(BUILD)/tb$(1) -o Vtb \
               $(LINT_WAIVE) -f $(call RTL_LIST,$(1)) $(MACRO_MODELS) -f $(TB_LIST) \
               $(abspath $(MODEL_LIB)) -LDFLAGS -lm \
               $(call COVER_OPTS,tb$(1))

TB_RUN_ARGS = +test=$(1) +seed=$(2)

# DFE unit testbench, with its datapath bench at the layout size
DFE_UNIT_LIST := dv/unit/dfe/dfe_unit.f
DFE_UNIT_DIR  := $(BUILD)/unit_dfe

VERILATOR_DFE = $(VERILATOR) --binary --timing --assert -j $(JOBS) \
                -Wno-fatal --x-assign unique --x-initial unique \
                +define+FR_SYMBOLS=16 --top-module tb_dfe \
                -Mdir $(DFE_UNIT_DIR) -o Vtb_dfe \
                $(LINT_WAIVE) -f $(DFE_UNIT_LIST) \
                $(call COVER_OPTS,unit_dfe)

# Slip stage unit testbench, at the layout and product sizes and the size of
# the proof
SLIP_UNIT_LIST := dv/unit/slip/slip_unit.f
SLIP_UNIT_DIR   = $(BUILD)/unit_slip$(1)

VERILATOR_SLIP = $(VERILATOR) --binary --timing --assert -j $(JOBS) \
                 -Wno-fatal --x-assign unique --x-initial unique \
                 $(2) --top-module tb_slip \
                 -Mdir $(call SLIP_UNIT_DIR,$(1)) -o Vtb_slip \
                 $(LINT_WAIVE) -f $(SLIP_UNIT_LIST) \
                 $(call COVER_OPTS,unit_slip$(1))

# MLSE unit testbench at both sizes, with the model's sliding block over DPI
MLSE_UNIT_LIST := dv/unit/mlse/mlse_unit.f
MLSE_UNIT_DIR   = $(BUILD)/unit_mlse$(1)
MLSE_DPI_OBJ   := $(MODEL_DIR)/tb_mlse_dpi.o

$(MLSE_DPI_OBJ): dv/unit/mlse/tb_mlse_dpi.c $(MODEL_H)
	@mkdir -p $(@D)
	$(CC) $(CFLAGS) -fPIC $(addprefix -I,$(C_INCLUDES)) -c -o $@ $<

VERILATOR_MLSE = $(VERILATOR) --binary --timing --assert -j $(JOBS) \
                 -Wno-fatal --x-assign unique --x-initial unique \
                 +define+FR_SYMBOLS=$(1) --top-module tb_mlse \
                 -Mdir $(call MLSE_UNIT_DIR,$(1)) -o Vtb_mlse \
                 $(LINT_WAIVE) -f $(MLSE_UNIT_LIST) \
                 $(abspath $(MLSE_DPI_OBJ)) $(abspath $(MODEL_LIB)) -LDFLAGS -lm \
                 $(call COVER_OPTS,unit_mlse$(1))

# Adaptation unit testbench, at the layout and product sizes
ADAPT_UNIT_LIST  := dv/unit/adapt/adapt_unit.f
ADAPT_UNIT_WAIVE := dv/unit/adapt/adapt_lint.vlt
ADAPT_UNIT_DIR    = $(BUILD)/unit_adapt$(1)

VERILATOR_ADAPT = $(VERILATOR) --binary --timing --assert -j $(JOBS) \
                  -Wno-fatal --x-assign unique --x-initial unique \
                  +define+FR_SYMBOLS=$(1) --top-module tb_adapt \
                  -Mdir $(call ADAPT_UNIT_DIR,$(1)) -o Vtb_adapt \
                  $(LINT_WAIVE) $(ADAPT_UNIT_WAIVE) -f $(ADAPT_UNIT_LIST) \
                  $(call COVER_OPTS,unit_adapt$(1))

# Histogram unit testbench, at the layout and product sizes
HIST_UNIT_LIST := dv/unit/hist/hist_unit.f
HIST_UNIT_DIR   = $(BUILD)/unit_hist$(1)

VERILATOR_HIST = $(VERILATOR) --binary --timing --assert -j $(JOBS) \
                 -Wno-fatal --x-assign unique --x-initial unique \
                 +define+FR_SYMBOLS=$(1) --top-module tb_hist \
                 -Mdir $(call HIST_UNIT_DIR,$(1)) -o Vtb_hist \
                 $(LINT_WAIVE) -f $(HIST_UNIT_LIST) \
                 $(call COVER_OPTS,unit_hist$(1))

# Counters unit testbench, at narrow widths that saturate in a short run
COUNTERS_UNIT_LIST := dv/unit/counters/counters_unit.f
COUNTERS_UNIT_DIR  := $(BUILD)/unit_counters

VERILATOR_COUNTERS = $(VERILATOR) --binary --timing --assert -j $(JOBS) \
                     -Wno-fatal --x-assign unique --x-initial unique \
                     +define+FR_SYMBOLS=16 --top-module tb_counters \
                     -Mdir $(COUNTERS_UNIT_DIR) -o Vtb_counters \
                     $(LINT_WAIVE) -f $(COUNTERS_UNIT_LIST) \
                     $(call COVER_OPTS,unit_counters)

# record LABEL LINE COMMAND..: runs the command into its own log and appends
# the label and its result to the results file. A test passes when the command
# exits 0 and, unless LINE is empty, a line of its log begins with LINE.
RECORD = record() { \
           label=$$1; line=$$2; shift 2; \
           log=$(TEST_DIR)/$$(echo $$label | tr '/:' '__').log; \
           if "$$@" > $$log 2>&1 && \
              { [ -z "$$line" ] || \
                awk -v line="$$line" 'index($$0, line) == 1 { found = 1 } \
                                      END { exit !found }' $$log; }; then \
             result=pass; \
           else \
             result=fail; \
           fi; \
           echo "$$label $$result" >> $(RESULTS); \
           printf '  %-40s %s\n' "$$label" $$result; \
         }

# slot: waits until fewer than JOBS runs are in the background, so that the
# runs of a list share the cores. Each list ends with a wait.
SLOT = running=0; \
       slot() { \
         if [ $$running -ge $(JOBS) ]; then wait -n; running=$$((running - 1)); fi; \
         running=$$((running + 1)); \
       }

# build LABEL COMMAND..: a build that its tests need. A failed build is shown
# with its log, and its tests then fail for want of the binary.
BUILD_STEP = build() { \
               label=$$1; shift; \
               log=$(TEST_DIR)/build_$$label.log; \
               if ! "$$@" > $$log 2>&1; then \
                 echo "  build $$label failed, see $$log"; \
                 tail -20 $$log; \
               fi; \
             }

test:
	@rm -rf $(TEST_DIR); mkdir -p $(TEST_DIR); : > $(RESULTS)
	@$(MAKE) --no-print-directory test-build
	@$(MAKE) --no-print-directory test-unit
	@$(MAKE) --no-print-directory test-model
	@$(MAKE) --no-print-directory test-tb TB_SIZE=16 TB_WORDS="$(TB_TESTS_16)"
	@$(MAKE) --no-print-directory test-tb TB_SIZE=128 TB_WORDS="$(TB_TESTS_128)"
	@$(MAKE) --no-print-directory test-sim
	@$(MAKE) --no-print-directory test-summary

.PHONY: test-build test-unit test-model test-tb test-sim test-summary

# Verilator builds, side by side
test-build:
	@echo "builds"
	@$(BUILD_STEP); \
	rm -f $(DFE_UNIT_DIR)/Vtb_dfe $(call SLIP_UNIT_DIR,16)/Vtb_slip \
	  $(call SLIP_UNIT_DIR,4)/Vtb_slip $(call SLIP_UNIT_DIR,128)/Vtb_slip \
	  $(BUILD)/tb16/Vtb $(BUILD)/tb128/Vtb \
	  $(call MLSE_UNIT_DIR,16)/Vtb_mlse $(call MLSE_UNIT_DIR,128)/Vtb_mlse \
	  $(call ADAPT_UNIT_DIR,16)/Vtb_adapt $(call ADAPT_UNIT_DIR,128)/Vtb_adapt \
	  $(call HIST_UNIT_DIR,16)/Vtb_hist $(call HIST_UNIT_DIR,128)/Vtb_hist \
	  $(COUNTERS_UNIT_DIR)/Vtb_counters; \
	build model $(MAKE) --no-print-directory $(MODEL_LIB) $(MLSE_DPI_OBJ); \
	build unit_dfe $(VERILATOR_DFE) & \
	build unit_slip16 $(call VERILATOR_SLIP,16,+define+FR_SYMBOLS=16) & \
	build unit_slip4 $(call VERILATOR_SLIP,4,+define+FR_SYMBOLS=4 +define+FR_GROUPS=4) & \
	build unit_slip128 $(call VERILATOR_SLIP,128,+define+FR_SYMBOLS=128) & \
	build unit_mlse16 $(call VERILATOR_MLSE,16) & \
	build unit_mlse128 $(call VERILATOR_MLSE,128) & \
	build unit_adapt16 $(call VERILATOR_ADAPT,16) & \
	build unit_adapt128 $(call VERILATOR_ADAPT,128) & \
	build unit_hist16 $(call VERILATOR_HIST,16) & \
	build unit_hist128 $(call VERILATOR_HIST,128) & \
	build unit_counters $(VERILATOR_COUNTERS) & \
	build tb16 $(call VERILATOR_TB,16) & \
	build tb128 $(call VERILATOR_TB,128) & \
	wait

# DFE, slip stage, MLSE, adaptation, histogram and counters unit testbenches
test-unit:
	@echo "unit testbenches"
	@mkdir -p $(COVER_DATA)
	@$(RECORD); \
	record unit/dfe "PASS tb_dfe" $(DFE_UNIT_DIR)/Vtb_dfe +verilator+seed+1 \
	  +verilator+rand+reset+2 $(call COVER_RUN,unit/dfe); \
	for size in 16 4 128; do \
	  for seed in 1 2; do \
	    record unit/slip$$size:$$seed "PASS tb_slip" $(BUILD)/unit_slip$$size/Vtb_slip \
	      +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	      $(call COVER_RUN,unit/slip$${size}:$${seed}); \
	  done; \
	done; \
	for size in 16 128; do \
	  for seed in 1 2; do \
	    record unit/mlse$$size:$$seed "PASS tb_mlse" $(BUILD)/unit_mlse$$size/Vtb_mlse \
	      +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	      $(call COVER_RUN,unit/mlse$${size}:$${seed}); \
	  done; \
	  for seed in 1 2; do \
	    record unit/adapt$$size:$$seed "PASS tb_adapt" $(call ADAPT_UNIT_DIR,$$size)/Vtb_adapt \
	      +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	      $(call COVER_RUN,unit/adapt$${size}:$${seed}); \
	  done; \
	  for seed in 1 2; do \
	    record unit/hist$$size:$$seed "PASS tb_hist" $(call HIST_UNIT_DIR,$$size)/Vtb_hist \
	      +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	      $(call COVER_RUN,unit/hist$${size}:$${seed}); \
	  done; \
	done; \
	for seed in 1 2; do \
	  record unit/counters:$$seed "PASS tb_counters" $(COUNTERS_UNIT_DIR)/Vtb_counters \
	    +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    $(call COVER_RUN,unit/counters:$${seed}); \
	done

# C-only target programs of the model
test-model:
	@echo "model targets"
	@$(RECORD); $(BUILD_STEP); $(SLOT); \
	for target in $(TARGETS); do \
	  rm -f $(MODEL_DIR)/$$target; \
	  build $$target $(CC) $(CFLAGS) $(addprefix -I,$(C_INCLUDES)) \
	    -o $(MODEL_DIR)/$$target dv/model/$$target.c $(MODEL_LIB) -lm; \
	  slot; record model/$$target '' $(MODEL_DIR)/$$target & \
	done; \
	wait

# Top-level testbench in Verilator
# Verilator takes a seed of 0 as a request for a fresh one, so the seeds of the
# lists start at 1.
test-tb:
	@echo "testbench at $(TB_SIZE) symbols"
	@mkdir -p $(COVER_DATA)
	@$(RECORD); \
	if [ -z "$(strip $(TB_WORDS))" ]; then \
	  record tb$(TB_SIZE)/TB_TESTS_$(TB_SIZE) '' false; \
	  exit 0; \
	fi; \
	$(SLOT); \
	for word in $(TB_WORDS); do \
	  name=$${word%%:*}; seed=$${word##*:}; \
	  slot; record tb$(TB_SIZE)/$$word "TEST PASSED $$name $$seed" \
	    $(BUILD)/tb$(TB_SIZE)/Vtb $(call TB_RUN_ARGS,$$name,$$seed) \
	    +verilator+seed+$$seed +verilator+rand+reset+2 \
	    $(call COVER_RUN,tb$(TB_SIZE)/$${name}:$${seed}) & \
	done; \
	wait

# Top-level testbench in the simulator, at 16 symbols, then the DFE, slip
# stage, MLSE, adaptation and histogram unit testbenches there, one seed each
SIM_UNIT_SEED := 1

test-sim:
	@echo "testbench in the simulator"
	@$(RECORD); \
	if [ -z "$(strip $(TB_TESTS_SIM))" ]; then \
	  record sim/TB_TESTS_SIM '' false; \
	  exit 0; \
	fi; \
	for word in $(TB_TESTS_SIM); do \
	  name=$${word%%:*}; seed=$${word##*:}; \
	  record sim/$$word "TEST PASSED $$name $$seed" \
	    $(call SIM,$(call RTL_LIST,16) $(TB_LIST),$(MACRO_MODELS) $(MODEL_C),$(C_INCLUDES),$$seed,$(call TB_RUN_ARGS,$$name,$$seed)); \
	done; \
	seed=$(SIM_UNIT_SEED); \
	record sim/dfe16:$$seed "PASS tb_dfe" \
	  $(call SIM_UNIT,tb_dfe,$(DFE_UNIT_LIST),,,FR_SYMBOLS=16,$$seed); \
	record sim/slip16:$$seed "PASS tb_slip" \
	  $(call SIM_UNIT,tb_slip,$(SLIP_UNIT_LIST),,,FR_SYMBOLS=16,$$seed,+seed=$$seed); \
	record sim/slip4:$$seed "PASS tb_slip" \
	  $(call SIM_UNIT,tb_slip,$(SLIP_UNIT_LIST),,,FR_SYMBOLS=4 FR_GROUPS=4,$$seed,+seed=$$seed); \
	record sim/mlse16:$$seed "PASS tb_mlse" \
	  $(call SIM_UNIT,tb_mlse,$(MLSE_UNIT_LIST),dv/unit/mlse/tb_mlse_dpi.c $(MODEL_C),$(C_INCLUDES),FR_SYMBOLS=16,$$seed,+seed=$$seed); \
	record sim/adapt16:$$seed "PASS tb_adapt" \
	  $(call SIM_UNIT,tb_adapt,$(ADAPT_UNIT_LIST),,,FR_SYMBOLS=16,$$seed,+seed=$$seed); \
	record sim/hist16:$$seed "PASS tb_hist" \
	  $(call SIM_UNIT,tb_hist,$(HIST_UNIT_LIST),,,FR_SYMBOLS=16,$$seed,+seed=$$seed)

# A known failure matches the whole label or the part behind the folder.
test-summary:
	@passed=0; failed=0; blocking=0; \
	while read label result; do \
	  known=no; \
	  for entry in $(TB_KNOWN_FAIL); do \
	    if [ "$$entry" = "$$label" ] || [ "$$entry" = "$${label#*/}" ]; then known=yes; fi; \
	  done; \
	  if [ $$result = pass ]; then \
	    passed=$$((passed + 1)); \
	    if [ $$known = yes ]; then echo "known failure passed: $$label"; fi; \
	  else \
	    failed=$$((failed + 1)); \
	    if [ $$known = yes ]; then echo "known failure: $$label"; \
	    else echo "FAILED: $$label"; blocking=$$((blocking + 1)); fi; \
	  fi; \
	done < $(RESULTS); \
	echo "$$passed passed, $$failed failed"; \
	[ $$((passed + failed)) -gt 0 ] && [ $$blocking -eq 0 ]

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
# Merges the data of the last make test, annotates the sources and reports
# against the bar with the exclusions applied.
COVER_OUT     := $(BUILD)/coverage
COVER_EXCLUDE := dv/cover/exclusions
COVER_REPORT  := dv/cover/fr_cover_report.py

coverage:
	@if [ ! -s $(RESULTS) ]; then echo "no test results in $(RESULTS)" >&2; exit 1; fi
	@rm -rf $(COVER_OUT); mkdir -p $(COVER_OUT); \
	data=$$(ls $(COVER_DATA)/*.dat 2>/dev/null); \
	if [ -z "$$data" ]; then echo "no coverage data in $(COVER_DATA)" >&2; exit 1; fi; \
	$(VERILATOR_COVERAGE) --write $(COVER_OUT)/merged.dat $$data > $(COVER_OUT)/merge.log 2>&1 || \
	  { cat $(COVER_OUT)/merge.log; exit 1; }; \
	$(VERILATOR_COVERAGE) --annotate $(COVER_OUT)/annotated --annotate-points \
	  $(COVER_OUT)/merged.dat > $(COVER_OUT)/annotate.log 2>&1 || \
	  { cat $(COVER_OUT)/annotate.log; exit 1; }; \
	python3 $(COVER_REPORT) $(COVER_OUT)/merged.dat $(RESULTS) $(COVER_DATA) $(COVER_EXCLUDE) \
	  "$(COVER_BUILDS)" $(call RTL_LIST,128) $(call RTL_LIST,16) | tee $(COVER_OUT)/report.txt; \
	exit $${PIPESTATUS[0]}

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------
# Every task of every proof, up to JOBS side by side. A task fails unless it
# leaves a PASS file, and one that runs past FORMAL_LIMIT is stopped.
PROOFS       := $(wildcard dv/formal/*/*.sby)
FORMAL_LIMIT ?= 900

formal:
	@SBY=$(SBY) dv/formal/run_proofs.sh $(BUILD)/formal $(JOBS) $(FORMAL_LIMIT) $(PROOFS)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# The product size by default. SYNTH_SIZE=16 runs the layout size with the
# same script and constraints.
SYNTH_SIZE ?= 128
SYNTH_DIR  := $(BUILD)/synth/$(SYNTH_SIZE)

synth:
	@mkdir -p $(SYNTH_DIR)
	@if ! $(call SYNTH,$(call RTL_LIST,$(SYNTH_SIZE)),$(SDC),$(SYNTH_DIR)) \
	    > $(SYNTH_DIR)/synth.log 2>&1; then \
	  tail -30 $(SYNTH_DIR)/synth.log; \
	  exit 1; \
	fi; \
	cat $(SYNTH_DIR)/report.txt

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
# Each mutant of the table is applied to its own copy of the RTL under
# $(MUTANT_DIR)/N. Its bench is built there by mutant-build with the commands
# above, on a copy of the unchanged build of that bench, and run.py gives each
# C++ file that the fault left as it was its old time, so that make recompiles
# only what the fault changed. For that the files are kept apart (no output
# groups), and the DFG pass is off because it numbers its temporaries across
# the whole model, so one changed line would rename them in the shared header
# and every file would recompile. The C++ is compiled at MUTANT_OPT, because
# a full build takes far longer than the short tests.
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_DIR   := $(BUILD)/mutants
MUTANT_OPT   := -O0
MUTANT_RUN   := python3 dv/mutants/run.py --table $(MUTANT_TABLE) --dir $(MUTANT_DIR) \
                --model-dir $(abspath $(MODEL_DIR)) --jobs $(JOBS)

MUTANT_BUILD_dfe      = $(VERILATOR_DFE)
MUTANT_BUILD_slip16   = $(call VERILATOR_SLIP,16,+define+FR_SYMBOLS=16)
MUTANT_BUILD_slip4    = $(call VERILATOR_SLIP,4,+define+FR_SYMBOLS=4 +define+FR_GROUPS=4)
MUTANT_BUILD_mlse16   = $(call VERILATOR_MLSE,16)
MUTANT_BUILD_mlse128  = $(call VERILATOR_MLSE,128)
MUTANT_BUILD_adapt16  = $(call VERILATOR_ADAPT,16)
MUTANT_BUILD_adapt128 = $(call VERILATOR_ADAPT,128)
MUTANT_BUILD_hist16   = $(call VERILATOR_HIST,16)
MUTANT_BUILD_hist128  = $(call VERILATOR_HIST,128)
MUTANT_BUILD_counters = $(VERILATOR_COUNTERS)
MUTANT_BUILD_tb16     = $(call VERILATOR_TB,16)
MUTANT_BUILD_tb128    = $(call VERILATOR_TB,128)

.PHONY: mutants mutant-build mutant-draw

mutants: $(MODEL_LIB) $(MLSE_DPI_OBJ)
	@$(MUTANT_RUN) $(if $(MUTANTS),--only $(MUTANTS)) $(MUTANT_ARGS)

# Run inside a copy by dv/mutants/run.py. The full stage builds the unchanged
# bench, and the verilate stage writes a mutant's C++ for run.py to compile.
# The benches are built without coverage, which only slows a verdict.
MUTANT_STAGE ?= full
MUTANT_BENCH  = $(MUTANT_BUILD_$(BENCH)) --output-groups 0 -fno-dfg -CFLAGS $(MUTANT_OPT)

mutant-build: COVER_BUILDS :=
mutant-build:
	@if [ -z "$(MUTANT_BUILD_$(BENCH))" ]; then echo "no bench $(BENCH)" >&2; exit 1; fi
	@mkdir -p $(BUILD)
	$(if $(filter verilate,$(MUTANT_STAGE)),$(subst --binary,--main --exe,$(MUTANT_BENCH)),$(MUTANT_BENCH))

# The draw of the table, printed again from the present RTL
MUTANT_SEED := 41504

mutant-draw:
	@dv/mutants/draw.sh $(MUTANT_SEED)

# ----------------------------------------------------------------------------
# Layout, equivalence and netlist tests at 16 symbols
# ----------------------------------------------------------------------------
# These run outside CI. The layout takes PNR_CORES cores, JOBS by default.
PNR_SIZE       := 16
PNR_CORES      ?= $(JOBS)
PNR_CONFIG     := syn/config.mk
PNR_DIR        := $(BUILD)/pnr
PNR_SYNTH_DIR  := $(BUILD)/synth/$(PNR_SIZE)
PNR_NETLIST    := $(PNR_SYNTH_DIR)/$(TOP).v
PNR_STAGES     := $(PNR_SYNTH_DIR)/stages
PNR_VARIANT    := asap7/$(TOP)_$(PNR_SIZE)/base
PNR_REPORTS    := $(PNR_DIR)/reports/$(PNR_VARIANT)
PNR_LOGS       := $(PNR_DIR)/logs/$(PNR_VARIANT)
ROUTED_NETLIST := $(PNR_DIR)/results/$(PNR_VARIANT)/6_final.v
EQUIV_DIR      := $(BUILD)/equiv

# The kit's cell models for netlist simulation
ASAP7_CELL_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MODELS       := $(wildcard $(ASAP7_CELL_MODELS)/asap7sc7p5t_*_RVT_*.v) \
                     $(ASAP7_CELL_MODELS)/empty.v $(MACRO_MODELS)

# The testbench reads the netlist through the package of the RTL, whose types
# fit the netlist's flattened ports bit for bit.
GATE_LIST     := dv/netlist/netlist_$(PNR_SIZE).f
GATE_DIR      := $(BUILD)/netlist
GATE_TESTS    := tb_lock_minus:1

.PHONY: pnr pnr-synth pnr-layout pnr-check pnr-equiv pnr-netlist

pnr: pnr-layout pnr-equiv pnr-netlist

# Synthesis with the inner stages that guide the equivalence check
pnr-synth:
	@FR_SYNTH_STAGES=1 $(MAKE) --no-print-directory synth SYNTH_SIZE=$(PNR_SIZE)

pnr-layout: pnr-synth
	@rm -rf $(PNR_DIR); mkdir -p $(PNR_DIR)
	@echo "layout of the $(PNR_SIZE)-symbol build on $(PNR_CORES) cores"
	@if ! $(call PNR,$(PNR_CONFIG),$(PNR_DIR),$(PNR_CORES)) \
	    FR_NETLIST=$(abspath $(PNR_NETLIST)) > $(PNR_DIR)/flow.log 2>&1; then \
	  tail -30 $(PNR_DIR)/flow.log; \
	  exit 1; \
	fi
	@$(MAKE) --no-print-directory pnr-check

pnr-check:
	@python3 syn/check_layout.py $(PNR_REPORTS) $(PNR_LOGS)

# The synthesized and the routed netlist, each against the RTL
pnr-equiv: pnr-layout
	@rm -rf $(EQUIV_DIR); mkdir -p $(EQUIV_DIR)
	@status=0; \
	for netlist in synth:$(PNR_NETLIST) routed:$(ROUTED_NETLIST); do \
	  name=$${netlist%%:*}; file=$${netlist#*:}; \
	  if $(call EQUIV,$(EQUIV_DIR)/$$name,$(call RTL_LIST,$(PNR_SIZE)),$$file,$(PNR_STAGES),$(SLOW_LIBERTY)) \
	      > $(EQUIV_DIR)/$$name.log 2>&1; then \
	    echo "  equivalence $$name: pass"; \
	  else \
	    echo "  equivalence $$name: FAILED (exit $$?), see $(EQUIV_DIR)/$$name.log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# The synthesized netlist in the simulator from unknown state: a locked slicer
# run against the model, and the reset test of the outputs and registers
pnr-netlist: pnr-synth
	@rm -rf $(GATE_DIR); mkdir -p $(GATE_DIR)
	@status=0; \
	for word in $(GATE_TESTS) tb_reset:1; do \
	  name=$${word%%:*}; seed=$${word##*:}; \
	  if [ $$name = tb_reset ]; then top=fr_tb_reset; else top=$(TB_TOP); fi; \
	  log=$(GATE_DIR)/$$name.$$seed.log; \
	  if $(call GATE_SIM,$$top,$(GATE_MODELS) $(PNR_NETLIST),$(GATE_LIST),$(MODEL_C),$(C_INCLUDES),$$seed,$(call TB_RUN_ARGS,$$name,$$seed)) \
	      > $$log 2>&1 && grep -q "^TEST PASSED $$name $$seed" $$log; then \
	    echo "  netlist $$word: pass"; \
	  else \
	    echo "  netlist $$word: FAILED, see $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Housekeeping
# ----------------------------------------------------------------------------
clean:
	rm -rf $(BUILD)
