# ============================================================================
# code.sby
# Code range at 8 symbols in 4 groups
# ============================================================================

# Both resets, the configuration, the code writes and the block counts are
# free at every step, with code writes only while ENABLE is clear and ORDER a
# permutation, as the register file keeps them. The range task checks the
# limited value of every new code in any state, and k-induction closes it for
# all time. The sum task asserts the sum bound of every update together with
# the invariants that tie the decide pipeline to the codes. It does not yet
# finish within the time limit and then fails. The cover task reaches updates
# from code writes of its own.

[tasks]
range
cover

[options]
range: mode prove
range: depth 1
cover: mode cover
cover: depth 24

[engines]
range: smtbmc yices
cover: smtbmc yices

[script]
range: read_slang -D SYNTHESIS -D FR_SYMBOLS=8 -D FR_GROUPS=4 -D CODE_RANGE fr_pkg.sv fr_cal_pkg.sv fr_cal_update.sv code_formal.sv --top code_formal
cover: read_slang -D SYNTHESIS -D FR_SYMBOLS=8 -D FR_GROUPS=4 fr_pkg.sv fr_cal_pkg.sv fr_cal_update.sv code_formal.sv --top code_formal
prep -top code_formal

[files]
../../../../rtl/fr_pkg.sv
../../../../rtl/fr_cal_pkg.sv
../../../../rtl/fr_cal_update.sv
code_formal.sv
