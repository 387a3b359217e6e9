# ============================================================================
# align_state_code.sby
# Code of the waiting state of the alignment controller
# ============================================================================

# Proves fr_fec_align_ctrl of the copy equal to the unchanged one in every
# signal at every step from reset, at 2 lanes, except the state register,
# whose code may differ.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 4

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --unroll-limit 100000 -D SYNTHESIS -D FR_FEC_LANES=2 -I gold gold/fr_pkg.sv gold/fr_fec_pkg.sv gold/fr_fec_align_ctrl.sv --top fr_fec_align_ctrl
rename fr_fec_align_ctrl gold
read_slang --unroll-limit 100000 -D SYNTHESIS -D FR_FEC_LANES=2 -I rtl rtl/fr_pkg.sv rtl/fr_fec_pkg.sv rtl/fr_fec_align_ctrl.sv --top fr_fec_align_ctrl
rename fr_fec_align_ctrl gate
read_verilog -formal first_reset.v
script equiv.ys

[file harness.v]
module harness (
    input clk,
    input rst_n
);
  equiv equiv (
      .clk  (clk),
      .rst_n(rst_n)
  );

  first_reset first_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );
endmodule

[file differ.txt]
state

[files]
gold
rtl
dv/mutants/eqy/first_reset.v
dv/mutants/eqy/equiv.ys
dv/mutants/eqy/share.ys
dv/mutants/eqy/share_init.py
