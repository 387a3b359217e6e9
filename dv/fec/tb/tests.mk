# ============================================================================
# tests.mk
# FEC top-level testbench builds, runs and the fec-test-top step
# ============================================================================

# ----------------------------------------------------------------------------
# Sources and folders
# ----------------------------------------------------------------------------
VERILATOR     ?= verilator
FEC_CC        ?= gcc
FEC_CFLAGS    ?= -O2 -Wall
FEC_JOBS      ?= $(JOBS)

FEC_BUILD     ?= build/fec
FEC_TEST_DIR  := $(FEC_BUILD)/test
FEC_RESULTS   := $(FEC_TEST_DIR)/results
FEC_RTL_4     ?= rtl/fr_fec_top_4.f
FEC_RTL_2     ?= rtl/fr_fec_top_2.f
FEC_MACROS    ?= dv/macro/fakeregfile_128x64.v
FEC_TB_LIST   := dv/fec/tb/tb.f
FEC_TB_SRC    := $(wildcard dv/fec/tb/*.sv dv/fec/tb/*.svh)

# The model is C, built with gcc and linked into each bench as a library
FEC_MODEL_SRC := $(filter-out %_selftest.c,$(wildcard dv/fec/model/*.c))
FEC_MODEL_H   := $(wildcard dv/fec/model/*.h)
FEC_MODEL_DIR := $(FEC_BUILD)/model
FEC_MODEL_OBJ := $(patsubst dv/fec/model/%.c,$(FEC_MODEL_DIR)/%.o,$(FEC_MODEL_SRC))
FEC_MODEL_LIB := $(FEC_MODEL_DIR)/libfr_fec_model.a
FEC_SELFTEST  := $(FEC_MODEL_DIR)/fr_fec_selftest

$(FEC_MODEL_DIR)/%.o: dv/fec/model/%.c $(FEC_MODEL_H)
	@mkdir -p $(@D)
	$(FEC_CC) $(FEC_CFLAGS) -fPIC -Idv/fec/model -c -o $@ $<

$(FEC_MODEL_LIB): $(FEC_MODEL_OBJ)
	rm -f $@
	ar rcs $@ $^

$(FEC_SELFTEST): dv/fec/model/fr_fec_selftest.c $(FEC_MODEL_LIB)
	$(FEC_CC) $(FEC_CFLAGS) -Idv/fec/model -o $@ $< $(FEC_MODEL_LIB)

# ----------------------------------------------------------------------------
# Benches
# ----------------------------------------------------------------------------
# Four lanes from the product list and two from the small one. A third
# bench takes the small list with every counter narrowed to 8 bits, so that
# the saturation test reaches the maximum of each in a short run.
FEC_TB_SIZES   := 4 2 2s
FEC_RTL_2s      = $(FEC_RTL_2)
FEC_DEFINES_2s := +define+FR_FEC_COUNT_W=8 +define+FR_FEC_TB_COUNT_W=8

# Each level gives the least processor time for its build and runs together.
# The four-lane bench runs most of the clocks, and -O2 compiled it in about
# 1.8 times the time of -O1 to save 1% to 4% of its runs. The two-lane bench
# compiles at -Og in about four fifths of the time of -O1, and its runs take up
# to about 8% longer. The narrowed bench runs twice as fast at -Og as at -O0,
# for about a tenth more compile time.
FEC_OPT        ?= -O1
FEC_OPT_4      := $(FEC_OPT)
FEC_OPT_2      := -Og
FEC_OPT_2s     := -Og

# Verilator's runtime library is compiled again in every build. Every FEC
# bench compiles it with the same flags as the receiver's benches, so that
# the compiler cache serves the repeats.
FEC_OPT_GLOBAL := -O1

# Functions are split at 2000 statements, which cut the compile of the
# four-lane bench by about 10% with the same instructions executed in a run
FEC_VERILATE = $(VERILATOR) --binary --timing --assert -j 1 -Wno-fatal \
               --x-assign unique --x-initial unique --top-module fr_fec_tb \
               --output-split-cfuncs 2000 \
               -Mdir $(FEC_BUILD)/tb$(1) -o Vtb $(FEC_DEFINES_$(1)) $(call FEC_COVER_OPTS,tb$(1)) \
               -f $(FEC_RTL_$(1)) $(FEC_MACROS) -f $(FEC_TB_LIST) \
               $(abspath $(FEC_MODEL_LIB)) -LDFLAGS -lm \
               -MAKEFLAGS OPT_FAST=$(FEC_OPT_$(1)) -MAKEFLAGS OPT_GLOBAL=$(FEC_OPT_GLOBAL)

FEC_BINARY = $(FEC_BUILD)/tb$(1)/Vtb
FEC_STAMP  = $(FEC_TEST_DIR)/tb$(1).built

# ----------------------------------------------------------------------------
# Test lists
# ----------------------------------------------------------------------------
FEC_SEEDS := 1 2 3 4 5 6 7 8

# Eight seeds each at four lanes
FEC_TESTS_EIGHT := fec_random_errors fec_many_errors fec_burst fec_mode_switch \
                   fec_registers fec_counters fec_count_timing fec_settings fec_rst_n fec_dp_reset fec_restart \
                   fec_skew_random fec_skew_max fec_skew_over fec_skew_period \
                   fec_marker_offsets fec_sync_in_data fec_marker_errors fec_bit_slip \
                   fec_lane_unlock fec_uncorrectable_run fec_lane_map fec_overflow \
                   fec_latency

# Two seeds each at four lanes
FEC_TESTS_TWO := fec_smoke fec_syndrome_degree fec_gaps_dense fec_gaps_long \
                 fec_late_leader fec_stale_tags fec_skew_near_marker fec_fifo_bound \
                 fec_fifo_overflow fec_attempt_restart fec_attempt_unlock fec_lock_latency \
                 fec_count_edge fec_skew_16_periods fec_align_loss_words

FEC_TESTS_4 := $(foreach test,$(FEC_TESTS_EIGHT),$(foreach seed,$(FEC_SEEDS),$(test):$(seed))) \
               $(foreach test,$(FEC_TESTS_TWO),$(test):1 $(test):2)

# Two lanes: the skew and lane order on eight seeds, and one seed of the
# tests that the lane count shapes. The narrowed bench runs the saturation.
FEC_TESTS_2 := $(foreach seed,$(FEC_SEEDS),fec_skew_random:$(seed)) \
               $(foreach test,fec_smoke fec_skew_max fec_skew_over fec_restart \
                 fec_random_errors fec_latency fec_registers fec_late_leader fec_stale_tags \
                 fec_skew_near_marker fec_attempt_restart fec_attempt_unlock \
                 fec_lock_latency fec_fifo_bound fec_fifo_overflow fec_count_edge \
                 fec_skew_16_periods fec_align_loss_words,$(test):1)

FEC_TESTS_2s := fec_saturation:1 fec_saturation:2

# Runs that fail for a known reason, by label
FEC_KNOWN_FAIL ?=

# ----------------------------------------------------------------------------
# Recorded runs
# ----------------------------------------------------------------------------
# The receiver's recorder, with the results and logs of this step
FEC_RECORD = $(call RECORDER,$(FEC_RESULTS),$(FEC_TEST_DIR))

FEC_LABELS :=

fec_word_test = $(firstword $(subst :, ,$(1)))
fec_word_seed = $(lastword $(subst :, ,$(1)))

# $(call FEC_RUN,SIZE,TEST:SEED)
define FEC_RUN
fec-run/tb$(1)/$(subst :,.,$(2)): $(call FEC_STAMP,$(1))
	@$$(FEC_RECORD); record tb$(1)/$(2) \
	  "TEST PASSED $(call fec_word_test,$(2)) $(call fec_word_seed,$(2))" \
	  $(call FEC_BINARY,$(1)) +test=$(call fec_word_test,$(2)) +seed=$(call fec_word_seed,$(2)) \
	  +verilator+seed+$(call fec_word_seed,$(2)) +verilator+rand+reset+2 \
	  $(call FEC_COVER_RUN,tb$(1)/$(2))
FEC_LABELS += tb$(1)/$(2)
FEC_RUN_TARGETS += fec-run/tb$(1)/$(subst :,.,$(2))
endef

$(foreach size,$(FEC_TB_SIZES),$(foreach word,$(FEC_TESTS_$(size)),$(eval $(call FEC_RUN,$(size),$(word)))))

fec-run/model/selftest: $(FEC_SELFTEST)
	@mkdir -p $(FEC_TEST_DIR)
	@$(FEC_RECORD); record model/selftest "PASS fr_fec_selftest" $(FEC_SELFTEST)
FEC_LABELS += model/selftest
FEC_RUN_TARGETS += fec-run/model/selftest

# A build that fails is shown with its log, and its runs then fail for want
# of the binary
$(FEC_TEST_DIR)/tb%.built: $(FEC_MODEL_LIB) $(FEC_TB_SRC)
	@mkdir -p $(FEC_TEST_DIR)
	@rm -f $(call FEC_BINARY,$*); start=$$(date +%s); \
	if $(call FEC_VERILATE,$*) > $(FEC_TEST_DIR)/build_tb$*.log 2>&1; then \
	  printf '  %-36s %-4s %5d s\n' "build tb$*" done $$(( $$(date +%s) - start )); \
	else \
	  echo "  build tb$* failed, see $(FEC_TEST_DIR)/build_tb$*.log"; \
	  tail -20 $(FEC_TEST_DIR)/build_tb$*.log; \
	fi; \
	touch $@

# ----------------------------------------------------------------------------
# Step
# ----------------------------------------------------------------------------
.PHONY: fec-test-top-build fec-test-top-summary $(FEC_RUN_TARGETS)

# The longest tests start first, so that no long run is left to end alone
FEC_LONG_TESTS := fec_gaps_long fec_rst_n fec_dp_reset fec_restart
FEC_LONG_RUNS  := $(foreach test,$(FEC_LONG_TESTS),$(filter fec-run/tb4/$(test).%,$(FEC_RUN_TARGETS)))

FEC_PREPARE_fec-test-top = rm -rf $(FEC_TEST_DIR); mkdir -p $(FEC_TEST_DIR) $(FEC_COVER_DATA); \
                           : > $(FEC_RESULTS)
FEC_BUILDS_fec-test-top := $(foreach size,$(FEC_TB_SIZES),$(call FEC_STAMP,$(size)))
FEC_RUNS_fec-test-top   := $(FEC_LONG_RUNS) $(filter-out $(FEC_LONG_RUNS),$(FEC_RUN_TARGETS))

fec-test-top-build: $(FEC_BUILDS_fec-test-top)

# A known failure matches its whole label. A run that left no result fails,
# and so does a step in which nothing ran.
fec-test-top-summary:
	@passed=0; failed=0; blocking=0; seconds=0; \
	for label in $(FEC_LABELS); do \
	  if ! grep -q "^$$label " $(FEC_RESULTS); then \
	    echo "FAILED: $$label (no result)"; blocking=$$((blocking + 1)); \
	  fi; \
	done; \
	while read label result time; do \
	  seconds=$$((seconds + time)); \
	  known=no; \
	  for entry in $(FEC_KNOWN_FAIL); do [ "$$entry" = "$$label" ] && known=yes; done; \
	  if [ $$result = pass ]; then \
	    passed=$$((passed + 1)); \
	    if [ $$known = yes ]; then echo "known failure passed: $$label"; fi; \
	  else \
	    failed=$$((failed + 1)); \
	    if [ $$known = yes ]; then echo "known failure: $$label"; \
	    else echo "FAILED: $$label"; blocking=$$((blocking + 1)); fi; \
	  fi; \
	done < $(FEC_RESULTS); \
	echo "fec top: $$passed passed, $$failed failed, $$seconds s of runs"; \
	[ $$((passed + failed)) -gt 0 ] && [ $$blocking -eq 0 ]
