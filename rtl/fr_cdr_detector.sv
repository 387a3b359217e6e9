// ============================================================================
// fr_cdr_detector.sv
// Mueller-Muller phase detector summed over the word
// ============================================================================

module fr_cdr_detector
  import fr_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  decision_word_t                    in_decision,
    input  z_word_t                           in_z,
    input  err_word_t                         in_err,
    input  logic                              in_nrz,
    output logic                              out_valid,
    output logic signed    [    DETECT_W-1:0] out_sum,
    output logic           [OPEN_COUNT_W-1:0] out_open,
    output logic                              out_nrz
);

  // |t_i| stays below 2^11 even for full-scale 9-bit z, so the word sum fits
  // DETECT_W bits exactly.
  localparam int TERM_W = 12;
  localparam int OPEN_LIMIT = 12;
  localparam int OPEN_GROUP = (SYMBOLS < 16) ? SYMBOLS : 16;
  localparam int OPEN_GROUPS = (SYMBOLS + OPEN_GROUP - 1) / OPEN_GROUP;
  localparam int GROUP_COUNT_W = $clog2(OPEN_GROUP + 1);

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic [DETECT_W-1:0] operand_t;
  typedef logic [GROUP_COUNT_W-1:0] group_count_t;

  // Operands left after each level of 3:2 compression
  function automatic int operand_count(input int level);
    int count;
    count = SYMBOLS;
    for (int index = 0; index < level; index++) begin
      count = (count / 3) * 2 + count % 3;
    end
    return count;
  endfunction

  function automatic int tree_levels();
    int levels;
    levels = 0;
    while (operand_count(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int TREE_LEVELS = tree_levels();

  // z times m(d), with m(d) = 2d - 3
  function automatic term_t weigh(input zsample_t z, input decision_t d);
    term_t single;
    term_t triple;
    single = term_t'(z);
    triple = single + (single <<< 1);
    case (d)
      2'd0:    weigh = -triple;
      2'd1:    weigh = -single;
      2'd2:    weigh = single;
      default: weigh = triple;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Carried history
  // --------------------------------------------------------------------------
  zsample_t  last_z;
  decision_t last_decision;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_z        <= '0;
      last_decision <= '0;
    end else if (in_valid) begin
      last_z        <= in_z[SYMBOLS-1];
      last_decision <= in_decision[SYMBOLS-1];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: per-symbol terms and open eye flags
  // --------------------------------------------------------------------------
  term_t [SYMBOLS-1:0] term;
  logic  [SYMBOLS-1:0] open_eye;

  always_comb begin
    zsample_t  previous_z;
    decision_t previous_decision;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      previous_z = (symbol == 0) ? last_z : in_z[symbol-1];
      previous_decision = (symbol == 0) ? last_decision : in_decision[symbol-1];
      term[symbol] = weigh(in_z[symbol], previous_decision) -
          weigh(previous_z, in_decision[symbol]);
      open_eye[symbol] = ($signed(in_err[symbol]) > -err_t'(OPEN_LIMIT)) &&
          ($signed(in_err[symbol]) < err_t'(OPEN_LIMIT));
    end
  end

  logic                stage1_valid;
  term_t [SYMBOLS-1:0] stage1_term;
  logic  [SYMBOLS-1:0] stage1_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage1_term <= term;
    stage1_open <= open_eye;
  end

  // --------------------------------------------------------------------------
  // Stage 2: carry-save tree and group counts
  // --------------------------------------------------------------------------
  // Every operand is sign-extended to DETECT_W bits and the tree works modulo
  // 2^DETECT_W, so carries out of the top bit are dropped.
  for (genvar level = 0; level <= TREE_LEVELS; level++) begin : g_level
    localparam int COUNT = operand_count(level);

    operand_t operand[COUNT];

    if (level == 0) begin : g_leaf
      for (genvar symbol = 0; symbol < SYMBOLS; symbol++) begin : g_symbol
        assign operand[symbol] = operand_t'(stage1_term[symbol]);
      end
    end else begin : g_compress
      localparam int PREVIOUS = operand_count(level - 1);
      localparam int ADDERS = PREVIOUS / 3;

      for (genvar adder = 0; adder < ADDERS; adder++) begin : g_adder
        operand_t first;
        operand_t second;
        operand_t third;

        assign first = g_level[level-1].operand[3*adder];
        assign second = g_level[level-1].operand[3*adder+1];
        assign third = g_level[level-1].operand[3*adder+2];
        assign operand[2*adder] = first ^ second ^ third;
        assign operand[2*adder+1] = ((first & second) | (first & third) | (second & third)) << 1;
      end

      for (genvar index = 0; index < PREVIOUS % 3; index++) begin : g_pass
        assign operand[2*ADDERS+index] = g_level[level-1].operand[3*ADDERS+index];
      end
    end
  end

  group_count_t [OPEN_GROUPS-1:0] group_count;

  always_comb begin
    for (int group = 0; group < OPEN_GROUPS; group++) begin
      group_count[group] = '0;
      for (int index = 0; index < OPEN_GROUP; index++) begin
        if (group * OPEN_GROUP + index < SYMBOLS) begin
          group_count[group] += group_count_t'(stage1_open[group*OPEN_GROUP+index]);
        end
      end
    end
  end

  logic                           stage2_valid;
  operand_t                       stage2_sum;
  operand_t                       stage2_carry;
  group_count_t [OPEN_GROUPS-1:0] stage2_group_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage2_sum         <= g_level[TREE_LEVELS].operand[0];
    stage2_carry       <= g_level[TREE_LEVELS].operand[1];
    stage2_group_count <= group_count;
  end

  // --------------------------------------------------------------------------
  // Stage 3: final add and open count
  // --------------------------------------------------------------------------
  logic [OPEN_COUNT_W-1:0] open_count;

  always_comb begin
    open_count = '0;
    for (int group = 0; group < OPEN_GROUPS; group++) begin
      open_count += OPEN_COUNT_W'(stage2_group_count[group]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_sum  <= stage2_sum + stage2_carry;
    out_open <= open_count;
  end

  // --------------------------------------------------------------------------
  // Line code
  // --------------------------------------------------------------------------
  // The line code of each word travels beside its sum to the loop, where it
  // picks the guards, because an APPLY moves the active mode while older words
  // are still in flight.
  logic stage1_nrz;
  logic stage2_nrz;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_nrz <= 1'b0;
      stage2_nrz <= 1'b0;
      out_nrz    <= 1'b0;
    end else begin
      stage1_nrz <= in_nrz;
      stage2_nrz <= stage1_nrz;
      out_nrz    <= stage2_nrz;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SYMBOLS >= 3)
    else $error("fr_cdr_detector needs at least three symbols");
  end

  function automatic logic signed [31:0] word_sum(input term_t [SYMBOLS-1:0] terms);
    word_sum = 0;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      word_sum += 32'(terms[symbol]);
    end
  endfunction

  // Reference sums of the word three edges back, and a flag that is set once
  // three edges have passed since reset released
  localparam int CHECK_DEPTH = 3;

  logic signed [31:0] sum_reference  [CHECK_DEPTH];
  logic        [31:0] open_reference [CHECK_DEPTH];
  logic               valid_reference[CHECK_DEPTH];
  logic               nrz_reference  [CHECK_DEPTH];
  logic        [ 1:0] edges_released;
  logic               released;

  always_ff @(posedge clk) begin
    sum_reference[0]   <= word_sum(term);
    open_reference[0]  <= 32'($countones(open_eye));
    valid_reference[0] <= in_valid;
    nrz_reference[0]   <= in_nrz;
    for (int index = 1; index < CHECK_DEPTH; index++) begin
      sum_reference[index]   <= sum_reference[index-1];
      open_reference[index]  <= open_reference[index-1];
      valid_reference[index] <= valid_reference[index-1];
      nrz_reference[index]   <= nrz_reference[index-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_released <= '0;
    end else if (edges_released != 2'(CHECK_DEPTH)) begin
      edges_released <= edges_released + 1'b1;
    end
  end

  assign released = edges_released == 2'(CHECK_DEPTH);

  logic [Z_W+1:0] history;

  assign history = {last_z, last_decision};

  a_history_held :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |=> $stable(history));

  a_sum_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      released && out_valid |-> 32'(out_sum) == sum_reference[CHECK_DEPTH-1]);

  a_open_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      released && out_valid |-> 32'(out_open) == open_reference[CHECK_DEPTH-1]);

  a_nrz_with_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      released && out_valid |-> out_nrz == nrz_reference[CHECK_DEPTH-1]);

  a_three_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
      released |-> out_valid == valid_reference[CHECK_DEPTH-1]);
`endif

endmodule
