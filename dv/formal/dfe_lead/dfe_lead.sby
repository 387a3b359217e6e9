# ============================================================================
# dfe_lead.sby
# DFE thresholds follow the settings of their own word
# ============================================================================

# The FFE and the DFE at 4 symbols, with the settings, valid words and the
# datapath reset free at every step, so every APPLY and adaptation pattern is
# covered. The harness asserts that each word reaches the slicer two edges
# after the FFE took it, with the thresholds T(j, s) and post-cursor terms
# c(s) of the settings it was offered with, and k-induction closes the proof
# for all time. The slicer samples are free, because the thresholds do not
# depend on them.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FR_SYMBOLS=4 -D FR_GROUPS=4 fr_pkg.sv fr_dfe_resolver.sv fr_ffe.sv fr_dfe.sv dfe_lead_formal.sv --top dfe_lead_formal
prep -top dfe_lead_formal

[files]
../../../rtl/fr_pkg.sv
../../../rtl/fr_dfe_resolver.sv
../../../rtl/fr_ffe.sv
../../../rtl/fr_dfe.sv
dfe_lead_formal.sv
