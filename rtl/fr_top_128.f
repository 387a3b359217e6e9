// ============================================================================
// fr_top_128.f
// Product build, 128 symbols a clock
// ============================================================================

+define+FR_SYMBOLS=128

// Package and wrappers
rtl/fr_pkg.sv
rtl/fr_reset_sync.sv
rtl/fr_delay.sv
rtl/fr_ram_1r1w.sv
rtl/fr_word_delay.sv

// Registers
rtl/fr_counters.sv
rtl/fr_regs_pkg.sv
rtl/fr_regs_file.sv
rtl/fr_regs.sv

// Datapath
rtl/fr_ingress_trim.sv
rtl/fr_ingress_align.sv
rtl/fr_ingress.sv
rtl/fr_ffe.sv
rtl/fr_dfe_resolver.sv
rtl/fr_dfe.sv
rtl/fr_mlse_line.sv
rtl/fr_mlse_acs.sv
rtl/fr_mlse_block.sv
rtl/fr_mlse.sv
rtl/fr_cdr_detector.sv
rtl/fr_cdr_loop.sv
rtl/fr_cdr_tracker.sv
rtl/fr_detect.sv
rtl/fr_decode.sv

// Monitor, clock recovery and adaptation
rtl/fr_prbs_sum.sv
rtl/fr_prbs_check.sv
rtl/fr_cdr.sv
rtl/fr_adapt.sv
rtl/fr_hist.sv

// Top level
rtl/fr_top.sv
