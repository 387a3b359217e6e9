# ============================================================================
# gearbox.sby
# Gearbox delivers every unit once and in order at 2 lanes
# ============================================================================

# Resets, valid gaps, first words, ends of alignment, the marker period and
# the tracked unit are free at every step. The harness asserts the framing,
# the place and bits of the tracked unit, and the invariants that tie the
# gearbox's bits in hand to its reference, so k-induction closes the proof
# for all time. The cover task shows that a unit split over two lane words,
# a later marker pair and a discard are reached.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 48

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FR_FEC_LANES=2 -I . fr_fec_pkg.sv fr_fec_gearbox.sv gearbox_formal.sv --top gearbox_formal
prep -top gearbox_formal

[files]
../../../../rtl/fr_fec_pkg.sv
../../../../rtl/fr_fec_alpha.svh
../../../../rtl/fr_fec_gearbox.sv
gearbox_formal.sv
