# ============================================================================
# delay.sby
# Detector delay loses and duplicates no word
# ============================================================================

# Reset, bubbles, data and the tracked word are free at every step. The ring
# has its real depth of 52 words, once at the 16-symbol width on flops and
# once at the 128-symbol width on the register file macro model. The harness
# states its invariants, so k-induction closes the proof for all time at a
# depth of 3. The cover task shows that a tracked word leaves after a bubble
# and after a reset under traffic.

[tasks]
flops
macro
cover

[options]
flops: mode prove
flops: depth 3
macro: mode prove
macro: depth 3
cover: mode cover
cover: depth 60

[engines]
smtbmc yices

[script]
flops: read_slang -D SYNTHESIS -G WIDTH=42 fr_ram_1r1w.sv fr_word_delay.sv delay_formal.sv --top delay_formal
macro: read_slang -D SYNTHESIS -G WIDTH=269 fr_ram_1r1w.sv fr_word_delay.sv fakeregfile_128x64.v delay_formal.sv --top delay_formal
cover: read_slang -D SYNTHESIS -G WIDTH=42 fr_ram_1r1w.sv fr_word_delay.sv delay_formal.sv --top delay_formal
prep -top delay_formal

[files]
../../../rtl/fr_ram_1r1w.sv
../../../rtl/fr_word_delay.sv
../../macro/fakeregfile_128x64.v
delay_formal.sv
