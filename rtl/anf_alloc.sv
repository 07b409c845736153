// Write allocator

module anf_alloc
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    // Only the allocation fields of the policy are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_policy_t policy,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic init_done,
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
    output logic host_done_valid,
    input logic host_done_ready,
    output anf_slot_done_t host_done,
    output logic gc_done_valid,
    input logic gc_done_ready,
    output anf_slot_done_t gc_done,
    output logic gc_realloc_done,
    output logic job_valid,
    input logic job_ready,
    output anf_prog_job_t job,
    output logic parity_go_valid,
    input logic parity_go_ready,
    output anf_job_ref_t parity_go,
    output logic parity_go_drop,
    output logic erase_valid,
    input logic erase_ready,
    output anf_erase_job_t erase,
    input logic start_valid,
    output logic start_ready,
    input anf_job_ref_t start,
    input logic job_done_valid,
    output logic job_done_ready,
    input anf_job_done_t job_done,
    input logic erase_done_valid,
    output logic erase_done_ready,
    input anf_erase_done_t erase_done,
    input logic read_timeout_valid,
    output logic read_timeout_ready,
    input logic [BLOCK_W-1:0] read_timeout_block,
    input logic [DIE_W-1:0] read_timeout_die,
    output logic [CFG.channels-1:0] fetch_valid,
    input logic [CFG.channels-1:0] fetch_ready,
    output anf_fetch_req_t [CFG.channels-1:0] fetch,
    input logic tbl_wr_valid,
    input anf_tbl_wr_t tbl_wr,
    input logic tbl_rd_valid,
    input anf_tbl_rd_t tbl_rd,
    output logic tbl_rsp_valid,
    output logic [63:0] tbl_rsp_data,
    output logic [BLOCK_W:0] free_count,
    output logic closed_valid,
    output logic [BLOCK_W-1:0] closed_block,
    output logic closed,
    output logic idle_valid,
    output logic [BLOCK_W-1:0] idle_block,
    output logic idle,
    input logic victim_valid,
    output logic victim_ready,
    input logic [BLOCK_W-1:0] victim_block,
    output logic erased_valid,
    output logic [BLOCK_W-1:0] erased_block,
    output logic no_parity_valid,
    input logic no_parity_ready,
    output logic [BLOCK_W-1:0] no_parity_block,
    output logic grown_full_event,
    input logic refetch_fail_valid,
    input anf_stream_e refetch_fail_stream,
    input logic refetch_fail_acc,
    input logic [1:0] stripe_query_valid,
    output logic [1:0] stripe_query_ready,
    input anf_stripe_query_t [1:0] stripe_query,
    output logic [1:0] stripe_info_valid,
    output anf_stripe_info_t [1:0] stripe_info
);

  localparam int unsigned DIES = CFG.channels * CFG.ces;
  localparam int unsigned JOBS = CFG.prog_jobs;
  localparam int unsigned JOB_IDX_W = $clog2(JOBS);
  localparam int unsigned SLOT_ADDR_W = $clog2(JOBS * SLOTS_PER_DIE_WL);
  localparam int unsigned COUNT_QUEUE = 4;

  // Job ids
  logic                                                         ids_filled;
  logic               [           STREAMS-1:0]                  spare_valid;
  logic               [           STREAMS-1:0][      JOB_W-1:0] spare_id;
  logic               [           STREAMS-1:0]                  spare_take;
  logic               [              JOBS-1:0]                  xor_pending;
  logic                                                         sb_init_done;
  logic                                                         running;
  logic                                                         erase_done_taken;

  // Stream wiring
  logic               [           STREAMS-1:0]                  realloc_job_valid;
  logic               [             JOB_W-1:0]                  realloc_job;
  logic               [           STREAMS-1:0]                  realloc_rd_valid;
  logic               [           STREAMS-1:0]                  realloc_rd_grant;
  logic               [           STREAMS-1:0][SLOT_ADDR_W-1:0] realloc_rd_addr;
  logic               [           STREAMS-1:0]                  realloc_free_valid;
  logic               [           STREAMS-1:0]                  realloc_free_ready;
  logic               [           STREAMS-1:0][      JOB_W-1:0] realloc_free_job;
  logic               [           STREAMS-1:0]                  open_valid;
  logic               [           STREAMS-1:0]                  open_ready;
  logic               [           STREAMS-1:0]                  opened_valid;
  logic               [           BLOCK_W-1:0]                  opened_block;
  logic               [              DIES-1:0]                  opened_bad;
  logic               [           STREAMS-1:0]                  close_valid;
  logic               [           STREAMS-1:0]                  close_ready;
  logic               [           STREAMS-1:0][    BLOCK_W-1:0] stream_block;
  logic               [           STREAMS-1:0]                  slot_wr_valid;
  logic               [           STREAMS-1:0]                  slot_wr_grant;
  logic               [           STREAMS-1:0][      JOB_W-1:0] slot_wr_job;
  logic               [           STREAMS-1:0][    INDEX_W-1:0] slot_wr_index;
  anf_alloc_req_t     [           STREAMS-1:0]                  slot_wr_data;
  logic               [           STREAMS-1:0]                  stream_job_valid;
  logic               [           STREAMS-1:0]                  stream_job_ready;
  logic               [           STREAMS-1:0][      JOB_W-1:0] stream_job_id;
  anf_alloc_job_rec_t [           STREAMS-1:0]                  stream_job_rec;
  logic               [           STREAMS-1:0]                  acc_open_valid;
  logic               [           STREAMS-1:0]                  acc_open_index;
  logic               [           STREAMS-1:0][       WL_W-1:0] acc_open_wordline;
  logic               [           STREAMS-1:0]                  go_drop;
  logic               [           STREAMS-1:0]                  lost_hit;
  logic               [           STREAMS-1:0][       ACCS-1:0] lost;
  logic               [           STREAMS-1:0][       WL_W-1:0] lost_wordline;
  logic                                                         member_pass_valid;
  anf_stream_e                                                  member_pass_stream;
  logic                                                         member_pass_acc;
  logic               [             DIE_W-1:0]                  member_pass_die;
  logic                                                         row_write;
  logic               [$clog2(CFG.blocks)-1:0]                  row_write_addr;
  logic               [              DIES-1:0]                  row_write_data;
  logic                                                         entry_write;
  logic               [$clog2(CFG.blocks)-1:0]                  entry_write_addr;
  anf_sb_entry_t                                                entry_write_data;
  logic               [     GROWN_ENTRIES-1:0]                  grown_used;
  anf_alloc_grown_t   [     GROWN_ENTRIES-1:0]                  grown_entry;
  logic               [           STREAMS-1:0]                  member_done_valid;
  logic               [           STREAMS-1:0]                  parity_done_valid;
  logic                                                         done_acc;
  logic               [           STREAMS-1:0]                  go_valid;
  logic               [           STREAMS-1:0]                  go_ready;
  anf_job_ref_t       [           STREAMS-1:0]                  go;
  logic               [           STREAMS-1:0][       WL_W-1:0] first_wordline;

  // Job output
  logic                                                         parity_job_valid;
  anf_stream_e                                                  parity_job_stream;
  logic                                                         parity_job_acc;
  logic               [             JOB_W-1:0]                  parity_job_id;

  // Tables
  anf_alloc_req_t                                               slot_read_data;
  logic                                                         fetch_rd_valid;
  logic                                                         fetch_rd_grant;
  logic               [       SLOT_ADDR_W-1:0]                  fetch_rd_addr;
  logic                                                         done_rd_valid;
  logic                                                         done_rd_grant;
  logic               [       SLOT_ADDR_W-1:0]                  done_rd_addr;
  logic                                                         fetch_rec_read;
  logic               [         JOB_IDX_W-1:0]                  fetch_rec_addr;
  anf_alloc_job_rec_t                                           fetch_rec_data;
  logic                                                         done_rec_read;
  logic               [         JOB_IDX_W-1:0]                  done_rec_addr;
  anf_alloc_job_rec_t                                           done_rec_data;

  // Completion
  logic                                                         grown_full;
  logic                                                         seal_valid;
  logic               [           BLOCK_W-1:0]                  lookup_block;
  logic               [             DIE_W-1:0]                  lookup_die;
  logic               [              WL_W-1:0]                  lookup_wordline;
  logic                                                         lookup_hit;
  logic               [           STREAMS-1:0][  WRITTEN_W-1:0] stream_written;

  logic                                                         xor_job_valid;
  logic                                                         xor_job_ready;
  logic               [             JOB_W-1:0]                  xor_job_id;
  anf_alloc_job_rec_t                                           xor_job_rec;
  logic                                                         grown_valid;
  logic                                                         grown_ready;
  anf_alloc_grown_t                                             grown;
  logic                                                         mark_valid;
  logic                                                         mark_ready;
  logic               [           BLOCK_W-1:0]                  mark_block;
  logic               [             DIE_W-1:0]                  mark_die;
  logic                                                         done_count_valid;
  logic                                                         done_count_ready;
  anf_alloc_count_t                                             done_count;
  logic                                                         done_free_valid;
  logic               [             JOB_W-1:0]                  done_free_job;
  logic                                                         free_valid;
  logic               [             JOB_W-1:0]                  free_job;
  logic                                                         count_in_valid;
  logic                                                         count_in_ready;
  anf_alloc_count_t                                             count_in;
  logic                                                         sb_count_valid;
  logic                                                         sb_count_ready;
  anf_alloc_count_t                                             sb_count;

  assign running = sb_init_done && ids_filled;
  assign erase_done_ready = erase_done_taken && running;
  assign init_done = running;

  // Flag a program failure that found the grown-defect table full. The flag is
  // registered on its way to anf_regs to keep the path inside this unit.
  assign seal_valid = grown_valid && grown_ready && grown_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grown_full_event <= 1'b0;
    end else begin
      grown_full_event <= seal_valid;
    end
  end

  // Flag the end of a GC stream reallocation, once its last slot is back in
  // the stream. GC pads again after it, as after a move of its own.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gc_realloc_done <= 1'b0;
    end else begin
      gc_realloc_done <= realloc_free_valid[STREAM_GC] && realloc_free_ready[STREAM_GC];
    end
  end

  anf_alloc_ids #(
      .CFG(CFG)
  ) u_ids (
      .clk(clk),
      .rst_n(rst_n),
      .enable(running),
      .filled(ids_filled),
      .done_free_valid(done_free_valid),
      .done_free_job(done_free_job),
      .realloc_free_valid(realloc_free_valid),
      .realloc_free_ready(realloc_free_ready),
      .realloc_free_job(realloc_free_job),
      .free_valid(free_valid),
      .free_job(free_job),
      .spare_valid(spare_valid),
      .spare_id(spare_id),
      .spare_take(spare_take)
  );

  // Host and GC streams, each with its reallocation of failed slots
  anf_alloc_streams #(
      .CFG(CFG)
  ) u_streams (
      .clk(clk),
      .rst_n(rst_n),
      .fill_timeout(policy.fill_timeout),
      .running(running),
      .host_req_valid(host_req_valid),
      .host_req_ready(host_req_ready),
      .host_req(host_req),
      .gc_req_valid(gc_req_valid),
      .gc_req_ready(gc_req_ready),
      .gc_req(gc_req),
      .flush_valid(flush_valid),
      .flush_ready(flush_ready),
      .flush(flush),
      .gc_flush_valid(gc_flush_valid),
      .gc_flush_ready(gc_flush_ready),
      .open_valid(open_valid),
      .open_ready(open_ready),
      .opened_valid(opened_valid),
      .opened_block(opened_block),
      .opened_bad(opened_bad),
      .close_valid(close_valid),
      .close_ready(close_ready),
      .stream_block(stream_block),
      .spare_valid(spare_valid),
      .spare_id(spare_id),
      .spare_take(spare_take),
      .slot_wr_valid(slot_wr_valid),
      .slot_wr_grant(slot_wr_grant),
      .slot_wr_job(slot_wr_job),
      .slot_wr_index(slot_wr_index),
      .slot_wr_data(slot_wr_data),
      .stream_job_valid(stream_job_valid),
      .stream_job_ready(stream_job_ready),
      .stream_job_id(stream_job_id),
      .stream_job_rec(stream_job_rec),
      .acc_open_valid(acc_open_valid),
      .acc_open_index(acc_open_index),
      .acc_open_wordline(acc_open_wordline),
      .member_done_valid(member_done_valid),
      .parity_done_valid(parity_done_valid),
      .done_acc(done_acc),
      .go_valid(go_valid),
      .go_ready(go_ready),
      .go(go),
      .go_drop(go_drop),
      .grown_valid(grown_valid),
      .grown_ready(grown_ready),
      .grown_full(grown_full),
      .grown_block(grown.block),
      .grown_die(grown.die),
      .lookup_block(lookup_block),
      .lookup_die(lookup_die),
      .lost_hit(lost_hit),
      .lost(lost),
      .lost_wordline(lost_wordline),
      .first_wordline(first_wordline),
      .stream_written(stream_written),
      .realloc_job_valid(realloc_job_valid),
      .realloc_job(realloc_job),
      .realloc_rd_valid(realloc_rd_valid),
      .realloc_rd_grant(realloc_rd_grant),
      .realloc_rd_addr(realloc_rd_addr),
      .slot_read_data(slot_read_data),
      .realloc_free_valid(realloc_free_valid),
      .realloc_free_ready(realloc_free_ready),
      .realloc_free_job(realloc_free_job)
  );

  anf_alloc_slots #(
      .CFG(CFG)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(slot_wr_valid),
      .wr_grant(slot_wr_grant),
      .wr_job(slot_wr_job),
      .wr_index(slot_wr_index),
      .wr_data(slot_wr_data),
      .fetch_rd_valid(fetch_rd_valid),
      .fetch_rd_grant(fetch_rd_grant),
      .fetch_rd_addr(fetch_rd_addr),
      .done_rd_valid(done_rd_valid),
      .done_rd_grant(done_rd_grant),
      .done_rd_addr(done_rd_addr),
      .realloc_rd_valid(realloc_rd_valid),
      .realloc_rd_grant(realloc_rd_grant),
      .realloc_rd_addr(realloc_rd_addr),
      .read_data(slot_read_data)
  );

  anf_alloc_jobs #(
      .CFG(CFG)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .xor_job_valid(xor_job_valid),
      .xor_job_ready(xor_job_ready),
      .xor_job_id(xor_job_id),
      .xor_job_rec(xor_job_rec),
      .stream_job_valid(stream_job_valid),
      .stream_job_ready(stream_job_ready),
      .stream_job_id(stream_job_id),
      .stream_job_rec(stream_job_rec),
      .count_in_valid(count_in_valid),
      .count_in_ready(count_in_ready),
      .count_in(count_in),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job(job),
      .parity_job_valid(parity_job_valid),
      .parity_job_stream(parity_job_stream),
      .parity_job_acc(parity_job_acc),
      .parity_job_id(parity_job_id),
      .fetch_rec_read(fetch_rec_read),
      .fetch_rec_addr(fetch_rec_addr),
      .fetch_rec_data(fetch_rec_data),
      .done_rec_read(done_rec_read),
      .done_rec_addr(done_rec_addr),
      .done_rec_data(done_rec_data),
      .free_valid(free_valid),
      .free_job(free_job),
      .xor_pending(xor_pending),
      .go_valid(go_valid),
      .go_ready(go_ready),
      .go(go),
      .go_drop(go_drop),
      .parity_go_valid(parity_go_valid),
      .parity_go_ready(parity_go_ready),
      .parity_go(parity_go),
      .parity_go_drop(parity_go_drop)
  );

  anf_alloc_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .enable(running),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start(start),
      .rec_read(fetch_rec_read),
      .rec_addr(fetch_rec_addr),
      .rec_data(fetch_rec_data),
      .xor_out(xor_pending),
      .acc_open_valid(acc_open_valid),
      .acc_open_index(acc_open_index),
      .slot_rd_valid(fetch_rd_valid),
      .slot_rd_grant(fetch_rd_grant),
      .slot_rd_addr(fetch_rd_addr),
      .slot_rd_data(slot_read_data),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch(fetch)
  );

  anf_alloc_done #(
      .CFG(CFG)
  ) u_done (
      .clk(clk),
      .rst_n(rst_n),
      .enable(running),
      .job_done_valid(job_done_valid),
      .job_done_ready(job_done_ready),
      .job_done(job_done),
      .rec_read(done_rec_read),
      .rec_addr(done_rec_addr),
      .rec_data(done_rec_data),
      .xor_out(xor_pending),
      .slot_rd_valid(done_rd_valid),
      .slot_rd_grant(done_rd_grant),
      .slot_rd_addr(done_rd_addr),
      .slot_rd_data(slot_read_data),
      .host_done_valid(host_done_valid),
      .host_done_ready(host_done_ready),
      .host_done(host_done),
      .gc_done_valid(gc_done_valid),
      .gc_done_ready(gc_done_ready),
      .gc_done(gc_done),
      .realloc_job_valid(realloc_job_valid),
      .realloc_job(realloc_job),
      .xor_job_valid(xor_job_valid),
      .xor_job_ready(xor_job_ready),
      .xor_job_id(xor_job_id),
      .xor_job_rec(xor_job_rec),
      .lookup_block(lookup_block),
      .lookup_die(lookup_die),
      .lookup_wordline(lookup_wordline),
      .lookup_hit(lookup_hit),
      .grown_valid(grown_valid),
      .grown_ready(grown_ready),
      .grown(grown),
      .first_wordline(first_wordline),
      .grown_full(grown_full),
      .lost_hit(lost_hit),
      .lost(lost),
      .lost_wordline(lost_wordline),
      .no_parity_valid(no_parity_valid),
      .no_parity_ready(no_parity_ready),
      .no_parity_block(no_parity_block),
      .member_pass_valid(member_pass_valid),
      .member_pass_stream(member_pass_stream),
      .member_pass_acc(member_pass_acc),
      .member_pass_die(member_pass_die),
      .count_valid(done_count_valid),
      .count_ready(done_count_ready),
      .count(done_count),
      .member_done_valid(member_done_valid),
      .parity_done_valid(parity_done_valid),
      .done_acc(done_acc),
      .free_valid(done_free_valid),
      .free_job(done_free_job)
  );

  // Queue count increments of sent jobs ahead of completion decrements
  anf_alloc_count_order #(
      .DEPTH(COUNT_QUEUE)
  ) u_count_order (
      .clk(clk),
      .rst_n(rst_n),
      .count_in_valid(count_in_valid),
      .count_in_ready(count_in_ready),
      .count_in(count_in),
      .done_count_valid(done_count_valid),
      .done_count_ready(done_count_ready),
      .done_count(done_count),
      .sb_count_valid(sb_count_valid),
      .sb_count_ready(sb_count_ready),
      .sb_count(sb_count)
  );

  // Queue the dies of timed-out reads for the pending row
  anf_alloc_mark u_mark (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_timeout_valid),
      .in_ready(read_timeout_ready),
      .in_block(read_timeout_block),
      .in_die(read_timeout_die),
      .out_valid(mark_valid),
      .out_ready(mark_ready),
      .out_block(mark_block),
      .out_die(mark_die)
  );

  anf_alloc_sb #(
      .CFG(CFG)
  ) u_sb (
      .clk(clk),
      .rst_n(rst_n),
      .host_stall(policy.host_stall_free),
      .gc_reserved(policy.gc_reserved),
      .init_done(sb_init_done),
      .open_valid(open_valid),
      .open_ready(open_ready),
      .opened_valid(opened_valid),
      .opened_block(opened_block),
      .opened_bad(opened_bad),
      .close_valid(close_valid),
      .close_ready(close_ready),
      .stream_block(stream_block),
      .stream_written(stream_written),
      .grown_valid(grown_valid),
      .grown_ready(grown_ready),
      .grown(grown),
      .grown_full(grown_full),
      .mark_valid(mark_valid),
      .mark_ready(mark_ready),
      .mark_block(mark_block),
      .mark_die(mark_die),
      .lookup_block(lookup_block),
      .lookup_die(lookup_die),
      .lookup_wordline(lookup_wordline),
      .lookup_hit(lookup_hit),
      .count_valid(sb_count_valid),
      .count_ready(sb_count_ready),
      .count(sb_count),
      .victim_valid(victim_valid),
      .victim_ready(victim_ready),
      .victim_block(victim_block),
      .erase_valid(erase_valid),
      .erase_ready(erase_ready),
      .erase(erase),
      .erase_done_valid(erase_done_valid && running),
      .erase_done_ready(erase_done_taken),
      .erase_done(erase_done),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .tbl_rd_valid(tbl_rd_valid),
      .tbl_rd(tbl_rd),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp_data(tbl_rsp_data),
      .free_count(free_count),
      .closed_valid(closed_valid),
      .closed_block(closed_block),
      .closed(closed),
      .idle_valid(idle_valid),
      .idle_block(idle_block),
      .idle(idle),
      .erased_valid(erased_valid),
      .erased_block(erased_block),
      .row_write(row_write),
      .row_write_addr(row_write_addr),
      .row_write_data(row_write_data),
      .entry_write(entry_write),
      .entry_write_addr(entry_write_addr),
      .entry_write_data(entry_write_data),
      .grown_used(grown_used),
      .grown_entry(grown_entry)
  );

  // Stripe records for the rebuild (port 0) and GC relocation (port 1)
  anf_alloc_stripe #(
      .CFG  (CFG),
      .PORTS(2)
  ) u_stripe (
      .clk(clk),
      .rst_n(rst_n),
      .enable(sb_init_done),
      .query_valid(stripe_query_valid),
      .query_ready(stripe_query_ready),
      .query(stripe_query),
      .info_valid(stripe_info_valid),
      .info(stripe_info),
      .row_write(row_write),
      .row_write_addr(row_write_addr),
      .row_write_data(row_write_data),
      .state_write(entry_write),
      .state_write_addr(entry_write_addr),
      .state_write_data(entry_write_data),
      .grown_used(grown_used),
      .grown_entry(grown_entry),
      .stream_block(stream_block),
      .stream_written(stream_written),
      .acc_open_valid(acc_open_valid),
      .acc_open_index(acc_open_index),
      .acc_open_wordline(acc_open_wordline),
      .parity_job_valid(parity_job_valid),
      .parity_job_stream(parity_job_stream),
      .parity_job_acc(parity_job_acc),
      .parity_job_id(parity_job_id),
      .pass_valid(job_done_valid && job_done_ready && job_done.pass),
      .pass_job(job_done.job),
      .member_pass_valid(member_pass_valid),
      .member_pass_stream(member_pass_stream),
      .member_pass_acc(member_pass_acc),
      .member_pass_die(member_pass_die),
      .parity_done_valid(parity_done_valid),
      .parity_done_acc(done_acc),
      .refetch_fail_valid(refetch_fail_valid),
      .refetch_fail_stream(refetch_fail_stream),
      .refetch_fail_acc(refetch_fail_acc),
      .seal_valid(seal_valid),
      .seal_block(grown.block)
  );

`ifndef SYNTHESIS
  readies_low_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !host_req_ready && !gc_req_ready && !flush_ready && !start_ready
      && !job_done_ready && !erase_done_ready);
`endif

endmodule
