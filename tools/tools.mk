# =====================================================================
# tools.mk
# Commands of the team's synthesis, simulation and equivalence tools
# =====================================================================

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
# $(call SYNTH,TOP,UNITS,FILE_LIST,SDC,OUT_DIR)
# UNITS holds the instance path and module of each unit of the report, in
# pairs. It goes over as one argument, quoted because of the brackets of
# generate blocks.
SYNTH = gatesyn tools/synth.tcl $(1) '$(strip $(2))' $(3) $(4) $(5) $(JOBS) $(SLOW_LIBERTY)

# ----------------------------------------------------------------------------
# Place and route
# ----------------------------------------------------------------------------
# $(call PNR,CONFIG,WORK_DIR,CORES)
# The stock flow runs on the router from the synthesized netlist, which the
# config names. abc can hang under a long TMPDIR, so it is set to /tmp.
PNR = env OPENROAD_EXE=$$(command -v laypnr) TMPDIR=/tmp \
      $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
      DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) NUM_CORES=$(3) finish

# ----------------------------------------------------------------------------
# Equivalence check
# ----------------------------------------------------------------------------
# $(call EQUIV,TOP,WORK_DIR,FILE_LIST,NETLIST,STAGES_DIR,LIBERTY_FILES)
# Writes the reference of the RTL and proves the netlist against it, guided by
# the inner stages of synthesis. Only exit 0 is a proof.
EQUIV_WALL ?= 3600
EQUIV = tools/equiv.sh $(1) $(2) $(3) $(4) $(5) $(JOBS) $(EQUIV_WALL) $(6)

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------
# $(call SIM,FILE_LISTS,C_FILES,INCLUDE_DIRS,SEED,PLUSARGS)
# The simulator compiles and runs in one step and exits 1 on $error or a failed
# assertion. The design starts from random two-state values drawn by the seed.
SIM = poppy sim $(addprefix -f ,$(1)) $(2) $(addprefix -I ,$(3)) \
      --top $(TB_TOP) --seed $(4) --two-state=random:$(4) --two-state-module $(TOP) $(5)

# $(call SIM_LIB,LIBRARY): C code taken from a shared library, in place of C
# sources among the C_FILES
SIM_LIB = -sv_lib $(basename $(1))

# $(call SIM_UNIT,TOP,FILE_LISTS,C_FILES,INCLUDE_DIRS,DEFINES,SEED,PLUSARGS)
# Unit testbenches run in four states throughout, so that a register read
# before it is loaded shows as unknown.
SIM_UNIT = poppy sim $(addprefix -f ,$(2)) $(3) $(addprefix -I ,$(4)) \
           $(addprefix +define+,$(5)) --top $(1) --seed $(6) $(7)

# $(call SIM_UNIT_RANDOM,TOP,MODULE,FILE_LISTS,C_FILES,INCLUDE_DIRS,DEFINES,SEED,PLUSARGS)
# A unit testbench whose unit (MODULE) starts from random two-state values
# drawn by the seed, as in the Verilator runs.
SIM_UNIT_RANDOM = poppy sim $(addprefix -f ,$(3)) $(4) $(addprefix -I ,$(5)) \
                  $(addprefix +define+,$(6)) --top $(1) --seed $(7) \
                  --two-state=random:$(7) --two-state-module $(2) $(8)

# The simulator's report of a failed assertion, $error or $fatal
SIM_FAILURE := ^(ERROR|FATAL):

# $(call GATE_SIM,TOP,FILES,FILE_LISTS,C_FILES,INCLUDE_DIRS,SEED,PLUSARGS)
# A netlist with the kit's cell models, without their delays and timing
# checks. Every register starts unknown.
GATE_SIM = poppy sim -nospecify $(2) $(addprefix -f ,$(3)) $(4) $(addprefix -I ,$(5)) \
           --top $(1) --seed $(6) $(7)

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
