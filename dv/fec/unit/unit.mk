# ============================================================================
# unit.mk
# FEC decoder core unit testbench builds and runs
# ============================================================================

VERILATOR ?= verilator
CC        ?= gcc
CFLAGS    ?= -O2 -Wall

FEC_UNIT_SOURCE  := dv/fec/unit/decoder
FEC_UNIT_LIST    := $(FEC_UNIT_SOURCE)/decoder_unit.f
FEC_UNIT_C       := $(FEC_UNIT_SOURCE)/fr_fec_ref.c $(FEC_UNIT_SOURCE)/tb_fec_decoder_dpi.c
FEC_UNIT_H       := $(FEC_UNIT_SOURCE)/fr_fec_ref.h
FEC_UNIT_DIR     := build/fec/unit_decoder
FEC_UNIT_RESULTS := $(FEC_UNIT_DIR)/results
FEC_UNIT_LOGS    := $(FEC_UNIT_DIR)/logs
FEC_UNIT_STAMPS  := $(FEC_UNIT_DIR)/stamps
FEC_UNIT_OPT     := -O1

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# Every test runs on eight seeds at four lanes and on two at two lanes, where
# the pair is sixteen words and one key equation engine serves it.
FEC_UNIT_TESTS   := count_low count_high count_mixed short_locator positions bursts modes \
                    discard gaps reset
FEC_UNIT_SIZES   := 4 2
FEC_UNIT_SEEDS_4 := 1 2 3 4 5 6 7 8
FEC_UNIT_SEEDS_2 := 1 2
FEC_UNIT_SIM_RUN := count_mixed:1

# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------
# The reference is C, and Verilator would compile it as C++, so it is built
# with gcc into a library that the testbench links.
FEC_UNIT_REF_DIR := $(FEC_UNIT_DIR)/reference
FEC_UNIT_REF_OBJ := $(patsubst $(FEC_UNIT_SOURCE)/%.c,$(FEC_UNIT_REF_DIR)/%.o,$(FEC_UNIT_C))
FEC_UNIT_REF_LIB := $(FEC_UNIT_REF_DIR)/libfr_fec_ref.a

$(FEC_UNIT_REF_DIR)/%.o: $(FEC_UNIT_SOURCE)/%.c $(FEC_UNIT_H)
	@mkdir -p $(@D)
	$(CC) $(CFLAGS) -fPIC -I$(FEC_UNIT_SOURCE) -c -o $@ $<

$(FEC_UNIT_REF_LIB): $(FEC_UNIT_REF_OBJ)
	rm -f $@
	ar rcs $@ $^

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
fec_unit_build  = $(FEC_UNIT_DIR)/lanes$(1)
fec_unit_binary = $(call fec_unit_build,$(1))/Vtb_fec_decoder
fec_unit_stamp  = $(FEC_UNIT_STAMPS)/lanes$(1).built

FEC_UNIT_VERILATOR = $(VERILATOR) --binary --timing --assert \
                     -Wno-fatal --x-assign unique --x-initial unique \
                     $(call FEC_COVER_OPTS,fec_unit_lanes$(1)) \
                     +define+FR_FEC_LANES=$(1) --top-module tb_fec_decoder \
                     -Mdir $(call fec_unit_build,$(1)) -o Vtb_fec_decoder \
                     -f $(FEC_UNIT_LIST) $(abspath $(FEC_UNIT_REF_LIB)) \
                     $(call FEC_UNIT_BUILD,$(FEC_UNIT_OPT))

# A failed build leaves no binary, so its runs fail too
$(FEC_UNIT_STAMPS)/lanes%.built: $(FEC_UNIT_REF_LIB)
	@mkdir -p $(@D) $(FEC_UNIT_LOGS)
	@rm -f $(call fec_unit_binary,$*); start=$$(date +%s); \
	if $(call FEC_UNIT_VERILATOR,$*) > $(FEC_UNIT_LOGS)/build_lanes$*.log 2>&1; then \
	  printf '  %-40s %-4s %5d s\n' "build fec unit lanes$*" done $$(( $$(date +%s) - start )); \
	else \
	  echo "  build fec unit lanes$* failed, see $(FEC_UNIT_LOGS)/build_lanes$*.log"; \
	  tail -20 $(FEC_UNIT_LOGS)/build_lanes$*.log; \
	fi; \
	touch $@

# ----------------------------------------------------------------------------
# Recorded runs
# ----------------------------------------------------------------------------
# The receiver's recorder, with the results and logs of this step
FEC_UNIT_RECORD = $(call RECORDER,$(FEC_UNIT_RESULTS),$(FEC_UNIT_LOGS))

fec_unit_test = $(firstword $(subst :, ,$(1)))
fec_unit_seed = $(lastword $(subst :, ,$(1)))

# $(call FEC_UNIT_RULE,LABEL,PREREQUISITES,LINE,COMMAND)
define FEC_UNIT_RULE
fec-unit-run/$(subst :,.,$(1)): $(2)
	@$$(FEC_UNIT_RECORD); record $(1) "$(strip $(3))" $(4)
FEC_UNIT_LABELS += $(1)
endef

FEC_UNIT_LABELS :=

# Verilator, from random initial state, each run with its own coverage file
$(foreach size,$(FEC_UNIT_SIZES),$(foreach test,$(FEC_UNIT_TESTS),$(foreach seed,$(FEC_UNIT_SEEDS_$(size)),\
  $(eval $(call FEC_UNIT_RULE,fec_unit/lanes$(size)/$(test):$(seed),$(call fec_unit_stamp,$(size)),\
    PASS tb_fec_decoder $(test) seed $(seed),\
    $(call fec_unit_binary,$(size)) +test=$(test) +seed=$(seed) +verilator+seed+$(seed) \
    +verilator+rand+reset+2 $(call FEC_COVER_RUN,fec_unit/lanes$(size)/$(test):$(seed)))))))

# The simulator, in four states at four lanes
$(eval $(call FEC_UNIT_RULE,fec_unit/sim/$(FEC_UNIT_SIM_RUN),,\
  PASS tb_fec_decoder $(call fec_unit_test,$(FEC_UNIT_SIM_RUN)) seed $(call fec_unit_seed,$(FEC_UNIT_SIM_RUN)),\
  $(call SIM_UNIT,tb_fec_decoder,$(FEC_UNIT_LIST),$(FEC_UNIT_C),$(FEC_UNIT_SOURCE),FR_FEC_LANES=4,\
    $(call fec_unit_seed,$(FEC_UNIT_SIM_RUN)),\
    +test=$(call fec_unit_test,$(FEC_UNIT_SIM_RUN)) +seed=$(call fec_unit_seed,$(FEC_UNIT_SIM_RUN)))))

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: fec-test-unit-summary $(addprefix fec-unit-run/,$(subst :,.,$(FEC_UNIT_LABELS)))

FEC_PREPARE_fec-test-unit = rm -rf $(FEC_UNIT_LOGS) $(FEC_UNIT_STAMPS) $(FEC_COVER_DATA)/fec_unit_*.dat; \
                            mkdir -p $(FEC_UNIT_LOGS) $(FEC_UNIT_STAMPS) $(FEC_COVER_DATA); \
                            : > $(FEC_UNIT_RESULTS)
FEC_BUILDS_fec-test-unit := $(foreach size,$(FEC_UNIT_SIZES),$(call fec_unit_stamp,$(size)))
FEC_RUNS_fec-test-unit   := $(addprefix fec-unit-run/,$(subst :,.,$(FEC_UNIT_LABELS)))

# A run that left no result fails, and so does an empty list
fec-test-unit-summary:
	@passed=0; failed=0; \
	for label in $(FEC_UNIT_LABELS); do \
	  if ! grep -q "^$$label " $(FEC_UNIT_RESULTS); then echo "FAILED: $$label (no result)"; failed=$$((failed + 1)); fi; \
	done; \
	while read label result seconds; do \
	  if [ $$result = pass ]; then passed=$$((passed + 1)); \
	  else echo "FAILED: $$label"; failed=$$((failed + 1)); fi; \
	done < $(FEC_UNIT_RESULTS); \
	echo "fec unit: $$passed passed, $$failed failed"; \
	[ $$passed -gt 0 ] && [ $$failed -eq 0 ]
