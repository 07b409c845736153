// Die scheduler queues and ages

(* keep_hierarchy *)
module anf_dsched_queues
  import anf_pkg::*;
  import anf_dsched_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic [TIMER_W-1:0] age_limit,
    input logic s1_fire,
    input logic s1_read,
    input logic s1_erase,
    input logic enable,
    input logic s1_job,
    input logic [$clog2(CFG.prog_jobs)-1:0] s1_job_id,
    input logic s1_job_ready,
    input logic need_group,
    input logic [1:0] s1_queue,
    input logic [$clog2(cfg_dies(CFG))-1:0] s1_die,
    input logic [$clog2(CFG.die_ops/4)-1:0] alloc_group,
    input logic [$clog2(CFG.die_ops)-1:0] alloc_op,
    input logic sv1_issue,
    input logic [1:0] sv1_queue,
    input logic sv1_pop_op,
    input logic sv1_pop_erase,
    input logic [$clog2(cfg_dies(CFG))-1:0] sv1_die,
    input logic [$clog2(CFG.die_ops/4)-1:0] issue_next,
    input logic sv2_valid,
    input anf_dsched_svc_e sv2_kind,
    input logic [$clog2(cfg_dies(CFG))-1:0] sv2_die,
    input logic [$clog2(CFG.die_ops)-1:0] link_next,
    input logic parity_go_valid,
    output logic parity_go_ready,
    input anf_job_ref_t parity_go,
    output logic parity_take,
    // Only the job id of a popped program is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [PAYLOAD_W-1:0] popped,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic requeue,
    input logic requeue_open,
    input logic [1:0] requeue_queue,
    input logic [$clog2(cfg_dies(CFG))-1:0] requeue_die,
    input logic [$clog2(CFG.die_ops/4)-1:0] requeue_group,
    output logic [2:0][cfg_dies(CFG)-1:0] gq_busy,
    output logic [$clog2(CFG.die_ops/4)-1:0] gq_head[3][cfg_dies(CFG)],
    output logic [$clog2(CFG.die_ops/4)-1:0] gq_tail[3][cfg_dies(CFG)],
    output logic [1:0][cfg_dies(CFG)-1:0] oq_busy,
    output logic [$clog2(CFG.die_ops)-1:0] oq_head[2][cfg_dies(CFG)],
    output logic [$clog2(CFG.die_ops)-1:0] oq_tail[2][cfg_dies(CFG)],
    output anf_dsched_queue_t [cfg_dies(CFG)-1:0] queues
);

  localparam int unsigned DIES = cfg_dies(CFG);
  localparam int unsigned OPS = CFG.die_ops;
  localparam int unsigned GROUPS = CFG.die_ops / 4;
  localparam int unsigned OP_IDX_W = $clog2(OPS);
  localparam int unsigned JOBS = CFG.prog_jobs;
  localparam int unsigned JOB_IDX_W = $clog2(JOBS);
  localparam int unsigned STAMPS = OPS + GROUPS;
  localparam int unsigned STAMP_IDX_W = $clog2(STAMPS);
  localparam int unsigned DIE_IDX_W = $clog2(DIES);
  localparam int unsigned QUEUE_READ = 0;
  localparam int unsigned QUEUE_GC = 1;
  localparam int unsigned QUEUE_RECOV = 2;
  localparam int unsigned GROUP_QUEUES = 3;
  localparam int unsigned QUEUE_PROG = 0;
  localparam int unsigned QUEUE_ERASE = 1;
  localparam int unsigned AGE_GC = 0;
  localparam int unsigned AGE_PROG = 1;
  localparam int unsigned AGE_ERASE = 2;
  localparam int unsigned AGE_CLASSES = 3;

  typedef logic [OP_IDX_W-1:0] op_idx_t;
  typedef logic [DIE_IDX_W-1:0] die_idx_t;
  typedef logic [STAMP_IDX_W-1:0] stamp_idx_t;

  // Arrival stamp of an op or group, and for a program whether it may start
  typedef struct packed {
    logic               ready;
    logic [TIMER_W-1:0] time_stamp;
  } stamp_t;

  // Parity release
  op_idx_t job_op[JOBS];
  op_idx_t parity_op;
  logic [JOBS-1:0] job_present;
  // Only the job id of a popped program is read here
  /* verilator lint_off UNUSEDSIGNAL */
  anf_prog_job_t popped_job;
  /* verilator lint_on UNUSEDSIGNAL */

  // Program readiness, looked up again for the next head after a pop
  logic [DIES-1:0] head_ready;
  logic [DIES-1:0] parity_hit;
  logic sv2_single;
  logic sv2_pop_erase;
  logic ready_lookup;
  op_idx_t ready_head;
  logic sv3_ready_load;
  die_idx_t sv3_die;
  logic sv3_ready_forward;

  // Stamp RAM
  logic [TIMER_W-1:0] now;
  logic stamp_write;
  stamp_idx_t stamp_write_index;
  stamp_t stamp_write_data;
  logic stamp_read;
  stamp_idx_t stamp_read_index;
  stamp_t stamp_read_data;

  // Age scan over the queue heads, one die and class per cycle
  die_idx_t scan_die;
  logic [1:0] scan_class;
  stamp_idx_t scan_index;
  logic scan_waiting;
  logic scan_moved;
  logic scan_valid;
  die_idx_t scan_check_die;
  logic [1:0] scan_check_class;
  logic [TIMER_W-1:0] scan_elapsed;
  logic [DIES-1:0][AGE_CLASSES-1:0] restart;
  logic [DIES-1:0][AGE_CLASSES-1:0] waiting;
  logic [DIES-1:0][AGE_CLASSES-1:0] moved;
  logic [AGE_CLASSES-1:0] aged[DIES];

  // A release waits until its job is in the pool, so it never marks a stale op.
  // It also waits while a requeue stamps its new group.
  assign parity_go_ready = enable && job_present[parity_go.job[JOB_IDX_W-1:0]] && !requeue_open;
  assign parity_take = parity_go_valid && parity_go_ready;
  assign parity_op = job_op[parity_go.job[JOB_IDX_W-1:0]];
  assign popped_job = anf_prog_job_t'(popped[$bits(anf_prog_job_t)-1:0]);

  always_ff @(posedge clk) begin
    if (s1_fire && s1_job) begin
      job_op[s1_job_id] <= alloc_op;
    end
  end

  // Track jobs in the pool from intake until their pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_present <= '0;
    end else begin
      if (sv2_valid && sv2_kind == SVC_POP_PROG) begin
        job_present[popped_job.job[JOB_IDX_W-1:0]] <= 1'b0;
      end
      if (s1_fire && s1_job) begin
        job_present[s1_job_id] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < DIES; d++) begin
      parity_hit[d] = parity_take && oq_busy[QUEUE_PROG][d] && oq_head[QUEUE_PROG][d] == parity_op;
    end
  end

  // Die queues, with a push and a pop in the same cycle allowed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gq_busy <= '0;
      oq_busy <= '0;
    end else begin
      for (int unsigned q = 0; q < GROUP_QUEUES; q++) begin
        for (int unsigned d = 0; d < DIES; d++) begin
          logic push;
          logic pop;
          push = s1_fire && need_group && s1_queue == 2'(q) && s1_die == die_idx_t'(d);
          pop  = sv1_issue && sv1_queue == 2'(q) && sv1_die == die_idx_t'(d);
          if (push || (requeue && requeue_queue == 2'(q) && requeue_die == die_idx_t'(d))) begin
            gq_busy[q][d] <= 1'b1;
          end else if (pop && gq_head[q][d] == gq_tail[q][d]) begin
            gq_busy[q][d] <= 1'b0;
          end
        end
      end
      for (int unsigned q = 0; q < 2; q++) begin
        for (int unsigned d = 0; d < DIES; d++) begin
          logic push;
          logic pop;
          push = s1_fire && !s1_read && (s1_erase) == (q == QUEUE_ERASE) && s1_die == die_idx_t'(d);
          pop = sv1_pop_op && sv1_pop_erase == (q == QUEUE_ERASE) && sv1_die == die_idx_t'(d);
          if (push) begin
            oq_busy[q][d] <= 1'b1;
          end else if (pop && oq_head[q][d] == oq_tail[q][d]) begin
            oq_busy[q][d] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < GROUP_QUEUES; q++) begin
      for (int unsigned d = 0; d < DIES; d++) begin
        logic push;
        logic pop;
        logic single;
        logic front;
        push = s1_fire && need_group && s1_queue == 2'(q) && s1_die == die_idx_t'(d);
        pop = sv1_issue && sv1_queue == 2'(q) && sv1_die == die_idx_t'(d);
        front = requeue && requeue_queue == 2'(q) && requeue_die == die_idx_t'(d);
        single = gq_head[q][d] == gq_tail[q][d];
        if (front) begin
          gq_head[q][d] <= requeue_group;
        end else if (push && (!gq_busy[q][d] || (pop && single))) begin
          gq_head[q][d] <= alloc_group;
        end else if (pop) begin
          gq_head[q][d] <= issue_next;
        end
        if (push || (front && !gq_busy[q][d])) begin
          gq_tail[q][d] <= push ? alloc_group : requeue_group;
        end
      end
    end
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned d = 0; d < DIES; d++) begin
        logic push;
        logic pop;
        logic single;
        push = s1_fire && !s1_read && (s1_erase) == (q == QUEUE_ERASE) && s1_die == die_idx_t'(d);
        pop = sv1_pop_op && sv1_pop_erase == (q == QUEUE_ERASE) && sv1_die == die_idx_t'(d);
        single = oq_head[q][d] == oq_tail[q][d];
        if (push && (!oq_busy[q][d] || (pop && single))) begin
          oq_head[q][d] <= alloc_op;
        end else if (sv2_valid && (sv2_kind == SVC_POP_PROG || sv2_kind == SVC_POP_ERASE)
            && sv2_pop_erase == (q == QUEUE_ERASE) && sv2_die == die_idx_t'(d) && !sv2_single) begin
          oq_head[q][d] <= link_next;
        end
        if (push) begin
          oq_tail[q][d] <= alloc_op;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Program head readiness
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    sv2_single    <= oq_head[sv1_pop_erase][sv1_die] == oq_tail[sv1_pop_erase][sv1_die];
    sv2_pop_erase <= sv1_pop_erase;
  end

  // Look up the ready bit of the op that follows a popped program. A queue
  // that emptied and took a new job meanwhile has its bit from the push.
  assign ready_lookup = sv2_valid && sv2_kind == SVC_POP_PROG && !sv2_single
      && oq_busy[QUEUE_PROG][sv2_die];
  assign ready_head = link_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv3_ready_load <= 1'b0;
    end else begin
      sv3_ready_load <= ready_lookup;
    end
  end

  // A release in the lookup cycle is not in the RAM's answer yet
  always_ff @(posedge clk) begin
    sv3_die           <= sv2_die;
    sv3_ready_forward <= parity_take && parity_op == ready_head;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ready <= '0;
    end else begin
      for (int unsigned d = 0; d < DIES; d++) begin
        logic push;
        logic pop;
        push = s1_fire && s1_job && s1_die == die_idx_t'(d);
        pop  = sv1_pop_op && !sv1_pop_erase && sv1_die == die_idx_t'(d);
        if (sv3_ready_load && sv3_die == die_idx_t'(d)) begin
          head_ready[d] <= stamp_read_data.ready || sv3_ready_forward;
        end
        if (parity_hit[d]) begin
          head_ready[d] <= 1'b1;
        end
        if (pop) begin
          head_ready[d] <= 1'b0;
        end
        if (push && (!oq_busy[QUEUE_PROG][d]
            || (pop && oq_head[QUEUE_PROG][d] == oq_tail[QUEUE_PROG][d]))) begin
          head_ready[d] <= s1_job_ready;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stamps
  // ---------------------------------------------------------------------------

  // Stamp programs and erases at arrival, read groups when they open, and a
  // parity job again when it becomes ready. Group stamps sit above the op stamps.
  assign stamp_write = (s1_fire && !s1_read) || (s1_fire && need_group) || parity_take
      || requeue_open;
  always_comb begin
    stamp_write_data.time_stamp = now;
    stamp_write_data.ready      = parity_take || (s1_job && s1_job_ready);
    if (requeue_open) begin
      stamp_write_data.ready = 1'b0;
      stamp_write_index      = stamp_idx_t'(OPS) + stamp_idx_t'(requeue_group);
    end else if (parity_take) begin
      stamp_write_index = stamp_idx_t'(parity_op);
    end else if (s1_read) begin
      stamp_write_index = stamp_idx_t'(OPS) + stamp_idx_t'(alloc_group);
    end else begin
      stamp_write_index = stamp_idx_t'(alloc_op);
    end
  end

  // The ready lookup takes the read port from the age scan for its cycle
  assign stamp_read = ready_lookup || scan_waiting;
  assign stamp_read_index = ready_lookup ? stamp_idx_t'(ready_head) : scan_index;

  anf_ram_1r1w #(
      .WIDTH($bits(stamp_t)),
      .DEPTH(STAMPS)
  ) u_stamp (
      .clk(clk),
      .write(stamp_write),
      .write_addr(stamp_write_index),
      .write_data(stamp_write_data),
      .read(stamp_read),
      .read_addr(stamp_read_index),
      .read_data(stamp_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Ages of the queue heads
  // ---------------------------------------------------------------------------

  // Name the events that restart a head or move it under a running scan. A
  // push moves no head that the scan looks at, because an empty queue is not
  // scanned. A requeued GC group keeps the aged flag of its queue, because it
  // reached the head before every group now behind it.
  always_comb begin
    for (int unsigned d = 0; d < DIES; d++) begin
      restart[d][AGE_GC] = sv1_issue && sv1_queue == 2'(QUEUE_GC) && sv1_die == die_idx_t'(d);
      restart[d][AGE_PROG] = sv1_pop_op && !sv1_pop_erase && sv1_die == die_idx_t'(d);
      restart[d][AGE_ERASE] = sv1_pop_op && sv1_pop_erase && sv1_die == die_idx_t'(d);
      waiting[d][AGE_GC] = gq_busy[QUEUE_GC][d];
      waiting[d][AGE_PROG] = oq_busy[QUEUE_PROG][d] && head_ready[d];
      waiting[d][AGE_ERASE] = oq_busy[QUEUE_ERASE][d];
      moved[d][AGE_GC] = restart[d][AGE_GC]
          || (requeue && requeue_queue == 2'(QUEUE_GC) && requeue_die == die_idx_t'(d));
      moved[d][AGE_PROG] = restart[d][AGE_PROG]
          || (sv2_valid && sv2_kind == SVC_POP_PROG && sv2_die == die_idx_t'(d));
      moved[d][AGE_ERASE] = restart[d][AGE_ERASE]
          || (sv2_valid && sv2_kind == SVC_POP_ERASE && sv2_die == die_idx_t'(d));
    end
  end

  // Read the stamp of one head per cycle. The reading is dropped when the
  // head moves while its stamp is read, or when the port is lent to a lookup.
  always_comb begin
    unique case (scan_class)
      2'(AGE_PROG): scan_index = stamp_idx_t'(oq_head[QUEUE_PROG][scan_die]);
      2'(AGE_ERASE): scan_index = stamp_idx_t'(oq_head[QUEUE_ERASE][scan_die]);
      default: scan_index = stamp_idx_t'(OPS) + stamp_idx_t'(gq_head[QUEUE_GC][scan_die]);
    endcase
    scan_waiting = waiting[scan_die][scan_class] && !aged[scan_die][scan_class];
    scan_moved = moved[scan_die][scan_class]
        || (stamp_write && stamp_write_index == scan_index);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_die   <= '0;
      scan_class <= '0;
      scan_valid <= 1'b0;
    end else begin
      scan_valid <= scan_waiting && !scan_moved && !ready_lookup;
      if (!ready_lookup) begin
        if (scan_class == 2'(AGE_CLASSES - 1)) begin
          scan_class <= '0;
          scan_die   <= (scan_die == die_idx_t'(DIES - 1)) ? '0 : scan_die + 1'b1;
        end else begin
          scan_class <= scan_class + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    scan_check_die   <= scan_die;
    scan_check_class <= scan_class;
  end

  assign scan_elapsed = now - stamp_read_data.time_stamp;

  // An aged head stays aged until it leaves. The restart wins over a scan
  // result of the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned d = 0; d < DIES; d++) begin
        aged[d] <= '0;
      end
    end else begin
      for (int unsigned d = 0; d < DIES; d++) begin
        for (int unsigned c = 0; c < AGE_CLASSES; c++) begin
          if (!waiting[d][c] || restart[d][c]) begin
            aged[d][c] <= 1'b0;
          end else if (scan_valid && scan_check_die == die_idx_t'(d) && scan_check_class == 2'(c)
              && scan_elapsed >= age_limit) begin
            aged[d][c] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < DIES; d++) begin
      queues[d].read_tail  = GROUP_ID_W'(gq_tail[QUEUE_READ][d]);
      queues[d].read       = gq_busy[QUEUE_READ][d];
      queues[d].recov      = gq_busy[QUEUE_RECOV][d];
      queues[d].gc         = gq_busy[QUEUE_GC][d];
      queues[d].prog       = oq_busy[QUEUE_PROG][d] && head_ready[d];
      queues[d].erase      = oq_busy[QUEUE_ERASE][d];
      queues[d].aged_gc    = aged[d][AGE_GC];
      queues[d].aged_prog  = aged[d][AGE_PROG];
      queues[d].aged_erase = aged[d][AGE_ERASE];
    end
  end

`ifndef SYNTHESIS
  // Check only once a reset has been seen, because a simulation that starts
  // from random flop values may run a few cycles before its first reset. The
  // initial value is for the checks only.
  logic reset_seen;

  initial begin
    reset_seen = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  issue_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sv1_issue |-> gq_busy[sv1_queue][sv1_die]);
  requeue_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      requeue |-> !s1_fire && !parity_take
      && !(sv1_issue && sv1_queue == requeue_queue && sv1_die == requeue_die));
  pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sv1_pop_op |-> oq_busy[sv1_pop_erase][sv1_die]);
  lookup_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ready_lookup |-> !head_ready[sv2_die]);
`endif

endmodule
