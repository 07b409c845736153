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
    output anf_cw_result_t result
);

  localparam int unsigned DECODERS = 2;
  localparam int unsigned ENTRY_W = (CFG.raw_pool_cw <= 1) ? 1 : $clog2(CFG.raw_pool_cw);
  localparam logic [4:0] MAX_ITERATIONS = 5'd16;

  logic         [       DECODERS-1:0]                      dec_idle;
  logic         [       DECODERS-1:0]                      dec_decoding;
  logic         [       DECODERS-1:0][                4:0] dec_iteration;
  logic         [       DECODERS-1:0]                      load_valid;
  logic         [                3:0]                      load_group;
  logic         [LDPC_GROUP_BITS-1:0]                      load_data;
  logic         [       DECODERS-1:0]                      preempt;
  logic         [       DECODERS-1:0][        ENTRY_W-1:0] dec_entry;
  logic         [       DECODERS-1:0]                      dec_finished;
  logic         [       DECODERS-1:0]                      dec_converged;
  logic         [       DECODERS-1:0][                4:0] dec_iterations;
  logic         [       DECODERS-1:0]                      unload_start;
  logic         [       DECODERS-1:0]                      release_done;
  logic         [       DECODERS-1:0]                      unload_valid;
  logic         [       DECODERS-1:0][                3:0] unload_group;
  logic         [       DECODERS-1:0][LDPC_GROUP_BITS-1:0] unload_data;
  logic         [       DECODERS-1:0]                      unload_done;
  logic         [       DECODERS-1:0][       ERRCNT_W-1:0] dec_errors;
  logic         [        ENTRY_W-1:0]                      desc_entry;
  anf_cw_desc_t                                            desc;
  logic                                                    free_valid;
  logic         [        ENTRY_W-1:0]                      free_entry;
  logic         [                4:0]                      iteration_limit;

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
      .clk           (clk),
      .rst_n         (rst_n),
      .raw_desc_valid(raw_desc_valid),
      .raw_desc_ready(raw_desc_ready),
      .raw_desc      (raw_desc),
      .raw_valid     (raw_valid),
      .raw_ready     (raw_ready),
      .raw           (raw),
      .dec_idle      (dec_idle),
      .dec_decoding  (dec_decoding),
      .dec_iteration (dec_iteration),
      .load_valid    (load_valid),
      .load_group    (load_group),
      .load_data     (load_data),
      .preempt       (preempt),
      .dec_entry     (dec_entry),
      .desc_entry    (desc_entry),
      .desc          (desc),
      .free_valid    (free_valid),
      .free_entry    (free_entry)
  );

  for (genvar d = 0; d < DECODERS; d++) begin : g_decoder
    anf_bf_dec decoder (
        .clk            (clk),
        .rst_n          (rst_n),
        .iteration_limit(iteration_limit),
        .load_valid     (load_valid[d]),
        .load_group     (load_group),
        .load_data      (load_data),
        .preempt        (preempt[d]),
        .idle           (dec_idle[d]),
        .decoding       (dec_decoding[d]),
        .iteration      (dec_iteration[d]),
        .finished       (dec_finished[d]),
        .converged      (dec_converged[d]),
        .iterations     (dec_iterations[d]),
        .unload_start   (unload_start[d]),
        .release_done   (release_done[d]),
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
      .clk           (clk),
      .rst_n         (rst_n),
      .dec_finished  (dec_finished),
      .dec_converged (dec_converged),
      .dec_iterations(dec_iterations),
      .dec_entry     (dec_entry),
      .unload_start  (unload_start),
      .release_done  (release_done),
      .unload_valid  (unload_valid),
      .unload_group  (unload_group),
      .unload_data   (unload_data),
      .unload_done   (unload_done),
      .dec_errors    (dec_errors),
      .desc_entry    (desc_entry),
      .desc          (desc),
      .free_valid    (free_valid),
      .free_entry    (free_entry),
      .stg_wr_valid  (stg_wr_valid),
      .stg_wr_ready  (stg_wr_ready),
      .stg_wr        (stg_wr),
      .result_valid  (result_valid),
      .result_ready  (result_ready),
      .result        (result)
  );

`ifndef SYNTHESIS
  two_decoders :
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_finished[0] && dec_idle[0]));
  limit_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      iteration_limit >= 5'd1 && iteration_limit <= MAX_ITERATIONS);
`endif

endmodule
