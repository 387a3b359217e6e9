# ============================================================================
# sum.sby
# Code sum bound at 8 symbols in 4 groups
# ============================================================================

# The harness of code/code.sby with the sum bound of every update asserted,
# together with the invariants that tie the decide pipeline to the codes. It
# does not finish within the time limit, so it runs outside CI and fails.

[tasks]
sum

[options]
sum: mode prove
sum: depth 2

[engines]
sum: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FR_SYMBOLS=8 -D FR_GROUPS=4 -D CODE_SUM fr_pkg.sv fr_cal_pkg.sv fr_cal_update.sv code_formal.sv --top code_formal
prep -top code_formal

[files]
../../../../rtl/fr_pkg.sv
../../../../rtl/fr_cal_pkg.sv
../../../../rtl/fr_cal_update.sv
../code/code_formal.sv
