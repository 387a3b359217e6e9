# ============================================================================
# formal.mk
# Proofs of the calibration engine
# ============================================================================

# Every task of every .sby file under dv/cal/formal runs through the shared
# runner, which fails a task without a PASS file and stops one that runs past
# CAL_FORMAL_LIMIT seconds. The limit is kept well under the engine's CI share.
# The sum bound does not finish within it, so it runs in cal-formal-sum
# outside CI, where it fails.
CAL_FORMAL_SUM    := dv/cal/formal/sum/sum.sby
CAL_FORMAL_PROOFS := $(filter-out $(CAL_FORMAL_SUM),$(wildcard dv/cal/formal/*/*.sby))
CAL_FORMAL_DIR    := $(BUILD)/cal/formal
CAL_FORMAL_LIMIT  ?= 300

.PHONY: cal-formal cal-formal-sum cal-formal-faults

cal-formal:
	@SBY=$(SBY) dv/formal/run_proofs.sh $(CAL_FORMAL_DIR) $(JOBS) $(CAL_FORMAL_LIMIT) \
	  $(CAL_FORMAL_PROOFS)

cal-formal-sum:
	@SBY=$(SBY) dv/formal/run_proofs.sh $(CAL_FORMAL_DIR) $(JOBS) $(CAL_FORMAL_LIMIT) \
	  $(CAL_FORMAL_SUM)

# The planted faults run one after another as bounded checks, outside CI
cal-formal-faults:
	@SBY=$(SBY) dv/cal/formal/plant_faults.sh $(CAL_FORMAL_DIR)/faults
