# ============================================================================
# model.mk
# Build rules of the C reference model and target programs
# ============================================================================

MODEL_DIR    ?= dv/model
MODEL_BUILD  ?= build/model
MODEL_CASES  ?= dv/tests/cases
MODEL_CC     ?= gcc
MODEL_CFLAGS ?= -O2 -Wall -Wextra -std=c11 -fPIC
MODEL_INC    := -I$(MODEL_DIR) -I$(MODEL_DIR)/../../include

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
MODEL_SRCS := $(addprefix $(MODEL_DIR)/,fr_numeric.c fr_channel.c fr_receiver.c \
                fr_rx_model.c fr_phase.c fr_scenario.c fr_model_dpi.c)
MODEL_HDRS := $(addprefix $(MODEL_DIR)/,fr_model.h fr_core.h) $(MODEL_DIR)/../../include/fr_regs.h
MODEL_OBJS := $(patsubst $(MODEL_DIR)/%.c,$(MODEL_BUILD)/%.o,$(MODEL_SRCS))
MODEL_LIB  := $(MODEL_BUILD)/libfr_model.a
MODEL_SO   := $(MODEL_BUILD)/libfr_model.so
MODEL_PROGRAMS := $(addprefix $(MODEL_BUILD)/,fr_target_loss fr_target_ser fr_target_selftest fr_target_lock)

# ----------------------------------------------------------------------------
# Rules
# ----------------------------------------------------------------------------
.PHONY: model model-selftest model-targets

model: $(MODEL_LIB) $(MODEL_SO) $(MODEL_PROGRAMS)

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.c $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) $(MODEL_INC) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	ar rcs $@ $^

$(MODEL_SO): $(MODEL_OBJS)
	$(MODEL_CC) -shared -o $@ $^ -lm

$(MODEL_BUILD)/fr_%: $(MODEL_DIR)/fr_%.c $(MODEL_LIB) $(MODEL_HDRS)
	$(MODEL_CC) $(MODEL_CFLAGS) $(MODEL_INC) $< $(MODEL_LIB) -lm -o $@

model-selftest: $(MODEL_BUILD)/fr_target_selftest
	$(MODEL_BUILD)/fr_target_selftest

model-targets: $(MODEL_BUILD)/fr_target_loss $(MODEL_BUILD)/fr_target_ser $(MODEL_BUILD)/fr_target_lock
	$(MODEL_BUILD)/fr_target_ser $(MODEL_CASES)/target_ser.scn
	$(MODEL_BUILD)/fr_target_loss $(MODEL_CASES)/target_loss.scn
	$(MODEL_BUILD)/fr_target_lock $(MODEL_CASES)/target_lock.scn
