# ============================================================================
# share.ys
# Flattens the harness and starts both copies in one state
# ============================================================================

# Inputs left open in the harness are free at every step
hierarchy -top harness
proc
flatten
setundef -undriven -anyseq

# Memories become flops, so that their words are paired below
memory

# Same power-up state in both copies
write_rtlil miter.il
exec -expect-return 0 -- python3 share_init.py miter.il shared.il harness --rules qualified.txt
design -reset
read_rtlil shared.il
hierarchy -top harness

# Shared logic is merged. Don't-care optimizations are kept off, because an
# unreset flop may start at any value, except that twin flops with the same
# input are merged, as the constraints above already start them equal. Each
# round merges one more stage of a pipeline.
opt -keepdc
opt_merge
opt -keepdc
opt_merge
opt -keepdc
opt_merge
opt -keepdc
opt_merge
opt -keepdc
opt_merge
opt -keepdc
opt_merge
opt -keepdc
stat
