# ============================================================================
# cover.mk
# Line and branch coverage of the FEC RTL
# ============================================================================

# A passed run of a build in FEC_COVER_BUILDS must have left its data file,
# and the results of every FEC step are read from FEC_COVER_RESULTS.
FEC_COVER_RESULTS  = $(FEC_RESULTS) $(FEC_UNIT_RESULTS) $(FEC_SMOKE_RESULTS) $(FEC_STEP_RESULTS)
FEC_COVER_OUT     := $(FEC_BUILD)/cover
FEC_COVER_EXCLUDE := dv/fec/cover/exclusions
FEC_COVER_FILES   := rtl/fr_fec_*.sv
FEC_COVER_POINTS  := dv/fec/

FEC_COVERAGE_STEPS += fec-coverage-report

.PHONY: fec-coverage-report

# Merges the data of the last make fec-test, annotates the sources and
# reports every FEC file of both builds against the bar
fec-coverage-report:
	@rm -rf $(FEC_COVER_OUT); mkdir -p $(FEC_COVER_OUT); \
	cat $(wildcard $(FEC_COVER_RESULTS)) /dev/null > $(FEC_COVER_OUT)/results; \
	if [ ! -s $(FEC_COVER_OUT)/results ]; then echo "no FEC test results" >&2; exit 1; fi; \
	$(call COVER_MERGE,$(FEC_COVER_OUT),$(FEC_COVER_DATA),\
	  --files '$(FEC_COVER_FILES)' --points $(FEC_COVER_POINTS),\
	  $(FEC_COVER_OUT)/results $(FEC_COVER_DATA) $(FEC_COVER_EXCLUDE) \
	  "$(FEC_COVER_BUILDS)" $(call FEC_LIST,4) $(call FEC_LIST,2))
