# ============================================================================
# targets.mk
# C-only targets of the calibration engine model
# ============================================================================

CAL_TARGET_DIR      := $(CAL_BUILD)/targets
CAL_TARGET_INCLUDES := include dv/model dv/cal/model dv/cal/targets
CAL_TARGET_BENCH    := dv/cal/targets/fr_cal_bench.c

# Parts of the convergence target, each a run of its own: random skews
# (random), the same runs continued under drift (drift) and the set of seven
# sub-ADCs at +0.1 UI and one at -0.1 UI (c2). make test runs the first and
# the last, and make cal-converge the drift, which takes about 6 minutes.
CAL_CONVERGE_PARTS ?= random c2
CAL_CONVERGE_LONG  := drift

.PHONY: cal-loop cal-converge

# $(call CAL_TARGET_BUILD,PROGRAM,BINARY): compile one program against both
# models. Runs of one program in parallel each take a binary of their own.
CAL_TARGET_BUILD = mkdir -p $(CAL_TARGET_DIR) && \
                   $(CC) $(CFLAGS) $(addprefix -I,$(CAL_TARGET_INCLUDES)) -o $(CAL_TARGET_DIR)/$(2) \
                   dv/cal/targets/$(1).c $(CAL_TARGET_BENCH) $(CAL_MODEL_LIB) $(MODEL_LIB) -lm

# ----------------------------------------------------------------------------
# Runs in make test
# ----------------------------------------------------------------------------
$(foreach target,fr_cal_target_detector fr_cal_target_loss,\
  $(eval $(call CAL_TEST_RULE,model/$(target),$(MODEL_LIB) $(CAL_MODEL_LIB),,\
    sh -c '$(call CAL_TARGET_BUILD,$(target),$(target)) && exec $(CAL_TARGET_DIR)/$(target)')))

$(foreach part,$(CAL_CONVERGE_PARTS),\
  $(eval $(call CAL_TEST_RULE,model/fr_cal_target_converge:$(part),$(MODEL_LIB) $(CAL_MODEL_LIB),,\
    sh -c '$(call CAL_TARGET_BUILD,fr_cal_target_converge,fr_cal_target_converge_$(part)) && \
    exec $(CAL_TARGET_DIR)/fr_cal_target_converge_$(part) $(part)')))

# ----------------------------------------------------------------------------
# Long runs outside make test
# ----------------------------------------------------------------------------
# The loop simulation runs the receiver model beside the engine, about 70 us
# a clock, so its 8 seeds at three rates take about 40 minutes.
cal-loop: $(MODEL_LIB) $(CAL_MODEL_LIB)
	@$(call CAL_TARGET_BUILD,fr_cal_target_loop,fr_cal_target_loop)
	@$(CAL_TARGET_DIR)/fr_cal_target_loop

cal-converge: $(MODEL_LIB) $(CAL_MODEL_LIB)
	@$(call CAL_TARGET_BUILD,fr_cal_target_converge,fr_cal_target_converge)
	@$(CAL_TARGET_DIR)/fr_cal_target_converge $(CAL_CONVERGE_LONG)
