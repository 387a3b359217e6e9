# ============================================================================
# lock_tag_count.sby
# Reset value of the marker count of a tag
# ============================================================================

# Proves fr_fec_lock of the copy equal to the unchanged one in every signal
# at every step from reset, except that the count of a tag is compared only
# while the tag is valid. The alignment controller, its only reader, reads
# the count only with the valid of its lane. The lock has no lane-count
# parameter.
#
# k-induction closes at depth 4, and a fault that shows within 4 steps of
# reset fails in the base case with a trace. It takes a second where abc
# pdr needed 10 s to write its model.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 4

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --unroll-limit 100000 -D SYNTHESIS -D FR_FEC_LANES=2 -I gold gold/fr_pkg.sv gold/fr_fec_pkg.sv gold/fr_fec_lock.sv --top fr_fec_lock
rename fr_fec_lock gold
read_slang --unroll-limit 100000 -D SYNTHESIS -D FR_FEC_LANES=2 -I rtl rtl/fr_pkg.sv rtl/fr_fec_pkg.sv rtl/fr_fec_lock.sv --top fr_fec_lock
rename fr_fec_lock gate
read_verilog -formal first_reset.v
# The count is kept as a wire of its own, because the memory pass of
# equiv.ys otherwise leaves it only as a part of the tag
setattr -set keep 1 gold/w:tag_count gate/w:tag_count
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
tag
tag_count

[file qualified.txt]
equiv.tag_count=equiv.tag_valid_gold

[files]
gold
rtl
dv/mutants/eqy/first_reset.v
dv/mutants/eqy/equiv.ys
dv/mutants/eqy/share.ys
dv/mutants/eqy/share_init.py
