# ============================================================================
# hist.sby
# Histogram counts every sample once at 4 symbols
# ============================================================================

# Samples, decisions, z, RUN, clears, reads and both resets are free at every
# step, and the RAMs start from any contents. The harness asserts that each
# read returns the reference count of its bin and that the RAM words and the
# word in the update stage equal the reference, so k-induction closes the
# proof for all time. The RAMs have 2 words (4 in prove_four_words), so every
# sample lands on few words and meets the update ahead of it on one word.
#
# At 32 bits the induction step starts from any count, including 2^32 - 1, so
# it covers saturation, which no run from reset reaches. The 2-bit tasks
# reach saturation after three samples, in the base case of prove_narrow and
# in the cover task.

[tasks]
prove
prove_four_words
prove_narrow
cover

[options]
prove: mode prove
prove: depth 8
prove_four_words: mode prove
prove_four_words: depth 4
prove_narrow: mode prove
prove_narrow: depth 12
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FR_SYMBOLS=4 -D FR_GROUPS=4 fr_pkg.sv fr_ram_1r1w.sv fr_hist.sv hist_checker.sv hist_formal.sv --top hist_formal
prove_four_words: read_slang -D SYNTHESIS -D FR_SYMBOLS=4 -D FR_GROUPS=4 -G RAM_DEPTH=4 fr_pkg.sv fr_ram_1r1w.sv fr_hist.sv hist_checker.sv hist_formal.sv --top hist_formal
prove_narrow: read_slang -D SYNTHESIS -D FR_SYMBOLS=4 -D FR_GROUPS=4 -G COUNT_W=2 fr_pkg.sv fr_ram_1r1w.sv fr_hist.sv hist_checker.sv hist_formal.sv --top hist_formal
cover: read_slang -D SYNTHESIS -D FR_SYMBOLS=4 -D FR_GROUPS=4 -G COUNT_W=2 fr_pkg.sv fr_ram_1r1w.sv fr_hist.sv hist_checker.sv hist_formal.sv --top hist_formal
prep -top hist_formal

[files]
../../../rtl/fr_pkg.sv
../../../rtl/fr_ram_1r1w.sv
../../../rtl/fr_hist.sv
hist_checker.sv
hist_formal.sv
