// Program completion

module anf_alloc_done
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic job_done_valid,
    output logic job_done_ready,
    input anf_job_done_t job_done,
    output logic rec_read,
    output logic [$clog2(CFG.prog_jobs)-1:0] rec_addr,
    input anf_alloc_job_rec_t rec_data,
    input logic [CFG.prog_jobs-1:0] xor_out,
    output logic slot_rd_valid,
    input logic slot_rd_grant,
    output logic [$clog2(CFG.prog_jobs*SLOTS_PER_DIE_WL)-1:0] slot_rd_addr,
    input anf_alloc_req_t slot_rd_data,
    output logic host_done_valid,
    input logic host_done_ready,
    output anf_slot_done_t host_done,
    output logic gc_done_valid,
    input logic gc_done_ready,
    output anf_slot_done_t gc_done,
    output logic [STREAMS-1:0] realloc_job_valid,
    output logic [JOB_W-1:0] realloc_job,
    output logic xor_job_valid,
    input logic xor_job_ready,
    output logic [JOB_W-1:0] xor_job_id,
    output anf_alloc_job_rec_t xor_job_rec,
    output logic [BLOCK_W-1:0] lookup_block,
    output logic [DIE_W-1:0] lookup_die,
    output logic [WL_W-1:0] lookup_wordline,
    input logic lookup_hit,
    output logic grown_valid,
    input logic grown_ready,
    output anf_alloc_grown_t grown,
    input logic [STREAMS-1:0][WL_W-1:0] first_wordline,
    input logic grown_full,
    input logic [STREAMS-1:0] lost_hit,
    input logic [STREAMS-1:0][ACCS-1:0] lost,
    input logic [STREAMS-1:0][WL_W-1:0] lost_wordline,
    output logic no_parity_valid,
    input logic no_parity_ready,
    output logic [BLOCK_W-1:0] no_parity_block,
    output logic member_pass_valid,
    output anf_stream_e member_pass_stream,
    output logic member_pass_acc,
    output logic [DIE_W-1:0] member_pass_die,
    output logic count_valid,
    input logic count_ready,
    output anf_alloc_count_t count,
    output logic [STREAMS-1:0] member_done_valid,
    output logic [STREAMS-1:0] parity_done_valid,
    output logic done_acc,
    output logic free_valid,
    output logic [JOB_W-1:0] free_job
);

  localparam int unsigned JOB_IDX_W = $clog2(CFG.prog_jobs);
  localparam int unsigned SLOT_ADDR_W = $clog2(CFG.prog_jobs * SLOTS_PER_DIE_WL);

  typedef enum logic [3:0] {
    DN_IDLE,
    DN_RECORD,
    DN_DECIDE,
    DN_GROWN,
    DN_LOST,
    DN_XOR_JOB,
    DN_READ,
    DN_DATA,
    DN_EMIT,
    DN_COUNT,
    DN_FREE
  } done_state_e;

  done_state_e                      state;
  logic               [  JOB_W-1:0] job_q;
  logic                             pass_q;
  logic                             timeout_q;
  logic                             xor_q;
  anf_alloc_job_rec_t               rec_q;
  logic               [INDEX_W-1:0] index;
  anf_alloc_req_t                   desc_q;
  logic                             emit_done;
  anf_slot_done_t                   slot_done;
  logic                             parity_lost;

  // Accept one completion at a time
  assign job_done_ready = enable && state == DN_IDLE;
  assign rec_read = job_done_valid && job_done_ready;
  assign rec_addr = JOB_IDX_W'(job_done.job);

  assign slot_rd_valid = state == DN_READ;
  assign slot_rd_addr = (SLOT_ADDR_W'(JOB_IDX_W'(job_q)) << 4)
      + (SLOT_ADDR_W'(JOB_IDX_W'(job_q)) << 3) + SLOT_ADDR_W'(index);

  // Report passed slots to their owners
  assign slot_done.owner = desc_q.owner;
  assign slot_done.id = desc_q.id;
  assign slot_done.lpn = desc_q.lpn;
  assign slot_done.ppa = slot_ppa(rec_q.block, rec_q.wordline, rec_q.die, index);
  assign slot_done.ok = 1'b1;
  assign host_done = slot_done;
  assign gc_done = slot_done;
  assign host_done_valid = state == DN_EMIT && desc_q.owner == OWN_HOST;
  assign gc_done_valid = state == DN_EMIT && desc_q.owner == OWN_GC;
  assign emit_done = !(host_done_valid || gc_done_valid) || (host_done_valid && host_done_ready)
      || (gc_done_valid && gc_done_ready);

  assign xor_job_valid = state == DN_XOR_JOB;
  assign xor_job_id = job_q;
  always_comb begin
    xor_job_rec      = rec_q;
    xor_job_rec.kind = JOB_XOROUT;
  end

  assign lookup_block = rec_q.block;
  assign lookup_die = rec_q.die;
  assign lookup_wordline = rec_q.wordline;

  // Record grown defects
  assign parity_lost = rec_q.kind == JOB_PARITY || lost_hit[rec_q.stream] || grown_full;
  assign grown_valid = state == DN_GROWN;
  assign grown.block = rec_q.block;
  assign grown.die = rec_q.die;

  // Start the XOR-out range at an open stripe whose parity die is the failing die, so that
  // stripe reads as having no parity once it has closed
  assign grown.xor_wordline =
      (lost_hit[rec_q.stream] && lost_wordline[rec_q.stream] < rec_q.wordline)
      ? lost_wordline[rec_q.stream] : rec_q.wordline;
  assign grown.first_wordline = first_wordline[rec_q.stream];
  assign grown.timeout = timeout_q;

  assign count_valid = state == DN_COUNT && rec_q.owners != '0;
  assign count.block = rec_q.block;
  assign count.decrement = 1'b1;
  assign count.amount = rec_q.owners;

  // A data member counts for parity once its status is in, after any XOR-out pass
  always_comb begin
    member_done_valid = '0;
    parity_done_valid = '0;
    if (state == DN_DECIDE && rec_q.kind == JOB_DATA && xor_q) begin
      member_done_valid[rec_q.stream] = 1'b1;
    end
    if (state == DN_FREE && rec_q.kind == JOB_DATA && !xor_q) begin
      member_done_valid[rec_q.stream] = 1'b1;
    end
    if (state == DN_FREE && rec_q.kind == JOB_PARITY) begin
      parity_done_valid[rec_q.stream] = 1'b1;
    end
  end

  // Failed slots go to the stream's own reallocation queue, so completions never wait on a stream
  always_comb begin
    realloc_job_valid = '0;
    if (state == DN_COUNT && xor_q && (!count_valid || count_ready)) begin
      realloc_job_valid[rec_q.stream] = 1'b1;
    end
  end

  // Report passed data members to the stripe record
  assign member_pass_valid = state == DN_DECIDE && rec_q.kind == JOB_DATA && !xor_q && !lookup_hit
      && pass_q;
  assign member_pass_stream = rec_q.stream;
  assign member_pass_acc = rec_q.acc;
  assign member_pass_die = rec_q.die;

  assign no_parity_valid = state == DN_LOST;
  assign no_parity_block = rec_q.block;

  assign realloc_job = job_q;
  assign done_acc = rec_q.acc;
  assign free_valid = state == DN_FREE;
  assign free_job = job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= DN_IDLE;
      job_q <= '0;
      pass_q <= 1'b0;
      timeout_q <= 1'b0;
      xor_q <= 1'b0;
      rec_q <= '0;
      index <= '0;
      desc_q <= '0;
    end else begin
      case (state)
        DN_IDLE: begin
          if (rec_read) begin
            job_q <= job_done.job;
            pass_q <= job_done.pass;
            timeout_q <= job_done.timeout;
            state <= DN_RECORD;
          end
        end
        DN_RECORD: begin
          rec_q <= rec_data;
          xor_q <= xor_out[JOB_IDX_W'(job_q)];
          index <= '0;
          state <= DN_DECIDE;
        end
        // A die that already has a grown defect in this superblock is XORed out whatever its
        // status, and its parity job was dropped
        DN_DECIDE: begin
          if (rec_q.kind == JOB_PARITY) begin
            state <= (pass_q || lookup_hit || lost[rec_q.stream][rec_q.acc]) ? DN_FREE : DN_GROWN;
          end else if (xor_q) begin
            state <= DN_COUNT;
          end else if (lookup_hit) begin
            state <= DN_XOR_JOB;
          end else if (pass_q) begin
            state <= DN_READ;
          end else begin
            state <= DN_GROWN;
          end
        end
        DN_GROWN: begin
          if (grown_ready) begin
            if (parity_lost) begin
              state <= DN_LOST;
            end else begin
              state <= DN_XOR_JOB;
            end
          end
        end
        DN_LOST: begin
          if (no_parity_ready) begin
            state <= (rec_q.kind == JOB_PARITY) ? DN_FREE : DN_XOR_JOB;
          end
        end
        DN_XOR_JOB: begin
          if (xor_job_ready) begin
            state <= DN_IDLE;
          end
        end
        DN_READ: begin
          if (slot_rd_grant) begin
            state <= DN_DATA;
          end
        end
        DN_DATA: begin
          desc_q <= slot_rd_data;
          state  <= DN_EMIT;
        end
        DN_EMIT: begin
          if (emit_done) begin
            if (index == INDEX_W'(LAST_INDEX)) begin
              state <= DN_COUNT;
            end else begin
              index <= index + 1'b1;
              state <= DN_READ;
            end
          end
        end
        DN_COUNT: begin
          if (!count_valid || count_ready) begin
            state <= xor_q ? DN_IDLE : DN_FREE;
          end
        end
        DN_FREE: begin
          state <= DN_IDLE;
        end
        default: state <= DN_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  host_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_done_valid && !host_done_ready |=> host_done_valid && $stable(
      host_done
  ));
  gc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_done_valid && !gc_done_ready |=> gc_done_valid && $stable(
      gc_done
  ));
  xor_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      xor_job_valid && !xor_job_ready |=> xor_job_valid && $stable(
      xor_job_id
  ));
  no_xor_of_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == DN_DECIDE |-> !(xor_q && rec_q.kind != JOB_DATA));
  no_parity_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      no_parity_valid && !no_parity_ready |=> no_parity_valid && $stable(
      no_parity_block
  ));
  done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_done_valid && !job_done_ready |=> job_done_valid && $stable(
      job_done
  ));
`endif

endmodule
