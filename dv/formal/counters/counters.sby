# ============================================================================
# counters.sby
# Monitor counters at the shipped widths
# ============================================================================

# Increments, snapshots, clears and resets are free at every step. The
# harness asserts every live counter and every snapshot register against a
# reference that counts with a plain sum up to the top count, so k-induction
# closes the proof for all time. The induction starts from any count of the
# width, which covers saturation at 2^32 - 1 and 2^48 - 1, out of reach of any
# run from reset. The two proofs take the increments of the 128- and
# 16-symbol builds. The cover task runs 4- and 5-bit counters at 2 symbols,
# which reach their top counts within the depth.

[tasks]
prove
prove_16
cover

[options]
prove: mode prove
prove: depth 2
prove_16: mode prove
prove_16: depth 2
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS fr_pkg.sv fr_counters.sv counters_formal.sv --top counters_formal
prove_16: read_slang -D SYNTHESIS -D FR_SYMBOLS=16 fr_pkg.sv fr_counters.sv counters_formal.sv --top counters_formal
cover: read_slang -D SYNTHESIS -D FR_SYMBOLS=2 -D FR_GROUPS=2 -G COUNT_W=4 -G BITS_COUNT_W=5 fr_pkg.sv fr_counters.sv counters_formal.sv --top counters_formal
prep -top counters_formal

[files]
../../../rtl/fr_pkg.sv
../../../rtl/fr_counters.sv
counters_formal.sv
