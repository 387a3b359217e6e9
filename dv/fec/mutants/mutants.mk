# ============================================================================
# mutants.mk
# Planted one-line faults of the FEC RTL and their tests
# ============================================================================

# The receiver's runner applies each mutant of the table to its own copy of
# rtl/ under FEC_MUTANT_DIR and runs its test there with fec-mutant-sim. The
# benches table maps a test label to its bench, pass line and arguments.
FEC_MUTANT_TABLE   := dv/fec/mutants/mutants.tsv
FEC_MUTANT_BENCHES := dv/fec/mutants/benches.tsv
FEC_MUTANT_DIR     := $(FEC_BUILD)/mutants
FEC_MUTANT_SEED    := 544514
FEC_MUTANT_UNITS   := dv/fec/mutants/units.txt
FEC_MUTANT_LIMIT   := 120

FEC_MUTANT_RUN = python3 dv/mutants/run.py --table $(FEC_MUTANT_TABLE) \
                 --benches $(FEC_MUTANT_BENCHES) --sim-target fec-mutant-sim \
                 --proofs dv/fec/mutants/eqy --dir $(FEC_MUTANT_DIR) --builds $(BUILD) \
                 --sim-failure '$(SIM_FAILURE)' --model-dir $(abspath $(FEC_BUILD)) \
                 --run-timeout $(FEC_MUTANT_LIMIT) --jobs $(JOBS)

FEC_MUTANT_STEPS += fec-mutants-run

.PHONY: fec-mutants-run fec-mutant-sim fec-mutant-draw

fec-mutants-run:
	@$(FEC_MUTANT_RUN) $(if $(FEC_MUTANTS),--only $(FEC_MUTANTS)) $(FEC_MUTANT_ARGS)

# ----------------------------------------------------------------------------
# Benches
# ----------------------------------------------------------------------------
# Every mutant test is a unit testbench in the simulator, in four states as
# in the simulator runs of make fec-test. A mutant takes 1 to 30 s there,
# where a copy of a Verilator bench of make fec-test took 46 to 196 s to
# verilate and compile again, even with only the changed C++ files compiled.
FEC_MUTANT_TOP_lock      := tb_lock
FEC_MUTANT_TOP_gearbox   := tb_gearbox
FEC_MUTANT_TOP_deskew    := tb_deskew
FEC_MUTANT_TOP_smoke     := tb_core_smoke
FEC_MUTANT_TOP_regs      := tb_fec_regs
FEC_MUTANT_TOP_decoder   := tb_fec_decoder

FEC_MUTANT_LIST_lock     := dv/fec/unit/lock/lock_unit.f
FEC_MUTANT_LIST_gearbox  := dv/fec/unit/gearbox/gearbox_unit.f
FEC_MUTANT_LIST_deskew   := dv/fec/unit/deskew/deskew_unit.f
FEC_MUTANT_LIST_smoke    := dv/fec/unit/core_smoke/core_smoke.f
FEC_MUTANT_LIST_regs     := dv/fec/unit/regs/regs_unit.f
FEC_MUTANT_LIST_decoder  := dv/fec/unit/decoder/decoder_unit.f

FEC_MUTANT_C_decoder     := dv/fec/unit/decoder/fr_fec_ref.c dv/fec/unit/decoder/tb_fec_decoder_dpi.c
FEC_MUTANT_INCLUDE_decoder := dv/fec/unit/decoder

# Run inside a copy by the runner: the bench family BENCH at LANES lanes, on
# SEED, with the named TEST where the bench has several
fec-mutant-sim:
	@if [ -z "$(FEC_MUTANT_TOP_$(BENCH))" ]; then echo "no FEC bench $(BENCH)" >&2; exit 1; fi
	@$(call SIM_UNIT,$(FEC_MUTANT_TOP_$(BENCH)),$(FEC_MUTANT_LIST_$(BENCH)),$(FEC_MUTANT_C_$(BENCH)),\
	  $(FEC_MUTANT_INCLUDE_$(BENCH)),FR_FEC_LANES=$(LANES),$(SEED),+seed=$(SEED) $(if $(TEST),+test=$(TEST)))

# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
# Prints the draw again from the present RTL, with the receiver's script and
# the FEC unit table
fec-mutant-draw:
	@dv/mutants/draw.sh $(FEC_MUTANT_UNITS) $(FEC_MUTANT_SEED)
