// Valid-count update order

module anf_alloc_count_order
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             count_in_valid,
    output logic             count_in_ready,
    input  anf_alloc_count_t count_in,
    input  logic             done_count_valid,
    output logic             done_count_ready,
    input  anf_alloc_count_t done_count,
    output logic             sb_count_valid,
    input  logic             sb_count_ready,
    output anf_alloc_count_t sb_count
);

  logic                                   count_q_valid;
  anf_alloc_count_t                       count_q;
  // The queue level is not needed, a full queue shows as count_in_ready low
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [$clog2(DEPTH+1)-1:0] count_q_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue the increments of sent jobs
  anf_fifo #(
      .T(anf_alloc_count_t),
      .DEPTH(DEPTH)
  ) u_count_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(count_in_valid),
      .in_ready(count_in_ready),
      .in_data(count_in),
      .out_valid(count_q_valid),
      .out_ready(sb_count_ready),
      .out_data(count_q),
      .count(count_q_count)
  );

  // Let queued increments pass ahead of completion decrements
  assign sb_count_valid = count_q_valid || done_count_valid;
  assign sb_count = count_q_valid ? count_q : done_count;
  assign done_count_ready = sb_count_ready && !count_q_valid;

`ifndef SYNTHESIS
  done_count_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_count_valid && !done_count_ready |=> done_count_valid);
`endif

endmodule
