# =====================================================================
# fec_tools.mk
# Synthesis command of the FEC decoder
# =====================================================================

# $(call FEC_SYNTH,FILE_LIST,SDC,OUT_DIR)
FEC_SYNTH = gatesyn tools/fec_synth.tcl $(1) $(2) $(3) $(JOBS) $(SLOW_LIBERTY)
