// Staging codeword reader

module anf_stage_reader
  import anf_pkg::*;
#(
    parameter int unsigned ROW_AW = 11,
    parameter int unsigned ROW_W  = 1024
) (
    input  logic              clk,
    input  logic              rst_n,
    // codeword to read, eight rows from start_row
    input  logic              start_valid,
    output logic              start_ready,
    input  logic [ROW_AW-1:0] start_row,
    // array side
    output logic              row_valid,
    input  logic              row_ready,
    output logic [ROW_AW-1:0] row_addr,
    input  logic              row_rsp_valid,
    input  logic [ ROW_W-1:0] row_rsp_data,
    // beats out
    output logic              beat_valid,
    input  logic              beat_ready,
    output logic [DATA_W-1:0] beat_data,
    output logic [       4:0] beat_index,
    output logic              beat_last
);

  localparam int unsigned ROWS_PER_CW = 8;
  localparam int unsigned BEATS_PER_ROW = ROW_W / DATA_W;
  localparam int unsigned BUFFER_ROWS = 2;

  logic              active;
  logic [ROW_AW-1:0] base_row;
  logic [       3:0] rows_issued;
  logic [       1:0] rows_held;
  logic [       4:0] beats_sent;
  logic [ ROW_W-1:0] buffer       [BUFFER_ROWS];
  logic              write_slot;
  logic              read_slot;
  logic              issue;
  logic              beat_take;
  logic              row_done;
  logic              buffer_ready;
  logic [       1:0] rows_landed;

  assign start_ready = !active;

  // Keep at most two rows in flight or held
  assign row_valid = active && rows_issued != 4'(ROWS_PER_CW) && rows_held != 2'(BUFFER_ROWS);
  assign row_addr = base_row + ROW_AW'(rows_issued);
  assign issue = row_valid && row_ready;

  assign beat_valid = active && buffer_ready;
  assign beat_data = buffer[read_slot][beat_index[1:0]*DATA_W+:DATA_W];
  assign beat_index = beats_sent;
  assign beat_last = beats_sent == 5'd31;
  assign beat_take = beat_valid && beat_ready;
  assign row_done = beat_take && beat_index[1:0] == 2'(BEATS_PER_ROW - 1);

  // Rows count as held from the grant, data lands one cycle later
  assign buffer_ready = rows_landed != 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active      <= 1'b0;
      base_row    <= '0;
      rows_issued <= '0;
      rows_held   <= '0;
      rows_landed <= '0;
      beats_sent  <= '0;
      write_slot  <= 1'b0;
      read_slot   <= 1'b0;
    end else begin
      if (start_valid && start_ready) begin
        active      <= 1'b1;
        base_row    <= start_row;
        rows_issued <= '0;
        beats_sent  <= '0;
      end

      if (issue) begin
        rows_issued <= rows_issued + 4'd1;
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
        if (beat_last) begin
          active <= 1'b0;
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
  beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_ready |=> beat_valid);
  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) row_rsp_valid |-> active);
`endif

endmodule
