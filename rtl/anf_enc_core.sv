// Randomizer, QC-LDPC encoder and stripe accumulation

module anf_enc_core
  import anf_pkg::*;
  import anf_ldpc_pkg::*;
#(
    parameter int unsigned ACC_ADDR_W = 14
) (
    input logic clk,
    input logic rst_n,

    // Codeword start
    input logic                  start,
    input logic [          63:0] seed,
    input logic                  send,
    input logic                  accumulate,
    input logic                  overwrite,
    input logic [ACC_ADDR_W-1:0] acc_base,

    // Information beats, 33 per codeword
    input logic              beat_valid,
    input logic [       5:0] beat_index,
    input logic [DATA_W-1:0] beat_data,

    // Accumulator read for parity codewords
    input  logic                  source_read,
    input  logic [ACC_ADDR_W-1:0] source_addr,
    output logic [    DATA_W-1:0] source_data,

    // Channel buffer writes
    output logic              buffer_write,
    output logic [       5:0] buffer_word,
    output logic [DATA_W-1:0] buffer_data,
    output logic              complete,
    output logic              busy
);

  localparam int unsigned Z = LDPC_Z;
  localparam int unsigned ROWS = LDPC_ROWS;
  localparam int unsigned INFO_BEATS = (LDPC_INFO_BITS + DATA_W - 1) / DATA_W;
  localparam int unsigned COLUMNS_PER_BEAT = DATA_W / Z;
  localparam int unsigned PARITY_FIRST = LDPC_INFO_COLUMNS;
  localparam int unsigned ACC_DEPTH = 4 * CW_PER_DIE_WL * INFO_BEATS;

  typedef logic [ROWS-1:0][Z-1:0] rows_t;

  typedef enum logic [1:0] {
    CORE_IDLE,
    CORE_BEATS,
    CORE_PARITY
  } core_state_e;

  function automatic int circulant_shift(logic [2:0] row, logic [6:0] column);
    if (int'(column) >= LDPC_INFO_COLUMNS) begin
      return -1;
    end
    return LDPC_SHIFT[int'(row)][int'(column)];
  endfunction

  function automatic logic [Z-1:0] rotate_down(logic [Z-1:0] x, int shift);
    return Z'({x, x} >> shift);
  endfunction

  core_state_e                         state;
  logic                                keep_send;
  logic                                keep_accumulate;
  logic        [ACC_ADDR_W-1:0]        keep_base;
  logic        [           1:0]        parity_step;

  // Stage 1 registers
  logic                                s1_valid;
  logic        [           5:0]        s1_index;
  logic        [    DATA_W-1:0]        s1_plain;
  logic        [    DATA_W-1:0]        s1_random;
  logic        [    DATA_W-1:0]        mask;

  // Encoder state
  rows_t                               partial;
  rows_t                               partial_update;
  logic        [           6:0][Z-1:0] parity;
  logic        [         Z-1:0]        tag_column;

  // Accumulator
  logic                                acc_read;
  logic        [ACC_ADDR_W-1:0]        acc_read_addr;
  logic        [    DATA_W-1:0]        acc_read_data;
  logic                                acc_write;
  logic        [ACC_ADDR_W-1:0]        acc_write_addr;
  logic        [    DATA_W-1:0]        acc_write_data;

  assign busy = state != CORE_IDLE || s1_valid;

  // Randomize on entry
  anf_ldpc_rand randomizer (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (start),
      .seed   (seed),
      .advance(beat_valid),
      .mask   (mask)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_index  <= beat_index;
    s1_plain  <= beat_data;
    s1_random <= beat_data ^ mask;
  end

  // Accumulator memory, read one cycle ahead of the write
  assign acc_read       = source_read || (beat_valid && keep_accumulate);
  assign acc_read_addr  = source_read ? source_addr : keep_base + ACC_ADDR_W'(beat_index);
  assign acc_write      = s1_valid && keep_accumulate;
  assign acc_write_addr = keep_base + ACC_ADDR_W'(s1_index);
  assign acc_write_data = overwrite ? s1_plain : s1_plain ^ acc_read_data;
  assign source_data    = acc_read_data;

  anf_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(ACC_DEPTH)
  ) accumulator (
      .clk       (clk),
      .write     (acc_write),
      .write_addr(acc_write_addr),
      .write_data(acc_write_data),
      .read      (acc_read),
      .read_addr (acc_read_addr),
      .read_data (acc_read_data)
  );

  // Fold two circulant columns into the row sums
  always_comb begin
    partial_update = '0;
    for (int r = 0; r < ROWS; r++) begin
      for (int k = 0; k < COLUMNS_PER_BEAT; k++) begin
        int shift;
        shift = circulant_shift(3'(r), 7'(int'(s1_index) * COLUMNS_PER_BEAT + k));
        if (shift >= 0) begin
          partial_update[r] = partial_update[r] ^ rotate_down(s1_random[k*Z+:Z], shift);
        end
      end
    end
  end

  // Solve the dual diagonal by accumulation
  always_comb begin
    logic [Z-1:0] sum;
    logic [Z-1:0] chain;
    sum = '0;
    for (int r = 0; r < ROWS; r++) begin
      sum = sum ^ partial[r];
    end
    chain = '0;
    parity[0] = sum;
    for (int r = 0; r < ROWS - 1; r++) begin
      int shift;
      shift = LDPC_SHIFT[r][PARITY_FIRST];
      chain = chain ^ partial[r];
      if (shift >= 0) begin
        chain = chain ^ rotate_down(sum, shift);
      end
      parity[r+1] = chain;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= CORE_IDLE;
      keep_send       <= 1'b0;
      keep_accumulate <= 1'b0;
      keep_base       <= '0;
      parity_step     <= '0;
      complete        <= 1'b0;
    end else begin
      complete <= 1'b0;
      case (state)
        CORE_IDLE: begin
          if (start) begin
            state           <= CORE_BEATS;
            keep_send       <= send;
            keep_accumulate <= accumulate;
            keep_base       <= acc_base;
          end
        end
        CORE_BEATS: begin
          if (s1_valid && s1_index == 6'(INFO_BEATS - 1)) begin
            state       <= CORE_PARITY;
            parity_step <= '0;
          end
        end
        CORE_PARITY: begin
          parity_step <= parity_step + 2'd1;
          if (parity_step == 2'd3) begin
            state    <= CORE_IDLE;
            complete <= keep_send;
          end
        end
        default: state <= CORE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      partial <= '0;
    end else if (s1_valid) begin
      partial <= partial ^ partial_update;
    end
    if (s1_valid && s1_index == 6'(INFO_BEATS - 1)) begin
      tag_column <= s1_random[Z-1:0];
    end
  end

  // Write information words, then the parity words
  always_comb begin
    buffer_write = 1'b0;
    buffer_word  = s1_index;
    buffer_data  = s1_random;
    if (state == CORE_BEATS && s1_valid && s1_index != 6'(INFO_BEATS - 1)) begin
      buffer_write = keep_send;
    end else if (state == CORE_PARITY) begin
      buffer_write = keep_send;
      buffer_word  = 6'(INFO_BEATS - 1) + 6'(parity_step);
      case (parity_step)
        2'd0: buffer_data = {parity[0], tag_column};
        2'd1: buffer_data = {parity[2], parity[1]};
        2'd2: buffer_data = {parity[4], parity[3]};
        default: buffer_data = {parity[6], parity[5]};
      endcase
    end
  end

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == CORE_IDLE && !s1_valid);
  beats_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> state == CORE_BEATS);
  source_not_with_rmw :
  assert property (@(posedge clk) disable iff (!rst_n)
      source_read |-> !(keep_accumulate && beat_valid));
`endif

endmodule
