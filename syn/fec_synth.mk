# ============================================================================
# fec_synth.mk
# Synthesis of the FEC decoder
# ============================================================================

include tools/fec_tools.mk

# The product size by default. The FEC runs on the receiver's clock with the
# same port budget, so it takes the receiver's constraints.
FEC_SYNTH_SIZE ?= 4
FEC_SYNTH_LIST ?= rtl/fr_fec_top_$(FEC_SYNTH_SIZE).f
FEC_SYNTH_DIR  := $(BUILD)/fec/synth/$(FEC_SYNTH_SIZE)
FEC_SDC        := syn/fr_top.sdc

.PHONY: fec-synth

fec-synth:
	@mkdir -p $(FEC_SYNTH_DIR)
	@if ! $(call FEC_SYNTH,$(FEC_SYNTH_LIST),$(FEC_SDC),$(FEC_SYNTH_DIR)) \
	    > $(FEC_SYNTH_DIR)/synth.log 2>&1; then \
	  tail -30 $(FEC_SYNTH_DIR)/synth.log; \
	  exit 1; \
	fi; \
	cat $(FEC_SYNTH_DIR)/report.txt
