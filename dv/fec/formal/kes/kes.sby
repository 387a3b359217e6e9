# ============================================================================
# kes.sby
# Key equation engines take their turns at four and two lanes
# ============================================================================

# Reset, the syndromes and the arrival of each set are free at every step,
# with sets at least PAIR_WORDS edges apart. Only the valid bits, the nonzero
# flag and the engine counters reach the properties. The result multiplexer
# carries the valid bit and the data in one cell, so splitcells cuts it by
# bit, and opt_clean then drops the GF(2^10) datapath of the engines. The
# engines mark their register copies keep for synthesis, so the attribute is
# taken off first, or the datapath stays and the proof takes several times as
# long.
#
# The iterations of the engines are deleted before their processes are
# lowered, which took over a minute of each task at four lanes. Nothing
# that the properties read depends on them, and check -assert fails the
# task if a net that is still read has lost its driver, so the model is the
# one that opt_clean left before.
#
# k-induction closes at a depth of 17, one more than the key latency. The
# base case runs to 28 steps at four lanes and 24 at two, far enough for the
# first key of every engine, so a fault in the turns fails there with a
# trace.
#
# The cover tasks show three keys at the closest spacing, every engine done,
# keys of both flags and a key after a reset that cut a set short.

[tasks]
prove_4
prove_2
cover_4
cover_2

[options]
prove_4: mode prove
prove_4: depth 28
prove_2: mode prove
prove_2: depth 24
cover_4: mode cover
cover_4: depth 40
cover_2: mode cover
cover_2: depth 56

[engines]
smtbmc yices

[script]
prove_4: read_slang --no-proc -D SYNTHESIS -D FR_FEC_LANES=4 fr_fec_pkg.sv fr_fec_kes_engine.sv fr_fec_kes.sv kes_formal.sv --top kes_formal
prove_2: read_slang --no-proc -D SYNTHESIS -D FR_FEC_LANES=2 fr_fec_pkg.sv fr_fec_kes_engine.sv fr_fec_kes.sv kes_formal.sv --top kes_formal
cover_4: read_slang --no-proc -D SYNTHESIS -D FR_FEC_LANES=4 fr_fec_pkg.sv fr_fec_kes_engine.sv fr_fec_kes.sv kes_formal.sv --top kes_formal
cover_2: read_slang --no-proc -D SYNTHESIS -D FR_FEC_LANES=2 fr_fec_pkg.sv fr_fec_kes_engine.sv fr_fec_kes.sv kes_formal.sv --top kes_formal
script iterations_cut.ys
setattr -unset keep w:*
prep -flatten -top kes_formal
splitcells
opt_clean
check -assert

[file iterations_cut.ys]
# The load, the two iterations and the copies of delta_0 and gamma of every
# engine, found by their first lines
select -assert-min 1 p:* a:src=*fr_fec_kes_engine.sv:122.* %i
select -assert-min 1 p:* a:src=*fr_fec_kes_engine.sv:128.* %i
select -assert-min 1 p:* a:src=*fr_fec_kes_engine.sv:144.* %i
select -assert-min 1 p:* a:src=*fr_fec_kes_engine.sv:145.* %i
delete p:* a:src=*fr_fec_kes_engine.sv:122.* %i
delete p:* a:src=*fr_fec_kes_engine.sv:128.* %i
delete p:* a:src=*fr_fec_kes_engine.sv:144.* %i
delete p:* a:src=*fr_fec_kes_engine.sv:145.* %i

[files]
../../../../rtl/fr_fec_pkg.sv
../../../../rtl/fr_fec_alpha.svh
../../../../rtl/fr_fec_kes_engine.sv
../../../../rtl/fr_fec_kes.sv
kes_formal.sv
