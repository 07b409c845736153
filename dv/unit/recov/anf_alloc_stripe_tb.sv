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
    input logic [1:0] query_valid,
    output logic [1:0] query_ready,
    input anf_stripe_query_t [1:0] query,
    output logic [1:0] info_valid,
    output anf_stripe_info_t [1:0] info,
    input logic opened_valid,
    input logic [BLOCK_W-1:0] opened_block,
    input logic [CFG.channels*CFG.ces-1:0] opened_bad,
    input logic window_valid,
    input anf_tbl_wr_t window,
    input logic grown_valid,
    input anf_alloc_grown_t grown,
    input logic erase_valid,
    input logic [BLOCK_W-1:0] erase_block,
    input logic [STREAMS-1:0] acc_open_valid,
    input logic [STREAMS-1:0] acc_open_index,
    input logic [STREAMS-1:0] parity_done_valid,
    input logic parity_done_acc,
    input logic [STREAMS-1:0] stream_opened,
    input logic [STREAMS-1:0] stream_closed,
    input logic [STREAMS-1:0][BLOCK_W-1:0] stream_block,
    input logic [STREAMS-1:0][WRITTEN_W-1:0] stream_written,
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
      .query_valid(query_valid),
      .query_ready(query_ready),
      .query(query),
      .info_valid(info_valid),
      .info(info),
      .opened_valid(opened_valid),
      .opened_block(opened_block),
      .opened_bad(opened_bad),
      .window_valid(window_valid),
      .window(window),
      .grown_valid(grown_valid),
      .grown(grown),
      .erase_valid(erase_valid),
      .erase_block(erase_block),
      .acc_open_valid(acc_open_valid),
      .acc_open_index(acc_open_index),
      .parity_done_valid(parity_done_valid),
      .parity_done_acc(parity_done_acc),
      .stream_opened(stream_opened),
      .stream_closed(stream_closed),
      .stream_block(stream_block),
      .stream_written(stream_written)
  );

endmodule
