// Die context held ops and staging grant

module anf_dsched_die_held
  import anf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic skip,
    input logic [OP_W-1:0] push_op,
    input logic unpush,
    input logic out_sent,
    input logic out_done,
    output logic free_valid,
    input logic free_ready,
    output logic [OP_W-1:0] free_op,
    output logic empty,
    output logic room,
    output logic out_room,
    output logic out_busy,
    input logic request_taken,
    input logic grant_valid,
    input logic [STG_SLOT_W-1:0] grant_slot,
    input logic spare_take,
    output logic grant_owed,
    output logic spare_valid,
    output logic [STG_SLOT_W-1:0] spare_slot
);

  // Ops taken from a group and not yet freed, and data outs sent and not done
  localparam int unsigned HELD_OPS = 4;
  localparam int unsigned HELD_W = 2;
  localparam int unsigned OUT_IN_FLIGHT = 2;

  logic [  OP_W-1:0] held_op       [HELD_OPS];
  logic [  HELD_W:0] held_count;
  logic [HELD_W-1:0] held_head;
  logic [HELD_W-1:0] held_tail;
  logic [  HELD_W:0] held_freeable;
  logic [       1:0] out_in_flight;
  logic              out_free;
  logic              grant_spare;

  // Free ops in pop order, a skipped op as soon as every op before it is free
  assign free_valid = held_freeable != '0;
  assign out_free = free_valid && free_ready;
  assign free_op = held_op[held_head];
  assign empty = held_count == '0 && !push;
  assign room = held_count < (HELD_W + 1)'(HELD_OPS - 1);
  assign out_room = out_in_flight != 2'(OUT_IN_FLIGHT);
  assign out_busy = out_in_flight != '0;
  assign grant_spare = grant_valid && grant_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count    <= '0;
      held_head     <= '0;
      held_tail     <= '0;
      held_freeable <= '0;
      out_in_flight <= '0;
      grant_owed    <= 1'b0;
      spare_valid   <= 1'b0;
    end else begin
      // Track the ops of the group from their pop to their free. A displaced op
      // is the last one pushed and leaves again, because it goes back to the pool.
      if (push) begin
        held_tail <= held_tail + 1'b1;
      end else if (unpush) begin
        held_tail <= held_tail - 1'b1;
      end
      held_freeable <= held_freeable + (HELD_W + 1)'(skip || out_done) - (HELD_W + 1)'(out_free);
      if (out_free) begin
        held_head <= held_head + 1'b1;
      end
      held_count <= held_count + (HELD_W + 1)'(push) - (HELD_W + 1)'(out_free)
          - (HELD_W + 1)'(unpush);
      out_in_flight <= out_in_flight + 2'(out_sent) - 2'(out_done);

      // Keep the grant of a host op aside until the op takes it
      if (request_taken) begin
        grant_owed <= 1'b1;
      end else if (grant_spare) begin
        grant_owed <= 1'b0;
      end
      if (grant_spare) begin
        spare_valid <= 1'b1;
      end else if (spare_take) begin
        spare_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      held_op[held_tail] <= push_op;
    end
    if (grant_spare) begin
      spare_slot <= grant_slot;
    end
  end

`ifndef SYNTHESIS
  out_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) out_done |-> out_in_flight != '0);
  held_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) held_count <= (HELD_W + 1)'(HELD_OPS));
  unpush_held :
  assert property (@(posedge clk) disable iff (!rst_n) unpush |-> held_count != '0 && !push);
  one_grant_owed :
  assert property (@(posedge clk) disable iff (!rst_n) request_taken |-> !grant_owed && !spare_valid);
`endif

endmodule
