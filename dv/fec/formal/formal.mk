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

# The proof and cover tasks run side by side, up to JOBS at a time
DESKEW_RUNS  := $(addprefix fec-formal-deskew-,prove cover)

.PHONY: fec-formal-deskew fec-formal-deskew-faults $(DESKEW_RUNS)

fec-formal-deskew:
	@mkdir -p $(FEC_FORMAL)
	@$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target $(DESKEW_RUNS)

$(DESKEW_RUNS): fec-formal-deskew-%:
	@run=$(abspath $(FEC_FORMAL))/deskew_$*; \
	rm -rf $$run; \
	(cd $(DESKEW_PROOF) && $(SBY) -f -d $$run deskew.sby $*) > $$run.log 2>&1; \
	if [ -f $$run/PASS ]; then \
	  seconds=$$(sed -n 's/^Elapsed clock time.*(\([0-9]*\))$$/\1/p' $$run/PASS); \
	  echo "  deskew $*: pass, $$seconds s"; \
	else \
	  echo "  deskew $*: FAIL, see $$run.log"; \
	  exit 1; \
	fi

fec-formal-deskew-faults:
	$(DESKEW_PROOF)/plant_faults.sh $(FEC_FORMAL)/deskew_faults
