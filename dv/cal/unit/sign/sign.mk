# ============================================================================
# sign.mk
# Sign detector and correlator unit testbench builds and runs
# ============================================================================

CAL_SIGN_TOP    := tb_cal_sign
CAL_SIGN_LIST   := dv/cal/unit/sign/sign_unit.f
CAL_SIGN_SRC    := $(shell sed -n 's#^\(rtl\|dv\)/#&#p' $(CAL_SIGN_LIST))
CAL_SIGN_SIZES  := 16 8
CAL_SIGN_SEEDS  := 1 2 3 4

# A run takes about two seconds unoptimized, so the build is not optimized
CAL_SIGN_OPT    ?= -O0

# Groups of each size: the small build and the proof build
CAL_SIGN_GROUPS_16 := 8
CAL_SIGN_GROUPS_8  := 4

CAL_SIGN_DEFINES = FR_SYMBOLS=$(1) FR_GROUPS=$(CAL_SIGN_GROUPS_$(1))
CAL_SIGN_DIR     = $(CAL_BUILD)/unit_sign$(1)
CAL_SIGN_BINARY  = $(CAL_BUILD)/unit_sign$(1)/V$(CAL_SIGN_TOP)
CAL_SIGN_STAMP   = $(CAL_TEST_DIR)/unit_sign$(1).built

CAL_SIGN_VERILATE = $(VERILATOR) --binary --timing --assert -j 1 -Wno-fatal \
                    --x-assign unique --x-initial unique --top-module $(CAL_SIGN_TOP) \
                    $(addprefix +define+,$(call CAL_SIGN_DEFINES,$(1))) \
                    -Mdir $(call CAL_SIGN_DIR,$(1)) -o V$(CAL_SIGN_TOP) \
                    $(call CAL_COVER_OPTS,unit_sign$(1)) -f $(CAL_SIGN_LIST) \
                    -MAKEFLAGS OPT_FAST=$(CAL_SIGN_OPT)

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
# A build that fails is shown with its log, and its runs then fail for want
# of the binary
define CAL_SIGN_BUILD
$(call CAL_SIGN_STAMP,$(1)): $(CAL_SIGN_SRC) $(CAL_SIGN_LIST)
	@mkdir -p $(CAL_TEST_DIR)
	@rm -f $(call CAL_SIGN_BINARY,$(1)); start=$$$$(date +%s); \
	if $(call CAL_SIGN_VERILATE,$(1)) > $(CAL_TEST_DIR)/build_unit_sign$(1).log 2>&1; then \
	  printf '  %-40s %-4s %5d s\n' "build cal unit_sign$(1)" done $$$$(( $$$$(date +%s) - start )); \
	else \
	  echo "  build cal unit_sign$(1) failed, see $(CAL_TEST_DIR)/build_unit_sign$(1).log"; \
	  tail -20 $(CAL_TEST_DIR)/build_unit_sign$(1).log; \
	fi; \
	touch $$@
CAL_TEST_BUILDS += $(call CAL_SIGN_STAMP,$(1))
endef

$(foreach size,$(CAL_SIGN_SIZES),$(eval $(call CAL_SIGN_BUILD,$(size))))

# ----------------------------------------------------------------------------
# Recorded runs
# ----------------------------------------------------------------------------
# Verilator from random initial state on every seed at both sizes, and the
# simulator once at 16 symbols in four states
CAL_SIGN_PASS = PASS $(CAL_SIGN_TOP) $(1) symbols

# $(call CAL_SIGN_RUN,SIZE,SEED)
CAL_SIGN_RUN = $(call CAL_TEST_RULE,calunit/sign$(1):$(2),$(call CAL_SIGN_STAMP,$(1)),\
                 $(call CAL_SIGN_PASS,$(1)),\
                 $(call CAL_SIGN_BINARY,$(1)) +seed=$(2) +verilator+seed+$(2) \
                 +verilator+rand+reset+2 $(call CAL_COVER_RUN,calunit/sign$(1):$(2)))

$(foreach size,$(CAL_SIGN_SIZES),$(foreach seed,$(CAL_SIGN_SEEDS),\
  $(eval $(call CAL_SIGN_RUN,$(size),$(seed)))))

$(eval $(call CAL_TEST_RULE,calsim/sign16:1,$(CAL_SIGN_SRC),$(call CAL_SIGN_PASS,16),\
  $(call SIM_UNIT,$(CAL_SIGN_TOP),$(CAL_SIGN_LIST),,,$(call CAL_SIGN_DEFINES,16),1,+seed=1)))
