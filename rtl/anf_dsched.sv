// Die scheduler

module anf_dsched
  import anf_pkg::*;
  import anf_dsched_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input anf_policy_t policy,
    output logic init_done,
    input logic read_req_valid,
    output logic read_req_ready,
    input anf_read_req_t read_req,
    input logic recov_read_valid,
    output logic recov_read_ready,
    input anf_recov_read_t recov_read,
    input logic job_valid,
    output logic job_ready,
    input anf_prog_job_t job,
    input logic parity_go_valid,
    output logic parity_go_ready,
    input anf_job_ref_t parity_go,
    input logic parity_go_drop,
    input logic erase_valid,
    output logic erase_ready,
    input anf_erase_job_t erase,
    output logic start_valid,
    input logic start_ready,
    output anf_job_ref_t start,
    output logic job_done_valid,
    input logic job_done_ready,
    output anf_job_done_t job_done,
    output logic erase_done_valid,
    input logic erase_done_ready,
    output anf_erase_done_t erase_done,
    input logic [CFG.channels-1:0] xor_folded,
    output logic stg_alloc_valid,
    input logic stg_alloc_ready,
    output anf_stg_alloc_req_t stg_alloc,
    input logic stg_grant_valid,
    output logic stg_grant_ready,
    input anf_stg_alloc_rsp_t stg_grant,
    output logic read_fail_valid,
    input logic read_fail_ready,
    output anf_cw_desc_t read_fail,
    output logic read_timeout_valid,
    input logic read_timeout_ready,
    output logic [BLOCK_W-1:0] read_timeout_block,
    output logic [DIE_W-1:0] read_timeout_die,
    output logic [CFG.channels-1:0] chan_cmd_valid,
    input logic [CFG.channels-1:0] chan_cmd_ready,
    output anf_chan_cmd_t [CFG.channels-1:0] chan_cmd,
    input logic [CFG.channels-1:0] chan_done_valid,
    output logic [CFG.channels-1:0] chan_done_ready,
    input anf_chan_done_t [CFG.channels-1:0] chan_done,
    input logic [CFG.channels-1:0][7:0] phy_rb_n,
    output logic die_timeout,
    output logic prog_fail,
    output logic erase_fail
);


  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned CES = CFG.ces;
  localparam int unsigned DIES = cfg_dies(CFG);
  localparam int unsigned CH_INDEX_W = (CHANNELS <= 1) ? 1 : $clog2(CHANNELS);
  localparam int unsigned JOBS = CFG.prog_jobs;
  localparam int unsigned JOB_IDX_W = $clog2(JOBS);
  localparam int unsigned PROG_W = $bits(anf_prog_job_t);

  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic [DIE_W-1:0]   die;
  } timeout_mark_t;

  typedef struct packed {
    anf_job_ref_t job;
    logic         drop;
  } parity_release_t;

  anf_dsched_queue_t   [      DIES-1:0]            queues;
  logic                                            started_q;
  logic                [  CHANNELS-1:0]            chan_started;
  anf_dsched_events_t  [  CHANNELS-1:0]            chan_events;
  anf_dsched_events_t                              events_any;

  // Channel requests
  logic                [  CHANNELS-1:0]            svc_valid;
  logic                [  CHANNELS-1:0]            svc_ready;
  anf_dsched_svc_req_t [  CHANNELS-1:0]            svc_req;
  logic                [  CHANNELS-1:0]            free_valid;
  logic                [  CHANNELS-1:0]            free_ready;
  logic                [  CHANNELS-1:0][ OP_W-1:0] free_op;
  logic                [  CHANNELS-1:0]            requeue_valid;
  logic                [  CHANNELS-1:0]            requeue_ready;
  anf_dsched_requeue_t [  CHANNELS-1:0]            requeue;
  logic                [  CHANNELS-1:0]            stg_valid;
  logic                [  CHANNELS-1:0]            stg_ready;
  anf_dsched_stg_req_t [  CHANNELS-1:0]            stg_req;
  logic                [  CHANNELS-1:0]            fail_valid;
  logic                [  CHANNELS-1:0]            fail_ready;
  anf_cw_desc_t        [  CHANNELS-1:0]            fail;
  logic                                            fail_arb_valid;
  logic                                            fail_arb_ready;
  anf_cw_desc_t                                    fail_arb;
  logic                                            fail_slice_ready;
  logic                                            mark_slice_ready;
  // Only the block and die of a failed codeword are marked
  /* verilator lint_off UNUSEDSIGNAL */
  anf_ppa_t                                        fail_ppa;
  /* verilator lint_on UNUSEDSIGNAL */
  timeout_mark_t                                   mark_in;
  timeout_mark_t                                   mark_out;
  logic                [  CHANNELS-1:0]            chan_start_valid;
  logic                [  CHANNELS-1:0]            chan_start_ready;
  anf_job_ref_t        [  CHANNELS-1:0]            chan_start;
  logic                [  CHANNELS-1:0]            chan_job_done_valid;
  logic                [  CHANNELS-1:0]            chan_job_done_ready;
  anf_job_done_t       [  CHANNELS-1:0]            chan_job_done;
  logic                [  CHANNELS-1:0]            chan_erase_done_valid;
  logic                [  CHANNELS-1:0]            chan_erase_done_ready;
  anf_erase_done_t     [  CHANNELS-1:0]            chan_erase_done;

  // Merged toward the pool and the ports
  logic                                            pool_svc_valid;
  logic                                            pool_svc_ready;
  anf_dsched_svc_req_t                             pool_svc;
  logic                                            rsp_valid;
  anf_dsched_svc_rsp_t                             pool_rsp;
  anf_dsched_svc_rsp_t                             rsp;
  anf_prog_job_t                                   rsp_job;
  logic                [      JOBS-1:0]            parity_drop;
  parity_release_t                                 parity_release;
  parity_release_t                                 parity_held;
  logic                                            parity_held_valid;
  logic                                            parity_held_ready;
  logic                                            pool_free_valid;
  logic                                            pool_free_ready;
  logic                [      OP_W-1:0]            pool_free_op;
  logic                                            pool_requeue_valid;
  logic                                            pool_requeue_ready;
  anf_dsched_requeue_t                             pool_requeue;
  logic                                            stg_arb_valid;
  logic                                            stg_arb_ready;
  anf_dsched_stg_req_t                             stg_arb;

  // XOR-out jobs, one held per channel
  logic                                            job_xor;
  logic                                            pool_job_valid;
  logic                                            pool_job_ready;
  logic                [  CHANNELS-1:0]            xor_valid;
  logic                [  CHANNELS-1:0]            xor_ready;
  logic                [  CHANNELS-1:0][JOB_W-1:0] xor_job;
  logic                [CH_INDEX_W-1:0]            xor_channel;

  // Staging grant routing
  logic                                            grant_valid;
  anf_dsched_grant_t                               grant;

  // ---------------------------------------------------------------------------
  // Op pool
  // ---------------------------------------------------------------------------

  assign parity_release = '{job: parity_go, drop: parity_go_drop};

  // Register the parity release ahead of the pool. Its job lookup feeds the
  // pool's intake stage, which leaves no room for the port's input delay.
  anf_slice #(
      .T(parity_release_t)
  ) u_parity_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(parity_go_valid),
      .in_ready(parity_go_ready),
      .in_data(parity_release),
      .out_valid(parity_held_valid),
      .out_ready(parity_held_ready),
      .out_data(parity_held)
  );

  anf_dsched_pool #(
      .CFG(CFG)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .age_limit(policy.age_limit),
      .enable(started_q),
      .read_req_valid(read_req_valid),
      .read_req_ready(read_req_ready),
      .read_req(read_req),
      .recov_read_valid(recov_read_valid),
      .recov_read_ready(recov_read_ready),
      .recov_read(recov_read),
      .job_valid(pool_job_valid),
      .job_ready(pool_job_ready),
      .job(job),
      .parity_go_valid(parity_held_valid),
      .parity_go_ready(parity_held_ready),
      .parity_go(parity_held.job),
      .erase_valid(erase_valid),
      .erase_ready(erase_ready),
      .erase(erase),
      .queues(queues),
      .svc_valid(pool_svc_valid),
      .svc_ready(pool_svc_ready),
      .svc_req(pool_svc),
      .svc_rsp_valid(rsp_valid),
      .svc_rsp(pool_rsp),
      .requeue_valid(pool_requeue_valid),
      .requeue_ready(pool_requeue_ready),
      .requeue(pool_requeue),
      .free_valid(pool_free_valid),
      .free_ready(pool_free_ready),
      .free_op(pool_free_op)
  );

  // Record the drop flag of each released parity job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_drop <= '0;
    end else if (parity_held_valid && parity_held_ready) begin
      parity_drop[parity_held.job.job[JOB_IDX_W-1:0]] <= parity_held.drop;
    end
  end

  // A dropped parity job is popped with ready cleared. Its die then reports it
  // done with pass = 1 and sends no program, so its stripe stays without parity.
  always_comb begin
    rsp     = pool_rsp;
    rsp_job = anf_prog_job_t'(pool_rsp.payload[PROG_W-1:0]);
    if (pool_rsp.kind == SVC_POP_PROG && rsp_job.kind == JOB_PARITY) begin
      rsp_job.ready           = !parity_drop[rsp_job.job[JOB_IDX_W-1:0]];
      rsp.payload[PROG_W-1:0] = rsp_job;
    end
  end

  // ---------------------------------------------------------------------------
  // XOR-out jobs
  // ---------------------------------------------------------------------------

  // Keep XOR-out jobs out of the die queues. They move no data on the bus, and
  // behind a parity placeholder on the failed die they could wait forever.
  assign job_xor = job.kind == JOB_XOROUT;
  assign xor_channel = CH_INDEX_W'(die_channel(CFG, job.die));
  assign pool_job_valid = job_valid && !job_xor;
  assign job_ready = job_xor ? started_q && !xor_valid[xor_channel] : pool_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xor_valid <= '0;
    end else begin
      for (int unsigned ch = 0; ch < CHANNELS; ch++) begin
        if (xor_ready[ch]) begin
          xor_valid[ch] <= 1'b0;
        end
      end
      if (job_valid && job_ready && job_xor) begin
        xor_valid[xor_channel] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid && job_ready && job_xor) begin
      xor_job[xor_channel] <= job.job;
    end
  end

  // ---------------------------------------------------------------------------
  // Channel schedulers
  // ---------------------------------------------------------------------------

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_chan
    anf_dsched_queue_t [CES-1:0] chan_queues;

    for (genvar ce = 0; ce < CES; ce++) begin : g_queue
      assign chan_queues[ce] = queues[ce*CHANNELS+ch];
    end

    // Keep each channel scheduler a netlist of its own in synthesis, like the
    // die contexts, so that ABC never maps the whole scheduler at once
    (* keep_hierarchy *)
    anf_dsched_chan #(
        .CFG(CFG),
        .CHANNEL(ch)
    ) u_chan (
        .clk(clk),
        .rst_n(rst_n),
        .policy(policy),
        .queues(chan_queues),
        .rb_n(phy_rb_n[ch][CES-1:0]),
        .started(chan_started[ch]),
        .xor_valid(xor_valid[ch]),
        .xor_ready(xor_ready[ch]),
        .xor_job(xor_job[ch]),
        .xor_folded(xor_folded[ch]),
        .svc_valid(svc_valid[ch]),
        .svc_ready(svc_ready[ch]),
        .svc_req(svc_req[ch]),
        .rsp_valid(rsp_valid),
        .rsp(rsp),
        .free_valid(free_valid[ch]),
        .free_ready(free_ready[ch]),
        .free_op(free_op[ch]),
        .requeue_valid(requeue_valid[ch]),
        .requeue_ready(requeue_ready[ch]),
        .requeue(requeue[ch]),
        .stg_valid(stg_valid[ch]),
        .stg_ready(stg_ready[ch]),
        .stg_req(stg_req[ch]),
        .grant_valid(grant_valid),
        .grant(grant),
        .fail_valid(fail_valid[ch]),
        .fail_ready(fail_ready[ch]),
        .fail(fail[ch]),
        .start_valid(chan_start_valid[ch]),
        .start_ready(chan_start_ready[ch]),
        .start(chan_start[ch]),
        .job_done_valid(chan_job_done_valid[ch]),
        .job_done_ready(chan_job_done_ready[ch]),
        .job_done(chan_job_done[ch]),
        .erase_done_valid(chan_erase_done_valid[ch]),
        .erase_done_ready(chan_erase_done_ready[ch]),
        .erase_done(chan_erase_done[ch]),
        .cmd_valid(chan_cmd_valid[ch]),
        .cmd_ready(chan_cmd_ready[ch]),
        .cmd(chan_cmd[ch]),
        .done_valid(chan_done_valid[ch]),
        .done_ready(chan_done_ready[ch]),
        .done(chan_done[ch]),
        .events(chan_events[ch])
    );
  end

  // ---------------------------------------------------------------------------
  // Shared ports
  // ---------------------------------------------------------------------------

  anf_dsched_arb #(
      .T(anf_dsched_svc_req_t),
      .N(CHANNELS)
  ) u_svc_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(svc_valid),
      .in_ready(svc_ready),
      .in_data(svc_req),
      .out_valid(pool_svc_valid),
      .out_ready(pool_svc_ready),
      .out_data(pool_svc)
  );

  anf_dsched_arb #(
      .T(logic [OP_W-1:0]),
      .N(CHANNELS)
  ) u_free_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(free_valid),
      .in_ready(free_ready),
      .in_data(free_op),
      .out_valid(pool_free_valid),
      .out_ready(pool_free_ready),
      .out_data(pool_free_op)
  );

  anf_dsched_arb #(
      .T(anf_dsched_requeue_t),
      .N(CHANNELS)
  ) u_requeue_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(requeue_valid),
      .in_ready(requeue_ready),
      .in_data(requeue),
      .out_valid(pool_requeue_valid),
      .out_ready(pool_requeue_ready),
      .out_data(pool_requeue)
  );

  anf_dsched_arb #(
      .T(anf_job_ref_t),
      .N(CHANNELS)
  ) u_start_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(chan_start_valid),
      .in_ready(chan_start_ready),
      .in_data(chan_start),
      .out_valid(start_valid),
      .out_ready(start_ready),
      .out_data(start)
  );

  anf_dsched_arb #(
      .T(anf_job_done_t),
      .N(CHANNELS)
  ) u_job_done_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(chan_job_done_valid),
      .in_ready(chan_job_done_ready),
      .in_data(chan_job_done),
      .out_valid(job_done_valid),
      .out_ready(job_done_ready),
      .out_data(job_done)
  );

  anf_dsched_arb #(
      .T(anf_erase_done_t),
      .N(CHANNELS)
  ) u_erase_done_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(chan_erase_done_valid),
      .in_ready(chan_erase_done_ready),
      .in_data(chan_erase_done),
      .out_valid(erase_done_valid),
      .out_ready(erase_done_ready),
      .out_data(erase_done)
  );

  // Codewords of reads that failed by a die timeout, toward recovery
  anf_dsched_arb #(
      .T(anf_cw_desc_t),
      .N(CHANNELS)
  ) u_fail_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fail_valid),
      .in_ready(fail_ready),
      .in_data(fail),
      .out_valid(fail_arb_valid),
      .out_ready(fail_arb_ready),
      .out_data(fail_arb)
  );

  // Send the die and block of each failed codeword to the allocator as well
  assign fail_arb_ready = fail_slice_ready && mark_slice_ready;
  assign fail_ppa = anf_ppa_t'(fail_arb.ppa);
  assign mark_in.block = fail_ppa.block;
  assign mark_in.die = fail_ppa.die;

  anf_slice #(
      .T(anf_cw_desc_t)
  ) u_fail_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fail_arb_valid && mark_slice_ready),
      .in_ready(fail_slice_ready),
      .in_data(fail_arb),
      .out_valid(read_fail_valid),
      .out_ready(read_fail_ready),
      .out_data(read_fail)
  );

  anf_slice #(
      .T(timeout_mark_t)
  ) u_mark_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fail_arb_valid && fail_slice_ready),
      .in_ready(mark_slice_ready),
      .in_data(mark_in),
      .out_valid(read_timeout_valid),
      .out_ready(read_timeout_ready),
      .out_data(mark_out)
  );

  assign read_timeout_block = mark_out.block;
  assign read_timeout_die   = mark_out.die;

  // Staging requests, tagged with the requesting die
  anf_dsched_arb #(
      .T(anf_dsched_stg_req_t),
      .N(CHANNELS)
  ) u_stg_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stg_valid),
      .in_ready(stg_ready),
      .in_data(stg_req),
      .out_valid(stg_arb_valid),
      .out_ready(stg_arb_ready),
      .out_data(stg_arb)
  );

  assign stg_alloc_valid = stg_arb_valid;
  assign stg_arb_ready = stg_alloc_ready;
  always_comb begin
    stg_alloc     = stg_arb.req;
    stg_alloc.tag = STG_TAG_W'(stg_arb.die);
  end

  // Route each grant by its tag and class, since anf_stage answers classes out of order
  assign stg_grant_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid <= 1'b0;
    end else begin
      grant_valid <= stg_grant_valid && stg_grant_ready;
    end
  end

  always_ff @(posedge clk) begin
    grant.die      <= DIE_W'(stg_grant.tag);
    grant.gc       <= stg_grant.sclass == SC_GC;
    grant.stg_slot <= stg_grant.stg_slot;
  end

  // ---------------------------------------------------------------------------
  // Start-up and events
  // ---------------------------------------------------------------------------

  always_comb begin
    events_any = '0;
    for (int unsigned ch = 0; ch < CHANNELS; ch++) begin
      events_any = events_any | chan_events[ch];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q   <= 1'b0;
      die_timeout <= 1'b0;
      prog_fail   <= 1'b0;
      erase_fail  <= 1'b0;
    end else begin
      started_q   <= &chan_started;
      die_timeout <= events_any.die_timeout;
      prog_fail   <= events_any.prog_fail;
      erase_fail  <= events_any.erase_fail;
    end
  end

  assign init_done = started_q;

`ifndef SYNTHESIS
  hold_start :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && !start_ready |=> start_valid);
  hold_stg :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_alloc_valid && !stg_alloc_ready |=> stg_alloc_valid);
  hold_read_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fail_valid && !read_fail_ready |=> read_fail_valid && $stable(
      read_fail
  ));
  hold_read_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_timeout_valid && !read_timeout_ready |=> read_timeout_valid && $stable(
      mark_out
  ));
`endif

endmodule
