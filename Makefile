# ============================================================================
# Makefile
# Lint, tests, elaboration, proofs and synthesis of Finfoot-RX
# ============================================================================

SHELL     := /bin/bash
TOP       := fr_top
BUILD     := build
SIZES     := 128 16
JOBS      ?= $(shell nproc)
FLOW_HOME ?= /opt/orfs/flow

VERILATOR := verilator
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

.PHONY: all lint test elab formal synth clean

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

VERILATOR_TB = $(VERILATOR) --binary --timing --assert -j $(JOBS) \
               -Wno-fatal --x-assign unique --x-initial unique \
               --top-module $(TB_TOP) -Mdir $(BUILD)/tb$(1) -o Vtb \
               $(LINT_WAIVE) -f $(call RTL_LIST,$(1)) $(MACRO_MODELS) -f $(TB_LIST) \
               $(abspath $(MODEL_LIB)) -LDFLAGS -lm

TB_RUN_ARGS = +test=$(1) +seed=$(2)

# DFE unit testbench, with its datapath bench at the layout size
DFE_UNIT_LIST := dv/unit/dfe/dfe_unit.f
DFE_UNIT_DIR  := $(BUILD)/unit_dfe

VERILATOR_DFE = $(VERILATOR) --binary --timing --assert -j $(JOBS) \
                -Wno-fatal --x-assign unique --x-initial unique \
                +define+FR_SYMBOLS=16 --top-module tb_dfe \
                -Mdir $(DFE_UNIT_DIR) -o Vtb_dfe \
                $(LINT_WAIVE) -f $(DFE_UNIT_LIST)

# Slip stage unit testbench, at the layout size and the size of the proof
SLIP_UNIT_LIST := dv/unit/slip/slip_unit.f
SLIP_UNIT_DIR   = $(BUILD)/unit_slip$(1)

VERILATOR_SLIP = $(VERILATOR) --binary --timing --assert -j $(JOBS) \
                 -Wno-fatal --x-assign unique --x-initial unique \
                 $(2) --top-module tb_slip \
                 -Mdir $(call SLIP_UNIT_DIR,$(1)) -o Vtb_slip \
                 $(LINT_WAIVE) -f $(SLIP_UNIT_LIST)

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
                 $(abspath $(MLSE_DPI_OBJ)) $(abspath $(MODEL_LIB)) -LDFLAGS -lm

# Adaptation unit testbench, at the layout and product sizes
ADAPT_UNIT_LIST  := dv/unit/adapt/adapt_unit.f
ADAPT_UNIT_WAIVE := dv/unit/adapt/adapt_lint.vlt
ADAPT_UNIT_DIR    = $(BUILD)/unit_adapt$(1)

VERILATOR_ADAPT = $(VERILATOR) --binary --timing --assert -j $(JOBS) \
                  -Wno-fatal --x-assign unique --x-initial unique \
                  +define+FR_SYMBOLS=$(1) --top-module tb_adapt \
                  -Mdir $(call ADAPT_UNIT_DIR,$(1)) -o Vtb_adapt \
                  $(LINT_WAIVE) $(ADAPT_UNIT_WAIVE) -f $(ADAPT_UNIT_LIST)

# Histogram unit testbench, at the layout and product sizes
HIST_UNIT_LIST := dv/unit/hist/hist_unit.f
HIST_UNIT_DIR   = $(BUILD)/unit_hist$(1)

VERILATOR_HIST = $(VERILATOR) --binary --timing --assert -j $(JOBS) \
                 -Wno-fatal --x-assign unique --x-initial unique \
                 +define+FR_SYMBOLS=$(1) --top-module tb_hist \
                 -Mdir $(call HIST_UNIT_DIR,$(1)) -o Vtb_hist \
                 $(LINT_WAIVE) -f $(HIST_UNIT_LIST)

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
	  $(call SLIP_UNIT_DIR,4)/Vtb_slip $(BUILD)/tb16/Vtb $(BUILD)/tb128/Vtb \
	  $(call MLSE_UNIT_DIR,16)/Vtb_mlse $(call MLSE_UNIT_DIR,128)/Vtb_mlse \
	  $(call ADAPT_UNIT_DIR,16)/Vtb_adapt $(call ADAPT_UNIT_DIR,128)/Vtb_adapt \
	  $(call HIST_UNIT_DIR,16)/Vtb_hist $(call HIST_UNIT_DIR,128)/Vtb_hist; \
	build model $(MAKE) --no-print-directory $(MODEL_LIB) $(MLSE_DPI_OBJ); \
	build unit_dfe $(VERILATOR_DFE) & \
	build unit_slip16 $(call VERILATOR_SLIP,16,+define+FR_SYMBOLS=16) & \
	build unit_slip4 $(call VERILATOR_SLIP,4,+define+FR_SYMBOLS=4 +define+FR_GROUPS=4) & \
	build unit_mlse16 $(call VERILATOR_MLSE,16) & \
	build unit_mlse128 $(call VERILATOR_MLSE,128) & \
	build unit_adapt16 $(call VERILATOR_ADAPT,16) & \
	build unit_adapt128 $(call VERILATOR_ADAPT,128) & \
	build unit_hist16 $(call VERILATOR_HIST,16) & \
	build unit_hist128 $(call VERILATOR_HIST,128) & \
	build tb16 $(call VERILATOR_TB,16) & \
	build tb128 $(call VERILATOR_TB,128) & \
	wait

# DFE, slip stage, MLSE, adaptation and histogram unit testbenches
test-unit:
	@echo "unit testbenches"
	@$(RECORD); \
	record unit/dfe "PASS tb_dfe" $(DFE_UNIT_DIR)/Vtb_dfe +verilator+seed+1 \
	  +verilator+rand+reset+2; \
	for size in 16 4; do \
	  for seed in 1 2; do \
	    record unit/slip$$size:$$seed "PASS tb_slip" $(BUILD)/unit_slip$$size/Vtb_slip \
	      +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2; \
	  done; \
	done; \
	for size in 16 128; do \
	  for seed in 1 2; do \
	    record unit/mlse$$size:$$seed "PASS tb_mlse" $(BUILD)/unit_mlse$$size/Vtb_mlse \
	      +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2; \
	  done; \
	  for seed in 1 2; do \
	    record unit/adapt$$size:$$seed "PASS tb_adapt" $(call ADAPT_UNIT_DIR,$$size)/Vtb_adapt \
	      +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2; \
	  done; \
	  for seed in 1 2; do \
	    record unit/hist$$size:$$seed "PASS tb_hist" $(call HIST_UNIT_DIR,$$size)/Vtb_hist \
	      +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2; \
	  done; \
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
	    +verilator+seed+$$seed +verilator+rand+reset+2 & \
	done; \
	wait

# Top-level testbench in the simulator, at 16 symbols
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
	done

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
# Proofs
# ----------------------------------------------------------------------------
# Each proof runs in its own folder, from which its file paths count. sby exits
# 0 for any status that a file expects, so only a PASS status file in the
# folder of every task counts as proved.
PROOFS := $(wildcard dv/formal/*/*.sby)

formal:
	@if [ -z "$(PROOFS)" ]; then echo "no proofs found" >&2; exit 1; fi
	@status=0; mkdir -p $(BUILD)/formal; \
	for proof in $(PROOFS); do \
	  name=$$(basename $$proof .sby); \
	  work=$(abspath $(BUILD))/formal/$$name; \
	  tasks=$$($(SBY) --dumptasks $$proof); \
	  ( cd $$(dirname $$proof) && $(SBY) -f --prefix $$work $$name.sby ) \
	    > $$work.log 2>&1; \
	  if [ -z "$$tasks" ]; then folders=$$work; \
	  else folders=$$(for task in $$tasks; do echo $${work}_$$task; done); fi; \
	  for folder in $$folders; do \
	    if [ -f $$folder/PASS ]; then \
	      echo "  $$(basename $$folder): pass"; \
	    else \
	      echo "  $$(basename $$folder): FAILED, see $$work.log"; \
	      status=1; \
	    fi; \
	  done; \
	done; \
	exit $$status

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
MUTANT_BUILD_tb16     = $(call VERILATOR_TB,16)
MUTANT_BUILD_tb128    = $(call VERILATOR_TB,128)

.PHONY: mutants mutant-build mutant-draw

mutants: $(MODEL_LIB) $(MLSE_DPI_OBJ)
	@$(MUTANT_RUN) $(if $(MUTANTS),--only $(MUTANTS))

# Run inside a copy by dv/mutants/run.py. The full stage builds the unchanged
# bench, and the verilate stage writes a mutant's C++ for run.py to compile.
MUTANT_STAGE ?= full
MUTANT_BENCH  = $(MUTANT_BUILD_$(BENCH)) --output-groups 0 -fno-dfg -CFLAGS $(MUTANT_OPT)

mutant-build:
	@if [ -z "$(MUTANT_BUILD_$(BENCH))" ]; then echo "no bench $(BENCH)" >&2; exit 1; fi
	@mkdir -p $(BUILD)
	$(if $(filter verilate,$(MUTANT_STAGE)),$(subst --binary,--main --exe,$(MUTANT_BENCH)),$(MUTANT_BENCH))

# Lines drawn for the mutants, with the seed of the table
mutant-draw:
	@dv/mutants/draw.sh

# ----------------------------------------------------------------------------
# Housekeeping
# ----------------------------------------------------------------------------
clean:
	rm -rf $(BUILD)
