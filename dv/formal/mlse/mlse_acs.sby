# ============================================================================
# mlse_acs.sby
# Path metrics of an MLSE step stay inside the spread bound
# ============================================================================

# One add-compare-select step of the real unit, checked on its combinational
# candidates, compares and selects at depth 1 with every input free under
# the assumptions, so the one step is the induction step. The true metrics
# of the predecessor set are free within the spread bound and across the
# wrap, and the branch terms are free in their ranges. Each check is split
# by state and proved as a lemma in its own task, and a later task assumes
# only lemmas proved here.
#
#   compare     the modulo compare of two values less than 2^15 apart gives
#               their order
#   identity_N  every candidate of target N is its true value modulo 2^16
#   distance_N  every two candidates of target N lie less than 2^15 apart
#   select_N    with the candidates cut free and tied to their true values
#               by identity_N, and ordered by compare and distance_N, the
#               survivor and the metric of target N are those of the
#               unbounded step
#   bound_N_M   the true output metric of N exceeds that of M by no more
#               than the bound
#   order       outputs within the bound are ordered by the modulo compare
#   cover       every survivor, compares across the wrap and an output
#               spread above 9000 are reached
#
# plant_faults.sh shows that each check fails on a planted fault.

[tasks]
compare
identity_0 identity
identity_1 identity
identity_2 identity
identity_3 identity
distance_0 distance
distance_1 distance
distance_2 distance
distance_3 distance
select_0 select
select_1 select
select_2 select
select_3 select
bound_0_1 bound
bound_0_2 bound
bound_0_3 bound
bound_1_0 bound
bound_1_2 bound
bound_1_3 bound
bound_2_0 bound
bound_2_1 bound
bound_2_3 bound
bound_3_0 bound
bound_3_1 bound
bound_3_2 bound
order
cover

[options]
~cover: mode prove
~cover: depth 1
cover: mode cover
cover: depth 1

[engines]
smtbmc yices

[script]
compare: read_slang fr_pkg.sv mlse_compare_formal.sv --top mlse_compare_formal
identity_0: read_slang -D SYNTHESIS -D PROOF_IDENTITY -G TARGET=0 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
identity_1: read_slang -D SYNTHESIS -D PROOF_IDENTITY -G TARGET=1 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
identity_2: read_slang -D SYNTHESIS -D PROOF_IDENTITY -G TARGET=2 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
identity_3: read_slang -D SYNTHESIS -D PROOF_IDENTITY -G TARGET=3 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
distance_0: read_slang -D SYNTHESIS -D PROOF_DISTANCE -G TARGET=0 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
distance_1: read_slang -D SYNTHESIS -D PROOF_DISTANCE -G TARGET=1 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
distance_2: read_slang -D SYNTHESIS -D PROOF_DISTANCE -G TARGET=2 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
distance_3: read_slang -D SYNTHESIS -D PROOF_DISTANCE -G TARGET=3 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
select_0: read_slang -D SYNTHESIS -D PROOF_SELECT -D CUT_CANDIDATES -G TARGET=0 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
select_1: read_slang -D SYNTHESIS -D PROOF_SELECT -D CUT_CANDIDATES -G TARGET=1 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
select_2: read_slang -D SYNTHESIS -D PROOF_SELECT -D CUT_CANDIDATES -G TARGET=2 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
select_3: read_slang -D SYNTHESIS -D PROOF_SELECT -D CUT_CANDIDATES -G TARGET=3 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
bound_0_1: read_slang -D SYNTHESIS -D PROOF_BOUND -G TARGET=0 -G OTHER=1 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
bound_0_2: read_slang -D SYNTHESIS -D PROOF_BOUND -G TARGET=0 -G OTHER=2 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
bound_0_3: read_slang -D SYNTHESIS -D PROOF_BOUND -G TARGET=0 -G OTHER=3 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
bound_1_0: read_slang -D SYNTHESIS -D PROOF_BOUND -G TARGET=1 -G OTHER=0 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
bound_1_2: read_slang -D SYNTHESIS -D PROOF_BOUND -G TARGET=1 -G OTHER=2 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
bound_1_3: read_slang -D SYNTHESIS -D PROOF_BOUND -G TARGET=1 -G OTHER=3 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
bound_2_0: read_slang -D SYNTHESIS -D PROOF_BOUND -G TARGET=2 -G OTHER=0 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
bound_2_1: read_slang -D SYNTHESIS -D PROOF_BOUND -G TARGET=2 -G OTHER=1 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
bound_2_3: read_slang -D SYNTHESIS -D PROOF_BOUND -G TARGET=2 -G OTHER=3 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
bound_3_0: read_slang -D SYNTHESIS -D PROOF_BOUND -G TARGET=3 -G OTHER=0 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
bound_3_1: read_slang -D SYNTHESIS -D PROOF_BOUND -G TARGET=3 -G OTHER=1 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
bound_3_2: read_slang -D SYNTHESIS -D PROOF_BOUND -G TARGET=3 -G OTHER=2 fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
order: read_slang -D SYNTHESIS -D PROOF_ORDER -D CUT_AFTER fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
cover: read_slang -D SYNTHESIS -D COVER fr_pkg.sv fr_mlse_acs.sv mlse_acs_formal.sv --top mlse_acs_formal
compare: prep -top mlse_compare_formal
~compare: prep -top mlse_acs_formal
flatten
select: cutpoint w:u_acs.candidate
opt -fast

[files]
../../../rtl/fr_pkg.sv
../../../rtl/fr_mlse_acs.sv
mlse_compare_formal.sv
mlse_acs_formal.sv
