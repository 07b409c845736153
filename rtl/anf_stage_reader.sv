// Staging codeword reader

module anf_stage_reader
  import anf_pkg::*;
#(
    parameter int unsigned ROW_AW = 11,
    parameter int unsigned ROW_W  = 1024
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // codeword to read, eight rows from start_row
    input  logic                  start_valid,
    output logic                  start_ready,
    input  logic [    ROW_AW-1:0] start_row,
    input  logic                  start_release,
    // array side
    output logic                  row_valid,
    input  logic                  row_ready,
    output logic [    ROW_AW-1:0] row_addr,
    input  logic                  row_rsp_valid,
    input  logic [     ROW_W-1:0] row_rsp_data,
    // beats out
    output logic                  beat_valid,
    input  logic                  beat_ready,
    output logic [    DATA_W-1:0] beat_data,
    output logic [           4:0] beat_index,
    output logic                  beat_last,
    // slot release after the last beat of its last codeword
    output logic                  free_valid,
    output logic [STG_SLOT_W-1:0] free_slot
);

  localparam int unsigned ROWS_PER_CW = STG_ROWS_PER_CW;
  localparam int unsigned ROW_CW_AW = $clog2(ROWS_PER_CW);
  localparam int unsigned BEATS_PER_ROW = ROW_W / DATA_W;
  localparam int unsigned BUFFER_ROWS = 2;
  localparam int unsigned CW_OPEN = 2;

  typedef struct packed {
    logic [STG_SLOT_W-1:0] stg_slot;
    logic                  release_slot;
  } open_cw_t;

  logic                     issue_active;
  logic     [   ROW_AW-1:0] issue_base;
  logic     [ROW_CW_AW-1:0] rows_issued;
  logic     [          1:0] rows_held;
  logic     [          1:0] rows_landed;
  logic     [          4:0] beats_sent;
  logic     [    ROW_W-1:0] buffer       [BUFFER_ROWS];
  logic                     write_slot;
  logic                     read_slot;
  logic                     start_take;
  logic                     issue;
  logic                     issue_end;
  logic                     beat_take;
  logic                     row_done;
  logic                     open_room;
  logic                     open_valid;
  open_cw_t                 open_head;

  // Take the next codeword once the rows of the last one are all granted
  assign start_ready = !issue_active && open_room;
  assign start_take  = start_valid && start_ready;

  // Codewords accepted and not yet drained, oldest first
  anf_fifo #(
      .T(open_cw_t),
      .DEPTH(CW_OPEN)
  ) u_open (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(start_take),
      .in_ready(open_room),
      .in_data('{stg_slot: start_row[ROW_AW-1-:STG_SLOT_W], release_slot: start_release}),
      .out_valid(open_valid),
      .out_ready(beat_take && beat_last),
      .out_data(open_head),
      .count()
  );

  // Keep at most two rows in flight or held, across codeword boundaries
  assign row_valid  = issue_active && rows_held != 2'(BUFFER_ROWS);
  assign row_addr   = issue_base + ROW_AW'(rows_issued);
  assign issue      = row_valid && row_ready;
  assign issue_end  = issue && rows_issued == ROW_CW_AW'(ROWS_PER_CW - 1);

  // Rows count as held from the grant, data lands one cycle later
  assign beat_valid = rows_landed != 2'd0;
  assign beat_data  = buffer[read_slot][beat_index[1:0]*DATA_W+:DATA_W];
  assign beat_index = beats_sent;
  assign beat_last  = beats_sent == 5'd31;
  assign beat_take  = beat_valid && beat_ready;
  assign row_done   = beat_take && beat_index[1:0] == 2'(BEATS_PER_ROW - 1);

  assign free_valid = beat_take && beat_last && open_head.release_slot;
  assign free_slot  = open_head.stg_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_base   <= '0;
      rows_issued  <= '0;
      rows_held    <= '0;
      rows_landed  <= '0;
      beats_sent   <= '0;
      write_slot   <= 1'b0;
      read_slot    <= 1'b0;
    end else begin
      if (start_take) begin
        issue_active <= 1'b1;
        issue_base   <= start_row;
        rows_issued  <= '0;
      end else if (issue) begin
        rows_issued <= rows_issued + 1'b1;
        if (issue_end) begin
          issue_active <= 1'b0;
        end
      end

      rows_held   <= rows_held + 2'(issue) - 2'(row_done);
      rows_landed <= rows_landed + 2'(row_rsp_valid) - 2'(row_done);

      if (row_rsp_valid) begin
        write_slot <= !write_slot;
      end

      if (beat_take) begin
        beats_sent <= beats_sent + 5'd1;
        if (row_done) begin
          read_slot <= !read_slot;
        end
      end
    end
  end

  // Capture returned rows
  always_ff @(posedge clk) begin
    if (row_rsp_valid) begin
      buffer[write_slot] <= row_rsp_data;
    end
  end

`ifndef SYNTHESIS
  no_overfill :
  assert property (@(posedge clk) disable iff (!rst_n) rows_held <= 2'(BUFFER_ROWS));
  landed_within_held :
  assert property (@(posedge clk) disable iff (!rst_n) rows_landed <= rows_held);
  beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready |=> beat_valid && $stable(
      beat_data
  ) && $stable(
      beat_index
  ));
  beats_have_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> open_valid);
  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) row_rsp_valid |-> rows_held > rows_landed);
  start_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !start_ready |=> start_valid && $stable(
      start_row
  ) && $stable(
      start_release
  ));
`endif

endmodule
