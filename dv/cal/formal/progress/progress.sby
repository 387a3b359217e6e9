# ============================================================================
# progress.sby
# Update within one cycle at 8 symbols in 4 groups
# ============================================================================

# Both resets, ENABLE, the code writes and the block counts are free at every
# step. FREEZE stays clear, the counts lie inside the guard window, and the
# settle length, the block lengths, ACQ.UPDATES and the guard hold one value
# over their full ranges for the run. The harness asserts that an update
# comes within SETTLE + 2^BLOCK_LOG2 + 8 edges of the set of ENABLE and of
# the update before, with the invariants that place the controller in its
# cycle, so k-induction closes the proof for all time. The cover task runs
# short cycles and reaches updates in both modes.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FR_SYMBOLS=8 -D FR_GROUPS=4 fr_pkg.sv fr_cal_pkg.sv fr_cal_update.sv progress_formal.sv --top progress_formal
prep -top progress_formal

[files]
../../../../rtl/fr_pkg.sv
../../../../rtl/fr_cal_pkg.sv
../../../../rtl/fr_cal_update.sv
progress_formal.sv
