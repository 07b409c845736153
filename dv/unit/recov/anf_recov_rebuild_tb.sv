// Stripe rebuild testbench top

module anf_recov_rebuild_tb
  import anf_pkg::*;
#(
    parameter bit FULL = 1'b0,
    localparam anf_cfg_t CFG = FULL ? ANF_CFG_FULL : ANF_CFG_CI
) (
    input logic clk,
    input logic rst_n,
    input logic rebuild_valid,
    output logic rebuild_ready,
    input logic [RECOV_W-1:0] rebuild_context,
    input anf_cw_desc_t rebuild_desc,
    output logic rebuild_end_valid,
    input logic rebuild_end_ready,
    output logic [RECOV_W-1:0] rebuild_end_context,
    input logic peer_fail_valid,
    output logic peer_fail_ready,
    input anf_cw_desc_t peer_fail,
    output logic stripe_query_valid,
    input logic stripe_query_ready,
    output anf_stripe_query_t stripe_query,
    input logic stripe_info_valid,
    input anf_stripe_info_t stripe_info,
    input logic other_read_valid,
    output logic other_read_ready,
    input anf_recov_read_t other_read,
    output logic read_valid,
    input logic read_ready,
    output anf_recov_read_t read,
    output logic [CFG.recov_contexts-1:0] claim_valid,
    output logic [CFG.recov_contexts-1:0][STG_SLOT_W+1:0] claim_key,
    input logic peer_wr_valid,
    output logic peer_wr_ready,
    input anf_stg_wr_t peer_wr,
    input logic [RECOV_W-1:0] peer_wr_context,
    input logic peer_result_valid,
    output logic peer_result_ready,
    input anf_cw_result_t peer_result,
    output logic stg_wr_valid,
    input logic stg_wr_ready,
    output anf_stg_wr_t stg_wr,
    output logic result_valid,
    input logic result_ready,
    output anf_cw_result_t result,
    output logic rebuild_attempt,
    output logic rebuild_success,
    output logic [3:0] contexts,
    output logic [6:0] dies
);

  assign contexts = 4'(CFG.recov_contexts);
  assign dies = 7'(CFG.channels * CFG.ces);

  anf_recov_rebuild #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rebuild_valid(rebuild_valid),
      .rebuild_ready(rebuild_ready),
      .rebuild_context(rebuild_context),
      .rebuild_desc(rebuild_desc),
      .rebuild_end_valid(rebuild_end_valid),
      .rebuild_end_ready(rebuild_end_ready),
      .rebuild_end_context(rebuild_end_context),
      .peer_fail_valid(peer_fail_valid),
      .peer_fail_ready(peer_fail_ready),
      .peer_fail(peer_fail),
      .stripe_query_valid(stripe_query_valid),
      .stripe_query_ready(stripe_query_ready),
      .stripe_query(stripe_query),
      .stripe_info_valid(stripe_info_valid),
      .stripe_info(stripe_info),
      .other_read_valid(other_read_valid),
      .other_read_ready(other_read_ready),
      .other_read(other_read),
      .read_valid(read_valid),
      .read_ready(read_ready),
      .read(read),
      .claim_valid(claim_valid),
      .claim_key(claim_key),
      .peer_wr_valid(peer_wr_valid),
      .peer_wr_ready(peer_wr_ready),
      .peer_wr(peer_wr),
      .peer_wr_context(peer_wr_context),
      .peer_result_valid(peer_result_valid),
      .peer_result_ready(peer_result_ready),
      .peer_result(peer_result),
      .stg_wr_valid(stg_wr_valid),
      .stg_wr_ready(stg_wr_ready),
      .stg_wr(stg_wr),
      .result_valid(result_valid),
      .result_ready(result_ready),
      .result(result),
      .rebuild_attempt(rebuild_attempt),
      .rebuild_success(rebuild_success)
  );

endmodule
