# ============================================================================
# ingress.sby
# Ingress slip flags at 4 symbols
# ============================================================================

# ALIGN, the slips, resets, the set and the ADC words are free at every step.
# The harness asserts the valid, drop and slip flags of the ingress against a
# reference fill that starts at ALIGN and moves with each forward slip, and
# k-induction closes the proof for all time. A drop needs a forward slip from
# a fill of 0, so the cover task reaches a second drop after the fill wraps
# through the 4 slots, and a drop after a second release.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 14

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FR_SYMBOLS=4 -D FR_GROUPS=4 fr_pkg.sv fr_ingress_trim.sv fr_ingress_align.sv fr_ingress.sv ingress_checker.sv ingress_formal.sv --top ingress_formal
prep -flatten -top ingress_formal

[files]
../../../rtl/fr_pkg.sv
../../../rtl/fr_ingress_trim.sv
../../../rtl/fr_ingress_align.sv
../../../rtl/fr_ingress.sv
ingress_checker.sv
ingress_formal.sv
