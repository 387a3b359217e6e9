# ============================================================================
# mutants.mk
# Planted one-line faults of the FEC RTL and their tests
# ============================================================================

# The receiver's runner applies each mutant of the table to its own copy of
# rtl/ under FEC_MUTANT_DIR, builds the bench of its test there with
# fec-mutant-build and runs it. The benches table maps a test label to its
# bench, binary, pass line and arguments.
FEC_MUTANT_TABLE   := dv/fec/mutants/mutants.tsv
FEC_MUTANT_BENCHES := dv/fec/mutants/benches.tsv
FEC_MUTANT_DIR     := $(FEC_BUILD)/mutants
FEC_MUTANT_SEED    := 544514
FEC_MUTANT_RUN      = python3 dv/mutants/run.py --table $(FEC_MUTANT_TABLE) \
                      --benches $(FEC_MUTANT_BENCHES) --build-target fec-mutant-build \
                      --proofs dv/fec/mutants/eqy --dir $(FEC_MUTANT_DIR) \
                      --model-dir $(abspath $(FEC_BUILD)) --jobs $(JOBS)

FEC_MUTANT_STEPS += fec-mutants-run

.PHONY: fec-mutants-run fec-mutant-build fec-mutant-draw

# The C libraries of the benches are built once here, and every copy links
# them from this tree.
fec-mutants-run: $(FEC_MODEL_LIB) $(FEC_UNIT_REF_LIB)
	@$(FEC_MUTANT_RUN) $(if $(FEC_MUTANTS),--only $(FEC_MUTANTS)) $(FEC_MUTANT_ARGS)

# ----------------------------------------------------------------------------
# Benches
# ----------------------------------------------------------------------------
# Each bench is named by its family and lane count (tb4, decoder2). The
# top-level, decoder, lock and gearbox benches take the commands of their
# own make includes, and the others are built here from their file lists.
FEC_MUTANT_VERILATOR = $(VERILATOR) --binary --timing --assert -Wno-fatal \
                       --x-assign unique --x-initial unique +define+FR_FEC_LANES=$(1)

$(foreach lanes,4 2,$(eval FEC_MUTANT_BENCH_tb$(lanes) = $$(call FEC_VERILATE,$(lanes))))
$(foreach lanes,4 2,$(eval FEC_MUTANT_BENCH_decoder$(lanes) = $$(call FEC_UNIT_VERILATOR,$(lanes))))
$(foreach lanes,4 2,$(eval FEC_MUTANT_BENCH_lock$(lanes) = $$(call VERILATOR_FEC_LOCK,$(lanes))))
$(foreach lanes,4 2,$(eval FEC_MUTANT_BENCH_gearbox$(lanes) = $$(call VERILATOR_FEC_GEARBOX,$(lanes))))
$(foreach lanes,4 2,$(eval FEC_MUTANT_BENCH_smoke$(lanes) = $$(call FEC_MUTANT_VERILATOR,$(lanes)) \
  --top-module tb_core_smoke -o Vtb_core_smoke -f dv/fec/unit/core_smoke/core_smoke.f))
$(foreach lanes,4 2,$(eval FEC_MUTANT_BENCH_regs$(lanes) = $$(call FEC_MUTANT_VERILATOR,$(lanes)) \
  --top-module tb_fec_regs -o Vtb_fec_regs $$(FEC_WAIVE) -f dv/fec/unit/regs/regs_unit.f))
$(foreach lanes,4 2,$(eval FEC_MUTANT_BENCH_deskew$(lanes) = $$(call FEC_MUTANT_VERILATOR,$(lanes)) \
  --timescale 1ns/1ps --top-module tb_deskew -o Vtb_deskew -f dv/fec/unit/deskew/deskew_unit.f))

# Run inside a copy by the runner, with BUILD set to the copy's own folder
# and MODEL_DIR to the FEC build folder of this tree. The full stage builds
# the unchanged bench, and the verilate stage writes a mutant's C++ for the
# runner to compile with the generated makefile alone. The benches are built
# without coverage, without output groups and the DFG pass, and at -O0, for
# the reasons given with the receiver's mutant-build.
FEC_MUTANT_OPTIONS := --no-coverage-line --no-coverage-user --output-groups 0 -fno-dfg -CFLAGS -O0
FEC_MUTANT_COMMAND  = $(filter-out -MAKEFLAGS OPT_FAST=% OPT_GLOBAL=% OPT_SLOW=%,\
                        $(FEC_MUTANT_BENCH_$(BENCH))) -Mdir $(BUILD)/$(BENCH) $(FEC_MUTANT_OPTIONS)

fec-mutant-build: FEC_MODEL_LIB    = $(MODEL_DIR)/model/libfr_fec_model.a
fec-mutant-build: FEC_UNIT_REF_LIB = $(MODEL_DIR)/unit_decoder/reference/libfr_fec_ref.a
fec-mutant-build:
	@if [ -z "$(strip $(FEC_MUTANT_BENCH_$(BENCH)))" ]; then echo "no FEC bench $(BENCH)" >&2; exit 1; fi
	@mkdir -p $(BUILD)
	$(if $(filter verilate,$(MUTANT_STAGE)),$(subst --binary,--main --exe,$(FEC_MUTANT_COMMAND)),$(FEC_MUTANT_COMMAND))

# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
# Prints the draw again from the present RTL
fec-mutant-draw:
	@dv/fec/mutants/draw.sh $(FEC_MUTANT_SEED)
