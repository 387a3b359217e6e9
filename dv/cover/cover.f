// ============================================================================
// cover.f
// Cover points bound into the RTL
// ============================================================================

dv/cover/fr_cover.vlt
dv/cover/fr_cover_regs.sv
dv/cover/fr_cover_decode.sv
dv/cover/fr_cover_ingress.sv
dv/cover/fr_cover_align.sv
dv/cover/fr_cover_ffe.sv
dv/cover/fr_cover_mlse.sv
dv/cover/fr_cover_acs.sv
dv/cover/fr_cover_block.sv
dv/cover/fr_cover_hist.sv
dv/cover/fr_cover_adapt.sv
dv/cover/fr_cover_bind.sv
