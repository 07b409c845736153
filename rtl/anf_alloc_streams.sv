// Host and GC allocation streams

module anf_alloc_streams
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL,
    localparam int unsigned DIES = CFG.channels * CFG.ces,
    localparam int unsigned SLOT_ADDR_W = $clog2(CFG.prog_jobs * SLOTS_PER_DIE_WL)
) (
    input logic clk,
    input logic rst_n,
    input logic [TIMER_W-1:0] fill_timeout,
    input logic running,
    input logic host_req_valid,
    output logic host_req_ready,
    input anf_alloc_req_t host_req,
    input logic gc_req_valid,
    output logic gc_req_ready,
    input anf_alloc_req_t gc_req,
    input logic flush_valid,
    output logic flush_ready,
    input anf_flush_t flush,
    input logic gc_flush_valid,
    output logic gc_flush_ready,
    output logic [STREAMS-1:0] open_valid,
    input logic [STREAMS-1:0] open_ready,
    input logic [STREAMS-1:0] opened_valid,
    input logic [BLOCK_W-1:0] opened_block,
    input logic [DIES-1:0] opened_bad,
    output logic [STREAMS-1:0] close_valid,
    input logic [STREAMS-1:0] close_ready,
    output logic [STREAMS-1:0][BLOCK_W-1:0] stream_block,
    input logic [STREAMS-1:0] spare_valid,
    input logic [STREAMS-1:0][JOB_W-1:0] spare_id,
    output logic [STREAMS-1:0] spare_take,
    output logic [STREAMS-1:0] slot_wr_valid,
    input logic [STREAMS-1:0] slot_wr_grant,
    output logic [STREAMS-1:0][JOB_W-1:0] slot_wr_job,
    output logic [STREAMS-1:0][INDEX_W-1:0] slot_wr_index,
    output anf_alloc_req_t [STREAMS-1:0] slot_wr_data,
    output logic [STREAMS-1:0] stream_job_valid,
    input logic [STREAMS-1:0] stream_job_ready,
    output logic [STREAMS-1:0][JOB_W-1:0] stream_job_id,
    output anf_alloc_job_rec_t [STREAMS-1:0] stream_job_rec,
    output logic [STREAMS-1:0] acc_open_valid,
    output logic [STREAMS-1:0] acc_open_index,
    output logic [STREAMS-1:0][WL_W-1:0] acc_open_wordline,
    input logic [STREAMS-1:0] member_done_valid,
    input logic [STREAMS-1:0] parity_done_valid,
    input logic done_acc,
    output logic [STREAMS-1:0] go_valid,
    input logic [STREAMS-1:0] go_ready,
    output anf_job_ref_t [STREAMS-1:0] go,
    output logic [STREAMS-1:0] go_drop,
    input logic grown_valid,
    input logic grown_ready,
    input logic grown_full,
    input logic [BLOCK_W-1:0] grown_block,
    input logic [DIE_W-1:0] grown_die,
    input logic [BLOCK_W-1:0] lookup_block,
    input logic [DIE_W-1:0] lookup_die,
    output logic [STREAMS-1:0] lost_hit,
    output logic [STREAMS-1:0][ACCS-1:0] lost,
    output logic [STREAMS-1:0][WL_W-1:0] lost_wordline,
    output logic [STREAMS-1:0][WL_W-1:0] first_wordline,
    output logic [STREAMS-1:0][WRITTEN_W-1:0] stream_written,
    input logic [STREAMS-1:0] realloc_job_valid,
    input logic [JOB_W-1:0] realloc_job,
    output logic [STREAMS-1:0] realloc_rd_valid,
    input logic [STREAMS-1:0] realloc_rd_grant,
    output logic [STREAMS-1:0][SLOT_ADDR_W-1:0] realloc_rd_addr,
    input anf_alloc_req_t slot_read_data,
    output logic [STREAMS-1:0] realloc_free_valid,
    input logic [STREAMS-1:0] realloc_free_ready,
    output logic [STREAMS-1:0][JOB_W-1:0] realloc_free_job
);

  logic           [STREAMS-1:0] req_valid;
  logic           [STREAMS-1:0] req_ready;
  anf_alloc_req_t [STREAMS-1:0] req;
  logic           [STREAMS-1:0] realloc_valid;
  logic           [STREAMS-1:0] realloc_ready;
  anf_alloc_req_t [STREAMS-1:0] realloc;
  logic           [STREAMS-1:0] flush_in;
  logic           [STREAMS-1:0] stream_flush_ready;

  // Stream requests
  assign req_valid[STREAM_HOST] = host_req_valid && running;
  assign req_valid[STREAM_GC] = gc_req_valid && running;
  assign req[STREAM_HOST] = host_req;
  assign req[STREAM_GC] = gc_req;
  assign host_req_ready = req_ready[STREAM_HOST] && running;
  assign gc_req_ready = req_ready[STREAM_GC] && running;
  assign flush_in[STREAM_HOST] = flush_valid && running && flush.stream == STREAM_HOST;
  assign flush_in[STREAM_GC] = running && ((flush_valid && flush.stream == STREAM_GC) || gc_flush_valid);
  assign flush_ready = running && stream_flush_ready[flush.stream];
  assign gc_flush_ready = running && stream_flush_ready[STREAM_GC];

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    anf_alloc_stream #(
        .CFG(CFG),
        .STREAM(anf_stream_e'(s))
    ) u_stream (
        .clk(clk),
        .rst_n(rst_n),
        .fill_timeout(fill_timeout),
        .req_valid(req_valid[s]),
        .req_ready(req_ready[s]),
        .req(req[s]),
        .realloc_valid(realloc_valid[s]),
        .realloc_ready(realloc_ready[s]),
        .realloc(realloc[s]),
        .flush_valid(flush_in[s]),
        .flush_ready(stream_flush_ready[s]),
        .open_valid(open_valid[s]),
        .open_ready(open_ready[s]),
        .opened_valid(opened_valid[s]),
        .opened_block(opened_block),
        .opened_bad(opened_bad),
        .close_valid(close_valid[s]),
        .close_ready(close_ready[s]),
        .block(stream_block[s]),
        .id_valid(spare_valid[s]),
        .id(spare_id[s]),
        .id_take(spare_take[s]),
        .slot_wr_valid(slot_wr_valid[s]),
        .slot_wr_grant(slot_wr_grant[s]),
        .slot_wr_job(slot_wr_job[s]),
        .slot_wr_index(slot_wr_index[s]),
        .slot_wr_data(slot_wr_data[s]),
        .job_valid(stream_job_valid[s]),
        .job_ready(stream_job_ready[s]),
        .job_id(stream_job_id[s]),
        .job_rec(stream_job_rec[s]),
        .acc_open_valid(acc_open_valid[s]),
        .acc_open_index(acc_open_index[s]),
        .acc_open_wordline(acc_open_wordline[s]),
        .member_done_valid(member_done_valid[s]),
        .member_done_acc(done_acc),
        .parity_done_valid(parity_done_valid[s]),
        .parity_done_acc(done_acc),
        .parity_go_valid(go_valid[s]),
        .parity_go_ready(go_ready[s]),
        .parity_go(go[s]),
        .parity_go_drop(go_drop[s]),
        .grown_pending(grown_valid),
        .grown_valid(grown_valid && grown_ready),
        .grown_block(grown_block),
        .grown_die(grown_die),
        .seal_valid(grown_valid && grown_ready && grown_full),
        .lost_block(lookup_block),
        .lost_die(lookup_die),
        .lost_hit(lost_hit[s]),
        .lost(lost[s]),
        .lost_wordline(lost_wordline[s]),
        .first_wordline(first_wordline[s]),
        .written(stream_written[s])
    );
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_realloc
    anf_alloc_realloc #(
        .CFG(CFG)
    ) u_realloc (
        .clk(clk),
        .rst_n(rst_n),
        .job_valid(realloc_job_valid[s]),
        .job(realloc_job),
        .slot_rd_valid(realloc_rd_valid[s]),
        .slot_rd_grant(realloc_rd_grant[s]),
        .slot_rd_addr(realloc_rd_addr[s]),
        .slot_rd_data(slot_read_data),
        .realloc_valid(realloc_valid[s]),
        .realloc_ready(realloc_ready[s]),
        .realloc(realloc[s]),
        .free_valid(realloc_free_valid[s]),
        .free_ready(realloc_free_ready[s]),
        .free_job(realloc_free_job[s])
    );
  end

endmodule
