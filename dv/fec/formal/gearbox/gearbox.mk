# ============================================================================
# gearbox.mk
# Gearbox proof and its planted faults
# ============================================================================

# The proof and cover tasks run side by side, each stopped at FORMAL_LIMIT.
# The planted faults run one after another as bounded checks and take some
# minutes, so they are a target of their own.
FEC_FORMAL_GEARBOX_SBY := dv/fec/formal/gearbox/gearbox.sby
FEC_FORMAL_GEARBOX_DIR := $(BUILD)/fec/formal/gearbox
FEC_FORMAL_JOBS        ?= 2
FORMAL_LIMIT           ?= 900

.PHONY: fec-formal-gearbox fec-formal-gearbox-faults

fec-formal-gearbox:
	@SBY=$(SBY) dv/formal/run_proofs.sh $(FEC_FORMAL_GEARBOX_DIR) $(FEC_FORMAL_JOBS) \
	  $(FORMAL_LIMIT) $(FEC_FORMAL_GEARBOX_SBY)

fec-formal-gearbox-faults:
	@SBY=$(SBY) dv/fec/formal/gearbox/plant_faults.sh $(FEC_FORMAL_GEARBOX_DIR)/faults
