// Level-1 decoder unit testbench top

module anf_bf_tb
  import anf_pkg::*;
#(
    parameter bit FULL = 1'b0,
    localparam anf_cfg_t CFG = FULL ? ANF_CFG_FULL : ANF_CFG_CI,
    localparam int unsigned CHANNELS = CFG.channels
) (
    input logic clk,
    input logic rst_n,
    input logic [4:0] bf_max_iter,
    input logic [CHANNELS-1:0] raw_desc_valid,
    output logic [CHANNELS-1:0] raw_desc_ready,
    input anf_cw_desc_t [CHANNELS-1:0] raw_desc,
    input logic [CHANNELS-1:0] raw_valid,
    output logic [CHANNELS-1:0] raw_ready,
    input anf_raw_beat_t [CHANNELS-1:0] raw,
    output logic stg_wr_valid,
    input logic stg_wr_ready,
    output anf_stg_wr_t stg_wr,
    output logic result_valid,
    input logic result_ready,
    output anf_cw_result_t result,
    output logic fail_valid,
    input logic fail_ready,
    output anf_l1_fail_t fail,
    output logic fail_row_valid,
    input logic fail_row_ready,
    output anf_raw_row_t fail_row
);

  anf_policy_t policy;

  // Only the iteration budget matters here
  always_comb begin
    policy             = '0;
    policy.bf_max_iter = bf_max_iter;
  end

  anf_bf #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .policy        (policy),
      .raw_desc_valid(raw_desc_valid),
      .raw_desc_ready(raw_desc_ready),
      .raw_desc      (raw_desc),
      .raw_valid     (raw_valid),
      .raw_ready     (raw_ready),
      .raw           (raw),
      .stg_wr_valid  (stg_wr_valid),
      .stg_wr_ready  (stg_wr_ready),
      .stg_wr        (stg_wr),
      .result_valid  (result_valid),
      .result_ready  (result_ready),
      .result        (result),
      .fail_valid    (fail_valid),
      .fail_ready    (fail_ready),
      .fail          (fail),
      .fail_row_valid(fail_row_valid),
      .fail_row_ready(fail_row_ready),
      .fail_row      (fail_row)
  );

endmodule
