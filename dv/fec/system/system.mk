# ============================================================================
# system.mk
# System test of four receivers feeding the FEC decoder
# ============================================================================

FEC_SYSTEM_MAKEFILE := $(lastword $(MAKEFILE_LIST))

# ----------------------------------------------------------------------------
# Sources and folders
# ----------------------------------------------------------------------------
VERILATOR          ?= verilator
FEC_SYSTEM_CC      ?= gcc
FEC_SYSTEM_CFLAGS  ?= -O2 -Wall
FEC_SYSTEM_JOBS    ?= 2
FEC_SYSTEM_OPT     ?= -O1

FEC_SYSTEM_BUILD   ?= build/fec/system
FEC_SYSTEM_RESULTS := $(FEC_SYSTEM_BUILD)/results
FEC_SYSTEM_RX      ?= rtl/fr_top_16.f
FEC_SYSTEM_FEC     ?= rtl/fr_fec_top_4.f
FEC_SYSTEM_WAIVE   ?= rtl/fr_lint.vlt $(wildcard rtl/fr_fec_lint.vlt)
FEC_SYSTEM_MACROS  ?= dv/macro/fakeregfile_128x64.v
FEC_SYSTEM_LIST    := dv/fec/system/system.f
FEC_SYSTEM_SV      := dv/fec/system/tb_fec_system.sv

# The receiver model gives the channels and AFEs, and the FEC model the lane
# streams and the code. Both are C, compiled with gcc into one library with
# the glue of this test.
FEC_SYSTEM_RX_MODEL  ?= dv/model
FEC_SYSTEM_FEC_MODEL ?= dv/fec/model
FEC_SYSTEM_RX_SRC    := $(filter-out $(wildcard $(FEC_SYSTEM_RX_MODEL)/fr_target_*.c), \
                          $(wildcard $(FEC_SYSTEM_RX_MODEL)/*.c))
FEC_SYSTEM_FEC_SRC   := $(filter-out %_selftest.c,$(wildcard $(FEC_SYSTEM_FEC_MODEL)/*.c))
FEC_SYSTEM_GLUE      := dv/fec/system/fec_system_dpi.c
FEC_SYSTEM_HEADERS   := $(wildcard include/*.h $(FEC_SYSTEM_RX_MODEL)/*.h \
                          $(FEC_SYSTEM_FEC_MODEL)/*.h)
FEC_SYSTEM_INCLUDES  := -Iinclude -I$(FEC_SYSTEM_RX_MODEL) -I$(FEC_SYSTEM_FEC_MODEL)

FEC_SYSTEM_OBJ := $(patsubst %.c,$(FEC_SYSTEM_BUILD)/rx/%.o,$(notdir $(FEC_SYSTEM_RX_SRC))) \
                  $(patsubst %.c,$(FEC_SYSTEM_BUILD)/fec/%.o,$(notdir $(FEC_SYSTEM_FEC_SRC))) \
                  $(FEC_SYSTEM_BUILD)/fec_system_dpi.o
FEC_SYSTEM_LIB := $(FEC_SYSTEM_BUILD)/libfec_system.a
FEC_SYSTEM_BIN := $(FEC_SYSTEM_BUILD)/tb/Vtb_fec_system

$(FEC_SYSTEM_BUILD)/rx/%.o: $(FEC_SYSTEM_RX_MODEL)/%.c $(FEC_SYSTEM_HEADERS)
	@mkdir -p $(@D)
	$(FEC_SYSTEM_CC) $(FEC_SYSTEM_CFLAGS) -fPIC $(FEC_SYSTEM_INCLUDES) -c -o $@ $<

$(FEC_SYSTEM_BUILD)/fec/%.o: $(FEC_SYSTEM_FEC_MODEL)/%.c $(FEC_SYSTEM_HEADERS)
	@mkdir -p $(@D)
	$(FEC_SYSTEM_CC) $(FEC_SYSTEM_CFLAGS) -fPIC $(FEC_SYSTEM_INCLUDES) -c -o $@ $<

$(FEC_SYSTEM_BUILD)/fec_system_dpi.o: $(FEC_SYSTEM_GLUE) $(FEC_SYSTEM_HEADERS)
	@mkdir -p $(@D)
	$(FEC_SYSTEM_CC) $(FEC_SYSTEM_CFLAGS) -fPIC $(FEC_SYSTEM_INCLUDES) -c -o $@ $<

$(FEC_SYSTEM_LIB): $(FEC_SYSTEM_OBJ)
	rm -f $@
	ar rcs $@ $^

# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
# The two file lists share the package and the wrappers, and the bench reads
# one list made of both with every repeated line dropped.
FEC_SYSTEM_FILES := $(FEC_SYSTEM_BUILD)/files.f

# Four receivers give about 180 MB of C++, nearly half of it in the MLSE's
# add-compare-select units. Compiled in four groups it took about 7 % less
# processor time than in the two hundred files written by default.
FEC_SYSTEM_GROUPS ?= 4

FEC_SYSTEM_VERILATE = $(VERILATOR) --binary --timing --assert -j $(FEC_SYSTEM_JOBS) -Wno-fatal \
                      --output-groups $(FEC_SYSTEM_GROUPS) \
                      --x-assign unique --x-initial unique --top-module tb_fec_system \
                      -Mdir $(FEC_SYSTEM_BUILD)/tb -o Vtb_fec_system $(FEC_SYSTEM_WAIVE) \
                      -f $(FEC_SYSTEM_FILES) $(FEC_SYSTEM_MACROS) -f $(FEC_SYSTEM_LIST) \
                      $(abspath $(FEC_SYSTEM_LIB)) -LDFLAGS -lm \
                      -MAKEFLAGS OPT_FAST=$(FEC_SYSTEM_OPT) -MAKEFLAGS OPT_GLOBAL=$(FEC_SYSTEM_OPT)

$(FEC_SYSTEM_FILES): $(FEC_SYSTEM_RX) $(FEC_SYSTEM_FEC)
	@mkdir -p $(@D)
	awk '!/^[ \t]*(\/\/|$$)/ && !seen[$$0]++' $^ > $@

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# Each run is recorded with its result and seconds. A run passes when the
# bench exits 0, its log holds the line of a passed test and, in the
# simulator, no line of a failed assertion or error. fec_system takes
# the marker period at a RESTART before any lane word, and fec_system_late
# only at the RESTART after the receivers have locked, with every lane in
# confirm on the reset period. fec_system_events adds, once aligned, markers
# corrupted within and beyond the tolerance, single-lane bursts and a RESTART
# while a pair is presented. fec_system_errors injects symbol errors on both sides of the correction limit and puts one
# lane near the top of the skew window. fec_system_fast runs one lane at
# +200 ppm, where every backward slip loses a symbol.
FEC_SYSTEM_TESTS ?= fec_system:1 fec_system_events:2 fec_system_late:1 fec_system_errors:3 \
                    fec_system_fast:4

FEC_SYSTEM_RECORD = record() { \
                      label=$$1; line=$$2; failure=$$3; shift 3; \
                      log=$(FEC_SYSTEM_BUILD)/$$(echo $$label | tr '/:' '__').log; \
                      start=$$(date +%s); \
                      if "$$@" > $$log 2>&1 && grep -q "^$$line" $$log && \
                         { [ -z "$$failure" ] || ! grep -Eq "$$failure" $$log; }; then \
                        result=pass; \
                      else \
                        result=fail; \
                      fi; \
                      seconds=$$(( $$(date +%s) - start )); \
                      echo "$$label $$result $$seconds" >> $(FEC_SYSTEM_RESULTS); \
                      printf '  %-36s %-4s %5d s\n' "$$label" $$result $$seconds; \
                    }

fec_system_test = $(firstword $(subst :, ,$(1)))
fec_system_seed = $(lastword $(subst :, ,$(1)))
fec_system_args = +test=$(call fec_system_test,$(1)) +seed=$(call fec_system_seed,$(1))
fec_system_pass = "TEST PASSED $(call fec_system_test,$(1)) $(call fec_system_seed,$(1))"

# The simulator compiles and runs the bench in one step. The receivers start
# from random two-state values, as in the receiver's own simulator runs, and
# the FEC decoder starts unknown.
ifndef SIM
include tools/tools.mk
endif

FEC_SYSTEM_C      := $(FEC_SYSTEM_RX_SRC) $(FEC_SYSTEM_FEC_SRC) $(FEC_SYSTEM_GLUE)
FEC_SYSTEM_C_DIRS := include $(FEC_SYSTEM_RX_MODEL) $(FEC_SYSTEM_FEC_MODEL)

# $(call FEC_SYSTEM_SIM_RUN,TEST:SEED)
define FEC_SYSTEM_SIM_RUN
fec-system-sim/$(subst :,.,$(1)): TB_TOP := tb_fec_system
fec-system-sim/$(subst :,.,$(1)): TOP := fr_top
fec-system-sim/$(subst :,.,$(1)): $(FEC_SYSTEM_FILES)
	@$$(FEC_SYSTEM_RECORD); record system/sim/$(1) $(call fec_system_pass,$(1)) '$$(SIM_FAILURE)' \
	  $$(call SIM,$(FEC_SYSTEM_FILES) $(FEC_SYSTEM_LIST),$(FEC_SYSTEM_MACROS) $(FEC_SYSTEM_C),$\
	  $(FEC_SYSTEM_C_DIRS),$(call fec_system_seed,$(1)),$(call fec_system_args,$(1)))
endef

# $(call FEC_SYSTEM_VERILATOR_RUN,TEST:SEED)
define FEC_SYSTEM_VERILATOR_RUN
fec-system-verilator/$(subst :,.,$(1)): $(FEC_SYSTEM_BUILD)/built
	@$$(FEC_SYSTEM_RECORD); record system/verilator/$(1) $(call fec_system_pass,$(1)) '' \
	  $(FEC_SYSTEM_BIN) $(call fec_system_args,$(1)) \
	  +verilator+seed+$(call fec_system_seed,$(1)) +verilator+rand+reset+2
endef

# $(call FEC_SYSTEM_UNKNOWN_RUN,TEST:SEED)
# Every register of the receivers and the decoder starts unknown. The MLSE
# line assertion a_shift fails at the first fill after the datapath release,
# so this run stays out of fec-test-system.
define FEC_SYSTEM_UNKNOWN_RUN
fec-system-unknown/$(subst :,.,$(1)): $(FEC_SYSTEM_FILES)
	@$$(FEC_SYSTEM_RECORD); record system/unknown/$(1) $(call fec_system_pass,$(1)) '$$(SIM_FAILURE)' \
	  $$(call SIM_UNIT,tb_fec_system,$(FEC_SYSTEM_FILES) $(FEC_SYSTEM_LIST),$\
	  $(FEC_SYSTEM_MACROS) $(FEC_SYSTEM_C),$(FEC_SYSTEM_C_DIRS),,$(call fec_system_seed,$(1)),$\
	  $(call fec_system_args,$(1)))
endef

FEC_SYSTEM_UNKNOWN_TESTS ?= fec_system:1

$(foreach word,$(FEC_SYSTEM_TESTS),$(eval $(call FEC_SYSTEM_SIM_RUN,$(word))))
$(foreach word,$(FEC_SYSTEM_UNKNOWN_TESTS),$(eval $(call FEC_SYSTEM_UNKNOWN_RUN,$(word))))
$(foreach word,$(FEC_SYSTEM_TESTS),$(eval $(call FEC_SYSTEM_VERILATOR_RUN,$(word))))

FEC_SYSTEM_SIM_LABELS       := $(addprefix system/sim/,$(FEC_SYSTEM_TESTS))
FEC_SYSTEM_SIM_TARGETS      := $(addprefix fec-system-sim/,$(subst :,.,$(FEC_SYSTEM_TESTS)))
FEC_SYSTEM_UNKNOWN_LABELS   := $(addprefix system/unknown/,$(FEC_SYSTEM_UNKNOWN_TESTS))
FEC_SYSTEM_UNKNOWN_TARGETS  := $(addprefix fec-system-unknown/,$(subst :,.,$(FEC_SYSTEM_UNKNOWN_TESTS)))
FEC_SYSTEM_VERILATOR_LABELS := $(addprefix system/verilator/,$(FEC_SYSTEM_TESTS))
FEC_SYSTEM_VERILATOR_TARGETS := $(addprefix fec-system-verilator/,$(subst :,.,$(FEC_SYSTEM_TESTS)))

# A failed build leaves no binary, so its runs fail too
$(FEC_SYSTEM_BUILD)/built: $(FEC_SYSTEM_LIB) $(FEC_SYSTEM_FILES) $(FEC_SYSTEM_SV)
	@rm -f $(FEC_SYSTEM_BIN); start=$$(date +%s); \
	if $(FEC_SYSTEM_VERILATE) > $(FEC_SYSTEM_BUILD)/build.log 2>&1; then \
	  printf '  %-36s %-4s %5d s\n' "build system" done $$(( $$(date +%s) - start )); \
	else \
	  echo "  build system failed, see $(FEC_SYSTEM_BUILD)/build.log"; \
	  tail -20 $(FEC_SYSTEM_BUILD)/build.log; \
	fi; \
	touch $@

# ----------------------------------------------------------------------------
# Steps
# ----------------------------------------------------------------------------
# fec-test-system runs every test in the simulator. fec-test-system-verilator
# builds the bench in Verilator, which took 13 minutes on two shared cores,
# and runs every test there. fec-test-system-unknown runs the simulator from
# an unknown start alone, and fec-test-system runs it with the others.
.PHONY: fec-test-system fec-test-system-verilator fec-test-system-unknown \
        fec-test-system-summary fec-test-system-verilator-summary fec-test-system-unknown-summary \
        $(FEC_SYSTEM_SIM_TARGETS) $(FEC_SYSTEM_VERILATOR_TARGETS) $(FEC_SYSTEM_UNKNOWN_TARGETS)

# What the FEC test graph takes from this file, which runs it alone too
FEC_PREPARE_fec-test-system = mkdir -p $(FEC_SYSTEM_BUILD); : > $(FEC_SYSTEM_RESULTS)
FEC_BUILDS_fec-test-system :=
FEC_RUNS_fec-test-system   := $(FEC_SYSTEM_UNKNOWN_TARGETS) $(FEC_SYSTEM_SIM_TARGETS)

# $(call FEC_SYSTEM_STEP,NAME,TARGETS): a step alone
FEC_SYSTEM_STEP = $(FEC_PREPARE_fec-test-system); \
                  $(MAKE) --no-print-directory -f $(FEC_SYSTEM_MAKEFILE) -k -j $(FEC_SYSTEM_JOBS) \
                    $(2); \
                  status=$$?; \
                  $(MAKE) --no-print-directory -f $(FEC_SYSTEM_MAKEFILE) $(1)-summary && exit $$status

fec-test-system:
	@$(call FEC_SYSTEM_STEP,fec-test-system,$(FEC_RUNS_fec-test-system))

fec-test-system-unknown:
	@$(call FEC_SYSTEM_STEP,fec-test-system-unknown,$(FEC_SYSTEM_UNKNOWN_TARGETS))

fec-test-system-verilator:
	@rm -f $(FEC_SYSTEM_BUILD)/built
	@$(call FEC_SYSTEM_STEP,fec-test-system-verilator,$(FEC_SYSTEM_VERILATOR_TARGETS))

# $(call FEC_SYSTEM_SUMMARY,NAME,LABELS): a run that left no result fails,
# and so does a step in which none ran
FEC_SYSTEM_SUMMARY = passed=0; failed=0; blocking=0; \
                     for label in $(2); do \
                       if ! grep -q "^$$label " $(FEC_SYSTEM_RESULTS); then \
                         echo "FAILED: $$label (no result)"; blocking=$$((blocking + 1)); \
                       fi; \
                     done; \
                     while read label result seconds; do \
                       if [ $$result = pass ]; then passed=$$((passed + 1)); \
                       else failed=$$((failed + 1)); blocking=$$((blocking + 1)); echo "FAILED: $$label"; fi; \
                     done < $(FEC_SYSTEM_RESULTS); \
                     echo "$(1): $$passed passed, $$failed failed"; \
                     [ $$passed -gt 0 ] && [ $$blocking -eq 0 ]

fec-test-system-summary:
	@$(call FEC_SYSTEM_SUMMARY,fec-test-system,$(FEC_SYSTEM_UNKNOWN_LABELS) $(FEC_SYSTEM_SIM_LABELS))

fec-test-system-unknown-summary:
	@$(call FEC_SYSTEM_SUMMARY,fec-test-system-unknown,$(FEC_SYSTEM_UNKNOWN_LABELS))

fec-test-system-verilator-summary:
	@$(call FEC_SYSTEM_SUMMARY,fec-test-system-verilator,$(FEC_SYSTEM_VERILATOR_LABELS))
