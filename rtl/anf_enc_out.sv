// Channel codeword buffers

module anf_enc_out
  import anf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Encoder side
    input  logic              claim,
    output logic              claim_ready,
    output logic              claim_buffer,
    input  logic              body_write,
    input  logic              body_buffer,
    input  logic [       4:0] body_word,
    input  logic [DATA_W-1:0] body_data,
    input  logic              tail_write,
    input  logic              tail_buffer,
    input  logic [       1:0] tail_word,
    input  logic [DATA_W-1:0] tail_data,
    input  logic              complete,
    input  logic              complete_buffer,

    // Channel side
    output logic         cw_valid,
    input  logic         cw_ready,
    output anf_cw_beat_t cw
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned BODY_WORDS = 32;
  localparam int unsigned TAIL_WORDS = CW_BITS / DATA_W - BODY_WORDS;
  localparam int unsigned WORD_BEATS = DATA_W / PHY_W;
  localparam int unsigned BEAT_W = $clog2(BEATS_PER_CW);
  localparam int unsigned WORD_W = BEAT_W - $clog2(WORD_BEATS);

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_FILLING,
    BUF_FULL
  } buffer_state_e;

  typedef enum logic [1:0] {
    TX_IDLE,
    TX_START,
    TX_SEND
  } send_state_e;

  buffer_state_e [BUFFERS-1:0] buffer_state;
  logic                        write_pointer;
  logic                        read_pointer;
  send_state_e                 send_state;
  logic          [ BEAT_W-1:0] beat;
  logic          [ WORD_W-1:0] word;
  logic                        read;
  logic          [ WORD_W-1:0] read_word;
  logic                        read_tail;
  logic          [ DATA_W-1:0] body_read_data;
  logic          [ DATA_W-1:0] tail_read_data;
  logic          [ DATA_W-1:0] read_data;
  logic                        advance;

  assign claim_ready  = buffer_state[write_pointer] == BUF_FREE;
  assign claim_buffer = write_pointer;

  // Buffer ownership, claimed and completed in the same order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_state  <= {BUFFERS{BUF_FREE}};
      write_pointer <= 1'b0;
    end else begin
      if (claim && claim_ready) begin
        buffer_state[write_pointer] <= BUF_FILLING;
        write_pointer               <= !write_pointer;
      end
      if (complete) begin
        buffer_state[complete_buffer] <= BUF_FULL;
      end
      if (advance && cw.last) begin
        buffer_state[read_pointer] <= BUF_FREE;
      end
    end
  end

  // Information words 0 to 31 and the tag and parity words 32 to 35 have
  // their own arrays, so a codeword's tail can be written while the next
  // codeword's information streams in
  anf_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(BUFFERS * BODY_WORDS)
  ) body (
      .clk       (clk),
      .write     (body_write),
      .write_addr({body_buffer, body_word}),
      .write_data(body_data),
      .read      (read && !read_word[WORD_W-1]),
      .read_addr ({read_pointer, read_word[4:0]}),
      .read_data (body_read_data)
  );

  anf_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(BUFFERS * TAIL_WORDS)
  ) tail (
      .clk       (clk),
      .write     (tail_write),
      .write_addr({tail_buffer, tail_word}),
      .write_data(tail_data),
      .read      (read && read_word[WORD_W-1]),
      .read_addr ({read_pointer, read_word[1:0]}),
      .read_data (tail_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_tail <= 1'b0;
    end else if (read) begin
      read_tail <= read_word[WORD_W-1];
    end
  end

  assign read_data = read_tail ? tail_read_data : body_read_data;

  // Serialize the oldest full buffer
  assign word      = beat[BEAT_W-1:$clog2(WORD_BEATS)];
  assign advance   = send_state == TX_SEND && cw_ready;
  assign cw_valid  = send_state == TX_SEND;
  assign cw.data   = read_data[beat[2:0]*PHY_W+:PHY_W];
  assign cw.last   = beat == BEAT_W'(BEATS_PER_CW - 1);

  always_comb begin
    read      = 1'b0;
    read_word = '0;
    if (send_state == TX_START) begin
      read = 1'b1;
    end else if (advance && beat[2:0] == 3'(WORD_BEATS - 1) && !cw.last) begin
      read      = 1'b1;
      read_word = word + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_state   <= TX_IDLE;
      beat         <= '0;
      read_pointer <= 1'b0;
    end else begin
      case (send_state)
        TX_IDLE: begin
          if (buffer_state[read_pointer] == BUF_FULL) begin
            send_state <= TX_START;
            beat       <= '0;
          end
        end
        TX_START: send_state <= TX_SEND;
        TX_SEND: begin
          if (advance) begin
            beat <= beat + 1'b1;
            if (cw.last) begin
              send_state   <= TX_IDLE;
              read_pointer <= !read_pointer;
            end
          end
        end
        default:  send_state <= TX_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  hold_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      cw_valid && !cw_ready |=> cw_valid && $stable(
      cw
  ));
  body_into_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      body_write |-> buffer_state[body_buffer] == BUF_FILLING);
  tail_into_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_write |-> buffer_state[tail_buffer] == BUF_FILLING);
  complete_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete |-> buffer_state[complete_buffer] == BUF_FILLING);
`endif

endmodule
