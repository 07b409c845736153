// Superblock table operations

module anf_alloc_ops
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter  int unsigned BLOCKS = 16,
    parameter  int unsigned DIES   = 8,
    localparam int unsigned ROW_W  = $clog2(BLOCKS)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               window_busy,
    input  logic               open_ok,
    input  logic               open_pick,
    output logic [STREAMS-1:0] open_ready,
    output logic [STREAMS-1:0] opened_valid,
    output logic [  ROW_W-1:0] opened_block,
    input  logic [STREAMS-1:0] close_valid,
    output logic [STREAMS-1:0] close_ready,
    output logic               close_pick,
    input  logic               grown_valid,
    output logic               grown_ready,
    input  logic [  ROW_W-1:0] grown_row,
    input  logic [  DIE_W-1:0] grown_die,
    input  logic               grown_timeout,
    input  logic               grown_full,
    output logic               grown_insert,
    input  logic               mark_valid,
    output logic               mark_ready,
    input  logic [  ROW_W-1:0] mark_row,
    input  logic [  DIE_W-1:0] mark_die,
    input  logic [  ROW_W-1:0] pool_head,
    output logic               pool_pop,
    input  logic               pending_write,
    input  logic [  ROW_W-1:0] pending_write_addr,
    input  logic [   DIES-1:0] pending_write_data,
    input  logic [   DIES-1:0] pending_read_data,
    output logic               op_req,
    output logic               op_grant,
    output logic               op_idle,
    output logic               op_serve,
    output logic               pending_update,
    output logic [  ROW_W-1:0] pending_block,
    output logic [   DIES-1:0] pending_row
);

  typedef enum logic [1:0] {
    OP_IDLE,
    OP_PENDING_DATA,
    OP_PENDING_WRITE
  } op_state_e;

  op_state_e               op_state;
  logic      [  DIE_W-1:0] pending_die;
  logic      [   DIES-1:0] pending_die_bit;
  logic                    pending_overwritten;
  logic      [STREAMS-1:0] opened_q;
  logic      [  ROW_W-1:0] opened_block_q;

  assign close_pick = close_valid[STREAM_HOST] ? STREAM_HOST : STREAM_GC;
  assign op_idle = op_state == OP_IDLE;
  assign op_req = op_idle ? (grown_valid || mark_valid || |close_valid || open_ok)
      : (op_state == OP_PENDING_WRITE);
  assign op_grant = op_req && !window_busy;
  assign op_serve = op_grant && op_idle;

  // Serve operations, grown defects first
  always_comb begin
    grown_ready  = 1'b0;
    grown_insert = 1'b0;
    mark_ready   = 1'b0;
    close_ready  = '0;
    open_ready   = '0;
    pool_pop     = 1'b0;
    if (op_serve) begin
      if (grown_valid) begin
        grown_ready  = 1'b1;
        grown_insert = !grown_full;
      end else if (mark_valid) begin
        mark_ready = 1'b1;
      end else if (|close_valid) begin
        close_ready[close_pick] = 1'b1;
      end else begin
        open_ready[open_pick] = 1'b1;
        pool_pop = 1'b1;
      end
    end
  end

  // Take any other write of the row while an update is between its read and its
  // write. An erase granted in that gap clears the row, and writing the old row
  // back would bring the cleared dies back into the new life of the superblock.
  assign pending_update = op_grant && op_state == OP_PENDING_WRITE;
  assign pending_overwritten = pending_write && !pending_update
      && pending_write_addr == pending_block;
  assign pending_die_bit = DIES'(1) << pending_die;

  // A failure that finds the grown-defect table full is kept in the pending row
  // instead. A die timeout goes into the pending row as well, and so does the die
  // of a timed-out read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_state       <= OP_IDLE;
      opened_q       <= '0;
      opened_block_q <= '0;
      pending_block  <= '0;
      pending_die    <= '0;
      pending_row    <= '0;
    end else begin
      opened_q <= open_ready;
      if (pool_pop) begin
        opened_block_q <= pool_head;
      end
      case (op_state)
        OP_IDLE: begin
          if (grown_ready && (grown_full || grown_timeout)) begin
            pending_block <= grown_row;
            pending_die   <= grown_die;
            op_state      <= OP_PENDING_DATA;
          end else if (mark_ready) begin
            pending_block <= mark_row;
            pending_die   <= mark_die;
            op_state      <= OP_PENDING_DATA;
          end
        end
        OP_PENDING_DATA: begin
          pending_row <= (pending_overwritten ? pending_write_data : pending_read_data)
              | pending_die_bit;
          op_state <= OP_PENDING_WRITE;
        end
        OP_PENDING_WRITE: begin
          if (op_grant) begin
            op_state <= OP_IDLE;
          end else if (pending_overwritten) begin
            pending_row <= pending_write_data | pending_die_bit;
          end
        end
        default: op_state <= OP_IDLE;
      endcase
    end
  end

  assign opened_valid = opened_q;
  assign opened_block = opened_block_q;

`ifndef SYNTHESIS
  one_served :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {grown_ready, mark_ready, |close_ready, |open_ready}
  ));
  pop_with_open :
  assert property (@(posedge clk) disable iff (!rst_n) pool_pop == |open_ready);
`endif

endmodule
