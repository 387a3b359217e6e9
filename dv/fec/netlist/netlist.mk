# ============================================================================
# netlist.mk
# Equivalence checks and netlist tests of the two-lane FEC decoder
# ============================================================================

# The netlists (FEC_PNR_NETLIST, FEC_PNR_STAGES, FEC_ROUTED_NETLIST) come
# from the synthesis and layout rules of the Makefile. Each can be given on
# the command line to check netlists made elsewhere.
FEC_PNR_AFTER    += fec-pnr-equiv fec-pnr-netlist

FEC_NETLIST_RTL  := rtl/fr_fec_top_2.f
FEC_EQUIV_DIR    := $(BUILD)/fec/equiv
FEC_GATE_LIST    := dv/fec/netlist/netlist_2.f
FEC_GATE_DIR     := $(BUILD)/fec/netlist
FEC_GATE_MODEL   := dv/fec/model

# One top-level run with traffic, symbol errors and alignment, bit-exact
# against the model, then the reset test
FEC_GATE_TESTS   := fec_random_errors:1 tb_reset:1

.PHONY: fec-pnr-equiv fec-pnr-netlist

# ----------------------------------------------------------------------------
# Equivalence
# ----------------------------------------------------------------------------
# The synthesized and the routed netlist, each against the RTL. A netlist
# that is missing fails its check.
fec-pnr-equiv: fec-pnr-layout
	@$(call EQUIV_PAIR,$(FEC_PNR_TOP),$(FEC_NETLIST_RTL),$(FEC_PNR_NETLIST),$(FEC_ROUTED_NETLIST),$(FEC_PNR_STAGES),$(FEC_EQUIV_DIR),fec equivalence)

# ----------------------------------------------------------------------------
# Netlist tests
# ----------------------------------------------------------------------------
# The synthesized netlist in the simulator from unknown state, read through
# the RTL's packages
fec-pnr-netlist: fec-pnr-synth
	@$(call GATE_RUNS,$(FEC_GATE_TESTS),fr_fec_tb,fr_fec_tb_reset,$(FEC_PNR_NETLIST),$(FEC_GATE_LIST),$(FEC_MODEL_SRC),$(FEC_GATE_MODEL),$(FEC_GATE_DIR),fec netlist)
