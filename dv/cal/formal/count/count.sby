# ============================================================================
# count.sby
# Block agreement counts at 8 symbols in 4 groups
# ============================================================================

# The ADC words, the order, the datapath reset and the block flags are free at
# every step, the flags under the rules that the controller keeps. The harness
# asserts at every edge that the accumulators equal a shadow count of the
# taken words, so k-induction closes the proof for all time.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FR_SYMBOLS=8 -D FR_GROUPS=4 fr_pkg.sv fr_cal_pkg.sv fr_cal_sign.sv fr_cal_correlate.sv count_formal.sv --top count_formal
prep -top count_formal

[files]
../../../../rtl/fr_pkg.sv
../../../../rtl/fr_cal_pkg.sv
../../../../rtl/fr_cal_sign.sv
../../../../rtl/fr_cal_correlate.sv
count_formal.sv
