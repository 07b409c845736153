// Randomizer, QC-LDPC encoder and stripe accumulation

module anf_enc_core
  import anf_pkg::*;
  import anf_ldpc_pkg::*;
#(
    parameter  int unsigned ENTRIES = 4 * CW_PER_DIE_WL,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // Information beats 0 to 31, with their codeword's set-up on every beat
    input logic               beat_valid,
    input logic [        4:0] beat_index,
    input logic [ DATA_W-1:0] beat_data,
    input logic [       63:0] beat_seed,
    input logic               beat_send,
    input logic               beat_accumulate,
    input logic               beat_overwrite,
    input logic               beat_source,
    input logic               beat_pass_end,
    input logic [ENTRY_W-1:0] beat_entry,
    input logic [   CH_W-1:0] beat_channel,
    input logic               beat_buffer,

    // Tag of the codeword held for its parity
    input logic              tag_valid,
    input logic [LDPC_Z-1:0] tag_data,

    // Channel buffer writes
    output logic              body_write,
    output logic [  CH_W-1:0] body_channel,
    output logic              body_buffer,
    output logic [       4:0] body_word,
    output logic [DATA_W-1:0] body_data,
    output logic              tail_write,
    output logic [  CH_W-1:0] tail_channel,
    output logic              tail_buffer,
    output logic [       1:0] tail_word,
    output logic [DATA_W-1:0] tail_data,
    output logic              complete,
    output logic [  CH_W-1:0] complete_channel,
    output logic              complete_buffer,

    // Last codeword of an XOR-out pass written to the accumulators
    output logic            pass_folded,
    output logic [CH_W-1:0] pass_channel,

    // Accumulator reads from outside, only while no codeword is in the pipeline
    output logic               idle,
    input  logic               ext_body_read,
    input  logic [ENTRY_W+4:0] ext_body_addr,
    output logic [ DATA_W-1:0] ext_body_data,
    input  logic               ext_tag_read,
    input  logic [ENTRY_W-1:0] ext_tag_addr,
    output logic [ LDPC_Z-1:0] ext_tag_data
);

  localparam int unsigned Z = LDPC_Z;
  localparam int unsigned ROWS = LDPC_ROWS;
  localparam int unsigned BODY_BEATS = 32;
  localparam int unsigned COLUMNS_PER_BEAT = DATA_W / Z;
  localparam int unsigned TAG_COLUMN = LDPC_INFO_COLUMNS - 1;
  localparam int unsigned PARITY_FIRST = LDPC_INFO_COLUMNS;
  localparam int unsigned STATE_W = 64;
  localparam logic [4:0] LAST_BEAT = 5'(BODY_BEATS - 1);

  typedef logic [ROWS-1:0][Z-1:0] rows_t;

  typedef struct packed {
    logic               send;
    logic               accumulate;
    logic               overwrite;
    logic               source;
    logic               pass_end;
    logic [ENTRY_W-1:0] entry;
    logic [CH_W-1:0]    channel;
    logic               buffer;
  } context_t;

  typedef enum logic [2:0] {
    FIN_IDLE,
    FIN_TAG,
    FIN_MIX,
    FIN_FOLD,
    FIN_WRITE
  } finish_state_e;

  function automatic int circulant_shift(logic [2:0] row, int column);
    if (column >= LDPC_INFO_COLUMNS) begin
      return -1;
    end
    return LDPC_SHIFT[int'(row)][column];
  endfunction

  function automatic logic [Z-1:0] rotate_down(logic [Z-1:0] x, int shift);
    return Z'({x, x} >> shift);
  endfunction

  context_t                           beat_context;

  // Randomizer
  logic          [STATE_W-1:0]        random_state;
  logic          [STATE_W-1:0]        random_skipped;
  logic          [STATE_W-1:0]        random_stepped;
  logic          [STATE_W-1:0]        tag_state;
  logic          [ DATA_W-1:0]        mask;
  logic          [      Z-1:0]        tag_mask;

  // Stage 0, after the accumulator read
  logic                               s0_valid;
  logic          [        4:0]        s0_index;
  logic          [ DATA_W-1:0]        s0_data;
  context_t                           s0_context;
  logic          [ DATA_W-1:0]        s0_plain;

  // Stage 1, randomized
  logic                               s1_valid;
  logic          [        4:0]        s1_index;
  logic          [ DATA_W-1:0]        s1_random;
  context_t                           s1_context;

  // Row sums of the running codeword and of the held codeword
  rows_t                              partial;
  rows_t                              partial_update;
  rows_t                              hold;
  context_t                           hold_context;
  logic          [        6:0][Z-1:0] parity;

  // Tag and parity of the held codeword
  finish_state_e                      finish_state;
  logic          [        1:0]        finish_step;
  logic          [      Z-1:0]        tag_plain;
  logic          [      Z-1:0]        tag_random;
  logic          [      Z-1:0]        tag_column;

  // Accumulators
  logic                               body_read;
  logic          [ENTRY_W+4:0]        body_read_addr;
  logic          [ DATA_W-1:0]        body_read_data;
  logic                               body_acc_write;
  logic          [ DATA_W-1:0]        body_acc_data;
  logic                               tag_read;
  logic          [      Z-1:0]        tag_read_data;
  logic                               tag_acc_write;
  logic          [      Z-1:0]        tag_acc_data;

  assign beat_context = '{
          send: beat_send,
          accumulate: beat_accumulate,
          overwrite: beat_overwrite,
          source: beat_source,
          pass_end: beat_pass_end,
          entry: beat_entry,
          channel: beat_channel,
          buffer: beat_buffer
      };

  // Step the randomizer, loading the seed on beat 0
  always_comb begin
    for (int i = 0; i < STATE_W; i++) begin
      random_skipped[i] = ^(RANDOMIZER_JUMP_1024[i] & beat_seed);
      random_stepped[i] = ^(RANDOMIZER_JUMP_256[i] & random_state);
    end
    for (int i = 0; i < DATA_W; i++) begin
      mask[i] = ^(RANDOMIZER_OUTPUT[i] & random_state);
    end
    for (int i = 0; i < Z; i++) begin
      tag_mask[i] = ^(RANDOMIZER_OUTPUT[i] & tag_state);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      random_state <= '0;
    end else if (beat_valid) begin
      random_state <= (beat_index == '0) ? random_skipped : random_stepped;
    end
  end

  // Keep the tag position when the last information beat passes
  always_ff @(posedge clk) begin
    if (s0_valid && s0_index == LAST_BEAT) begin
      tag_state <= random_stepped;
    end
  end

  // Read the accumulator as the beat enters
  assign body_read      = beat_valid && (beat_source || (beat_accumulate && !beat_overwrite));
  assign body_read_addr = {beat_entry, beat_index};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      s1_valid <= 1'b0;
    end else begin
      s0_valid <= beat_valid;
      s1_valid <= s0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      s0_index   <= beat_index;
      s0_data    <= beat_data;
      s0_context <= beat_context;
    end
    if (s0_valid) begin
      s1_index   <= s0_index;
      s1_random  <= s0_plain ^ mask;
      s1_context <= s0_context;
    end
  end

  // Accumulate plain information, a parity codeword reads it back
  assign s0_plain       = s0_context.source ? body_read_data : s0_data;
  assign body_acc_write = s0_valid && s0_context.accumulate;
  assign body_acc_data  = s0_context.overwrite ? s0_plain : s0_plain ^ body_read_data;

  anf_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(ENTRIES * BODY_BEATS)
  ) body_accumulator (
      .clk       (clk),
      .write     (body_acc_write),
      .write_addr({s0_context.entry, s0_index}),
      .write_data(body_acc_data),
      .read      (body_read || ext_body_read),
      .read_addr (ext_body_read ? ext_body_addr : body_read_addr),
      .read_data (body_read_data)
  );

  assign ext_body_data = body_read_data;

  // Fold two circulant columns into the row sums
  always_comb begin
    partial_update = '0;
    for (int r = 0; r < ROWS; r++) begin
      for (int k = 0; k < COLUMNS_PER_BEAT; k++) begin
        int shift;
        shift = circulant_shift(3'(r), int'(s1_index) * COLUMNS_PER_BEAT + k);
        if (shift >= 0) begin
          partial_update[r] = partial_update[r] ^ rotate_down(s1_random[k*Z+:Z], shift);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      partial <= (s1_index == '0 ? '0 : partial) ^ partial_update;
    end
  end

  // Information words to the channel buffer
  assign body_write    = s1_valid && s1_context.send;
  assign body_channel  = s1_context.channel;
  assign body_buffer   = s1_context.buffer;
  assign body_word     = s1_index;
  assign body_data     = s1_random;

  // Tag accumulator, read when the tag arrives and written a cycle later
  assign tag_read      = finish_state == FIN_TAG && tag_valid;
  assign tag_plain     = hold_context.source ? tag_read_data : tag_column;
  assign tag_acc_write = finish_state == FIN_MIX && hold_context.accumulate;
  assign tag_acc_data  = hold_context.overwrite ? tag_plain : tag_plain ^ tag_read_data;

  anf_ram_1r1w #(
      .WIDTH(Z),
      .DEPTH(ENTRIES)
  ) tag_accumulator (
      .clk       (clk),
      .write     (tag_acc_write),
      .write_addr(hold_context.entry),
      .write_data(tag_acc_data),
      .read      (tag_read || ext_tag_read),
      .read_addr (ext_tag_read ? ext_tag_addr : hold_context.entry),
      .read_data (tag_read_data)
  );

  assign ext_tag_data = tag_read_data;

  assign tag_random   = tag_plain ^ tag_mask;

  // Solve the dual diagonal by accumulation
  always_comb begin
    logic [Z-1:0] sum;
    logic [Z-1:0] chain;
    sum = '0;
    for (int r = 0; r < ROWS; r++) begin
      sum = sum ^ hold[r];
    end
    chain = '0;
    parity[0] = sum;
    for (int r = 0; r < ROWS - 1; r++) begin
      int shift;
      shift = LDPC_SHIFT[r][PARITY_FIRST];
      chain = chain ^ hold[r];
      if (shift >= 0) begin
        chain = chain ^ rotate_down(sum, shift);
      end
      parity[r+1] = chain;
    end
  end

  // Finish the held codeword: tag column, then parity words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_state <= FIN_IDLE;
      finish_step  <= '0;
      complete     <= 1'b0;
    end else begin
      complete <= 1'b0;
      case (finish_state)
        FIN_IDLE: begin
          if (s1_valid && s1_index == LAST_BEAT) begin
            finish_state <= FIN_TAG;
          end
        end
        FIN_TAG: begin
          if (tag_valid) begin
            finish_state <= FIN_MIX;
          end
        end
        FIN_MIX: finish_state <= FIN_FOLD;
        FIN_FOLD: begin
          finish_step  <= '0;
          finish_state <= hold_context.send ? FIN_WRITE : FIN_IDLE;
        end
        FIN_WRITE: begin
          finish_step <= finish_step + 2'd1;
          if (finish_step == 2'd3) begin
            finish_state <= FIN_IDLE;
            complete     <= 1'b1;
          end
        end
        default: finish_state <= FIN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (finish_state == FIN_IDLE && s1_valid && s1_index == LAST_BEAT) begin
      hold         <= partial ^ partial_update;
      hold_context <= s1_context;
    end
    if (finish_state == FIN_TAG && tag_valid) begin
      tag_column <= tag_data;
    end else if (finish_state == FIN_MIX) begin
      tag_column <= tag_random;
    end
    if (finish_state == FIN_FOLD) begin
      for (int r = 0; r < ROWS; r++) begin
        int shift;
        shift = LDPC_SHIFT[r][TAG_COLUMN];
        if (shift >= 0) begin
          hold[r] <= hold[r] ^ rotate_down(tag_column, shift);
        end
      end
    end
  end

  // Report the pass after its last tag write, which follows every body write of the codeword
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_folded  <= 1'b0;
      pass_channel <= '0;
    end else begin
      pass_folded  <= tag_acc_write && hold_context.pass_end;
      pass_channel <= hold_context.channel;
    end
  end

  // Nothing left to write to the accumulators
  assign idle = !s0_valid && !s1_valid && finish_state != FIN_TAG && finish_state != FIN_MIX;

  // Tag and parity words 32 to 35
  assign tail_write = finish_state == FIN_WRITE;
  assign tail_channel = hold_context.channel;
  assign tail_buffer = hold_context.buffer;
  assign tail_word = finish_step;
  assign complete_channel = hold_context.channel;
  assign complete_buffer = hold_context.buffer;

  always_comb begin
    case (finish_step)
      2'd0: tail_data = {parity[0], tag_column};
      2'd1: tail_data = {parity[2], parity[1]};
      2'd2: tail_data = {parity[4], parity[3]};
      default: tail_data = {parity[6], parity[5]};
    endcase
  end

`ifndef SYNTHESIS
  hold_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s1_index == LAST_BEAT |-> finish_state == FIN_IDLE);
  tag_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tag_valid |-> finish_state == FIN_TAG);
  outside_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ext_body_read && (beat_valid || s0_valid)) && !(ext_tag_read && (tag_read || tag_acc_write)));
  pass_end_accumulates :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_pass_end |-> beat_accumulate && !beat_send && !beat_source);
  entry_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> int'(beat_entry) < ENTRIES);
`endif

endmodule
