# ============================================================================
# pnr.mk
# Layout, equivalence and netlist tests of the calibration engine
# ============================================================================

# The 128-symbol build is laid out whole, from the receiver's config and
# constraints. Like the other blocks it runs outside CI.
CAL_PNR_SIZE       := 128
CAL_PNR_DIR        := $(CAL_BUILD)/pnr
CAL_PNR_SYNTH_DIR  := $(CAL_BUILD)/synth/$(CAL_PNR_SIZE)
CAL_PNR_NETLIST    := $(CAL_PNR_SYNTH_DIR)/$(CAL_TOP).v
CAL_PNR_STAGES     := $(CAL_PNR_SYNTH_DIR)/stages
CAL_PNR_NICKNAME   := $(CAL_TOP)_$(CAL_PNR_SIZE)
CAL_PNR_MACROS     := syn/cal_macros.tcl
CAL_PNR_VARIANT    := asap7/$(CAL_PNR_NICKNAME)/base
CAL_PNR_REPORTS    := $(CAL_PNR_DIR)/reports/$(CAL_PNR_VARIANT)
CAL_PNR_LOGS       := $(CAL_PNR_DIR)/logs/$(CAL_PNR_VARIANT)
CAL_ROUTED_NETLIST := $(CAL_PNR_DIR)/results/$(CAL_PNR_VARIANT)/6_final.v

CAL_EQUIV_DIR      := $(CAL_BUILD)/equiv
CAL_GATE_LIST      := dv/cal/netlist/netlist_$(CAL_PNR_SIZE).f
CAL_GATE_DIR       := $(CAL_BUILD)/netlist

# The bit-exact run of 2^16 clocks, random register traffic against the
# model, then the reset test. The bit-exact run never reads the last block's
# counts, which the random run does.
CAL_GATE_TESTS     := cal_bitexact:1 cal_random:1 tb_reset:1

.PHONY: cal-pnr cal-pnr-synth cal-pnr-layout cal-pnr-check cal-pnr-equiv cal-pnr-netlist

cal-pnr: cal-pnr-layout cal-pnr-equiv cal-pnr-netlist

# ----------------------------------------------------------------------------
# Synthesis and layout
# ----------------------------------------------------------------------------
# Synthesis with the inner stages that guide the equivalence check
cal-pnr-synth:
	@FR_SYNTH_STAGES=1 $(CAL_MAKE) cal-synth CAL_SYNTH_SIZE=$(CAL_PNR_SIZE)

cal-pnr-layout: cal-pnr-synth
	@$(call PNR_BLOCK,$(CAL_TOP),$(CAL_PNR_NICKNAME),$(CAL_PNR_NETLIST),$(CAL_PNR_MACROS),$(CAL_PNR_DIR))
	@$(CAL_MAKE) cal-pnr-check

cal-pnr-check:
	@python3 syn/check_layout.py $(CAL_PNR_REPORTS) $(CAL_PNR_LOGS)

# ----------------------------------------------------------------------------
# Equivalence
# ----------------------------------------------------------------------------
# The synthesized and the routed netlist, each against the RTL
cal-pnr-equiv: cal-pnr-layout
	@$(call EQUIV_PAIR,$(CAL_TOP),$(call CAL_LIST,$(CAL_PNR_SIZE)),$(CAL_PNR_NETLIST),$(CAL_ROUTED_NETLIST),$(CAL_PNR_STAGES),$(CAL_EQUIV_DIR),cal equivalence)

# ----------------------------------------------------------------------------
# Netlist tests
# ----------------------------------------------------------------------------
# The synthesized netlist in the simulator from unknown state, read through
# the RTL's packages
cal-pnr-netlist: cal-pnr-synth
	@$(call GATE_RUNS,$(CAL_GATE_TESTS),$(CAL_TB_TOP),fr_cal_tb_reset,$(CAL_PNR_NETLIST),$(CAL_GATE_LIST),$(CAL_MODEL_SRC) $(MODEL_C),$(CAL_MODEL_INCLUDES),$(CAL_GATE_DIR),cal netlist)
