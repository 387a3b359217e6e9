# ============================================================================
# correct_pair_correctable.sby
# Reset value of the held correctable flags of a pair
# ============================================================================

# Proves fr_fec_correct of the copy equal to the unchanged one in every
# signal at every step from reset, at 2 lanes, except the signals of
# differ.txt, which carry the held flags before the first pair is read.
#
# The harness adds the invariants that close k-induction at depth 4. Until
# the first word of a pair has been read since reset, no later word, count or
# event is on its way. From that word on, the held flags of the two copies
# are equal, and the unit counts are equal whenever the count stage is valid.
# They are asserted beside the equal signals, so they only add to what is
# proved. abc pdr took 6 minutes without them. A fault that shows within 4
# steps of reset fails in the base case with a trace, and a later one fails
# the induction step, which the runner counts as not proved.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 4

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --unroll-limit 100000 -D SYNTHESIS -D FR_FEC_LANES=2 -I gold gold/fr_pkg.sv gold/fr_fec_pkg.sv gold/fr_ram_1r1w.sv fakeregfile_128x64.v gold/fr_fec_correct.sv --top fr_fec_correct
script cut.ys
rename fr_fec_correct gold
read_slang --unroll-limit 100000 -D SYNTHESIS -D FR_FEC_LANES=2 -I rtl rtl/fr_pkg.sv rtl/fr_fec_pkg.sv rtl/fr_ram_1r1w.sv fakeregfile_128x64.v rtl/fr_fec_correct.sv --top fr_fec_correct
script cut.ys
rename fr_fec_correct gate
read_verilog -formal first_reset.v
script equiv.ys

[file harness.v]
module harness (
    input clk,
    input rst_n
);
  wire       data_first;
  wire       data_valid;
  wire       reading;
  wire [3:0] read_index;
  wire       count_valid;
  wire       count_last;
  reg        loaded;

  equiv equiv (
      .clk        (clk),
      .rst_n      (rst_n),
      .data_first (data_first),
      .data_valid (data_valid),
      .reading    (reading),
      .read_index (read_index),
      .count_valid(count_valid),
      .count_last (count_last)
  );

  first_reset first_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // First word of a pair read since reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) loaded <= 1'b0;
    else if (data_first) loaded <= 1'b1;
  end

  always @* begin
    if (rst_n && !loaded) begin
      assert (!data_valid || data_first);
      assert (!reading || read_index == 4'd0 || data_first);
      assert (!count_valid);
      assert (!count_last);
    end
  end
endmodule

[file cut.ys]
# The data delay is cut at its ports. Its inputs are compared as outputs, and
# its read data is one free input of both copies.
expose -input w:u_delay.read_data
expose w:u_delay.read_enable w:u_delay.read_address w:u_delay.write_enable w:u_delay.write_address w:u_delay.write_data

# Read schedule, for the harness
expose w:data_first w:data_valid w:reading w:read_index w:count_valid w:count_last

[file qualified.txt]
equiv.pair_correctable=loaded
equiv.unit_bits=equiv.count_valid_gold
equiv.unit_symbols=equiv.count_valid_gold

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
