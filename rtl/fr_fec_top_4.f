// ============================================================================
// fr_fec_top_4.f
// FEC decoder, product build, four lanes
// ============================================================================

+define+FR_FEC_LANES=4
+incdir+rtl

// Packages and wrappers
rtl/fr_pkg.sv
rtl/fr_fec_pkg.sv
rtl/fr_reset_sync.sv
rtl/fr_ram_1r1w.sv

// Registers and statistics
rtl/fr_fec_regs_pkg.sv
rtl/fr_fec_counters.sv
rtl/fr_fec_regs_file.sv
rtl/fr_fec_regs.sv

// Lane side
rtl/fr_fec_lock.sv
rtl/fr_fec_deskew_fifo.sv
rtl/fr_fec_align_ctrl.sv
rtl/fr_fec_deskew_shift.sv
rtl/fr_fec_deskew_core.sv
rtl/fr_fec_deskew.sv
rtl/fr_fec_gearbox.sv

// Decoder
rtl/fr_fec_syndrome.sv
rtl/fr_fec_kes_engine.sv
rtl/fr_fec_kes.sv
rtl/fr_fec_chien.sv
rtl/fr_fec_correct.sv

// Top level
rtl/fr_fec_top.sv
