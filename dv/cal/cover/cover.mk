# ============================================================================
# cover.mk
# Line and branch coverage of the calibration engine
# ============================================================================

# The builds of CAL_COVER_BUILDS are compiled with the options of
# CAL_COVER_OPTS, and each of their runs in make cal-test leaves its data in
# CAL_COVER_DATA. The unit bench rules expand those options as they are read,
# so this file is read ahead of them.
CAL_COVER_BUILDS  ?= tb128 tb16 unit_sign16 unit_sign8 unit_regs16 unit_regs8 unit_update16 \
                     unit_update8
CAL_COVER_LIST    := dv/cal/cover/cover.f
CAL_COVER_OUT     := $(CAL_BUILD)/cover
CAL_COVER_EXCLUDE := dv/cal/cover/exclusions
CAL_COVER_FILES   := rtl/fr_cal_*.sv
CAL_COVER_POINTS  := dv/cal/cover/

# The report finds a run's build from its label, and the runs of a top-level
# build tbN are labelled calN
CAL_COVER_LABELS   = $(patsubst tb%,cal%,$(CAL_COVER_BUILDS))

.PHONY: cal-coverage

# Merges the data of the last make cal-test, annotates the sources and
# reports every engine file of both builds against the bar
cal-coverage:
	@if [ ! -s $(CAL_RESULTS) ]; then echo "no calibration test results in $(CAL_RESULTS)" >&2; exit 1; fi
	@rm -rf $(CAL_COVER_OUT); mkdir -p $(CAL_COVER_OUT); \
	$(call COVER_MERGE,$(CAL_COVER_OUT),$(CAL_COVER_DATA),\
	  --files '$(CAL_COVER_FILES)' --points $(CAL_COVER_POINTS),\
	  $(CAL_RESULTS) $(CAL_COVER_DATA) $(CAL_COVER_EXCLUDE) \
	  "$(CAL_COVER_LABELS)" $(call CAL_LIST,16) $(call CAL_LIST,128))
