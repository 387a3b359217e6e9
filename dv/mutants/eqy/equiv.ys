# ============================================================================
# equiv.ys
# Lock-step miter of the gold and mutant modules
# ============================================================================

# Every signal of one name in both copies is asserted equal at every step and
# read from the gold copy by both, so the copies share their state while they
# agree. Names in differ.txt may differ and keep a copy each. A memory is
# mapped to flops first, so that its words start in one state too.
memory gold gate
opt_clean gold gate
equiv_make -make_assert -blacklist differ.txt gold gate equiv
read_verilog -formal harness.v
script share.ys
