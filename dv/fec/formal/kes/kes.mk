# ============================================================================
# kes.mk
# Proof of the key equation engine turns
# ============================================================================

FEC_KES_PROOF := dv/fec/formal/kes
FEC_KES_OUT   := $(BUILD)/fec/formal

FEC_FORMAL_STEPS += fec-formal-kes

.PHONY: fec-formal-kes fec-formal-kes-faults

# Every task of the proof, up to JOBS side by side. A task passes only with a
# PASS file, and one that runs past FORMAL_LIMIT is stopped.
fec-formal-kes:
	@SBY=$(SBY) dv/formal/run_proofs.sh $(FEC_KES_OUT) $(JOBS) $(FORMAL_LIMIT) \
	  $(FEC_KES_PROOF)/kes.sby

# Each planted fault must make its task fail
fec-formal-kes-faults:
	@SBY=$(SBY) $(FEC_KES_PROOF)/plant_faults.sh $(FEC_KES_OUT)/kes_faults
