// Channel codeword buffers

module anf_enc_out
  import anf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Encoder side
    input  logic              claim,
    output logic              claim_ready,
    input  logic              write,
    input  logic [       5:0] write_word,
    input  logic [DATA_W-1:0] write_data,
    input  logic              complete,

    // Channel side
    output logic         cw_valid,
    input  logic         cw_ready,
    output anf_cw_beat_t cw
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned WORDS = CW_BITS / DATA_W;
  localparam int unsigned WORD_BEATS = DATA_W / PHY_W;
  localparam int unsigned BEAT_W = $clog2(BEATS_PER_CW);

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
  logic                        read;
  logic          [        6:0] read_addr;
  logic          [ DATA_W-1:0] read_data;
  logic                        advance;

  assign claim_ready = buffer_state[write_pointer] == BUF_FREE;

  // Buffer ownership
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
        buffer_state[!write_pointer] <= BUF_FULL;
      end
      if (advance && beat == BEAT_W'(BEATS_PER_CW - 1)) begin
        buffer_state[read_pointer] <= BUF_FREE;
      end
    end
  end

  // Two codewords of 36 words
  anf_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(BUFFERS * 64)
  ) memory (
      .clk       (clk),
      .write     (write),
      .write_addr({!write_pointer, write_word}),
      .write_data(write_data),
      .read      (read),
      .read_addr (read_addr),
      .read_data (read_data)
  );

  // Serialize the oldest full buffer
  assign advance  = send_state == TX_SEND && cw_ready;
  assign cw_valid = send_state == TX_SEND;
  assign cw.data  = read_data[beat[2:0]*PHY_W+:PHY_W];
  assign cw.last  = beat == BEAT_W'(BEATS_PER_CW - 1);

  always_comb begin
    read      = 1'b0;
    read_addr = {read_pointer, 6'd0};
    if (send_state == TX_START) begin
      read = 1'b1;
    end else if (advance && beat[2:0] == 3'(WORD_BEATS - 1) && !cw.last) begin
      read      = 1'b1;
      read_addr = {read_pointer, 6'(beat[BEAT_W-1:3] + 1'b1)};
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
  write_into_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      write |-> buffer_state[!write_pointer] == BUF_FILLING);
  words_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> write_word < 6'(WORDS));
`endif

endmodule
