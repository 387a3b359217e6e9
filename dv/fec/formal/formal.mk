# ============================================================================
# formal.mk
# Proofs of the FEC decoder units
# ============================================================================

# sby exits 0 for any status a task expects, so a task passes only when its
# folder holds a PASS file.

SBY          ?= sby
FEC_FORMAL    = $(BUILD)/fec/formal
DESKEW_PROOF := dv/fec/formal/deskew

FEC_FORMAL_STEPS += fec-formal-deskew

.PHONY: fec-formal-deskew fec-formal-deskew-faults

fec-formal-deskew:
	@mkdir -p $(FEC_FORMAL)
	@for task in prove cover; do \
	  run=$(abspath $(FEC_FORMAL))/deskew_$$task; \
	  (cd $(DESKEW_PROOF) && $(SBY) -f -d $$run deskew.sby $$task) > $$run.log 2>&1; \
	  if [ -f $$run/PASS ]; then \
	    echo "  deskew $$task: pass"; \
	  else \
	    echo "  deskew $$task: FAIL, see $$run.log"; \
	    exit 1; \
	  fi; \
	done

fec-formal-deskew-faults:
	$(DESKEW_PROOF)/plant_faults.sh $(FEC_FORMAL)/deskew_faults
