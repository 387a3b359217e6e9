# ============================================================================
# deskew.mk
# Deskew unit testbench
# ============================================================================

VERILATOR        ?= verilator
DESKEW_UNIT_LIST := dv/fec/unit/deskew/deskew_unit.f
DESKEW_UNIT_DIR   = $(BUILD)/fec/unit_deskew
DESKEW_SEEDS     ?= 1 2 3

.PHONY: fec-unit-deskew

fec-unit-deskew:
	$(VERILATOR) --binary --timing --timescale 1ns/1ps --assert -j 2 -Wno-fatal \
	  --x-assign unique --x-initial unique --top-module tb_deskew \
	  -Mdir $(DESKEW_UNIT_DIR) -o tb_deskew -f $(DESKEW_UNIT_LIST)
	@for seed in $(DESKEW_SEEDS); do \
	  $(DESKEW_UNIT_DIR)/tb_deskew +seed=$$seed > $(DESKEW_UNIT_DIR)/seed_$$seed.log 2>&1 || \
	    { tail -20 $(DESKEW_UNIT_DIR)/seed_$$seed.log; exit 1; }; \
	  echo "  tb_deskew seed $$seed: $$(grep -h 'passed, ' $(DESKEW_UNIT_DIR)/seed_$$seed.log)"; \
	done
