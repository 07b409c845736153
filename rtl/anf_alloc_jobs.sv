// Program job output

module anf_alloc_jobs
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic xor_job_valid,
    output logic xor_job_ready,
    input logic [JOB_W-1:0] xor_job_id,
    input anf_alloc_job_rec_t xor_job_rec,
    input logic [STREAMS-1:0] stream_job_valid,
    output logic [STREAMS-1:0] stream_job_ready,
    input logic [STREAMS-1:0][JOB_W-1:0] stream_job_id,
    input anf_alloc_job_rec_t [STREAMS-1:0] stream_job_rec,
    output logic count_in_valid,
    input logic count_in_ready,
    output anf_alloc_count_t count_in,
    output logic job_valid,
    input logic job_ready,
    output anf_prog_job_t job,
    output logic parity_job_valid,
    output anf_stream_e parity_job_stream,
    output logic parity_job_acc,
    output logic [JOB_W-1:0] parity_job_id,
    input logic fetch_rec_read,
    input logic [$clog2(CFG.prog_jobs)-1:0] fetch_rec_addr,
    output anf_alloc_job_rec_t fetch_rec_data,
    input logic done_rec_read,
    input logic [$clog2(CFG.prog_jobs)-1:0] done_rec_addr,
    output anf_alloc_job_rec_t done_rec_data,
    input logic free_valid,
    // Ids above the configured job count never occur
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [JOB_W-1:0] free_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [CFG.prog_jobs-1:0] xor_pending,
    input logic [STREAMS-1:0] go_valid,
    output logic [STREAMS-1:0] go_ready,
    input anf_job_ref_t [STREAMS-1:0] go,
    input logic [STREAMS-1:0] go_drop,
    output logic parity_go_valid,
    input logic parity_go_ready,
    output anf_job_ref_t parity_go,
    output logic parity_go_drop
);

  localparam int unsigned JOBS = CFG.prog_jobs;
  localparam int unsigned JOB_IDX_W = $clog2(JOBS);

  logic                           job_q_valid;
  logic                           job_turn;
  logic                           job_load;
  logic                           job_from_xor;
  logic                           job_pick;
  logic                           job_rec_write;
  logic               [JOB_W-1:0] job_load_id;
  anf_alloc_job_rec_t             job_load_rec;
  logic                           go_q_valid;

  // Send jobs, XOR-out passes first
  assign job_from_xor = xor_job_valid;
  assign job_pick = (stream_job_valid[STREAM_HOST] && stream_job_valid[STREAM_GC]) ? job_turn
      : stream_job_valid[STREAM_GC];
  assign job_load = (!job_q_valid || job_ready)
      && (job_from_xor || (|stream_job_valid && count_in_ready));
  assign xor_job_ready = job_load && job_from_xor;
  assign stream_job_ready[STREAM_HOST] = job_load && !job_from_xor && job_pick == STREAM_HOST;
  assign stream_job_ready[STREAM_GC] = job_load && !job_from_xor && job_pick == STREAM_GC;
  assign job_load_id = job_from_xor ? xor_job_id : stream_job_id[job_pick];
  assign job_load_rec = job_from_xor ? xor_job_rec : stream_job_rec[job_pick];
  assign job_rec_write = job_load && !job_from_xor;
  assign parity_job_valid = job_rec_write && job_load_rec.kind == JOB_PARITY;
  assign parity_job_stream = job_load_rec.stream;
  assign parity_job_acc = job_load_rec.acc;
  assign parity_job_id = job_load_id;
  assign count_in_valid = job_rec_write && job_load_rec.owners != '0;
  assign count_in.block = job_load_rec.block;
  assign count_in.decrement = 1'b0;
  assign count_in.amount = job_load_rec.owners;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q_valid <= 1'b0;
      job         <= '0;
      job_turn    <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        job_q_valid <= 1'b0;
      end
      if (job_load) begin
        job_q_valid  <= 1'b1;
        job.job      <= job_load_id;
        job.kind     <= job_load_rec.kind;
        job.stream   <= job_load_rec.stream;
        job.die      <= job_load_rec.die;
        job.block    <= job_load_rec.block;
        job.wordline <= job_load_rec.wordline;
        job.ready    <= job_load_rec.kind != JOB_PARITY;
      end
      if (job_load && !job_from_xor && &stream_job_valid) begin
        job_turn <= ~job_turn;
      end
    end
  end

  assign job_valid = job_q_valid;

  anf_ram_1r1w #(
      .WIDTH($bits(anf_alloc_job_rec_t)),
      .DEPTH(JOBS)
  ) u_fetch_records (
      .clk(clk),
      .write(job_rec_write),
      .write_addr(JOB_IDX_W'(job_load_id)),
      .write_data(job_load_rec),
      .read(fetch_rec_read),
      .read_addr(fetch_rec_addr),
      .read_data(fetch_rec_data)
  );

  anf_ram_1r1w #(
      .WIDTH($bits(anf_alloc_job_rec_t)),
      .DEPTH(JOBS)
  ) u_done_records (
      .clk(clk),
      .write(job_rec_write),
      .write_addr(JOB_IDX_W'(job_load_id)),
      .write_data(job_load_rec),
      .read(done_rec_read),
      .read_addr(done_rec_addr),
      .read_data(done_rec_data)
  );

  // Mark jobs in their XOR-out pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xor_pending <= '0;
    end else begin
      if (xor_job_valid && xor_job_ready) begin
        xor_pending[JOB_IDX_W'(xor_job_id)] <= 1'b1;
      end
      if (free_valid) begin
        xor_pending[JOB_IDX_W'(free_job)] <= 1'b0;
      end
    end
  end

  // Send parity releases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_q_valid     <= 1'b0;
      parity_go      <= '0;
      parity_go_drop <= 1'b0;
    end else begin
      if (parity_go_valid && parity_go_ready) begin
        go_q_valid <= 1'b0;
      end
      if (go_ready[STREAM_HOST]) begin
        go_q_valid     <= 1'b1;
        parity_go      <= go[STREAM_HOST];
        parity_go_drop <= go_drop[STREAM_HOST];
      end else if (go_ready[STREAM_GC]) begin
        go_q_valid     <= 1'b1;
        parity_go      <= go[STREAM_GC];
        parity_go_drop <= go_drop[STREAM_GC];
      end
    end
  end

  assign parity_go_valid = go_q_valid;
  assign go_ready[STREAM_HOST] = go_valid[STREAM_HOST] && (!go_q_valid || parity_go_ready);
  assign go_ready[STREAM_GC] = go_valid[STREAM_GC] && !go_valid[STREAM_HOST]
      && (!go_q_valid || parity_go_ready);

`ifndef SYNTHESIS
  job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job
  ));
  go_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      parity_go_valid && !parity_go_ready |=> parity_go_valid && $stable(
      parity_go
  ) && $stable(
      parity_go_drop
  ));
  parity_job_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> job.ready == (job.kind != JOB_PARITY));
`endif

endmodule
