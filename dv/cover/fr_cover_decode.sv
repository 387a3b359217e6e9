// ============================================================================
// fr_cover_decode.sv
// Cover points of the run-time modes on output words
// ============================================================================

module fr_cover_decode
  import fr_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     out_valid,
    input fr_mode_t out_mode
);

  // Mode of the last valid word, so a switch is seen across bubbles too
  fr_mode_t last_mode;
  logic     last_valid;
  logic     valid_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_mode <= '0;
      last_valid <= 1'b0;
      valid_before <= 1'b0;
    end else begin
      valid_before <= out_valid;
      if (out_valid) begin
        last_mode  <= out_mode;
        last_valid <= 1'b1;
      end
    end
  end

  // Modes on valid words
  c_mode_pam4 :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_mode.nrz);

  c_mode_nrz :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_mode.nrz);

  c_mode_slicer :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_mode.mlse);

  c_mode_mlse :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_mode.mlse);

  c_mode_gray_off :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_mode.gray);

  c_mode_gray_on :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_mode.gray);

  c_mode_precode_off :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_mode.precode);

  c_mode_precode_on :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_mode.precode);

  // Switches between two valid words on consecutive edges
  logic switching;

  assign switching = out_valid && last_valid && valid_before;

  c_switch_to_nrz :
  cover property (@(posedge clk) disable iff (!rst_n) switching && !last_mode.nrz && out_mode.nrz);

  c_switch_to_pam4 :
  cover property (@(posedge clk) disable iff (!rst_n) switching && last_mode.nrz && !out_mode.nrz);

  c_switch_to_mlse :
  cover property (@(posedge clk) disable iff (!rst_n)
      switching && !last_mode.mlse && out_mode.mlse);

  c_switch_to_slicer :
  cover property (@(posedge clk) disable iff (!rst_n)
      switching && last_mode.mlse && !out_mode.mlse);

  c_switch_gray_on :
  cover property (@(posedge clk) disable iff (!rst_n)
      switching && !last_mode.gray && out_mode.gray);

  c_switch_gray_off :
  cover property (@(posedge clk) disable iff (!rst_n)
      switching && last_mode.gray && !out_mode.gray);

  c_switch_precode_on :
  cover property (@(posedge clk) disable iff (!rst_n)
      switching && !last_mode.precode && out_mode.precode);

  c_switch_precode_off :
  cover property (@(posedge clk) disable iff (!rst_n)
      switching && last_mode.precode && !out_mode.precode);

endmodule
