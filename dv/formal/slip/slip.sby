# ============================================================================
# slip.sby
# Slip stage loses and duplicates no sample at 4 symbols
# ============================================================================

# Reset, bubbles, slips, the interleave order and ALIGN at each release are
# free at every step. The harness asserts that the samples in flight continue
# the delivered stream, so k-induction closes the proof for all time. The
# base case of 8 steps covers a release and six words for every ALIGN,
# and the cover task shows that drops, delivered gaps, bubbles and a second
# release are reached.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FR_SYMBOLS=4 -D FR_GROUPS=4 fr_pkg.sv fr_ingress_align.sv slip_checker.sv slip_formal.sv --top slip_formal
prep -top slip_formal

[files]
../../../rtl/fr_pkg.sv
../../../rtl/fr_ingress_align.sv
slip_checker.sv
slip_formal.sv
