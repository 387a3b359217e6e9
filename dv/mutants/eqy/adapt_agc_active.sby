# ============================================================================
# adapt_agc_active.sby
# Reset value of the pending AGC level flag
# ============================================================================

# Proves fr_adapt of the copy equal to the unchanged one at every output and
# every step from reset. 4 symbols a clock are enough, because the flag and
# the valid that qualifies it are single flops of every size.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FR_SYMBOLS=4 -D FR_GROUPS=2 gold/fr_pkg.sv gold/fr_regs_pkg.sv gold/fr_delay.sv gold/fr_adapt.sv --top fr_adapt
rename fr_adapt gold
read_slang -D SYNTHESIS -D FR_SYMBOLS=4 -D FR_GROUPS=2 rtl/fr_pkg.sv rtl/fr_regs_pkg.sv rtl/fr_delay.sv rtl/fr_adapt.sv --top fr_adapt
rename fr_adapt gate
script miter.ys

[file harness.v]
module harness (
    input clk,
    input rst_n,
    input dp_rst_n
);
  wire update;

  miter miter (
      .in_clk         (clk),
      .in_rst_n       (rst_n),
      .in_dp_rst_n    (dp_rst_n),
      .gold_out_update(update)
  );

  always @* if ($initstate) assume (!rst_n && !dp_rst_n);

  // The constraints of the first step leave the run open
  always @(posedge clk) cover (rst_n && dp_rst_n && update);
endmodule

[files]
gold
rtl
dv/mutants/eqy/miter.ys
dv/mutants/eqy/share.ys
dv/mutants/eqy/share_init.py
