# ============================================================================
# dfe_resolver.sby
# Resolver equals the serial recurrence at 4 symbols
# ============================================================================

# Every map set and every carry are free inputs at every step. The resolver
# holds one clock of state, so k-induction closes the proof for all time. The
# depth is 4 because the clocked check first compares a loaded register at
# step 2, and a base case of 2 steps would check nothing.

[tasks]
split0
split1
split2

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
split0: read_slang -G EARLY_LEVELS=0 fr_pkg.sv fr_dfe_resolver.sv dfe_resolver_formal.sv --top dfe_resolver_formal
split1: read_slang -G EARLY_LEVELS=1 fr_pkg.sv fr_dfe_resolver.sv dfe_resolver_formal.sv --top dfe_resolver_formal
split2: read_slang -G EARLY_LEVELS=2 fr_pkg.sv fr_dfe_resolver.sv dfe_resolver_formal.sv --top dfe_resolver_formal
prep -top dfe_resolver_formal

[files]
../../../rtl/fr_pkg.sv
../../../rtl/fr_dfe_resolver.sv
dfe_resolver_formal.sv
