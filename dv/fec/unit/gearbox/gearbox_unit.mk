# ============================================================================
# gearbox_unit.mk
# Gearbox unit testbench at four and two lanes
# ============================================================================

FEC_GEARBOX_UNIT_SEEDS ?= 1 2

$(eval $(call FEC_SEEDED_UNIT,gearbox,$(FEC_GEARBOX_UNIT_SEEDS)))
