# ============================================================================
# tools.mk
# Commands of the team's synthesis, simulation and equivalence tools
# ============================================================================

TOOL_PROGRAMS := gatesyn laypnr poppy eqcheck
CI_PROGRAMS   := gatesyn poppy

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# $(call ELAB,FILE_LIST)
# The chip rules refuse undriven and multiply driven nets and combinational
# loops, and --no-latches adds latches. Without both, lint passes them.
# --portable also checks logic that no output depends on, which lint would
# otherwise drop before the check. The macro models are read as trusted files,
# which the check leaves alone.
ELAB = gatesyn lint --top $(TOP) --rules chip --no-latches --portable \
       $(addprefix --ours ,$(MACRO_MODELS)) -f $(1)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# $(call SYNTH,FILE_LIST,SDC,OUT_DIR)
SYNTH = gatesyn tools/synth.tcl $(1) $(2) $(3) $(JOBS) $(SLOW_LIBERTY)

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------
# $(call SIM,FILE_LISTS,C_FILES,INCLUDE_DIRS,SEED,PLUSARGS)
# The simulator compiles and runs in one step and exits 1 on $error or a failed
# assertion. The design starts from random two-state values drawn by the seed.
SIM = poppy sim $(addprefix -f ,$(1)) $(2) $(addprefix -I ,$(3)) \
      --top $(TB_TOP) --seed $(4) --two-state=random:$(4) --two-state-module $(TOP) $(5)

# $(call SIM_UNIT,TOP,FILE_LISTS,C_FILES,INCLUDE_DIRS,DEFINES,SEED,PLUSARGS)
# Unit testbenches run in four states throughout, so that a register read
# before it is loaded shows as unknown.
SIM_UNIT = poppy sim $(addprefix -f ,$(2)) $(3) $(addprefix -I ,$(4)) \
           $(addprefix +define+,$(5)) --top $(1) --seed $(6) $(7)

# ----------------------------------------------------------------------------
# Presence and versions
# ----------------------------------------------------------------------------
.PHONY: check-tools tool-versions

check-tools:
	@status=0; \
	for program in $(CI_PROGRAMS); do \
	  if ! command -v $$program > /dev/null; then \
	    echo "error: $$program is not on PATH" >&2; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

tool-versions:
	@for program in $(TOOL_PROGRAMS); do \
	  $$program --version 2>&1 | head -1; \
	done
