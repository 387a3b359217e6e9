// ============================================================================
// hist_checker.sv
// Reference bins and checks of the eye histogram
// ============================================================================

module hist_checker
  import fr_pkg::*;
#(
    parameter  int RAM_DEPTH = 128,
    parameter  int COUNT_W   = HIST_BIN_W,
    localparam int OFFSETS   = 2 * RAM_DEPTH,
    localparam int OFFSET_W  = $clog2(OFFSETS),
    localparam int WORD_W    = $clog2(RAM_DEPTH)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          dp_rst_n,
    input  logic                          in_valid,
    input  decision_word_t                in_decision,
    input  z_word_t                       in_z,
    input  logic                          run,
    input  logic                          clear,
    input  fr_hist_read_t                 read_request,
    input  fr_hist_data_t                 read_response,
    input  logic                          busy,
    output logic                          pending,
    output logic                          walking,
    output logic           [  WORD_W-1:0] walk_word,
    output logic                          entered,
    output logic           [OFFSET_W+1:0] entered_bin,
    output logic                          counting,
    output logic           [OFFSET_W+1:0] counting_bin
);

  // --------------------------------------------------------------------------
  // Bins
  // --------------------------------------------------------------------------
  // A RAM shallower than the product's 128 words keeps the low bits of the
  // offset sat8(z) + 128, so the reference folds its bins the same way.
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [OFFSET_W-1:0] offset_t;

  typedef struct packed {
    decision_t level;
    offset_t   offset;
  } bin_t;

  function automatic offset_t offset_of(input zsample_t z);
    int value;
    value = int'(z);
    if (value > 127) begin
      value = 127;
    end else if (value < -128) begin
      value = -128;
    end
    offset_of = offset_t'(value + 128);
  endfunction

  function automatic bin_t requested_bin(input fr_hist_read_t request);
    requested_bin.level  = request.bin[HIST_BIN_IDX_W-1-:$bits(decision_t)];
    requested_bin.offset = offset_t'(request.bin);
  endfunction

  // --------------------------------------------------------------------------
  // Sample slot
  // --------------------------------------------------------------------------
  logic [SYMBOL_IDX_W-1:0] slot;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      slot <= '0;
    end else if (in_valid) begin
      slot <= slot + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Samples in flight and clears
  // --------------------------------------------------------------------------
  // A sample enters at the edge of its word and is counted two edges later. A
  // clear pulse drops the sample that entered at the edge before it, and the
  // clear starts at the first edge with no sample left to count.
  bin_t sample_bin;
  logic enter;
  logic survives;
  logic walk_start;

  assign sample_bin = '{level: in_decision[slot], offset: offset_of(in_z[slot])};
  assign enter      = in_valid && run && !clear && !pending && !walking;
  assign survives   = entered && !clear;
  assign walk_start = (clear || pending) && !counting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending   <= 1'b1;
      walking   <= 1'b0;
      walk_word <= '0;
      entered   <= 1'b0;
      counting  <= 1'b0;
    end else begin
      entered  <= enter;
      counting <= survives;
      if (walk_start) begin
        pending   <= 1'b0;
        walking   <= 1'b1;
        walk_word <= WORD_W'(1);
      end else begin
        if (clear) begin
          pending <= 1'b1;
        end
        if (walking) begin
          walk_word <= walk_word + 1'b1;
          if (int'(walk_word) == RAM_DEPTH - 1) begin
            walking <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    entered_bin  <= sample_bin;
    counting_bin <= entered_bin;
  end

  // --------------------------------------------------------------------------
  // Reference counts
  // --------------------------------------------------------------------------
  // Every bin reads zero from the start of a clear, and no sample is counted
  // until the walk has ended.
  count_t [LEVELS*OFFSETS-1:0] shadow;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (walk_start) begin
        shadow <= '0;
      end else if (counting && shadow[counting_bin] != '1) begin
        shadow[counting_bin] <= shadow[counting_bin] + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Bin reads
  // --------------------------------------------------------------------------
  logic read_pending;
  bin_t read_bin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else begin
      read_pending <= read_request.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_request.valid) begin
      read_bin <= requested_bin(read_request);
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // Each check is one clocked expression, so the same text runs in the
  // simulator and in the proof.
  a_read_when_idle :
  assert property (@(posedge clk) !rst_n || !read_request.valid || (!run && !busy));

  a_busy :
  assert property (@(posedge clk) !rst_n ||
      busy == (survives || counting || clear || pending || walking));

  a_response_in_next_clock :
  assert property (@(posedge clk) !rst_n || read_response.valid == read_pending);

  a_bin_count :
  assert property (@(posedge clk) !rst_n || !read_pending ||
      read_response.data == HIST_BIN_W'(shadow[read_bin]));

endmodule
