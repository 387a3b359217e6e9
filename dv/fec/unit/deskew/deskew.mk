# ============================================================================
# deskew.mk
# Deskew unit testbench
# ============================================================================

VERILATOR           ?= verilator
DESKEW_UNIT_LIST    := dv/fec/unit/deskew/deskew_unit.f
DESKEW_UNIT_DIR      = $(BUILD)/fec/unit_deskew
DESKEW_SEEDS        ?= 1 2 3
DESKEW_UNIT_SOURCES := $(shell sed -n 's#^\(rtl\|dv\)/#&#p' $(DESKEW_UNIT_LIST))
DESKEW_UNIT_LABELS  := $(foreach seed,$(DESKEW_SEEDS),unit/deskew:$(seed))

# The bench's clock task runs in one process, so its build is small. At -O1
# it takes about 48 s of processor time against 41 s at -O0, and a run about
# 2 s against 16 s.
DESKEW_OPT          := -O1

.PHONY: fec-unit-deskew-summary

FEC_PREPARE_fec-unit-deskew = $(call FEC_STEP_START,unit/deskew)
FEC_BUILDS_fec-unit-deskew := $(DESKEW_UNIT_DIR)/tb_deskew
FEC_RUNS_fec-unit-deskew   := $(addprefix fec-unit-run/unit/deskew.,$(DESKEW_SEEDS))

fec-unit-deskew-summary:
	@$(call FEC_STEP_SUMMARY,fec deskew,$(DESKEW_UNIT_LABELS))

$(DESKEW_UNIT_DIR)/tb_deskew: $(DESKEW_UNIT_SOURCES) $(DESKEW_UNIT_LIST)
	@mkdir -p $(@D)
	@if ! $(VERILATOR) --binary --timing --timescale 1ns/1ps --assert -Wno-fatal \
	    --x-assign unique --x-initial unique $(call FEC_COVER_OPTS,unit_deskew) \
	    --top-module tb_deskew -Mdir $(@D) -o tb_deskew -f $(DESKEW_UNIT_LIST) \
	    $(call FEC_UNIT_BUILD,$(DESKEW_OPT)) > $(@D)/build.log 2>&1; then \
	  tail -20 $(@D)/build.log; \
	  exit 1; \
	fi

fec-unit-run/unit/deskew.%: $(DESKEW_UNIT_DIR)/tb_deskew
	@$(call FEC_STEP_RUN,unit/deskew:$*,PASS tb_deskew,\
	  $< +seed=$* +verilator+seed+$* +verilator+rand+reset+2 $(call FEC_COVER_RUN,unit/deskew:$*))
