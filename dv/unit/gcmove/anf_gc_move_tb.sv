// GC relocation unit testbench

module anf_gc_move_tb
  import anf_pkg::*;
#(
    parameter bit FULL = 1'b0
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic              [  STG_SLOT_W:0] stg_min_gc,
    input  logic                               move_start_valid,
    output logic                               move_start_ready,
    input  logic              [   BLOCK_W-1:0] move_start_block,
    output logic                               move_done_valid,
    input  logic                               move_done_ready,
    output logic              [   EPOCH_W-1:0] move_done_epoch,
    output logic                               move_done_resolved,
    output logic              [          15:0] move_done_failed,
    output logic                               stripe_query_valid,
    input  logic                               stripe_query_ready,
    output anf_stripe_query_t                  stripe_query,
    input  logic                               stripe_info_valid,
    input  anf_stripe_info_t                   stripe_info,
    output logic                               read_req_valid,
    input  logic                               read_req_ready,
    output anf_read_req_t                      read_req,
    input  logic                               result_valid,
    output logic                               result_ready,
    input  anf_cw_result_t                     result,
    output logic                               map_req_valid,
    input  logic                               map_req_ready,
    output anf_map_req_t                       map_req,
    input  logic                               map_rsp_valid,
    output logic                               map_rsp_ready,
    input  anf_map_rsp_t                       map_rsp,
    output logic                               alloc_req_valid,
    input  logic                               alloc_req_ready,
    output anf_alloc_req_t                     alloc_req,
    input  logic                               slot_done_valid,
    output logic                               slot_done_ready,
    input  anf_slot_done_t                     slot_done,
    output logic                               flush_valid,
    input  logic                               realloc_done,
    output logic                               stg_free_valid,
    output logic              [STG_SLOT_W-1:0] stg_free_slot,
    input  logic                               event_busy,
    output logic                               uncorrectable
);

  localparam anf_cfg_t CFG = FULL ? ANF_CFG_FULL : ANF_CFG_CI;

  anf_policy_t policy;

  // Drive the policy field the unit reads
  always_comb begin
    policy            = '0;
    policy.stg_min_gc = stg_min_gc;
  end

  anf_gc_move #(
      .CFG(CFG)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .move_start_valid(move_start_valid),
      .move_start_ready(move_start_ready),
      .move_start_block(move_start_block),
      .move_done_valid(move_done_valid),
      .move_done_ready(move_done_ready),
      .move_done_epoch(move_done_epoch),
      .move_done_resolved(move_done_resolved),
      .move_done_failed(move_done_failed),
      .stripe_query_valid(stripe_query_valid),
      .stripe_query_ready(stripe_query_ready),
      .stripe_query(stripe_query),
      .stripe_info_valid(stripe_info_valid),
      .stripe_info(stripe_info),
      .read_req_valid(read_req_valid),
      .read_req_ready(read_req_ready),
      .read_req(read_req),
      .result_valid(result_valid),
      .result_ready(result_ready),
      .result(result),
      .map_req_valid(map_req_valid),
      .map_req_ready(map_req_ready),
      .map_req(map_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp_ready(map_rsp_ready),
      .map_rsp(map_rsp),
      .alloc_req_valid(alloc_req_valid),
      .alloc_req_ready(alloc_req_ready),
      .alloc_req(alloc_req),
      .slot_done_valid(slot_done_valid),
      .slot_done_ready(slot_done_ready),
      .slot_done(slot_done),
      .flush_valid(flush_valid),
      .flush_ready(1'b1),
      .realloc_done(realloc_done),
      .stg_free_valid(stg_free_valid),
      .stg_free_slot(stg_free_slot),
      .event_busy(event_busy),
      .uncorrectable(uncorrectable)
  );

endmodule
