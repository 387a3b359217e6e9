# ============================================================================
# share.ys
# Flattens the harness and starts both copies in one state
# ============================================================================

# Inputs left open in the harness are free at every step
hierarchy -top harness
proc
flatten
setundef -undriven -anyseq

# Same power-up state in both copies
write_rtlil miter.il
exec -expect-return 0 -- python3 share_init.py miter.il shared.il harness
design -reset
read_rtlil shared.il
hierarchy -top harness

# Shared logic is merged
opt -full
stat
