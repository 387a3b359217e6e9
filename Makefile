# ============================================================================
# Makefile
# Lint, tests, proofs, synthesis and layout of Finfoot-RX
# ============================================================================

SHELL     := /bin/bash
comma     := ,
space     := $(subst ,, )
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
# Each tool and size is one job, and every job runs even when another fails.
LINT_STEPS := $(foreach size,$(SIZES),lint-verilator-$(size) lint-slang-$(size))

lint:
	@$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target $(LINT_STEPS)

lint-verilator-%:
	@echo "lint $*: verilator"
	@$(VERILATOR) --quiet --lint-only -Wall --top-module $(TOP) $(LINT_WAIVE) \
	  -f $(call RTL_LIST,$*) $(MACRO_MODELS)

lint-slang-%:
	@echo "lint $*: slang"
	@$(SLANG) --quiet --top $(TOP) -Werror -f $(call RTL_LIST,$*) $(MACRO_MODELS)

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# One job a size, as for lint
ELAB_STEPS := $(addprefix elab-,$(SIZES))

elab:
	@mkdir -p $(BUILD)/elab
	@$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target $(ELAB_STEPS)

elab-%:
	@echo "elab $*"
	@if ! $(call ELAB,$(call RTL_LIST,$*)) > $(BUILD)/elab/$*.log 2>&1; then \
	  cat $(BUILD)/elab/$*.log; \
	  exit 1; \
	fi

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
              fr_target_adapt fr_target_skew_channel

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

# The simulator loads the same objects as a shared library, so that its runs
# do not compile the model again each
MODEL_SO := $(MODEL_DIR)/libfr_model.so

$(MODEL_SO): $(MODEL_OBJ)
	$(CC) -shared -o $@ $^ -lm

# Coverage. The builds named in COVER_BUILDS carry line, branch and user
# coverage, so their runs in make test leave the data that make coverage
# merges. The 128-symbol top level is left out, because coverage made its runs
# about three times slower. The 128-symbol MLSE and slip stage benches add no
# line or branch to the 16-symbol builds but hold the cover points of blocks 1
# to 7, so they carry the cover points alone, and the 128-symbol adaptation and
# histogram benches add nothing and carry none.
COVER_BUILDS ?= tb16 unit_dfe unit_slip16 unit_slip4 unit_slip128 unit_mlse16 unit_mlse128 \
                unit_adapt16 unit_hist16 unit_counters
COVER_POINTS_ONLY := unit_slip128 unit_mlse128
COVER_LIST   := dv/cover/cover.f
COVER_DATA   := $(BUILD)/test/coverage
COVER_OPTS    = $(if $(filter $(1),$(COVER_BUILDS)),$(if $(filter $(1),$(COVER_POINTS_ONLY)),,--coverage-line) \
                --coverage-user -f $(COVER_LIST))

# Every Verilator run names its own data file, which a build without coverage
# ignores
COVER_RUN = +verilator+coverage+file+$(COVER_DATA)/$(subst :,_,$(subst /,_,$(1))).dat

# C++ optimization of the generated model and the runtime library. Every
# bench compiles faster at -O1 than at Verilator's -Os, and the top level also
# runs faster. The MLSE unit testbench generates the most C++ for runs of a
# few seconds, so it is compiled without optimization.
TB_OPT        := -O1
UNIT_OPT      := -O1
MLSE_UNIT_OPT := -O0
VERILATOR_OPT  = -MAKEFLAGS OPT_FAST=$(1) -MAKEFLAGS OPT_GLOBAL=$(1)

# Every build compiles Verilator's runtime library again with flags that most
# builds share, so a compiler cache under the build folder serves the repeats
# where ccache is installed. The cache starts empty in a fresh clone.
ifneq ($(shell command -v ccache),)
export OBJCACHE   := ccache
export CCACHE_DIR := $(abspath $(BUILD)/ccache)
endif

# Benches of the mutant tests. The mutants reuse the unit testbench builds
# (see Mutants below), which are therefore built with their C++ files kept
# apart and the DFG pass off.
MUTANT_TABLE   := dv/mutants/mutants.tsv
MUTANT_TESTS   := $(shell cut -f 6 $(MUTANT_TABLE) | tail -n +2)
MUTANT_BENCHES := $(sort $(foreach test,$(filter tb%,$(MUTANT_TESTS)),$(firstword $(subst /, ,$(test)))) \
                    $(foreach test,$(filter unit/%,$(MUTANT_TESTS)),unit_$(firstword $(subst :, ,$(notdir $(test))))))
MUTANT_SHARED  := $(filter unit_%,$(MUTANT_BENCHES))
MUTANT_OPTS     = $(if $(filter $(1),$(MUTANT_SHARED)),--output-groups 0 -fno-dfg)

# Parallelism of a Verilator call made on its own. The test graph keeps the
# grouping of the C++ files but leaves the compiles to its job server.
VERILATOR_JOBS = -j $(JOBS)
GRAPH_JOBS     = VERILATOR_JOBS='--output-groups $(JOBS)'

VERILATOR_TB = $(VERILATOR) --binary --timing --assert $(VERILATOR_JOBS) \
               -Wno-fatal --x-assign unique --x-initial unique \
               --top-module $(TB_TOP) -Mdir $(BUILD)/tb$(1) -o Vtb \
               $(LINT_WAIVE) -f $(call RTL_LIST,$(1)) $(MACRO_MODELS) -f $(TB_LIST) \
               $(abspath $(MODEL_LIB)) -LDFLAGS -lm $(call VERILATOR_OPT,$(TB_OPT)) \
               $(call COVER_OPTS,tb$(1)) \
               $(call MUTANT_OPTS,tb$(1))

TB_RUN_ARGS = +test=$(1) +seed=$(2)

# DFE unit testbench, with its datapath bench at the layout size
DFE_UNIT_LIST := dv/unit/dfe/dfe_unit.f
DFE_UNIT_DIR  := $(BUILD)/unit_dfe

VERILATOR_DFE = $(VERILATOR) --binary --timing --assert $(VERILATOR_JOBS) \
                -Wno-fatal --x-assign unique --x-initial unique \
                +define+FR_SYMBOLS=16 --top-module tb_dfe \
                -Mdir $(DFE_UNIT_DIR) -o Vtb_dfe \
                $(LINT_WAIVE) -f $(DFE_UNIT_LIST) \
                $(call VERILATOR_OPT,$(UNIT_OPT)) \
                $(call COVER_OPTS,unit_dfe) \
                $(call MUTANT_OPTS,unit_dfe)

# Slip stage unit testbench, at the layout and product sizes and the size of
# the proof
SLIP_UNIT_LIST := dv/unit/slip/slip_unit.f
SLIP_UNIT_DIR   = $(BUILD)/unit_slip$(1)

VERILATOR_SLIP = $(VERILATOR) --binary --timing --assert $(VERILATOR_JOBS) \
                 -Wno-fatal --x-assign unique --x-initial unique \
                 $(2) --top-module tb_slip \
                 -Mdir $(call SLIP_UNIT_DIR,$(1)) -o Vtb_slip \
                 $(LINT_WAIVE) -f $(SLIP_UNIT_LIST) \
                 $(call VERILATOR_OPT,$(UNIT_OPT)) \
                 $(call COVER_OPTS,unit_slip$(1)) \
                 $(call MUTANT_OPTS,unit_slip$(1))

# MLSE unit testbench at both sizes, with the model's sliding block over DPI
MLSE_UNIT_LIST := dv/unit/mlse/mlse_unit.f
MLSE_UNIT_DIR   = $(BUILD)/unit_mlse$(1)
MLSE_DPI_OBJ   := $(MODEL_DIR)/tb_mlse_dpi.o

$(MLSE_DPI_OBJ): dv/unit/mlse/tb_mlse_dpi.c $(MODEL_H)
	@mkdir -p $(@D)
	$(CC) $(CFLAGS) -fPIC $(addprefix -I,$(C_INCLUDES)) -c -o $@ $<

VERILATOR_MLSE = $(VERILATOR) --binary --timing --assert $(VERILATOR_JOBS) \
                 -Wno-fatal --x-assign unique --x-initial unique \
                 +define+FR_SYMBOLS=$(1) --top-module tb_mlse \
                 -Mdir $(call MLSE_UNIT_DIR,$(1)) -o Vtb_mlse \
                 $(LINT_WAIVE) -f $(MLSE_UNIT_LIST) \
                 $(abspath $(MLSE_DPI_OBJ)) $(abspath $(MODEL_LIB)) -LDFLAGS -lm \
                 $(call VERILATOR_OPT,$(MLSE_UNIT_OPT)) \
                 $(call COVER_OPTS,unit_mlse$(1)) \
                 $(call MUTANT_OPTS,unit_mlse$(1))

# Adaptation unit testbench, at the layout and product sizes
ADAPT_UNIT_LIST  := dv/unit/adapt/adapt_unit.f
ADAPT_UNIT_WAIVE := dv/unit/adapt/adapt_lint.vlt
ADAPT_UNIT_DIR    = $(BUILD)/unit_adapt$(1)

VERILATOR_ADAPT = $(VERILATOR) --binary --timing --assert $(VERILATOR_JOBS) \
                  -Wno-fatal --x-assign unique --x-initial unique \
                  +define+FR_SYMBOLS=$(1) --top-module tb_adapt \
                  -Mdir $(call ADAPT_UNIT_DIR,$(1)) -o Vtb_adapt \
                  $(LINT_WAIVE) $(ADAPT_UNIT_WAIVE) -f $(ADAPT_UNIT_LIST) \
                  $(call VERILATOR_OPT,$(UNIT_OPT)) \
                  $(call COVER_OPTS,unit_adapt$(1)) \
                  $(call MUTANT_OPTS,unit_adapt$(1))

# Histogram unit testbench, at the layout and product sizes
HIST_UNIT_LIST := dv/unit/hist/hist_unit.f
HIST_UNIT_DIR   = $(BUILD)/unit_hist$(1)

VERILATOR_HIST = $(VERILATOR) --binary --timing --assert $(VERILATOR_JOBS) \
                 -Wno-fatal --x-assign unique --x-initial unique \
                 +define+FR_SYMBOLS=$(1) --top-module tb_hist \
                 -Mdir $(call HIST_UNIT_DIR,$(1)) -o Vtb_hist \
                 $(LINT_WAIVE) -f $(HIST_UNIT_LIST) \
                 $(call VERILATOR_OPT,$(UNIT_OPT)) \
                 $(call COVER_OPTS,unit_hist$(1)) \
                 $(call MUTANT_OPTS,unit_hist$(1))

# Counters unit testbench, at narrow widths that saturate in a short run
COUNTERS_UNIT_LIST := dv/unit/counters/counters_unit.f
COUNTERS_UNIT_DIR  := $(BUILD)/unit_counters

VERILATOR_COUNTERS = $(VERILATOR) --binary --timing --assert $(VERILATOR_JOBS) \
                     -Wno-fatal --x-assign unique --x-initial unique \
                     +define+FR_SYMBOLS=16 --top-module tb_counters \
                     -Mdir $(COUNTERS_UNIT_DIR) -o Vtb_counters \
                     $(LINT_WAIVE) -f $(COUNTERS_UNIT_LIST) \
                     $(call VERILATOR_OPT,$(UNIT_OPT)) \
                     $(call COVER_OPTS,unit_counters) \
                     $(call MUTANT_OPTS,unit_counters)

# $(call RECORDER,RESULTS,LOG_DIR) defines record LABEL LINE COMMAND.., which
# runs the command into its own log in LOG_DIR and appends the label, its
# result and its seconds to RESULTS. A run passes when the command exits 0
# and, unless LINE is empty, a line of its log begins with LINE. The runs of
# the FEC top level and decoder core record with it too.
RECORDER = record() { \
             label=$$1; line=$$2; shift 2; \
             log=$(2)/$$(echo $$label | tr '/:' '__').log; \
             start=$$(date +%s); \
             if "$$@" > $$log 2>&1 && \
                { [ -z "$$line" ] || \
                  awk -v line="$$line" 'index($$0, line) == 1 { found = 1 } \
                                        END { exit !found }' $$log; }; then \
               result=pass; \
             else \
               result=fail; \
             fi; \
             seconds=$$(( $$(date +%s) - start )); \
             echo "$$label $$result $$seconds" >> $(1); \
             printf '  %-40s %-4s %5d s\n' "$$label" $$result $$seconds; \
           }

RECORD = $(call RECORDER,$(RESULTS),$(TEST_DIR))

# build LABEL COMMAND..: a build that its tests need. A failed build is shown
# with its log, and its tests then fail for want of the binary.
BUILD_STEP = build() { \
               label=$$1; shift; \
               log=$(TEST_DIR)/build_$$label.log; \
               start=$$(date +%s); \
               if "$$@" > $$log 2>&1; then \
                 printf '  %-40s %-4s %5d s\n' "build $$label" done $$(( $$(date +%s) - start )); \
               else \
                 echo "  build $$label failed, see $$log"; \
                 tail -20 $$log; \
               fi; \
             }

# ----------------------------------------------------------------------------
# Test graph
# ----------------------------------------------------------------------------
# make test runs every build and every run as a job of one make -j graph, so
# that each bench's runs start as soon as its own build is done. The builds
# call Verilator without -j, and their compiles then take their slots from
# the graph's job server, which keeps JOBS processes busy at any time and
# bounds the builds in flight, and with them the memory, to JOBS.
TEST_BENCHES := unit_mlse128 tb16 unit_mlse16 unit_slip128 unit_dfe unit_hist16 unit_adapt16 \
                unit_slip16 unit_counters unit_slip4

BENCH_COMMAND_tb16          = $(call VERILATOR_TB,16)
BENCH_COMMAND_tb128         = $(call VERILATOR_TB,128)
BENCH_COMMAND_unit_dfe      = $(VERILATOR_DFE)
BENCH_COMMAND_unit_slip16   = $(call VERILATOR_SLIP,16,+define+FR_SYMBOLS=16)
BENCH_COMMAND_unit_slip4    = $(call VERILATOR_SLIP,4,+define+FR_SYMBOLS=4 +define+FR_GROUPS=4)
BENCH_COMMAND_unit_slip128  = $(call VERILATOR_SLIP,128,+define+FR_SYMBOLS=128)
BENCH_COMMAND_unit_mlse16   = $(call VERILATOR_MLSE,16)
BENCH_COMMAND_unit_mlse128  = $(call VERILATOR_MLSE,128)
BENCH_COMMAND_unit_adapt16  = $(call VERILATOR_ADAPT,16)
BENCH_COMMAND_unit_adapt128 = $(call VERILATOR_ADAPT,128)
BENCH_COMMAND_unit_hist16   = $(call VERILATOR_HIST,16)
BENCH_COMMAND_unit_hist128  = $(call VERILATOR_HIST,128)
BENCH_COMMAND_unit_counters = $(VERILATOR_COUNTERS)

# Unit testbench of a build (unit_slip16 is slip) and the binary of a build
unit_bench   = $(patsubst %16,%,$(patsubst %128,%,$(patsubst %4,%,$(1:unit_%=%))))
bench_binary = $(BUILD)/$(1)/$(if $(filter tb%,$(1)),Vtb,Vtb_$(call unit_bench,$(1)))
bench_stamp  = $(TEST_DIR)/$(1).built

# The test and seed of a test:seed word
word_test = $(firstword $(subst :, ,$(1)))
word_seed = $(lastword $(subst :, ,$(1)))

# $(call TEST_RULE,LABEL,PREREQUISITES,LINE,COMMAND): one recorded run
define TEST_RULE
run/$(subst :,.,$(1)): $(2)
	@$$(RECORD); record $(1) "$(strip $(3))" $(4)
TEST_LABELS += $(1)
endef

# A failed build leaves no binary behind, so its runs fail too. A failed
# model leaves its benches unbuilt, and their runs fail for want of a result.
# The simulator runs wait for the model too. Otherwise make queues them while
# the model compiles and starts every one of them ahead of the builds.
$(TEST_DIR)/model.built: $(MODEL_LIB) $(MODEL_SO) $(MLSE_DPI_OBJ)
	@mkdir -p $(@D)
	@touch $@

# Every build waits for the model, which four of them link, so that the
# builds then start in the order of TEST_BENCHES. Otherwise the small builds
# take every slot while the model compiles, and the 128-symbol builds start
# last.
$(TEST_DIR)/%.built: $(TEST_DIR)/model.built
	@$(BUILD_STEP); rm -f $(call bench_binary,$*); build $* $(BENCH_COMMAND_$*); touch $@

# Unit testbenches, two seeds each except the DFE's
UNIT_RUNS := $(foreach bench,mlse128 slip128 mlse16 adapt16 hist16 slip16 slip4 counters,\
               unit/$(bench):1 unit/$(bench):2)

$(eval $(call TEST_RULE,unit/dfe,$(call bench_stamp,unit_dfe),PASS tb_dfe,\
  $(call bench_binary,unit_dfe) +verilator+seed+1 +verilator+rand+reset+2 $(call COVER_RUN,unit/dfe)))

$(foreach word,$(UNIT_RUNS),$(eval $(call TEST_RULE,$(word),\
  $(call bench_stamp,$(subst /,_,$(call word_test,$(word)))),\
  PASS tb_$(call unit_bench,$(notdir $(call word_test,$(word)))),\
  $(call bench_binary,$(subst /,_,$(call word_test,$(word)))) +seed=$(call word_seed,$(word)) \
  +verilator+seed+$(call word_seed,$(word)) +verilator+rand+reset+2 $(call COVER_RUN,$(word)))))

# C-only target programs of the model, compiled in their own jobs
$(foreach target,$(TARGETS),$(eval $(call TEST_RULE,model/$(target),$(TEST_DIR)/model.built,,\
  sh -c '$(CC) $(CFLAGS) $(addprefix -I,$(C_INCLUDES)) -o $(MODEL_DIR)/$(target) \
  dv/model/$(target).c $(MODEL_LIB) -lm && exec $(MODEL_DIR)/$(target)')))

# Top-level testbench in Verilator at 16 symbols. Verilator takes a seed of 0
# as a request for a fresh one, so the seeds of the lists start at 1.
$(foreach word,$(TB_TESTS_16),$(eval $(call TEST_RULE,tb16/$(word),\
  $(call bench_stamp,tb16),TEST PASSED $(call word_test,$(word)) $(call word_seed,$(word)),\
  $(call bench_binary,tb16) $(call TB_RUN_ARGS,$(call word_test,$(word)),$(call word_seed,$(word))) \
  +verilator+seed+$(call word_seed,$(word)) +verilator+rand+reset+2 \
  $(call COVER_RUN,tb16/$(word)))))

# The 128-symbol top level and the 128-symbol adaptation and histogram benches
# carry no coverage, so they run in the simulator, which compiles each run in
# seconds where Verilator took about 20 minutes for the top level, and also
# runs the long tests of the top level faster. The design starts from random
# two-state values drawn by the seed, as in Verilator.
$(foreach word,$(TB_TESTS_128),$(eval $(call TEST_RULE,tb128/$(word),$(TEST_DIR)/model.built,\
  TEST PASSED $(call word_test,$(word)) $(call word_seed,$(word)),\
  $(call SIM,$(call RTL_LIST,128) $(TB_LIST),$(MACRO_MODELS) $(call SIM_LIB,$(MODEL_SO)),,$(strip \
    $(call word_seed,$(word))),$(call TB_RUN_ARGS,$(call word_test,$(word)),$(call word_seed,$(word)))))))

$(foreach seed,1 2,$(eval $(call TEST_RULE,unit/adapt128:$(seed),$(TEST_DIR)/model.built,PASS tb_adapt,\
  $(call SIM_UNIT_RANDOM,tb_adapt,fr_adapt,$(ADAPT_UNIT_LIST),,,FR_SYMBOLS=128,$(seed),+seed=$(seed)))))
$(foreach seed,1 2,$(eval $(call TEST_RULE,unit/hist128:$(seed),$(TEST_DIR)/model.built,PASS tb_hist,\
  $(call SIM_UNIT_RANDOM,tb_hist,fr_hist,$(HIST_UNIT_LIST),,,FR_SYMBOLS=128,$(seed),+seed=$(seed)))))

# Top-level testbench in the simulator, at 16 symbols, then the DFE, slip
# stage, MLSE, adaptation and histogram unit testbenches there, one seed each
SIM_UNIT_SEED := 1

$(foreach word,$(TB_TESTS_SIM),$(eval $(call TEST_RULE,sim/$(word),$(TEST_DIR)/model.built,\
  TEST PASSED $(call word_test,$(word)) $(call word_seed,$(word)),\
  $(call SIM,$(call RTL_LIST,16) $(TB_LIST),$(MACRO_MODELS) $(call SIM_LIB,$(MODEL_SO)),,$(strip \
    $(call word_seed,$(word))),$(call TB_RUN_ARGS,$(call word_test,$(word)),$(call word_seed,$(word)))))))

$(eval $(call TEST_RULE,sim/dfe16:$(SIM_UNIT_SEED),$(TEST_DIR)/model.built,PASS tb_dfe,\
  $(call SIM_UNIT,tb_dfe,$(DFE_UNIT_LIST),,,FR_SYMBOLS=16,$(SIM_UNIT_SEED))))
$(eval $(call TEST_RULE,sim/slip16:$(SIM_UNIT_SEED),$(TEST_DIR)/model.built,PASS tb_slip,\
  $(call SIM_UNIT,tb_slip,$(SLIP_UNIT_LIST),,,FR_SYMBOLS=16,$(SIM_UNIT_SEED),+seed=$(SIM_UNIT_SEED))))
$(eval $(call TEST_RULE,sim/slip4:$(SIM_UNIT_SEED),$(TEST_DIR)/model.built,PASS tb_slip,\
  $(call SIM_UNIT,tb_slip,$(SLIP_UNIT_LIST),,,FR_SYMBOLS=4 FR_GROUPS=4,$(SIM_UNIT_SEED),+seed=$(SIM_UNIT_SEED))))
$(eval $(call TEST_RULE,sim/mlse16:$(SIM_UNIT_SEED),$(TEST_DIR)/model.built,PASS tb_mlse,\
  $(call SIM_UNIT,tb_mlse,$(MLSE_UNIT_LIST),dv/unit/mlse/tb_mlse_dpi.c $(MODEL_C),$(C_INCLUDES),\
    FR_SYMBOLS=16,$(SIM_UNIT_SEED),+seed=$(SIM_UNIT_SEED))))
$(eval $(call TEST_RULE,sim/adapt16:$(SIM_UNIT_SEED),$(TEST_DIR)/model.built,PASS tb_adapt,\
  $(call SIM_UNIT,tb_adapt,$(ADAPT_UNIT_LIST),,,FR_SYMBOLS=16,$(SIM_UNIT_SEED),+seed=$(SIM_UNIT_SEED))))
$(eval $(call TEST_RULE,sim/hist16:$(SIM_UNIT_SEED),$(TEST_DIR)/model.built,PASS tb_hist,\
  $(call SIM_UNIT,tb_hist,$(HIST_UNIT_LIST),,,FR_SYMBOLS=16,$(SIM_UNIT_SEED),+seed=$(SIM_UNIT_SEED))))

# An emptied list fails instead of passing with no runs
$(foreach list,TB_TESTS_16 TB_TESTS_128 TB_TESTS_SIM,$(if $(strip $($(list))),,\
  $(eval $(call TEST_RULE,$(list),,,false))))

# ----------------------------------------------------------------------------
# Test targets
# ----------------------------------------------------------------------------
# The builds come first, longest first, so that the 128-symbol builds are
# never left to start last.
.PHONY: test test-build test-runs test-summary $(addprefix run/,$(subst :,.,$(TEST_LABELS)))

test:
	@rm -rf $(TEST_DIR); mkdir -p $(TEST_DIR) $(COVER_DATA); : > $(RESULTS)
	@$(MAKE) --no-print-directory -k -j $(JOBS) test-runs $(GRAPH_JOBS); \
	status=$$?; \
	$(MAKE) --no-print-directory test-summary && exit $$status

test-runs: $(foreach bench,$(TEST_BENCHES),$(call bench_stamp,$(bench))) \
           $(addprefix run/,$(subst :,.,$(TEST_LABELS)))

# Every build again, without runs
test-build:
	@mkdir -p $(TEST_DIR); rm -f $(TEST_DIR)/*.built
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(GRAPH_JOBS) \
	  $(foreach bench,$(TEST_BENCHES),$(call bench_stamp,$(bench)))

# A known failure matches the whole label or the part behind the folder. A
# run that left no result fails.
test-summary:
	@passed=0; failed=0; blocking=0; \
	for label in $(TEST_LABELS); do \
	  if ! grep -q "^$$label " $(RESULTS); then echo "FAILED: $$label (no result)"; blocking=$$((blocking + 1)); fi; \
	done; \
	while read label result seconds; do \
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

# $(call COVER_MERGE,OUT,DATA,OPTIONS,ARGUMENTS): merges every data file of
# DATA into OUT/merged.dat, annotates the sources and runs the report with
# OPTIONS, the merged data and ARGUMENTS, which fails the recipe below its bar
COVER_MERGE = data=$$(ls $(2)/*.dat 2>/dev/null); \
	if [ -z "$$data" ]; then echo "no coverage data in $(2)" >&2; exit 1; fi; \
	$(VERILATOR_COVERAGE) --write $(1)/merged.dat $$data > $(1)/merge.log 2>&1 || \
	  { cat $(1)/merge.log; exit 1; }; \
	$(VERILATOR_COVERAGE) --annotate $(1)/annotated --annotate-points \
	  $(1)/merged.dat > $(1)/annotate.log 2>&1 || \
	  { cat $(1)/annotate.log; exit 1; }; \
	python3 $(COVER_REPORT) $(3) $(1)/merged.dat $(4) | tee $(1)/report.txt; \
	exit $${PIPESTATUS[0]}

coverage:
	@if [ ! -s $(RESULTS) ]; then echo "no test results in $(RESULTS)" >&2; exit 1; fi
	@rm -rf $(COVER_OUT); mkdir -p $(COVER_OUT); \
	$(call COVER_MERGE,$(COVER_OUT),$(COVER_DATA),,$(RESULTS) $(COVER_DATA) $(COVER_EXCLUDE) \
	  "$(COVER_BUILDS)" $(call RTL_LIST,128) $(call RTL_LIST,16))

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

# Units of the report, as instance and module
SYNTH_UNITS := u_regs fr_regs u_ingress fr_ingress u_ffe fr_ffe \
               u_dfe fr_dfe u_decode fr_decode u_prbs_check fr_prbs_check \
               u_cdr fr_cdr u_mlse fr_mlse u_adapt fr_adapt u_hist fr_hist

synth:
	@mkdir -p $(SYNTH_DIR)
	@if ! $(call SYNTH,$(TOP),$(SYNTH_UNITS),$(call RTL_LIST,$(SYNTH_SIZE)),$(SDC),$(SYNTH_DIR)) \
	    > $(SYNTH_DIR)/synth.log 2>&1; then \
	  tail -30 $(SYNTH_DIR)/synth.log; \
	  exit 1; \
	fi; \
	cat $(SYNTH_DIR)/report.txt

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
# Each mutant of the table is applied to its own copy of the RTL under
# $(MUTANT_DIR)/N. A unit testbench mutant is built there by mutant-build on a
# copy of the build of make test, and run.py gives each C++ file that the
# fault left as it was its old time, so that make recompiles only what the
# fault changed. For that the unit benches of the mutants (MUTANT_SHARED) are
# built in make test with their files kept apart (no output groups) and the
# DFG pass off, because it numbers its temporaries across the whole model, so
# one changed line would rename them in the shared header and every file
# would recompile.
#
# A top-level mutant runs its test in the simulator by mutant-sim, which
# compiles the copy in seconds. A Verilator top level took a build of its
# own and a new verilation of about 40 s for every mutant.
MUTANT_DIR := $(BUILD)/mutants
MUTANT_RUN := python3 dv/mutants/run.py --table $(MUTANT_TABLE) --dir $(MUTANT_DIR) \
              --builds $(BUILD) --reuse $(subst $(space),$(comma),$(MUTANT_SHARED:unit_%=%)) \
              --sim-failure '$(SIM_FAILURE)' --model-dir $(abspath $(MODEL_DIR)) --jobs $(JOBS)

# A mutant's bench is a test bench, named without its unit_ prefix
MUTANT_BENCH = $(if $(BENCH_COMMAND_unit_$(BENCH)),unit_$(BENCH),$(BENCH))
MUTANT_BUILD = $(BENCH_COMMAND_$(MUTANT_BENCH))

.PHONY: mutants mutant-build mutant-sim mutant-draw

# The unit builds are made here when make test has not run
mutants: $(MODEL_LIB) $(MLSE_DPI_OBJ) $(foreach bench,$(MUTANT_SHARED),$(call bench_stamp,$(bench)))
	@$(MUTANT_RUN) $(if $(MUTANTS),--only $(MUTANTS)) $(MUTANT_ARGS)

# Run inside a copy by dv/mutants/run.py. The verilate stage writes a
# mutant's C++, and the compile stage builds it with the optimization of the
# bench.
MUTANT_STAGE    ?= verilate
MUTANT_MAKEFILE  = $(notdir $(filter-out %_classes.mk,$(wildcard $(BUILD)/$(MUTANT_BENCH)/V*.mk)))

mutant-build:
	@if [ -z "$(MUTANT_BUILD)" ]; then echo "no bench $(BENCH)" >&2; exit 1; fi
ifeq ($(MUTANT_STAGE),compile)
	$(MAKE) -C $(BUILD)/$(MUTANT_BENCH) -f $(MUTANT_MAKEFILE) -j $(JOBS) $(filter OPT_%,$(MUTANT_BUILD))
else
	$(subst --binary,--main --exe,$(MUTANT_BUILD))
endif

# A top-level test at SIZE symbols, named by TEST and SEED
mutant-sim:
	@$(call SIM,$(call RTL_LIST,$(SIZE)) $(TB_LIST),$(MACRO_MODELS) $(MODEL_C),$(C_INCLUDES),$(SEED),\
	  $(call TB_RUN_ARGS,$(TEST),$(SEED)))

# The draw of the table, printed again from the present RTL
MUTANT_SEED  := 41504
MUTANT_UNITS := dv/mutants/units.txt

mutant-draw:
	@dv/mutants/draw.sh $(MUTANT_UNITS) $(MUTANT_SEED)

# ----------------------------------------------------------------------------
# Layout, equivalence and netlist tests
# ----------------------------------------------------------------------------
# These run outside CI, on the receiver at 16 symbols, the FEC decoder at two
# lanes and the calibration engine at 128 symbols (dv/cal/pnr.mk). The layout
# takes PNR_CORES cores, JOBS by default.
PNR_SIZE       := 16
PNR_CORES      ?= $(JOBS)
PNR_CONFIG     := syn/config.mk
PNR_DIR        := $(BUILD)/pnr
PNR_SYNTH_DIR  := $(BUILD)/synth/$(PNR_SIZE)
PNR_NETLIST    := $(PNR_SYNTH_DIR)/$(TOP).v
PNR_STAGES     := $(PNR_SYNTH_DIR)/stages
PNR_NICKNAME   := $(TOP)_$(PNR_SIZE)
PNR_MACROS     := syn/macros.tcl
PNR_VARIANT    := asap7/$(PNR_NICKNAME)/base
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
GATE_TESTS    := tb_lock_minus:1 tb_reset:1

# The FEC decoder's build, laid out whole from the same config and
# constraints. The rules of its equivalence checks and netlist tests add their
# targets to FEC_PNR_AFTER.
FEC_PNR_SIZE       := 2
FEC_PNR_TOP        := fr_fec_top
FEC_PNR_DIR        := $(BUILD)/fec/pnr
FEC_PNR_SYNTH_DIR  := $(BUILD)/fec/synth/$(FEC_PNR_SIZE)
FEC_PNR_NETLIST    := $(FEC_PNR_SYNTH_DIR)/$(FEC_PNR_TOP).v
FEC_PNR_STAGES     := $(FEC_PNR_SYNTH_DIR)/stages
FEC_PNR_NICKNAME   := $(FEC_PNR_TOP)_$(FEC_PNR_SIZE)
FEC_PNR_MACROS     := syn/fec_macros.tcl
FEC_PNR_VARIANT    := asap7/$(FEC_PNR_NICKNAME)/base
FEC_PNR_REPORTS    := $(FEC_PNR_DIR)/reports/$(FEC_PNR_VARIANT)
FEC_PNR_LOGS       := $(FEC_PNR_DIR)/logs/$(FEC_PNR_VARIANT)
FEC_ROUTED_NETLIST := $(FEC_PNR_DIR)/results/$(FEC_PNR_VARIANT)/6_final.v
FEC_PNR_AFTER      :=

# $(call EQUIV_PAIR,TOP,FILE_LIST,SYNTH_NETLIST,ROUTED_NETLIST,STAGES,WORK_DIR,LABEL)
# The synthesized and the routed netlist of one block, each against the RTL.
# A netlist that is missing fails its check.
EQUIV_PAIR = rm -rf $(6); mkdir -p $(6); \
	status=0; \
	for netlist in synth:$(3) routed:$(4); do \
	  name=$${netlist%%:*}; file=$${netlist\#*:}; \
	  start=$$(date +%s); \
	  if $(call EQUIV,$(1),$(6)/$$name,$(2),$$file,$(5),$(SLOW_LIBERTY)) \
	      > $(6)/$$name.log 2>&1; then \
	    echo "  $(7) $$name: pass, $$(( $$(date +%s) - start )) s"; \
	  else \
	    echo "  $(7) $$name: FAILED (exit $$?), see $(6)/$$name.log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# $(call GATE_RUNS,TESTS,TB_TOP,RESET_TOP,NETLIST,FILE_LIST,C_FILES,INCLUDE_DIRS,WORK_DIR,LABEL)
# A synthesized netlist in the simulator from unknown state, one run for each
# TEST:SEED, the test tb_reset on the reset bench. A run passes on exit 0 and
# its TEST PASSED line.
GATE_RUNS = rm -rf $(8); mkdir -p $(8); \
	if [ ! -f $(4) ]; then echo "  no netlist $(4)" >&2; exit 1; fi; \
	status=0; \
	for word in $(1); do \
	  name=$${word%%:*}; seed=$${word\#\#*:}; \
	  if [ $$name = tb_reset ]; then top=$(3); else top=$(2); fi; \
	  log=$(8)/$$name.$$seed.log; \
	  start=$$(date +%s); \
	  if $(call GATE_SIM,$$top,$(GATE_MODELS) $(4),$(5),$(6),$(7),$$seed,$(call TB_RUN_ARGS,$$name,$$seed)) \
	      > $$log 2>&1 && grep -q "^TEST PASSED $$name $$seed" $$log; then \
	    echo "  $(9) $$word: pass, $$(( $$(date +%s) - start )) s"; \
	  else \
	    echo "  $(9) $$word: FAILED, see $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

-include dv/fec/netlist/netlist.mk

# $(call PNR_BLOCK,TOP,NICKNAME,NETLIST,MACROS,WORK_DIR)
# One layout from the shared config, its log in WORK_DIR/flow.log
PNR_BLOCK = rm -rf $(5); mkdir -p $(5); \
	echo "layout of $(2) on $(PNR_CORES) cores"; \
	if ! $(call PNR,$(PNR_CONFIG),$(5),$(PNR_CORES)) \
	    FR_DESIGN=$(1) FR_NICKNAME=$(2) FR_NETLIST=$(abspath $(3)) \
	    FR_MACROS=$(abspath $(4)) > $(5)/flow.log 2>&1; then \
	  tail -30 $(5)/flow.log; \
	  exit 1; \
	fi

.PHONY: pnr pnr-synth pnr-layout pnr-check pnr-equiv pnr-netlist
.PHONY: fec-pnr fec-pnr-synth fec-pnr-layout fec-pnr-check

pnr: pnr-layout pnr-equiv pnr-netlist fec-pnr cal-pnr

# Synthesis with the inner stages that guide the equivalence check
pnr-synth:
	@FR_SYNTH_STAGES=1 $(MAKE) --no-print-directory synth SYNTH_SIZE=$(PNR_SIZE)

pnr-layout: pnr-synth
	@$(call PNR_BLOCK,$(TOP),$(PNR_NICKNAME),$(PNR_NETLIST),$(PNR_MACROS),$(PNR_DIR))
	@$(MAKE) --no-print-directory pnr-check

pnr-check:
	@python3 syn/check_layout.py $(PNR_REPORTS) $(PNR_LOGS)

# The FEC decoder at two lanes
fec-pnr: fec-pnr-layout $(FEC_PNR_AFTER)

fec-pnr-synth:
	@FR_SYNTH_STAGES=1 $(MAKE) --no-print-directory fec-synth FEC_SYNTH_SIZE=$(FEC_PNR_SIZE)

fec-pnr-layout: fec-pnr-synth
	@$(call PNR_BLOCK,$(FEC_PNR_TOP),$(FEC_PNR_NICKNAME),$(FEC_PNR_NETLIST),$(FEC_PNR_MACROS),$(FEC_PNR_DIR))
	@$(MAKE) --no-print-directory fec-pnr-check

fec-pnr-check:
	@python3 syn/check_layout.py $(FEC_PNR_REPORTS) $(FEC_PNR_LOGS)

# The synthesized and the routed netlist, each against the RTL
pnr-equiv: pnr-layout
	@$(call EQUIV_PAIR,$(TOP),$(call RTL_LIST,$(PNR_SIZE)),$(PNR_NETLIST),$(ROUTED_NETLIST),$(PNR_STAGES),$(EQUIV_DIR),equivalence)

# The synthesized netlist in the simulator from unknown state: a locked slicer
# run against the model, and the reset test of the outputs and registers
pnr-netlist: pnr-synth
	@$(call GATE_RUNS,$(GATE_TESTS),$(TB_TOP),fr_tb_reset,$(PNR_NETLIST),$(GATE_LIST),$(MODEL_C),$(C_INCLUDES),$(GATE_DIR),netlist)

# ----------------------------------------------------------------------------
# Housekeeping
# ----------------------------------------------------------------------------
clean:
	rm -rf $(BUILD)

include dv/fec/fec.mk
include dv/cal/cal.mk
# The mutant runner's copies of the tree hold no syn/, so the synthesis rules
# are optional there
-include syn/fec_synth.mk

lint: fec-lint cal-lint
test: fec-test cal-test
elab: fec-elab cal-elab
formal: fec-formal cal-formal
coverage: fec-coverage cal-coverage
mutants: fec-mutants
