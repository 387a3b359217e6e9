# ============================================================================
# miter.ys
# Miter of the gold and mutant modules at every output
# ============================================================================

miter -equiv -flatten -make_assert -make_outputs gold gate miter
read_verilog -formal harness.v
script share.ys
