// Stripe record query testbench top

module anf_alloc_stripe_tb
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter bit FULL = 1'b0,
    localparam anf_cfg_t CFG = FULL ? ANF_CFG_FULL : ANF_CFG_CI
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [1:0] query_valid,
    output logic [1:0] query_ready,
    input anf_stripe_query_t [1:0] query,
    output logic [1:0] info_valid,
    output anf_stripe_info_t [1:0] info,
    input logic row_write,
    input logic [$clog2(CFG.blocks)-1:0] row_write_addr,
    input logic [CFG.channels*CFG.ces-1:0] row_write_data,
    input logic state_write,
    input logic [$clog2(CFG.blocks)-1:0] state_write_addr,
    input anf_sb_entry_t state_write_data,
    input logic [GROWN_ENTRIES-1:0] grown_used,
    input anf_alloc_grown_t [GROWN_ENTRIES-1:0] grown_entry,
    input logic [STREAMS-1:0][BLOCK_W-1:0] stream_block,
    input logic [STREAMS-1:0][WRITTEN_W-1:0] stream_written,
    input logic [STREAMS-1:0] acc_open_valid,
    input logic [STREAMS-1:0] acc_open_index,
    input logic [STREAMS-1:0][WL_W-1:0] acc_open_wordline,
    input logic parity_job_valid,
    input logic parity_job_stream,
    input logic parity_job_acc,
    input logic [JOB_W-1:0] parity_job_id,
    input logic pass_valid,
    input logic [JOB_W-1:0] pass_job,
    input logic member_pass_valid,
    input logic member_pass_stream,
    input logic member_pass_acc,
    input logic [DIE_W-1:0] member_pass_die,
    input logic [STREAMS-1:0] parity_done_valid,
    input logic parity_done_acc,
    input logic refetch_fail_valid,
    input logic refetch_fail_stream,
    input logic refetch_fail_acc,
    input logic seal_valid,
    input logic [BLOCK_W-1:0] seal_block,
    output logic [6:0] dies,
    output logic [15:0] blocks
);

  assign dies   = 7'(CFG.channels * CFG.ces);
  assign blocks = 16'(CFG.blocks);

  anf_alloc_stripe #(
      .CFG  (CFG),
      .PORTS(2)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .query_valid(query_valid),
      .query_ready(query_ready),
      .query(query),
      .info_valid(info_valid),
      .info(info),
      .row_write(row_write),
      .row_write_addr(row_write_addr),
      .row_write_data(row_write_data),
      .state_write(state_write),
      .state_write_addr(state_write_addr),
      .state_write_data(state_write_data),
      .grown_used(grown_used),
      .grown_entry(grown_entry),
      .stream_block(stream_block),
      .stream_written(stream_written),
      .acc_open_valid(acc_open_valid),
      .acc_open_index(acc_open_index),
      .acc_open_wordline(acc_open_wordline),
      .parity_job_valid(parity_job_valid),
      .parity_job_stream(anf_stream_e'(parity_job_stream)),
      .parity_job_acc(parity_job_acc),
      .parity_job_id(parity_job_id),
      .pass_valid(pass_valid),
      .pass_job(pass_job),
      .member_pass_valid(member_pass_valid),
      .member_pass_stream(anf_stream_e'(member_pass_stream)),
      .member_pass_acc(member_pass_acc),
      .member_pass_die(member_pass_die),
      .parity_done_valid(parity_done_valid),
      .parity_done_acc(parity_done_acc),
      .refetch_fail_valid(refetch_fail_valid),
      .refetch_fail_stream(anf_stream_e'(refetch_fail_stream)),
      .refetch_fail_acc(refetch_fail_acc),
      .seal_valid(seal_valid),
      .seal_block(seal_block)
  );

endmodule
