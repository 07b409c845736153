// Timed-out read marks

module anf_alloc_mark
  import anf_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    output logic in_ready,
    input logic [BLOCK_W-1:0] in_block,
    input logic [DIE_W-1:0] in_die,
    output logic out_valid,
    input logic out_ready,
    output logic [BLOCK_W-1:0] out_block,
    output logic [DIE_W-1:0] out_die
);

  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic [DIE_W-1:0]   die;
  } mark_t;

  mark_t                       in_mark;
  mark_t                       out_mark;
  mark_t                       last_mark;
  logic                        repeat_mark;
  logic                        queue_ready;
  logic  [$clog2(DEPTH+1)-1:0] count;

  // Drop a mark equal to the newest queued one. Every codeword of a failed
  // page arrives with the same block and die, and setting a pending bit twice
  // changes nothing.
  assign in_mark.block = in_block;
  assign in_mark.die = in_die;
  assign repeat_mark = count != '0 && in_mark == last_mark;
  assign in_ready = repeat_mark || queue_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_mark <= '0;
    end else if (in_valid && queue_ready && !repeat_mark) begin
      last_mark <= in_mark;
    end
  end

  anf_fifo #(
      .T(mark_t),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid && !repeat_mark),
      .in_ready(queue_ready),
      .in_data(in_mark),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_mark),
      .count(count)
  );

  assign out_block = out_mark.block;
  assign out_die   = out_mark.die;

`ifndef SYNTHESIS
  out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_mark
  ));
`endif

endmodule
