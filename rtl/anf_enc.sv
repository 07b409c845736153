// Encoder

module anf_enc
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
    input logic tbl_wr_valid,
    input anf_tbl_wr_t tbl_wr,
    input logic tbl_rd_valid,
    input anf_tbl_rd_t tbl_rd,
    output logic tbl_rsp_valid,
    output logic [63:0] tbl_rsp_data,
    input logic [CFG.channels-1:0] slot_valid,
    output logic [CFG.channels-1:0] slot_ready,
    input anf_enc_slot_t [CFG.channels-1:0] slot,
    output logic stg_rd_valid,
    input logic stg_rd_ready,
    output anf_stg_rd_req_t stg_rd,
    input logic stg_data_valid,
    output logic stg_data_ready,
    input anf_stg_rd_beat_t stg_data,
    output logic [CFG.channels-1:0] cw_valid,
    input logic [CFG.channels-1:0] cw_ready,
    output anf_cw_beat_t [CFG.channels-1:0] cw
);

  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned ACC_ADDR_W = 14;

  logic                  seq_write;
  logic [     SEQ_W-1:0] seq_value;
  logic [  CHANNELS-1:0] claim;
  logic [  CHANNELS-1:0] claim_ready;
  logic                  core_start;
  logic [          63:0] core_seed;
  logic                  core_send;
  logic                  core_accumulate;
  logic                  core_overwrite;
  logic [ACC_ADDR_W-1:0] core_acc_base;
  logic [      CH_W-1:0] core_channel;
  logic [      CH_W-1:0] write_channel;
  logic                  beat_valid;
  logic [           5:0] beat_index;
  logic [    DATA_W-1:0] beat_data;
  logic                  source_read;
  logic [ACC_ADDR_W-1:0] source_addr;
  logic [    DATA_W-1:0] source_data;
  logic                  core_busy;
  logic                  buffer_write;
  logic [           5:0] buffer_word;
  logic [    DATA_W-1:0] buffer_data;
  logic                  complete;

  // Sequence number table window
  assign seq_write = tbl_wr_valid && tbl_wr.table_id == TBL_SEQ;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp_valid <= 1'b0;
      tbl_rsp_data  <= '0;
    end else begin
      tbl_rsp_valid <= tbl_rd_valid && tbl_rd.table_id == TBL_SEQ;
      tbl_rsp_data  <= (tbl_rd.index == '0) ? 64'(seq_value) : '0;
    end
  end

  anf_enc_src #(
      .CFG       (CFG),
      .ACC_ADDR_W(ACC_ADDR_W)
  ) src (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_write      (seq_write),
      .seq_write_value(tbl_wr.data[SEQ_W-1:0]),
      .seq_value      (seq_value),
      .slot_valid     (slot_valid),
      .slot_ready     (slot_ready),
      .slot           (slot),
      .stg_rd_valid   (stg_rd_valid),
      .stg_rd_ready   (stg_rd_ready),
      .stg_rd         (stg_rd),
      .stg_data_valid (stg_data_valid),
      .stg_data_ready (stg_data_ready),
      .stg_data       (stg_data),
      .claim_ready    (claim_ready),
      .claim          (claim),
      .core_start     (core_start),
      .core_seed      (core_seed),
      .core_send      (core_send),
      .core_accumulate(core_accumulate),
      .core_overwrite (core_overwrite),
      .core_acc_base  (core_acc_base),
      .core_channel   (core_channel),
      .beat_valid     (beat_valid),
      .beat_index     (beat_index),
      .beat_data      (beat_data),
      .source_read    (source_read),
      .source_addr    (source_addr),
      .source_data    (source_data),
      .core_busy      (core_busy)
  );

  anf_enc_core #(
      .ACC_ADDR_W(ACC_ADDR_W)
  ) core (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (core_start),
      .seed        (core_seed),
      .send        (core_send),
      .accumulate  (core_accumulate),
      .overwrite   (core_overwrite),
      .acc_base    (core_acc_base),
      .beat_valid  (beat_valid),
      .beat_index  (beat_index),
      .beat_data   (beat_data),
      .source_read (source_read),
      .source_addr (source_addr),
      .source_data (source_data),
      .buffer_write(buffer_write),
      .buffer_word (buffer_word),
      .buffer_data (buffer_data),
      .complete    (complete),
      .busy        (core_busy)
  );

  // Route buffer writes to the channel of the running codeword
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_channel <= '0;
    end else if (core_start) begin
      write_channel <= core_channel;
    end
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    anf_enc_out out (
        .clk        (clk),
        .rst_n      (rst_n),
        .claim      (claim[c]),
        .claim_ready(claim_ready[c]),
        .write      (buffer_write && write_channel == CH_W'(c)),
        .write_word (buffer_word),
        .write_data (buffer_data),
        .complete   (complete && write_channel == CH_W'(c)),
        .cw_valid   (cw_valid[c]),
        .cw_ready   (cw_ready[c]),
        .cw         (cw[c])
    );
  end

`ifndef SYNTHESIS
  seq_restore_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_wr_valid && tbl_wr.table_id == TBL_SEQ |-> tbl_wr.index == '0);
`endif

endmodule
