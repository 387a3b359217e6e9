// ============================================================================
// fr_hist.sv
// Per-level eye histogram over four RAMs
// ============================================================================

module fr_hist
  import fr_pkg::*;
#(
    parameter type read_t = fr_pkg::fr_hist_read_t,
    parameter type data_t = fr_pkg::fr_hist_data_t,
    parameter int RAM_DEPTH = 128,
    parameter int COUNT_W = HIST_BIN_W
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           dp_rst_n,
    input  logic           in_valid,
    input  decision_word_t in_decision,
    input  z_word_t        in_z,
    input  logic           run,
    input  logic           clear,
    input  read_t          read_request,
    output data_t          read_response,
    output logic           busy
);

  localparam int RAMS = LEVELS;
  localparam int RAM_WIDTH = 2 * COUNT_W;
  localparam int WORD_ADDR_W = $clog2(RAM_DEPTH);
  localparam int Z_INDEX_W = 8;
  localparam int SOURCE_W = $clog2(RAMS + 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [RAM_WIDTH-1:0] ram_word_t;
  typedef logic [WORD_ADDR_W-1:0] word_address_t;

  // Bin 256*d + sat8(z) + 128, with the decision picking the RAM
  typedef struct packed {
    decision_t            level;
    logic [Z_INDEX_W-1:0] offset;
  } bin_index_t;

  typedef struct packed {
    decision_t     level;
    word_address_t word;
    logic          half;
  } bin_t;

  function automatic logic [Z_INDEX_W-1:0] z_index(input zsample_t z);
    logic [Z_INDEX_W-1:0] saturated;
    if (z[Z_W-1] != z[Z_W-2]) begin
      saturated = {z[Z_W-1], {(Z_INDEX_W - 1) {~z[Z_W-1]}}};
    end else begin
      saturated = z[Z_INDEX_W-1:0];
    end
    z_index = {~saturated[Z_INDEX_W-1], saturated[Z_INDEX_W-2:0]};
  endfunction

  // A RAM shallower than 128 words keeps the low bits of the offset
  function automatic bin_t make_bin(input decision_t level, input logic [Z_INDEX_W-1:0] offset);
    make_bin = bin_t'({level, offset[WORD_ADDR_W:0]});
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

  bin_t sample_bin;

  assign sample_bin = make_bin(in_decision[slot], z_index(in_z[slot]));

  // --------------------------------------------------------------------------
  // Clear control
  // --------------------------------------------------------------------------
  logic                   clear_pending;
  logic                   clear_running;
  word_address_t          clear_address;
  logic                   clear_start;
  logic                   clear_write;
  word_address_t          clear_write_address;
  logic                   entry;

  logic                   entry_valid;
  logic                   entry_live;
  bin_t                   entry_bin;
  logic                   update_valid;
  bin_t                   update_bin;
  logic                   update_bypass;
  logic          [RAMS:0] update_source;

  // The command arrives in the clock after the edge at which CLEAR lands, so
  // the sample taken at that edge is dropped here and never counted. No
  // sample can enter behind it, so only the update stage delays the start.
  assign entry_live          = entry_valid && !clear;
  assign entry               = in_valid && run && !clear && !clear_pending && !clear_running;
  assign clear_start         = (clear || clear_pending) && !update_valid;
  assign clear_write         = clear_start || clear_running;
  assign clear_write_address = clear_start ? '0 : clear_address;

  // A system reset leaves a clear pending, so the bins read zero once it ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pending <= 1'b1;
      clear_running <= 1'b0;
      clear_address <= '0;
    end else if (clear_start) begin
      clear_pending <= 1'b0;
      clear_running <= 1'b1;
      clear_address <= word_address_t'(1);
    end else begin
      if (clear) begin
        clear_pending <= 1'b1;
      end
      if (clear_running) begin
        clear_address <= clear_address + 1'b1;
        if (clear_address == '1) begin
          clear_running <= 1'b0;
        end
      end
    end
  end

  assign busy = entry_live || update_valid || clear || clear_pending || clear_running;

  // --------------------------------------------------------------------------
  // Entry stage
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
    end else begin
      entry_valid <= entry;
    end
  end

  always_ff @(posedge clk) begin
    entry_bin <= sample_bin;
  end

  // --------------------------------------------------------------------------
  // Read stage
  // --------------------------------------------------------------------------
  // The RAM returns the old word when the update ahead writes the same word at
  // the same edge. That write is the only one still in flight, so its word is
  // kept and chosen in place of the RAM data.
  bin_index_t request_index;
  bin_t       request_bin;
  logic       same_word;

  assign request_index = bin_index_t'(read_request.bin);
  assign request_bin   = make_bin(request_index.level, request_index.offset);
  assign same_word     = entry_bin.level == update_bin.level && entry_bin.word == update_bin.word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
    end else begin
      update_valid <= entry_live;
    end
  end

  // The source of the old word is decoded one stage early, which keeps the
  // buffered fan-out of a binary select off the path from the RAM.
  always_ff @(posedge clk) begin
    update_bin    <= entry_bin;
    update_source <= '0;
    if (update_valid && same_word) begin
      update_source[RAMS] <= 1'b1;
    end else begin
      update_source[SOURCE_W'(entry_bin.level)] <= 1'b1;
    end
  end

  assign update_bypass = update_source[RAMS];

  // --------------------------------------------------------------------------
  // RAMs
  // --------------------------------------------------------------------------
  logic          [RAMS-1:0] ram_read_enable;
  word_address_t            ram_read_address;
  ram_word_t     [RAMS-1:0] ram_read_data;
  logic          [RAMS-1:0] ram_write_enable;
  word_address_t            ram_write_address;
  ram_word_t                ram_write_data;
  ram_word_t                updated_word;

  assign ram_read_address  = read_request.valid ? request_bin.word : entry_bin.word;
  assign ram_write_address = clear_write ? clear_write_address : update_bin.word;
  assign ram_write_data    = clear_write ? '0 : updated_word;

  for (genvar level = 0; level < RAMS; level++) begin : g_ram
    assign ram_read_enable[level] =
        (read_request.valid && request_bin.level == decision_t'(level)) ||
        (entry_live && entry_bin.level == decision_t'(level));
    assign ram_write_enable[level] =
        clear_write || (update_valid && update_bin.level == decision_t'(level));

    fr_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(RAM_WIDTH)
    ) u_ram (
        .clk          (clk),
        .read_enable  (ram_read_enable[level]),
        .read_address (ram_read_address),
        .read_data    (ram_read_data[level]),
        .write_enable (ram_write_enable[level]),
        .write_address(ram_write_address),
        .write_data   (ram_write_data)
    );
  end

  // --------------------------------------------------------------------------
  // Update stage
  // --------------------------------------------------------------------------
  ram_word_t written_word;
  ram_word_t current_word;
  count_t    current_count;
  count_t    next_count;

  always_comb begin
    current_word = update_bypass ? written_word : '0;
    for (int level = 0; level < RAMS; level++) begin
      if (update_source[level]) begin
        current_word |= ram_read_data[level];
      end
    end
    current_count = current_word[update_bin.half*COUNT_W+:COUNT_W];
    next_count    = current_count;
    if (current_count != '1) begin
      next_count = count_t'(prefix_add(prefix_t'(current_count), prefix_t'(1)));
    end
    updated_word = current_word;
    updated_word[update_bin.half*COUNT_W+:COUNT_W] = next_count;
  end

  always_ff @(posedge clk) begin
    if (update_valid) begin
      written_word <= updated_word;
    end
  end

  // --------------------------------------------------------------------------
  // Bin reads
  // --------------------------------------------------------------------------
  logic      response_valid;
  decision_t response_level;
  logic      response_half;
  ram_word_t response_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid <= 1'b0;
    end else begin
      response_valid <= read_request.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_request.valid) begin
      response_level <= request_bin.level;
      response_half  <= request_bin.half;
    end
  end

  assign response_word = ram_read_data[response_level];

  always_comb begin
    read_response       = '0;
    read_response.valid = response_valid;
    if (response_valid) begin
      read_response.data = HIST_BIN_W'(response_word[response_half*COUNT_W+:COUNT_W]);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Values at the edge before
  logic          past_update_valid;
  decision_t     past_update_level;
  word_address_t past_update_word;
  ram_word_t     past_updated_word;

  always_ff @(posedge clk) begin
    past_update_valid <= update_valid;
    past_update_level <= update_bin.level;
    past_update_word  <= update_bin.word;
    past_updated_word <= updated_word;
  end

  // Checked conditions
  logic control_known;
  logic data_known;
  logic hit_by_last;

  assign control_known = !$isunknown({busy, read_response.valid});
  assign data_known = !$isunknown(read_response.data);
  assign hit_by_last = past_update_valid && past_update_level == update_bin.level &&
      past_update_word == update_bin.word;

  a_clear_starts_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_start |-> !entry_live && !update_valid);

  a_one_write_a_clock :
  assert property (@(posedge clk) disable iff (!rst_n) !(clear_write && update_valid));

  a_no_entry_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (clear_pending || clear_running) |-> !entry);

  // The write still in flight when a word is read is the one of the update
  // ahead, so the bypass is taken exactly when that update hit the same word.
  a_bypass_youngest :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |-> update_bypass == hit_by_last);

  a_bypass_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid && update_bypass |-> written_word == past_updated_word);

  a_read_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) read_request.valid |-> !run && !busy);

  a_read_single :
  assert property (@(posedge clk) disable iff (!rst_n) read_request.valid |=> !read_request.valid);

  a_clear_walk_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_running && clear_address == '1 && !clear_start |=> !clear_running);

  // Checked from the second edge, because the first one samples the state
  // from before any reset reached the flops.
  a_no_word_in_reset :
  assert property (@(posedge clk) 1'b1 |=> (!dp_rst_n |-> !in_valid));

  a_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |->
      next_count == ((current_count == '1) ? current_count : current_count + 1'b1));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      control_known && (!read_response.valid || data_known));
`endif

endmodule
