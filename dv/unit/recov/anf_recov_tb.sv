// Recovery unit testbench top

module anf_recov_tb
  import anf_pkg::*;
#(
    parameter bit FULL = 1'b0,
    localparam anf_cfg_t CFG = FULL ? ANF_CFG_FULL : ANF_CFG_CI
) (
    input logic clk,
    input logic rst_n,
    input logic [2:0] ms_offset,
    input logic [4:0] ms_hard_max_iter,
    input logic [4:0] ms_soft_max_iter,
    input logic [3:0] step_enable,
    input logic [4:0] sweep_offsets,
    input logic tbl_wr_valid,
    input anf_tbl_wr_t tbl_wr,
    input logic tbl_rd_valid,
    input anf_tbl_rd_t tbl_rd,
    output logic tbl_rsp_valid,
    output logic [63:0] tbl_rsp_data,
    input logic fail_valid,
    output logic fail_ready,
    input anf_l1_fail_t fail,
    input logic fail_row_valid,
    output logic fail_row_ready,
    input anf_raw_row_t fail_row,
    input logic read_fail_valid,
    output logic read_fail_ready,
    input anf_cw_desc_t read_fail,
    output logic read_valid,
    input logic read_ready,
    output anf_recov_read_t read,
    output logic stg_wr_valid,
    input logic stg_wr_ready,
    output anf_stg_wr_t stg_wr,
    output logic result_valid,
    input logic result_ready,
    output anf_cw_result_t result,
    output logic rebuild_valid,
    input logic rebuild_ready,
    output logic [RECOV_W-1:0] rebuild_context,
    output anf_cw_desc_t rebuild_desc,
    input logic rebuild_end_valid,
    output logic rebuild_end_ready,
    input logic [RECOV_W-1:0] rebuild_end_context,
    output logic peer_fail_valid,
    input logic peer_fail_ready,
    output anf_cw_desc_t peer_fail,
    output logic peer_fail_timeout,
    output logic level2_attempt,
    output logic level2_success,
    output logic sweep_attempt,
    output logic sweep_success,
    output logic soft_attempt,
    output logic soft_success,
    output logic refresh_flag_valid,
    output logic [BLOCK_W-1:0] refresh_flag,
    output logic stage_move_valid,
    output logic [STG_SLOT_W-1:0] stage_move_slot,
    output logic [3:0] contexts,
    output logic [3:0] decoders
);

  assign contexts = 4'(CFG.recov_contexts);
  assign decoders = 4'((CFG.recov_contexts + anf_recov_pkg::CONTEXTS_PER_DECODER - 1)
      / anf_recov_pkg::CONTEXTS_PER_DECODER);

  anf_policy_t policy;

  always_comb begin
    policy                   = '0;
    policy.ms_offset         = ms_offset;
    policy.ms_hard_max_iter  = ms_hard_max_iter;
    policy.ms_soft_max_iter  = ms_soft_max_iter;
    policy.recov_step_enable = step_enable;
    policy.sweep_offsets     = sweep_offsets;
  end

  anf_recov #(
      .CFG(CFG)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .policy             (policy),
      .tbl_wr_valid       (tbl_wr_valid),
      .tbl_wr             (tbl_wr),
      .tbl_rd_valid       (tbl_rd_valid),
      .tbl_rd             (tbl_rd),
      .tbl_rsp_valid      (tbl_rsp_valid),
      .tbl_rsp_data       (tbl_rsp_data),
      .fail_valid         (fail_valid),
      .fail_ready         (fail_ready),
      .fail               (fail),
      .fail_row_valid     (fail_row_valid),
      .fail_row_ready     (fail_row_ready),
      .fail_row           (fail_row),
      .read_fail_valid    (read_fail_valid),
      .read_fail_ready    (read_fail_ready),
      .read_fail          (read_fail),
      .read_valid         (read_valid),
      .read_ready         (read_ready),
      .read               (read),
      .stg_wr_valid       (stg_wr_valid),
      .stg_wr_ready       (stg_wr_ready),
      .stg_wr             (stg_wr),
      .result_valid       (result_valid),
      .result_ready       (result_ready),
      .result             (result),
      .rebuild_valid      (rebuild_valid),
      .rebuild_ready      (rebuild_ready),
      .rebuild_context    (rebuild_context),
      .rebuild_desc       (rebuild_desc),
      .rebuild_end_valid  (rebuild_end_valid),
      .rebuild_end_ready  (rebuild_end_ready),
      .rebuild_end_context(rebuild_end_context),
      .peer_fail_valid    (peer_fail_valid),
      .peer_fail_ready    (peer_fail_ready),
      .peer_fail          (peer_fail),
      .peer_fail_timeout  (peer_fail_timeout),
      .level2_attempt     (level2_attempt),
      .level2_success     (level2_success),
      .sweep_attempt      (sweep_attempt),
      .sweep_success      (sweep_success),
      .soft_attempt       (soft_attempt),
      .soft_success       (soft_success),
      .refresh_flag_valid (refresh_flag_valid),
      .refresh_flag       (refresh_flag),
      .stage_move_valid   (stage_move_valid),
      .stage_move_slot    (stage_move_slot)
  );

endmodule
