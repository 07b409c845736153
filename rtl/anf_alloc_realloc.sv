// Program failure reallocation

module anf_alloc_realloc
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic job_valid,
    input logic [JOB_W-1:0] job,
    output logic slot_rd_valid,
    input logic slot_rd_grant,
    output logic [$clog2(CFG.prog_jobs*SLOTS_PER_DIE_WL)-1:0] slot_rd_addr,
    input anf_alloc_req_t slot_rd_data,
    output logic realloc_valid,
    input logic realloc_ready,
    output anf_alloc_req_t realloc,
    output logic free_valid,
    input logic free_ready,
    output logic [JOB_W-1:0] free_job
);

  localparam int unsigned JOBS = CFG.prog_jobs;
  localparam int unsigned JOB_IDX_W = $clog2(JOBS);
  localparam int unsigned SLOT_ADDR_W = $clog2(JOBS * SLOTS_PER_DIE_WL);

  typedef enum logic [2:0] {
    RA_IDLE,
    RA_READ,
    RA_DATA,
    RA_EMIT,
    RA_FREE
  } realloc_state_e;

  realloc_state_e                      state;
  logic                                queue_ready;
  logic                                queue_valid;
  logic           [         JOB_W-1:0] queue_job;
  logic           [$clog2(JOBS+1)-1:0] queue_count;
  logic           [       INDEX_W-1:0] index;
  anf_alloc_req_t                      desc_q;
  logic                                emit_done;

  // Every queued job holds its own id, so the queue never fills
  anf_fifo #(
      .T(logic [JOB_W-1:0]),
      .DEPTH(JOBS)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(job_valid),
      .in_ready(queue_ready),
      .in_data(job),
      .out_valid(queue_valid),
      .out_ready(state == RA_FREE && free_ready),
      .out_data(queue_job),
      .count(queue_count)
  );

  assign slot_rd_valid = state == RA_READ;
  assign slot_rd_addr = (SLOT_ADDR_W'(JOB_IDX_W'(queue_job)) << 4)
      + (SLOT_ADDR_W'(JOB_IDX_W'(queue_job)) << 3) + SLOT_ADDR_W'(index);
  assign realloc_valid = state == RA_EMIT && is_owner(desc_q.owner);
  assign realloc = desc_q;
  assign emit_done = !realloc_valid || realloc_ready;
  assign free_valid = state == RA_FREE;
  assign free_job = queue_job;

  // Hand the host and GC slots of a failed die-wordline back to the stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state  <= RA_IDLE;
      index  <= '0;
      desc_q <= '0;
    end else begin
      case (state)
        RA_IDLE: begin
          if (queue_valid) begin
            index <= '0;
            state <= RA_READ;
          end
        end
        RA_READ: begin
          if (slot_rd_grant) begin
            state <= RA_DATA;
          end
        end
        RA_DATA: begin
          desc_q <= slot_rd_data;
          state  <= RA_EMIT;
        end
        RA_EMIT: begin
          if (emit_done) begin
            if (index == INDEX_W'(LAST_INDEX)) begin
              state <= RA_FREE;
            end else begin
              index <= index + 1'b1;
              state <= RA_READ;
            end
          end
        end
        RA_FREE: begin
          if (free_ready) begin
            state <= RA_IDLE;
          end
        end
        default: state <= RA_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  queue_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> queue_ready);
  queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= ($clog2(JOBS + 1))'(JOBS));
  realloc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      realloc_valid && !realloc_ready |=> realloc_valid && $stable(
      realloc
  ));
`endif

endmodule
