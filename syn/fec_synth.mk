# ============================================================================
# fec_synth.mk
# Synthesis of the FEC decoder
# ============================================================================

# The product size by default. The FEC runs on the receiver's clock with the
# same port budget, so it takes the receiver's constraints.
FEC_SYNTH_SIZE ?= 4
FEC_SYNTH_TOP  := fr_fec_top
FEC_SYNTH_LIST ?= rtl/$(FEC_SYNTH_TOP)_$(FEC_SYNTH_SIZE).f
FEC_SYNTH_DIR  := $(BUILD)/fec/synth/$(FEC_SYNTH_SIZE)
FEC_SDC        := syn/fr_top.sdc

# Units of the report, as instance and module. One lock stands in each lane,
# and one syndrome unit, solver and search in each of the two codewords.
FEC_LANE_INDICES = $(shell seq 0 $$(($(FEC_SYNTH_SIZE) - 1)))
FEC_SYNTH_UNITS  = u_regs fr_fec_regs \
                   $(foreach lane,$(FEC_LANE_INDICES),g_lane[$(lane)].u_lock fr_fec_lock) \
                   u_deskew fr_fec_deskew \
                   u_gearbox fr_fec_gearbox \
                   $(foreach unit,syndrome kes chien, \
                     $(foreach codeword,0 1,g_codeword[$(codeword)].u_$(unit) fr_fec_$(unit))) \
                   u_correct fr_fec_correct

.PHONY: fec-synth

fec-synth:
	@mkdir -p $(FEC_SYNTH_DIR)
	@if ! $(call SYNTH,$(FEC_SYNTH_TOP),$(FEC_SYNTH_UNITS),$(FEC_SYNTH_LIST),$(FEC_SDC),$(FEC_SYNTH_DIR)) \
	    > $(FEC_SYNTH_DIR)/synth.log 2>&1; then \
	  tail -30 $(FEC_SYNTH_DIR)/synth.log; \
	  exit 1; \
	fi; \
	cat $(FEC_SYNTH_DIR)/report.txt
