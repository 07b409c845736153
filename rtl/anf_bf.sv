// Level-1 decoders

module anf_bf
  import anf_pkg::*;
  import anf_ldpc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each unit reads only its own policy fields
    input anf_policy_t policy,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CFG.channels-1:0] raw_desc_valid,
    output logic [CFG.channels-1:0] raw_desc_ready,
    input anf_cw_desc_t [CFG.channels-1:0] raw_desc,
    input logic [CFG.channels-1:0] raw_valid,
    output logic [CFG.channels-1:0] raw_ready,
    input anf_raw_beat_t [CFG.channels-1:0] raw,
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

  localparam int unsigned DECODERS = 2;
  localparam int unsigned ENTRY_W = (CFG.raw_pool_cw <= 1) ? 1 : $clog2(CFG.raw_pool_cw);
  localparam logic [4:0] MAX_ITERATIONS = 5'(LDPC_MAX_ITERATIONS);

  logic            [       DECODERS-1:0]                      dec_load_ready;
  logic            [       DECODERS-1:0]                      dec_decoding;
  logic            [       DECODERS-1:0]                      dec_waiting;
  logic            [       DECODERS-1:0][                4:0] dec_iteration;
  logic            [       DECODERS-1:0][        ENTRY_W-1:0] dec_active_entry;
  logic            [       DECODERS-1:0]                      load_valid;
  logic            [                3:0]                      load_group;
  logic            [LDPC_GROUP_BITS-1:0]                      load_data;
  logic            [        ENTRY_W-1:0]                      load_entry;
  logic            [       DECODERS-1:0]                      syndrome_valid;
  logic            [      LDPC_ROWS-1:0][         LDPC_Z-1:0] load_syndrome;
  logic            [       DECODERS-1:0]                      preempt;
  logic            [       DECODERS-1:0]                      dec_finished;
  logic            [       DECODERS-1:0]                      dec_converged;
  logic            [       DECODERS-1:0][                4:0] dec_iterations;
  logic            [       DECODERS-1:0][        ENTRY_W-1:0] dec_finished_entry;
  logic            [       DECODERS-1:0]                      unload_start;
  logic            [       DECODERS-1:0]                      unload_valid;
  logic            [       DECODERS-1:0][                3:0] unload_group;
  logic            [       DECODERS-1:0][LDPC_GROUP_BITS-1:0] unload_data;
  logic            [       DECODERS-1:0]                      unload_done;
  logic            [       DECODERS-1:0][       ERRCNT_W-1:0] dec_errors;
  logic            [        ENTRY_W-1:0]                      desc_entry;
  anf_cw_desc_t                                               desc;
  logic                                                       done_valid;
  logic                                                       done_ready;
  logic            [        ENTRY_W-1:0]                      done_entry;
  logic                                                       done_fail;
  anf_dec_status_e                                            done_status;
  logic            [                4:0]                      done_iterations;
  logic            [       ERRCNT_W-1:0]                      done_errors;
  logic            [                4:0]                      iteration_limit;

  // Clamp the iteration budget to 1 to 16, 0 meaning 16
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iteration_limit <= MAX_ITERATIONS;
    end else if (policy.bf_max_iter == '0 || policy.bf_max_iter > MAX_ITERATIONS) begin
      iteration_limit <= MAX_ITERATIONS;
    end else begin
      iteration_limit <= policy.bf_max_iter;
    end
  end

  anf_bf_pool #(
      .CFG     (CFG),
      .DECODERS(DECODERS)
  ) pool (
      .clk             (clk),
      .rst_n           (rst_n),
      .raw_desc_valid  (raw_desc_valid),
      .raw_desc_ready  (raw_desc_ready),
      .raw_desc        (raw_desc),
      .raw_valid       (raw_valid),
      .raw_ready       (raw_ready),
      .raw             (raw),
      .dec_load_ready  (dec_load_ready),
      .dec_decoding    (dec_decoding),
      .dec_waiting     (dec_waiting),
      .dec_iteration   (dec_iteration),
      .dec_active_entry(dec_active_entry),
      .load_valid      (load_valid),
      .load_group      (load_group),
      .load_data       (load_data),
      .load_entry      (load_entry),
      .syndrome_valid  (syndrome_valid),
      .load_syndrome   (load_syndrome),
      .preempt         (preempt),
      .desc_entry      (desc_entry),
      .desc            (desc),
      .done_valid      (done_valid),
      .done_ready      (done_ready),
      .done_entry      (done_entry),
      .done_fail       (done_fail),
      .done_status     (done_status),
      .done_iterations (done_iterations),
      .done_errors     (done_errors),
      .fail_valid      (fail_valid),
      .fail_ready      (fail_ready),
      .fail            (fail),
      .fail_row_valid  (fail_row_valid),
      .fail_row_ready  (fail_row_ready),
      .fail_row        (fail_row)
  );

  for (genvar d = 0; d < DECODERS; d++) begin : g_decoder
    anf_bf_dec #(
        .TAG_W(ENTRY_W)
    ) decoder (
        .clk            (clk),
        .rst_n          (rst_n),
        .iteration_limit(iteration_limit),
        .load_ready     (dec_load_ready[d]),
        .load_valid     (load_valid[d]),
        .load_group     (load_group),
        .load_data      (load_data),
        .load_tag       (load_entry),
        .syndrome_valid (syndrome_valid[d]),
        .load_syndrome  (load_syndrome),
        .preempt        (preempt[d]),
        .decoding       (dec_decoding[d]),
        .waiting        (dec_waiting[d]),
        .iteration      (dec_iteration[d]),
        .active_tag     (dec_active_entry[d]),
        .finished       (dec_finished[d]),
        .converged      (dec_converged[d]),
        .iterations     (dec_iterations[d]),
        .finished_tag   (dec_finished_entry[d]),
        .unload_start   (unload_start[d]),
        .unload_valid   (unload_valid[d]),
        .unload_group   (unload_group[d]),
        .unload_data    (unload_data[d]),
        .unload_done    (unload_done[d]),
        .errors         (dec_errors[d])
    );
  end

  anf_bf_out #(
      .ENTRY_W (ENTRY_W),
      .DECODERS(DECODERS)
  ) out (
      .clk            (clk),
      .rst_n          (rst_n),
      .dec_finished   (dec_finished),
      .dec_converged  (dec_converged),
      .dec_iterations (dec_iterations),
      .dec_entry      (dec_finished_entry),
      .unload_start   (unload_start),
      .unload_valid   (unload_valid),
      .unload_group   (unload_group),
      .unload_data    (unload_data),
      .unload_done    (unload_done),
      .dec_errors     (dec_errors),
      .desc_entry     (desc_entry),
      .desc           (desc),
      .done_valid     (done_valid),
      .done_ready     (done_ready),
      .done_entry     (done_entry),
      .done_fail      (done_fail),
      .done_status    (done_status),
      .done_iterations(done_iterations),
      .done_errors    (done_errors),
      .stg_wr_valid   (stg_wr_valid),
      .stg_wr_ready   (stg_wr_ready),
      .stg_wr         (stg_wr),
      .result_valid   (result_valid),
      .result_ready   (result_ready),
      .result         (result)
  );

`ifndef SYNTHESIS
  limit_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      iteration_limit >= 5'd1 && iteration_limit <= MAX_ITERATIONS);
`endif

endmodule
