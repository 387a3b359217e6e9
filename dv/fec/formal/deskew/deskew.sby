# ============================================================================
# deskew.sby
# Deskew delivers every lane word once and in order
# ============================================================================

# Reset, lane valids, tags, lock states, lane numbers, RESTART and the pair
# events are free at every step. Every lane word is its own count since reset,
# and a tag names a word 1 to DEPTH - 1 - SKEW words old. The harness asserts
# that each aligned word is the window of the next word of its lane at the
# tag's offset, in lane order, with the invariants that close k-induction at
# depth 4, so the proof holds for all time. The bmc task searches 16 steps and
# is the one the planted faults run against. The cover task reaches outputs at
# unequal offsets, ends under traffic, an overflow and a skew error. The
# proof task takes 13 s with bitwuzla and 30 s with yices on one core.

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FR_FEC_LANES=2 fr_fec_pkg.sv fr_ram_1r1w.sv fr_fec_deskew_fifo.sv fr_fec_align_ctrl.sv fr_fec_deskew_shift.sv fr_fec_deskew_core.sv deskew_formal.sv --top deskew_formal -I .
prep -top deskew_formal

[files]
../../../../rtl/fr_fec_pkg.sv
../../../../rtl/fr_fec_alpha.svh
../../../../rtl/fr_ram_1r1w.sv
../../../../rtl/fr_fec_deskew_fifo.sv
../../../../rtl/fr_fec_align_ctrl.sv
../../../../rtl/fr_fec_deskew_shift.sv
../../../../rtl/fr_fec_deskew_core.sv
deskew_formal.sv
