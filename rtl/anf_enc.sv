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
    output anf_cw_beat_t [CFG.channels-1:0] cw,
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
    output logic [CFG.channels-1:0] xor_folded
);

  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned ENTRIES = 4 * CW_PER_DIE_WL;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned DIES = CFG.channels * CFG.ces;
  localparam int unsigned KEY_W = BLOCK_W + PAGE_W;

  logic                seq_write;
  logic [   SEQ_W-1:0] seq_value;
  logic [CHANNELS-1:0] claim;
  logic [CHANNELS-1:0] claim_ready;
  logic [CHANNELS-1:0] claim_buffer;
  logic                beat_valid;
  logic [         4:0] beat_index;
  logic [  DATA_W-1:0] beat_data;
  logic [        63:0] beat_seed;
  logic                beat_send;
  logic                beat_accumulate;
  logic                beat_overwrite;
  logic                beat_source;
  logic                beat_pass_end;
  logic [ ENTRY_W-1:0] beat_entry;
  logic [    CH_W-1:0] beat_channel;
  logic                beat_buffer;
  logic                tag_valid;
  logic [  LDPC_Z-1:0] tag_data;
  logic                body_write;
  logic [    CH_W-1:0] body_channel;
  logic                body_buffer;
  logic [         4:0] body_word;
  logic [  DATA_W-1:0] body_data;
  logic                tail_write;
  logic [    CH_W-1:0] tail_channel;
  logic                tail_buffer;
  logic [         1:0] tail_word;
  logic [  DATA_W-1:0] tail_data;
  logic                complete;
  logic [    CH_W-1:0] complete_channel;
  logic                complete_buffer;
  logic                pass_folded;
  logic [    CH_W-1:0] pass_channel;
  logic                commit_valid;
  logic [ ENTRY_W-1:0] commit_entry;
  logic [   KEY_W-1:0] commit_key;
  logic [    DIES-1:0] commit_members;
  logic                hold;
  logic                between;
  logic                idle;
  logic                ext_body_read;
  logic [ ENTRY_W+4:0] ext_body_addr;
  logic [  DATA_W-1:0] ext_body_data;
  logic                ext_tag_read;
  logic [ ENTRY_W-1:0] ext_tag_addr;
  logic [  LDPC_Z-1:0] ext_tag_data;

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
      .CFG    (CFG),
      .ENTRIES(ENTRIES)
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
      .claim_buffer   (claim_buffer),
      .claim          (claim),
      .beat_valid     (beat_valid),
      .beat_index     (beat_index),
      .beat_data      (beat_data),
      .beat_seed      (beat_seed),
      .beat_send      (beat_send),
      .beat_accumulate(beat_accumulate),
      .beat_overwrite (beat_overwrite),
      .beat_source    (beat_source),
      .beat_pass_end  (beat_pass_end),
      .beat_entry     (beat_entry),
      .beat_channel   (beat_channel),
      .beat_buffer    (beat_buffer),
      .tag_valid      (tag_valid),
      .tag_data       (tag_data),
      .commit_valid   (commit_valid),
      .commit_entry   (commit_entry),
      .commit_key     (commit_key),
      .commit_members (commit_members),
      .hold           (hold),
      .between        (between),
      .keep_valid     (acc_hold_valid),
      .keep_key       (acc_hold_key),
      .keep_wait      (acc_hold_wait)
  );

  anf_enc_core #(
      .ENTRIES(ENTRIES)
  ) core (
      .clk             (clk),
      .rst_n           (rst_n),
      .beat_valid      (beat_valid),
      .beat_index      (beat_index),
      .beat_data       (beat_data),
      .beat_seed       (beat_seed),
      .beat_send       (beat_send),
      .beat_accumulate (beat_accumulate),
      .beat_overwrite  (beat_overwrite),
      .beat_source     (beat_source),
      .beat_pass_end   (beat_pass_end),
      .beat_entry      (beat_entry),
      .beat_channel    (beat_channel),
      .beat_buffer     (beat_buffer),
      .tag_valid       (tag_valid),
      .tag_data        (tag_data),
      .body_write      (body_write),
      .body_channel    (body_channel),
      .body_buffer     (body_buffer),
      .body_word       (body_word),
      .body_data       (body_data),
      .tail_write      (tail_write),
      .tail_channel    (tail_channel),
      .tail_buffer     (tail_buffer),
      .tail_word       (tail_word),
      .tail_data       (tail_data),
      .complete        (complete),
      .complete_channel(complete_channel),
      .complete_buffer (complete_buffer),
      .pass_folded     (pass_folded),
      .pass_channel    (pass_channel),
      .idle            (idle),
      .ext_body_read   (ext_body_read),
      .ext_body_addr   (ext_body_addr),
      .ext_body_data   (ext_body_data),
      .ext_tag_read    (ext_tag_read),
      .ext_tag_addr    (ext_tag_addr),
      .ext_tag_data    (ext_tag_data)
  );

  anf_enc_acc #(
      .CFG    (CFG),
      .ENTRIES(ENTRIES)
  ) acc_port (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid      (acc_rd_valid),
      .rd_ready      (acc_rd_ready),
      .rd            (acc_rd),
      .beat_valid    (acc_beat_valid),
      .beat_index    (acc_beat_index),
      .beat_data     (acc_beat_data),
      .rsp_valid     (acc_rsp_valid),
      .rsp           (acc_rsp),
      .commit_valid  (commit_valid),
      .commit_entry  (commit_entry),
      .commit_key    (commit_key),
      .commit_members(commit_members),
      .hold          (hold),
      .between       (between),
      .idle          (idle),
      .body_read     (ext_body_read),
      .body_addr     (ext_body_addr),
      .body_data     (ext_body_data),
      .tag_read      (ext_tag_read),
      .tag_addr      (ext_tag_addr),
      .tag_data      (ext_tag_data)
  );

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    assign xor_folded[c] = pass_folded && pass_channel == CH_W'(c);

    anf_enc_out out (
        .clk            (clk),
        .rst_n          (rst_n),
        .claim          (claim[c]),
        .claim_ready    (claim_ready[c]),
        .claim_buffer   (claim_buffer[c]),
        .body_write     (body_write && body_channel == CH_W'(c)),
        .body_buffer    (body_buffer),
        .body_word      (body_word),
        .body_data      (body_data),
        .tail_write     (tail_write && tail_channel == CH_W'(c)),
        .tail_buffer    (tail_buffer),
        .tail_word      (tail_word),
        .tail_data      (tail_data),
        .complete       (complete && complete_channel == CH_W'(c)),
        .complete_buffer(complete_buffer),
        .cw_valid       (cw_valid[c]),
        .cw_ready       (cw_ready[c]),
        .cw             (cw[c])
    );
  end

`ifndef SYNTHESIS
  seq_restore_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_wr_valid && tbl_wr.table_id == TBL_SEQ |-> tbl_wr.index == '0);
`endif

endmodule
