# ============================================================================
# murphi.mk
# Model checks of the lane alignment protocol
# ============================================================================

# The models run outside CI. Each is translated to C, compiled and run, and
# fails on any error, unreached cover or liveness property. fec-model-faults
# shows that every property fails on a planted fault.

RUMUR         ?= rumur
MURPHI_CC     ?= gcc
MURPHI_CFLAGS := -O2 -mcx16
MURPHI_THREADS ?= 2
MURPHI_DIR    := dv/fec/murphi
MURPHI_BUILD   = $(BUILD)/fec/murphi
MURPHI_MODELS := align_messages align_pipeline

FEC_MODEL_STEPS += fec-model-murphi

.PHONY: fec-model-murphi fec-model-faults

fec-model-murphi: $(addprefix $(MURPHI_BUILD)/,$(addsuffix .log,$(MURPHI_MODELS)))
	@for model in $(MURPHI_MODELS); do \
	  printf '  %-20s %s\n' $$model "$$(grep -h 'states, ' $(MURPHI_BUILD)/$$model.log)"; \
	done

$(MURPHI_BUILD)/%.c: $(MURPHI_DIR)/%.m
	@mkdir -p $(@D)
	$(RUMUR) --threads $(MURPHI_THREADS) --colour off $< -o $@

$(MURPHI_BUILD)/%.bin: $(MURPHI_BUILD)/%.c
	$(MURPHI_CC) $(MURPHI_CFLAGS) -o $@ $< -lpthread

$(MURPHI_BUILD)/%.log: $(MURPHI_BUILD)/%.bin
	@if ! $< > $@.part 2>&1; then \
	  tail -40 $@.part; \
	  echo "model $* failed, see $@.part"; \
	  exit 1; \
	fi
	@mv $@.part $@

fec-model-faults:
	$(MURPHI_DIR)/plant_faults.sh $(MURPHI_BUILD)/faults
