# ============================================================================
# model.mk
# Calibration engine model library and its self-test
# ============================================================================

CAL_MODEL_DIR      := $(CAL_BUILD)/model
CAL_MODEL_SRC      := $(filter-out %_selftest.c dv/cal/model/fr_cal_target_%.c,\
                        $(wildcard dv/cal/model/*.c))
CAL_MODEL_H        := $(wildcard dv/cal/model/*.h) include/fr_cal_regs.h
CAL_MODEL_INCLUDES := include dv/model dv/cal/model
CAL_MODEL_OBJ      := $(patsubst dv/cal/model/%.c,$(CAL_MODEL_DIR)/%.o,$(CAL_MODEL_SRC))
CAL_MODEL_LIB      := $(CAL_MODEL_DIR)/libfr_cal_model.a
CAL_MODEL_SO       := $(CAL_MODEL_DIR)/libfr_cal_model.so
CAL_SELFTEST       := $(CAL_MODEL_DIR)/fr_cal_selftest

$(CAL_MODEL_DIR)/%.o: dv/cal/model/%.c $(CAL_MODEL_H)
	@mkdir -p $(@D)
	$(CC) $(CFLAGS) -fPIC $(addprefix -I,$(CAL_MODEL_INCLUDES)) -c -o $@ $<

$(CAL_MODEL_LIB): $(CAL_MODEL_OBJ)
	rm -f $@
	ar rcs $@ $^

# The simulator loads the model as a shared library
$(CAL_MODEL_SO): $(CAL_MODEL_OBJ)
	$(CC) -shared -o $@ $^ -lm

CAL_TEST_BUILDS += $(CAL_MODEL_LIB) $(CAL_MODEL_SO)

# ----------------------------------------------------------------------------
# Self-test
# ----------------------------------------------------------------------------
$(eval $(call CAL_TEST_RULE,model/fr_cal_selftest,$(CAL_MODEL_LIB),PASS fr_cal_selftest,\
  sh -c '$(CC) $(CFLAGS) $(addprefix -I,$(CAL_MODEL_INCLUDES)) -o $(CAL_SELFTEST) \
  dv/cal/model/fr_cal_selftest.c $(CAL_MODEL_LIB) -lm && exec $(CAL_SELFTEST)'))
