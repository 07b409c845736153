// Encoder unit testbench top

module anf_enc_tb
  import anf_pkg::*;
#(
    parameter bit FULL = 1'b0,
    localparam anf_cfg_t CFG = FULL ? ANF_CFG_FULL : ANF_CFG_CI,
    localparam int unsigned CHANNELS = CFG.channels
) (
    input logic clk,
    input logic rst_n,
    input logic tbl_wr_valid,
    input anf_tbl_wr_t tbl_wr,
    input logic tbl_rd_valid,
    input anf_tbl_rd_t tbl_rd,
    output logic tbl_rsp_valid,
    output logic [63:0] tbl_rsp_data,
    input logic [CHANNELS-1:0] slot_valid,
    output logic [CHANNELS-1:0] slot_ready,
    input anf_enc_slot_t [CHANNELS-1:0] slot,
    output logic stg_rd_valid,
    input logic stg_rd_ready,
    output anf_stg_rd_req_t stg_rd,
    input logic stg_data_valid,
    output logic stg_data_ready,
    input anf_stg_rd_beat_t stg_data,
    output logic [CHANNELS-1:0] cw_valid,
    input logic [CHANNELS-1:0] cw_ready,
    output anf_cw_beat_t [CHANNELS-1:0] cw,
    input logic acc_rd_valid,
    output logic acc_rd_ready,
    input anf_acc_rd_t acc_rd,
    output logic acc_beat_valid,
    output logic [4:0] acc_beat_index,
    output logic [DATA_W-1:0] acc_beat_data,
    output logic acc_rsp_valid,
    output anf_acc_rsp_t acc_rsp,
    input logic [CFG.recov_contexts-1:0] acc_hold_valid,
    input logic [CFG.recov_contexts-1:0][1+CW_POS_W:0] acc_hold_key,
    output logic acc_hold_wait,
    output logic [CHANNELS-1:0] xor_folded
);

  anf_policy_t policy;

  assign policy = '0;

  anf_enc #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .policy        (policy),
      .tbl_wr_valid  (tbl_wr_valid),
      .tbl_wr        (tbl_wr),
      .tbl_rd_valid  (tbl_rd_valid),
      .tbl_rd        (tbl_rd),
      .tbl_rsp_valid (tbl_rsp_valid),
      .tbl_rsp_data  (tbl_rsp_data),
      .slot_valid    (slot_valid),
      .slot_ready    (slot_ready),
      .slot          (slot),
      .stg_rd_valid  (stg_rd_valid),
      .stg_rd_ready  (stg_rd_ready),
      .stg_rd        (stg_rd),
      .stg_data_valid(stg_data_valid),
      .stg_data_ready(stg_data_ready),
      .stg_data      (stg_data),
      .cw_valid      (cw_valid),
      .cw_ready      (cw_ready),
      .cw            (cw),
      .acc_rd_valid  (acc_rd_valid),
      .acc_rd_ready  (acc_rd_ready),
      .acc_rd        (acc_rd),
      .acc_beat_valid(acc_beat_valid),
      .acc_beat_index(acc_beat_index),
      .acc_beat_data (acc_beat_data),
      .acc_rsp_valid (acc_rsp_valid),
      .acc_rsp       (acc_rsp),
      .acc_hold_valid(acc_hold_valid),
      .acc_hold_key  (acc_hold_key),
      .acc_hold_wait (acc_hold_wait),
      .xor_folded    (xor_folded)
  );

endmodule
