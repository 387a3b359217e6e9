# ============================================================================
# mlse_terms.sby
# MLSE branch terms lie in the ranges of the step proof
# ============================================================================

# The coefficient a and the sample y are free. The proof shows that
# p = (a * y) >>> 4 lies in -1016 to 1024 and Q = (3 * u * u) >> 9 in 0 to
# 3456 with Q(x', x) = Q(3 - x', 3 - x), the ranges and the mirror that the
# add-compare-select proof takes. The terms are combinational, so a depth of
# 1 checks every a and y. The cover task reaches both ends of the range of p
# and the top of Q.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 1

[engines]
smtbmc yices

[script]
read_slang fr_pkg.sv mlse_terms_formal.sv --top mlse_terms_formal
prep -top mlse_terms_formal

[files]
../../../rtl/fr_pkg.sv
mlse_terms_formal.sv
