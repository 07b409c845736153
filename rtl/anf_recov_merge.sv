// Recovery decoder results in finish order

module anf_recov_merge
  import anf_pkg::*;
  import anf_recov_pkg::*;
#(
    parameter  int unsigned DECODERS   = 3,
    parameter  int unsigned FAIL_DEPTH = 2,
    localparam int unsigned DECODER_W  = (DECODERS <= 1) ? 1 : $clog2(DECODERS)
) (
    input logic clk,
    input logic rst_n,

    // Jobs as the feed starts them
    input  logic                           start_valid,
    input  anf_recov_job_t                 start_job,
    input  logic           [DECODER_W-1:0] start_decoder,
    output logic           [ DECODERS-1:0] decoder_free,
    output logic                           fail_room,

    // Decoders
    input  logic        [DECODERS-1:0] ms_valid,
    output logic        [DECODERS-1:0] ms_ready,
    input  anf_ms_out_t [DECODERS-1:0] ms,

    // Job and decisions to the output
    output logic           job_valid,
    output anf_recov_job_t job,
    input  logic           job_done,
    output logic           out_valid,
    input  logic           out_ready,
    output anf_ms_out_t    out_data
);

  // Decoder slots
  logic           [ DECODERS-1:0] busy;
  logic           [ DECODERS-1:0] queued;
  anf_recov_job_t [ DECODERS-1:0] slot_job;
  logic                           start_fail;
  logic                           start_decode;

  // Finish order
  logic           [ DECODERS-1:0] finishing;
  logic                           finish_push;
  logic                           finish_room;
  logic           [DECODER_W-1:0] finish_decoder;
  logic                           finish_valid;
  logic                           finish_pop;
  logic           [DECODER_W-1:0] finish_head;

  // Fail jobs
  logic                           fail_valid;
  logic                           fail_pop;
  anf_recov_job_t                 fail_head;

  // Job in service
  logic                           serving_fail;
  logic                           streaming;
  logic           [DECODER_W-1:0] serving_decoder;
  logic                           prefer_fail;
  logic                           pick;
  logic                           pick_fail;
  logic                           taken_last;

  assign start_fail   = start_valid && start_job.kind == JOB_FAIL;
  assign start_decode = start_valid && start_job.kind != JOB_FAIL;
  assign decoder_free = ~busy;

  // Queue each decoder once its first decision is out
  always_comb begin
    finishing      = ms_valid & busy & ~queued;
    finish_push    = finishing != '0;
    finish_decoder = '0;
    for (int index = DECODERS - 1; index >= 0; index--) begin
      if (finishing[index]) begin
        finish_decoder = DECODER_W'(index);
      end
    end
  end

  anf_fifo #(
      .T    (logic [DECODER_W-1:0]),
      .DEPTH(DECODERS)
  ) u_finish (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (finish_push),
      .in_ready (finish_room),
      .in_data  (finish_decoder),
      .out_valid(finish_valid),
      .out_ready(finish_pop),
      .out_data (finish_head),
      .count    ()
  );

  anf_fifo #(
      .T    (anf_recov_job_t),
      .DEPTH(FAIL_DEPTH)
  ) u_fail (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (start_fail),
      .in_ready (fail_room),
      .in_data  (start_job),
      .out_valid(fail_valid),
      .out_ready(fail_pop),
      .out_data (fail_head),
      .count    ()
  );

  // Take the two queues in turn while both wait
  assign pick       = !job_valid && (finish_valid || fail_valid);
  assign pick_fail  = fail_valid && (!finish_valid || prefer_fail);
  assign finish_pop = pick && !pick_fail;
  assign fail_pop   = pick && pick_fail;

  // Pass the served decoder's decisions through
  assign out_valid  = streaming && ms_valid[serving_decoder];
  assign out_data   = ms[serving_decoder];
  assign taken_last = out_valid && out_ready && out_data.last;

  always_comb begin
    ms_ready = '0;
    ms_ready[serving_decoder] = streaming && out_ready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy            <= '0;
      queued          <= '0;
      serving_fail    <= 1'b0;
      serving_decoder <= '0;
      streaming       <= 1'b0;
      prefer_fail     <= 1'b0;
      job_valid       <= 1'b0;
    end else begin
      // Track each decoder from its load to its last decision
      if (finish_push) begin
        queued[finish_decoder] <= 1'b1;
      end
      if (taken_last) begin
        busy[serving_decoder]   <= 1'b0;
        queued[serving_decoder] <= 1'b0;
        streaming               <= 1'b0;
      end
      if (start_decode) begin
        busy[start_decoder] <= 1'b1;
      end

      // Serve one job until the output is done with it
      if (pick) begin
        serving_fail    <= pick_fail;
        serving_decoder <= pick_fail ? serving_decoder : finish_head;
        streaming       <= !pick_fail;
        prefer_fail     <= !pick_fail;
        job_valid       <= 1'b1;
      end else if (job_done) begin
        job_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_decode) begin
      slot_job[start_decoder] <= start_job;
    end
    if (pick) begin
      job <= pick_fail ? fail_head : slot_job[finish_head];
    end
  end

`ifndef SYNTHESIS
  start_on_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_decode |-> 32'(start_decoder) < DECODERS && !busy[start_decoder]);
  fail_taken :
  assert property (@(posedge clk) disable iff (!rst_n) start_fail |-> fail_room);
  decisions_of_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (ms_valid & ~busy) == '0);
  hold_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  hold_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_done |=> job_valid && $stable(
      job
  ));
  done_with_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |-> job_valid);
  finish_kept :
  assert property (@(posedge clk) disable iff (!rst_n) finish_push |-> finish_room);
  decoder_job_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !serving_fail |-> job.kind != JOB_FAIL);
  stream_of_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      streaming |-> job_valid && busy[serving_decoder]);
  fail_job_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && serving_fail |-> job.kind == JOB_FAIL && !out_valid);
`endif

endmodule
