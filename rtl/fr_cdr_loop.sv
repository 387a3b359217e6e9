// ============================================================================
// fr_cdr_loop.sv
// Second-order loop filter, rotation vote and lock
// ============================================================================

module fr_cdr_loop
  import fr_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            dp_rst_n,
    input  logic                            loop_enable,
    input  code_t                           manual_code,
    input  logic        [      SHIFT_W-1:0] kp,
    input  logic        [      SHIFT_W-1:0] ki,
    input  logic        [    FD_STEP_W-1:0] fd_step,
    input  logic        [   OPEN_MIN_W-1:0] open_min,
    input  logic                            ki_open,
    input  logic        [ LOCK_WORDS_W-1:0] lock_words,
    input  logic        [ VOTE_WORDS_W-1:0] vote_words,
    input  logic        [CLOSE_WORDS_W-1:0] close_words,
    input  logic                            detect_valid,
    input  logic signed [     DETECT_W-1:0] detect_sum,
    input  logic        [ OPEN_COUNT_W-1:0] detect_open,
    output logic        [      PHASE_W-1:0] phase,
    output logic        [       FREQ_W-1:0] freq,
    output logic                            locked
);

  localparam int FREQ_TO_PHASE = 7;
  localparam int FREQ_SUM_W = FREQ_W + 2;
  localparam int CLOSED_RUN_W = CLOSE_WORDS_W;

  typedef logic signed [PHASE_W-1:0] phase_step_t;
  typedef logic signed [FREQ_SUM_W-1:0] freq_sum_t;
  typedef logic [LOCK_WORDS_W-1:0] run_t;

  localparam freq_sum_t FREQ_MAX = freq_sum_t'(2 ** (FREQ_W - 1) - 1);
  localparam freq_sum_t FREQ_MIN = -freq_sum_t'(2 ** (FREQ_W - 1));

  // --------------------------------------------------------------------------
  // Rotation vote
  // --------------------------------------------------------------------------
  logic                    word_open;
  logic                    word_negative;
  logic                    eye_inside;
  logic                    entry_negative;
  logic                    exit_negative;
  run_t                    open_run;
  logic [CLOSED_RUN_W-1:0] closed_run;
  logic                    vote_fires;
  logic                    vote_counts;
  logic                    vote_up;
  logic                    vote_down;
  run_t                    open_run_next;

  assign word_open = OPEN_MIN_W'(detect_open) >= open_min;
  assign word_negative = detect_sum < 0;
  // A written 0 acts as 1. The run also ends once it has reached a length
  // that a lower CLOSE_WORDS written during it no longer allows.
  logic [CLOSED_RUN_W-1:0] closed_last;
  logic                    exit_sign;

  assign closed_last = (close_words == '0) ? '0 : close_words - 1'b1;
  assign vote_fires = detect_valid && eye_inside && !word_open && closed_run >= closed_last;

  // The first closed word of a run gives the exit sign, also when it fires
  assign exit_sign = (closed_run == '0) ? word_negative : exit_negative;
  // Only a passage of at least VOTE_WORDS open words, short of a lock, votes
  assign vote_counts = vote_fires && open_run >= run_t'(vote_words) && open_run < lock_words;
  assign vote_up = vote_counts && entry_negative && !exit_sign;
  assign vote_down = vote_counts && !entry_negative && exit_sign;
  assign open_run_next = (open_run < lock_words) ? open_run + 1'b1 : lock_words;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      eye_inside     <= 1'b0;
      entry_negative <= 1'b0;
      exit_negative  <= 1'b0;
      open_run       <= '0;
      closed_run     <= '0;
    end else if (!loop_enable) begin
      eye_inside     <= 1'b0;
      entry_negative <= 1'b0;
      exit_negative  <= 1'b0;
      open_run       <= '0;
      closed_run     <= '0;
    end else if (detect_valid) begin
      if (!eye_inside) begin
        if (word_open) begin
          eye_inside     <= 1'b1;
          entry_negative <= word_negative;
          open_run       <= run_t'(1);
          closed_run     <= '0;
        end
      end else if (word_open) begin
        closed_run <= '0;
        open_run   <= open_run_next;
      end else begin
        if (closed_run == '0) begin
          exit_negative <= word_negative;
        end
        if (vote_fires) begin
          eye_inside <= 1'b0;
          open_run   <= '0;
          closed_run <= '0;
        end else begin
          closed_run <= closed_run + 1'b1;
        end
      end
    end
  end

  assign locked = eye_inside && open_run >= lock_words;

  // --------------------------------------------------------------------------
  // Proportional and integral terms
  // --------------------------------------------------------------------------
  phase_step_t                shifted_kp;
  logic signed [DETECT_W-1:0] shifted_ki;
  logic                       integrate;
  phase_step_t                proportional;
  freq_sum_t                  integral;
  freq_sum_t                  vote_bits;
  logic                       vote_carry;

  // PHASE wraps, so the upper bits of the proportional term drop out
  assign shifted_kp   = phase_step_t'(detect_sum >>> kp);
  assign shifted_ki   = detect_sum >>> ki;
  assign proportional = detect_valid ? shifted_kp : '0;

  // With KI_OPEN a closed word leaves the integral alone
  assign integrate    = detect_valid && (!ki_open || word_open);
  assign integral     = integrate ? freq_sum_t'(shifted_ki) : '0;

  // A down vote adds the complement of FD_STEP and a carry into bit 0, so no
  // negation sits ahead of the FREQ adder.
  always_comb begin
    vote_bits = '0;
    if (entry_negative && !exit_sign) begin
      vote_bits = freq_sum_t'(fd_step);
    end else if (!entry_negative && exit_sign) begin
      vote_bits = ~freq_sum_t'(fd_step);
    end
  end

  assign vote_carry = !entry_negative && exit_sign;

  // --------------------------------------------------------------------------
  // Phase and frequency
  // --------------------------------------------------------------------------
  // The FREQ sum is a carry-save step and a parallel-prefix add, saturated

  // The carry out of the top bit is dropped, because every sum fits 22 bits
  function automatic freq_sum_t add_three(input freq_sum_t first, input freq_sum_t second,
                                          input freq_sum_t third, input logic carry_in);
    freq_sum_t sum_bits;
    logic [FREQ_SUM_W-2:0] majority;
    sum_bits  = first ^ second ^ third;
    majority  = (FREQ_SUM_W - 1)'((first & second) | (first & third) | (second & third));
    add_three = freq_sum_t'(prefix_add(PREFIX_W'(sum_bits), PREFIX_W'({majority, carry_in})));
  endfunction

  // In range when the two guard bits equal the sign of the 20-bit result
  function automatic logic [FREQ_W-1:0] saturate(input freq_sum_t sum);
    logic [FREQ_SUM_W-FREQ_W:0] upper;
    upper = sum[FREQ_SUM_W-1:FREQ_W-1];
    if (upper == '0 || upper == '1) begin
      saturate = sum[FREQ_W-1:0];
    end else if (sum[FREQ_SUM_W-1]) begin
      saturate = FREQ_W'(FREQ_MIN);
    end else begin
      saturate = FREQ_W'(FREQ_MAX);
    end
  endfunction

  logic signed [ FREQ_W-1:0] freq_signed;
  freq_sum_t                 freq_wide;
  logic        [PHASE_W-1:0] phase_free;
  logic        [PHASE_W-1:0] phase_next;
  freq_sum_t                 freq_voted;
  freq_sum_t                 freq_kept;
  logic        [ FREQ_W-1:0] freq_next;

  assign freq_signed = $signed(freq);
  assign freq_wide   = freq_sum_t'(freq_signed);
  assign phase_free  = phase + PHASE_W'(phase_step_t'(freq_signed >>> FREQ_TO_PHASE));
  assign phase_next  = phase_free + PHASE_W'(proportional);

  // The vote takes as long to settle as the adder, so the sums with and
  // without FD_STEP are both formed and the vote only picks one of them.
  assign freq_voted  = add_three(freq_wide, integral, vote_bits, vote_carry);
  assign freq_kept   = add_three(freq_wide, integral, '0, 1'b0);
  assign freq_next   = saturate(vote_counts ? freq_voted : freq_kept);

  // PHASE takes the system reset only and holds through a datapath reset, so
  // dp_rst_n acts here as a load enable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
    end else if (dp_rst_n) begin
      if (loop_enable) begin
        phase <= phase_next;
      end else begin
        phase <= {manual_code, PHASE_FRAC'(0)};
      end
    end
  end

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      freq <= '0;
    end else if (loop_enable) begin
      freq <= freq_next;
    end else begin
      freq <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Values of the edge before, for the checks that span one update
  logic [     PHASE_W-1:0] manual_phase_before;
  logic [     PHASE_W-1:0] phase_free_before;
  logic [LOCK_WORDS_W-1:0] lock_words_before;
  logic                    run_grows;

  always_ff @(posedge clk) begin
    manual_phase_before <= {manual_code, PHASE_FRAC'(0)};
    phase_free_before   <= phase_free;
    lock_words_before   <= lock_words;
  end

  assign run_grows = dp_rst_n && loop_enable && detect_valid && eye_inside && word_open;

  a_datapath_reset_with_system :
  assert property (@(posedge clk) !rst_n |-> !dp_rst_n);

  a_phase_held_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !dp_rst_n |=> $stable(phase));

  a_phase_manual :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_rst_n && !loop_enable |=> phase == manual_phase_before && freq == '0);

  a_phase_loop :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_rst_n && loop_enable && !detect_valid |=> phase == phase_free_before);

  a_one_vote :
  assert property (@(posedge clk) disable iff (!dp_rst_n) !(vote_up && vote_down));

  a_vote_long_passage :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      vote_up || vote_down |-> open_run >= run_t'(vote_words));

  a_closed_run_short :
  assert property (@(posedge clk) disable iff (!dp_rst_n) closed_run != '1);

  a_outside_clear :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      !eye_inside |-> open_run == '0 && closed_run == '0);

  a_run_bounded :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      run_grows |=> open_run <= lock_words_before);

  // The carry-save sums equal the plain sum, saturated
  freq_sum_t              reference_integral;
  freq_sum_t              reference_vote;
  freq_sum_t              reference_sum;
  logic      [FREQ_W-1:0] reference_next;

  always_comb begin
    reference_integral = '0;
    if (detect_valid && !(ki_open && !word_open)) begin
      reference_integral = freq_sum_t'(shifted_ki);
    end
    reference_vote = '0;
    if (vote_up) begin
      reference_vote = freq_sum_t'(fd_step);
    end else if (vote_down) begin
      reference_vote = -freq_sum_t'(fd_step);
    end
    reference_sum = freq_wide + reference_integral + reference_vote;
    if (reference_sum > FREQ_MAX) begin
      reference_next = FREQ_W'(FREQ_MAX);
    end else if (reference_sum < FREQ_MIN) begin
      reference_next = FREQ_W'(FREQ_MIN);
    end else begin
      reference_next = FREQ_W'(reference_sum);
    end
  end

  a_freq_exact :
  assert property (@(posedge clk) disable iff (!dp_rst_n) freq_next == reference_next);
`endif

endmodule
