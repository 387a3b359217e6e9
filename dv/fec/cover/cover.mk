# ============================================================================
# cover.mk
# Line and branch coverage of the FEC RTL
# ============================================================================

VERILATOR_COVERAGE ?= verilator_coverage

# A passed run of a build in FEC_COVER_BUILDS must have left its data file,
# and the results of every FEC step are read from FEC_COVER_RESULTS.
FEC_COVER_RESULTS  = $(FEC_RESULTS) $(FEC_UNIT_RESULTS) $(FEC_SMOKE_RESULTS) $(FEC_STEP_RESULTS)
FEC_COVER_OUT     := $(FEC_BUILD)/cover
FEC_COVER_EXCLUDE := dv/fec/cover/exclusions
FEC_COVER_FILES   := rtl/fr_fec_*.sv
FEC_COVER_POINTS  := dv/fec/
FEC_COVER_REPORT  := dv/cover/fr_cover_report.py

FEC_COVERAGE_STEPS += fec-coverage-report

.PHONY: fec-coverage-report

# Merges the data of the last make fec-test, annotates the sources and
# reports every FEC file of both builds against the bar
fec-coverage-report:
	@rm -rf $(FEC_COVER_OUT); mkdir -p $(FEC_COVER_OUT); \
	cat $(wildcard $(FEC_COVER_RESULTS)) /dev/null > $(FEC_COVER_OUT)/results; \
	if [ ! -s $(FEC_COVER_OUT)/results ]; then echo "no FEC test results" >&2; exit 1; fi; \
	data=$$(ls $(FEC_COVER_DATA)/*.dat 2>/dev/null); \
	if [ -z "$$data" ]; then echo "no coverage data in $(FEC_COVER_DATA)" >&2; exit 1; fi; \
	$(VERILATOR_COVERAGE) --write $(FEC_COVER_OUT)/merged.dat $$data > $(FEC_COVER_OUT)/merge.log 2>&1 || \
	  { cat $(FEC_COVER_OUT)/merge.log; exit 1; }; \
	$(VERILATOR_COVERAGE) --annotate $(FEC_COVER_OUT)/annotated --annotate-points \
	  $(FEC_COVER_OUT)/merged.dat > $(FEC_COVER_OUT)/annotate.log 2>&1 || \
	  { cat $(FEC_COVER_OUT)/annotate.log; exit 1; }; \
	python3 $(FEC_COVER_REPORT) --files '$(FEC_COVER_FILES)' --points $(FEC_COVER_POINTS) \
	  $(FEC_COVER_OUT)/merged.dat $(FEC_COVER_OUT)/results $(FEC_COVER_DATA) $(FEC_COVER_EXCLUDE) \
	  "$(FEC_COVER_BUILDS)" $(call FEC_LIST,4) $(call FEC_LIST,2) | tee $(FEC_COVER_OUT)/report.txt; \
	exit $${PIPESTATUS[0]}
