# ============================================================================
# correct_pair_correctable.sby
# Reset value of the held correctable flags of a pair
# ============================================================================

# Proves fr_fec_correct of the copy equal to the unchanged one in every
# signal at every step from reset, at 2 lanes, except the signals of
# differ.txt, which carry the held flags before the first pair is read.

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
read_slang --unroll-limit 100000 -D SYNTHESIS -D FR_FEC_LANES=2 -I gold gold/fr_pkg.sv gold/fr_fec_pkg.sv gold/fr_ram_1r1w.sv fakeregfile_128x64.v gold/fr_fec_correct.sv --top fr_fec_correct
script ram_cut.ys
rename fr_fec_correct gold
read_slang --unroll-limit 100000 -D SYNTHESIS -D FR_FEC_LANES=2 -I rtl rtl/fr_pkg.sv rtl/fr_fec_pkg.sv rtl/fr_ram_1r1w.sv fakeregfile_128x64.v rtl/fr_fec_correct.sv --top fr_fec_correct
script ram_cut.ys
rename fr_fec_correct gate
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

[file ram_cut.ys]
# The data delay is cut at its ports. Its inputs are compared as outputs, and
# its read data is one free input of both copies.
expose -input w:u_delay.read_data
expose w:u_delay.read_enable w:u_delay.read_address w:u_delay.write_enable w:u_delay.write_address w:u_delay.write_data

[file differ.txt]
pair_correctable
mode_correctable
apply
flag
corrected
unit_bits_next
unit_symbols_next
unit_bits
unit_symbols
running_bits
running_lane_symbols

[files]
dv/macro/fakeregfile_128x64.v
gold
rtl
dv/mutants/eqy/first_reset.v
dv/mutants/eqy/equiv.ys
dv/mutants/eqy/share.ys
dv/mutants/eqy/share_init.py
