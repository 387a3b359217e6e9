# ============================================================================
# netlist.mk
# Equivalence checks and netlist tests of the two-lane FEC decoder
# ============================================================================

# The netlists come from the synthesis and layout of make pnr. Each can be
# given on the command line to check netlists made elsewhere.
FEC_PNR_NETLIST    ?= $(BUILD)/fec/synth/2/fr_fec_top.v
FEC_PNR_STAGES     ?= $(BUILD)/fec/synth/2/stages
FEC_ROUTED_NETLIST ?= $(BUILD)/fec/pnr/results/asap7/fr_fec_top_2/base/6_final.v
FEC_PNR_AFTER      += fec-pnr-equiv fec-pnr-netlist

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
	@rm -rf $(FEC_EQUIV_DIR); mkdir -p $(FEC_EQUIV_DIR)
	@status=0; \
	for netlist in synth:$(FEC_PNR_NETLIST) routed:$(FEC_ROUTED_NETLIST); do \
	  name=$${netlist%%:*}; file=$${netlist#*:}; \
	  start=$$(date +%s); \
	  if $(call EQUIV,$(FEC_PNR_TOP),$(FEC_EQUIV_DIR)/$$name,$(FEC_NETLIST_RTL),$$file,$(FEC_PNR_STAGES),$(SLOW_LIBERTY)) \
	      > $(FEC_EQUIV_DIR)/$$name.log 2>&1; then \
	    echo "  fec equivalence $$name: pass, $$(( $$(date +%s) - start )) s"; \
	  else \
	    echo "  fec equivalence $$name: FAILED (exit $$?), see $(FEC_EQUIV_DIR)/$$name.log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Netlist tests
# ----------------------------------------------------------------------------
# The synthesized netlist in the simulator from unknown state, read through
# the RTL's packages. A run passes on exit 0 and its TEST PASSED line.
fec-pnr-netlist: fec-pnr-synth
	@rm -rf $(FEC_GATE_DIR); mkdir -p $(FEC_GATE_DIR)
	@if [ ! -f $(FEC_PNR_NETLIST) ]; then echo "  no netlist $(FEC_PNR_NETLIST)" >&2; exit 1; fi
	@status=0; \
	for word in $(FEC_GATE_TESTS); do \
	  name=$${word%%:*}; seed=$${word##*:}; \
	  if [ $$name = tb_reset ]; then top=fr_fec_tb_reset; else top=fr_fec_tb; fi; \
	  log=$(FEC_GATE_DIR)/$$name.$$seed.log; \
	  start=$$(date +%s); \
	  if $(call GATE_SIM,$$top,$(GATE_MODELS) $(FEC_PNR_NETLIST),$(FEC_GATE_LIST),$(FEC_MODEL_SRC),$(FEC_GATE_MODEL),$$seed,+test=$$name +seed=$$seed) \
	      > $$log 2>&1 && grep -q "^TEST PASSED $$name $$seed" $$log; then \
	    echo "  fec netlist $$word: pass, $$(( $$(date +%s) - start )) s"; \
	  else \
	    echo "  fec netlist $$word: FAILED, see $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
