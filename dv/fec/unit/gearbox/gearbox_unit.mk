# ============================================================================
# gearbox_unit.mk
# Gearbox unit testbench at four and two lanes
# ============================================================================

# Each size is built once and run on every seed. A run passes when it exits
# 0 and prints its PASS line. The simulator then runs the four-lane bench
# once in four states.
FEC_GEARBOX_UNIT_LIST  := dv/fec/unit/gearbox/gearbox_unit.f
FEC_GEARBOX_UNIT_DIR    = $(BUILD)/fec/unit/gearbox$(1)
FEC_GEARBOX_UNIT_SEEDS ?= 1 2

VERILATOR_FEC_GEARBOX = $(VERILATOR) --binary --timing --assert -Wno-fatal \
                        --x-assign unique --x-initial unique +define+FR_FEC_LANES=$(1) \
                        -f $(FEC_GEARBOX_UNIT_LIST) --top-module tb_gearbox \
                        -Mdir $(call FEC_GEARBOX_UNIT_DIR,$(1)) -o Vtb_gearbox \
                        $(call VERILATOR_OPT,$(UNIT_OPT))

.PHONY: fec-test-gearbox

fec-test-gearbox:
	@status=0; \
	for lanes in 4 2; do \
	  dir=$(call FEC_GEARBOX_UNIT_DIR,$$lanes); mkdir -p $$dir; \
	  if ! $(call VERILATOR_FEC_GEARBOX,$$lanes) > $$dir/build.log 2>&1; then \
	    echo "  gearbox $$lanes lanes: build failed, see $$dir/build.log"; status=1; continue; \
	  fi; \
	  for seed in $(FEC_GEARBOX_UNIT_SEEDS); do \
	    log=$$dir/seed$$seed.log; \
	    if $$dir/Vtb_gearbox +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1 && \
	       grep -q '^PASS tb_gearbox' $$log; then \
	      echo "  gearbox $$lanes lanes seed $$seed: pass"; \
	    else \
	      echo "  gearbox $$lanes lanes seed $$seed: FAIL, see $$log"; status=1; \
	    fi; \
	  done; \
	done; \
	log=$(call FEC_GEARBOX_UNIT_DIR,4)/sim.log; \
	if $(call SIM_UNIT,tb_gearbox,$(FEC_GEARBOX_UNIT_LIST),,,FR_FEC_LANES=4,1,+seed=1) > $$log 2>&1 && \
	   grep -q '^PASS tb_gearbox' $$log; then \
	  echo "  gearbox 4 lanes in four states: pass"; \
	else \
	  echo "  gearbox 4 lanes in four states: FAIL, see $$log"; status=1; \
	fi; \
	exit $$status
