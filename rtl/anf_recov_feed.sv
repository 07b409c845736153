// Recovery raw rows and decoder feed

module anf_recov_feed
  import anf_pkg::*;
  import anf_recov_pkg::*;
#(
    parameter  int unsigned CONTEXTS  = 8,
    parameter  int unsigned DECODERS  = 1,
    localparam int unsigned DECODER_W = (DECODERS <= 1) ? 1 : $clog2(DECODERS)
) (
    input logic clk,
    input logic rst_n,

    // Rows of a read into a context
    input logic                            write,
    input anf_recov_rows_e                 write_rows,
    input logic            [  RECOV_W-1:0] write_context,
    input logic            [          3:0] write_row,
    input logic            [RAW_ROW_W-1:0] write_data,

    // Work for the decoder
    input  logic           request_valid,
    input  anf_recov_job_t request,
    output logic           request_room,

    // Decoder input
    output logic                       ms_in_valid,
    input  logic                       ms_in_ready,
    output anf_ms_in_t                 ms_in,
    output logic                       level3,
    output logic       [DECODER_W-1:0] feed_decoder,

    // Jobs as they start, a decoder job on a free decoder
    output logic                           start,
    output anf_recov_job_t                 start_job,
    output logic           [DECODER_W-1:0] start_decoder,
    input  logic           [ DECODERS-1:0] decoder_free,
    input  logic                           fail_room,

    output logic level2_attempt
);

  localparam int unsigned CONTEXT_W = (CONTEXTS <= 1) ? 1 : $clog2(CONTEXTS);
  localparam int unsigned RAM_DEPTH = CONTEXTS * 16;
  localparam int unsigned PARTS = RAW_ROW_W / MS_BEAT_W;
  localparam int unsigned PART_W = $clog2(PARTS);
  localparam int unsigned ROW_INDEX_W = $clog2(RAW_ROWS);

  logic                             waiting_valid;
  anf_recov_job_t                   waiting;
  logic                             job_room;
  logic                             feeding;
  logic           [  CONTEXT_W-1:0] feed_context;
  logic           [ROW_INDEX_W-1:0] feed_row;
  logic           [     PART_W-1:0] feed_part;
  logic                             feed_last;
  logic                             read;
  logic                             read_strobes;
  logic           [  CONTEXT_W+3:0] read_addr;
  logic           [  RAW_ROW_W-1:0] hard_data;
  logic           [  RAW_ROW_W-1:0] lower_data;
  logic           [  RAW_ROW_W-1:0] upper_data;

  // Hold the requests in arrival order, one per context at most
  anf_fifo #(
      .T(anf_recov_job_t),
      .DEPTH(CONTEXTS)
  ) u_requests (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(request_valid),
      .in_ready(request_room),
      .in_data(request),
      .out_valid(waiting_valid),
      .out_ready(start),
      .out_data(waiting),
      .count()
  );

  // Start the oldest request once the previous load has ended, on the lowest free decoder
  always_comb begin
    start_decoder = '0;
    for (int index = DECODERS - 1; index >= 0; index--) begin
      if (decoder_free[index]) begin
        start_decoder = DECODER_W'(index);
      end
    end
  end

  assign job_room = (waiting.kind == JOB_FAIL) ? fail_room : decoder_free != '0;
  assign start = waiting_valid && job_room && !feeding;
  assign start_job = waiting;

  // Raw rows of the hard read and the two strobe reads
  assign read_addr = start ? {waiting.context_id[CONTEXT_W-1:0], 4'd0}
      : {feed_context, 4'(feed_row + 1'b1)};

  anf_ram_1r1w #(
      .WIDTH(RAW_ROW_W),
      .DEPTH(RAM_DEPTH)
  ) hard_rows (
      .clk       (clk),
      .write     (write && write_rows == ROWS_HARD),
      .write_addr({write_context[CONTEXT_W-1:0], write_row}),
      .write_data(write_data),
      .read      (read),
      .read_addr (read_addr),
      .read_data (hard_data)
  );

  anf_ram_1r1w #(
      .WIDTH(RAW_ROW_W),
      .DEPTH(RAM_DEPTH)
  ) lower_rows (
      .clk       (clk),
      .write     (write && write_rows == ROWS_LOWER),
      .write_addr({write_context[CONTEXT_W-1:0], write_row}),
      .write_data(write_data),
      .read      (read && read_strobes),
      .read_addr (read_addr),
      .read_data (lower_data)
  );

  anf_ram_1r1w #(
      .WIDTH(RAW_ROW_W),
      .DEPTH(RAM_DEPTH)
  ) upper_rows (
      .clk       (clk),
      .write     (write && write_rows == ROWS_UPPER),
      .write_addr({write_context[CONTEXT_W-1:0], write_row}),
      .write_data(write_data),
      .read      (read && read_strobes),
      .read_addr (read_addr),
      .read_data (upper_data)
  );

  // Feed four beats per stored row
  assign feed_last = feed_row == ROW_INDEX_W'(RAW_ROWS - 1) && feed_part == PART_W'(PARTS - 1);
  assign ms_in_valid = feeding;
  assign ms_in = '{
          level3: level3,
          hard: hard_data[feed_part*MS_BEAT_W+:MS_BEAT_W],
          strobe_low: level3 ? lower_data[feed_part*MS_BEAT_W+:MS_BEAT_W] : '0,
          strobe_high: level3 ? upper_data[feed_part*MS_BEAT_W+:MS_BEAT_W] : '0,
          last: feed_last
      };
  assign read = (start && waiting.kind != JOB_FAIL)
      || (ms_in_valid && ms_in_ready && feed_part == PART_W'(PARTS - 1) && !feed_last);
  assign read_strobes = start ? waiting.kind == JOB_SOFT : level3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feeding        <= 1'b0;
      level3         <= 1'b0;
      feed_context   <= '0;
      feed_row       <= '0;
      feed_part      <= '0;
      feed_decoder   <= '0;
      level2_attempt <= 1'b0;
    end else begin
      level2_attempt <= start && waiting.kind == JOB_LEVEL2;
      if (start && waiting.kind != JOB_FAIL) begin
        feeding      <= 1'b1;
        level3       <= waiting.kind == JOB_SOFT;
        feed_context <= waiting.context_id[CONTEXT_W-1:0];
        feed_decoder <= start_decoder;
        feed_row     <= '0;
        feed_part    <= '0;
      end else if (ms_in_valid && ms_in_ready) begin
        feed_part <= feed_part + 1'b1;
        if (feed_part == PART_W'(PARTS - 1)) begin
          feed_row <= feed_row + 1'b1;
          if (feed_last) begin
            feeding <= 1'b0;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  hold_ms_in :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_in_valid && !ms_in_ready |=> ms_in_valid && $stable(
      ms_in
  ));
  start_decoder_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && waiting.kind != JOB_FAIL |-> decoder_free[start_decoder]);
  request_taken :
  assert property (@(posedge clk) disable iff (!rst_n) request_valid |-> request_room);
  context_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!request_valid || 32'(request.context_id) < CONTEXTS)
      && (!write || 32'(write_context) < CONTEXTS));
`endif

endmodule
