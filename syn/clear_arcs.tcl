# ============================================================================
# clear_arcs.tcl
# Timing through the clear arcs of the flops
# ============================================================================

# A datapath reset clears the datapath flops at once, and the registers that
# load from them must see the cleared values at the next edge. The timer
# follows the clear and preset arcs only with this set, so every stage that
# times or repairs the layout sets it first.
set ::sta_preset_clear_arcs_enabled 1
