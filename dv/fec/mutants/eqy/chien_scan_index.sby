# ============================================================================
# chien_scan_index.sby
# Reset value of the Chien scan index
# ============================================================================

# Proves fr_fec_chien of the copy equal to the unchanged one in every signal
# at every step from reset, at 2 lanes, except the scan index itself. Every
# key loads the index before a scan reads it, and no scan runs before the
# first key.
#
# The GF datapath is left out, because lowering the processes of its
# evaluation took more than 10 minutes. The evaluation and Forney processes
# are deleted, and the nets that they drove become inputs shared by both
# copies, so the copies see equal values there by construction. No run of
# the design is lost, because those nets depend only on the key, on
# scan_valid and on unreset flops that start equal, and the proof keeps
# scan_valid equal.
#
# Unpacked arrays are read as flops, not memories. The words of a memory get
# numbered names that differ between the copies, so share_init.py could not
# pair them and they would start apart.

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
read_slang --no-proc --no-implicit-memories --unroll-limit 100000 -D SYNTHESIS -D FR_FEC_LANES=2 -I gold gold/fr_pkg.sv gold/fr_fec_pkg.sv gold/fr_fec_chien.sv --top fr_fec_chien
script datapath_cut.ys
rename fr_fec_chien gold
read_slang --no-proc --no-implicit-memories --unroll-limit 100000 -D SYNTHESIS -D FR_FEC_LANES=2 -I rtl rtl/fr_pkg.sv rtl/fr_fec_pkg.sv rtl/fr_fec_chien.sv --top fr_fec_chien
script datapath_cut.ys
rename fr_fec_chien gate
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

[file datapath_cut.ys]
# Evaluation and Forney inverse, found by their first lines
select -assert-count 1 p:* a:src=*fr_fec_chien.sv:143.* %i
select -assert-count 1 p:* a:src=*fr_fec_chien.sv:270.* %i
delete p:* a:src=*fr_fec_chien.sv:143.* %i
delete p:* a:src=*fr_fec_chien.sv:270.* %i

expose -input w:root_next w:odd_next w:omega_next
expose -input w:first_power_next w:second_power_next w:third_power_next w:value_next
proc
opt_clean

[file differ.txt]
scan_index

[files]
gold
rtl
dv/mutants/eqy/first_reset.v
dv/mutants/eqy/equiv.ys
dv/mutants/eqy/share.ys
dv/mutants/eqy/share_init.py
