# ============================================================================
# lock_unit.mk
# Marker lock unit testbench at four and two lanes
# ============================================================================

FEC_LOCK_UNIT_SEEDS ?= 1 2

$(eval $(call FEC_SEEDED_UNIT,lock,$(FEC_LOCK_UNIT_SEEDS)))
