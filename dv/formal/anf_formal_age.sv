// Die queue age proof

module anf_formal_age
  import anf_pkg::*;
  import anf_dsched_pkg::*;
#(
    parameter int unsigned DIES = 2,
    parameter int unsigned OPS  = 8,
    parameter int unsigned JOBS = 4
) (
    input logic                          clk,
    input logic                          s1_fire,
    input logic                          s1_read,
    input logic                          s1_erase,
    input logic                          enable,
    input logic                          s1_job,
    input logic [      $clog2(JOBS)-1:0] s1_job_id,
    input logic                          s1_job_ready,
    input logic                          need_group,
    input logic [                   1:0] s1_queue,
    input logic [      $clog2(DIES)-1:0] s1_die,
    input logic [     $clog2(OPS/4)-1:0] alloc_group,
    input logic [       $clog2(OPS)-1:0] alloc_op,
    input logic                          sv1_valid,
    input anf_dsched_svc_e               sv1_kind,
    input logic [      $clog2(DIES)-1:0] sv1_die,
    input logic [     $clog2(OPS/4)-1:0] issue_next,
    input logic [       $clog2(OPS)-1:0] link_next,
    input logic                          parity_go_valid,
    input anf_job_ref_t                  parity_go,
    input logic [         PAYLOAD_W-1:0] popped,
    input logic [           TIMER_W-1:0] age_limit_in
);

  localparam int unsigned DIE_IDX_W = $clog2(DIES);
  localparam int unsigned GROUPS = OPS / 4;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned QUEUE_GC = 1;

  // The scan steps through every die and age class in turn
  localparam int unsigned POSITIONS = 3 * DIES;

  function automatic anf_cfg_t small_cfg();
    anf_cfg_t cfg;
    cfg = ANF_CFG_CI;
    cfg.channels = 1;
    cfg.ces = DIES;
    cfg.die_ops = OPS;
    cfg.prog_jobs = JOBS;
    return cfg;
  endfunction

  localparam anf_cfg_t CFG = small_cfg();

  logic                                              rst_n = 1'b0;
  logic              [           TIMER_W-1:0]        age_limit;
  logic                                              sv1_issue;
  logic              [                   1:0]        sv1_queue;
  logic                                              sv1_pop_op;
  logic                                              sv1_pop_erase;
  logic                                              sv2_valid;
  anf_dsched_svc_e                                   sv2_kind;
  logic              [         DIE_IDX_W-1:0]        sv2_die;
  logic                                              parity_go_ready;
  logic                                              parity_take;
  logic              [                   2:0][DIES-1:0] gq_busy;
  logic              [           GROUP_W-1:0]        gq_head       [3][DIES];
  logic              [           GROUP_W-1:0]        gq_tail       [3][DIES];
  logic              [                   1:0][DIES-1:0] oq_busy;
  logic              [       $clog2(OPS)-1:0]        oq_head       [2][DIES];
  logic              [       $clog2(OPS)-1:0]        oq_tail       [2][DIES];
  anf_dsched_queue_t [DIES-1:0]                      queues;

  // Queue of each read group
  logic              [            GROUPS-1:0]        group_used;
  logic              [                   1:0]        group_queue   [GROUPS];
  logic              [         DIE_IDX_W-1:0]        group_die     [GROUPS];
  logic                                              group_push;

  // Hold reset for the first cycle, and keep the age limit of the policy
  always_ff @(posedge clk) begin
    rst_n     <= 1'b1;
    age_limit <= rst_n ? age_limit : age_limit_in;
  end

  // Decode and register the service stage as the op pool does
  assign sv1_issue = sv1_valid && (sv1_kind == SVC_ISSUE_READ || sv1_kind == SVC_ISSUE_GC
      || sv1_kind == SVC_ISSUE_RECOV);
  assign sv1_queue = (sv1_kind == SVC_ISSUE_GC) ? 2'd1 : ((sv1_kind == SVC_ISSUE_RECOV) ? 2'd2 : 2'd0);
  assign sv1_pop_op = sv1_valid && (sv1_kind == SVC_POP_PROG || sv1_kind == SVC_POP_ERASE);
  assign sv1_pop_erase = sv1_kind == SVC_POP_ERASE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sv2_valid <= 1'b0;
    end else begin
      sv2_valid <= sv1_valid;
    end
    sv2_kind <= sv1_kind;
    sv2_die  <= sv1_die;
  end

  anf_dsched_queues #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .age_limit(age_limit),
      .s1_fire(s1_fire),
      .s1_read(s1_read),
      .s1_erase(s1_erase),
      .enable(enable),
      .s1_job(s1_job),
      .s1_job_id(s1_job_id),
      .s1_job_ready(s1_job_ready),
      .need_group(need_group),
      .s1_queue(s1_queue),
      .s1_die(s1_die),
      .alloc_group(alloc_group),
      .alloc_op(alloc_op),
      .sv1_issue(sv1_issue),
      .sv1_queue(sv1_queue),
      .sv1_pop_op(sv1_pop_op),
      .sv1_pop_erase(sv1_pop_erase),
      .sv1_die(sv1_die),
      .issue_next(issue_next),
      .sv2_valid(sv2_valid),
      .sv2_kind(sv2_kind),
      .sv2_die(sv2_die),
      .link_next(link_next),
      .parity_go_valid(parity_go_valid),
      .parity_go_ready(parity_go_ready),
      .parity_go(parity_go),
      .parity_take(parity_take),
      .popped(popped),
      // Requeues are tied off, so this proof does not cover them
      .requeue(1'b0),
      .requeue_open(1'b0),
      .requeue_queue('0),
      .requeue_die('0),
      .requeue_group('0),
      .gq_busy(gq_busy),
      .gq_head(gq_head),
      .gq_tail(gq_tail),
      .oq_busy(oq_busy),
      .oq_head(oq_head),
      .oq_tail(oq_tail),
      .queues(queues)
  );

  assign group_push = s1_fire && need_group;

  // Open groups from the free list, issue only from a queue that holds something, hand the head on
  // to a group of the same queue, and release no parity job in a cycle that takes an op, as the op
  // pool does.
  always_comb begin
    if (rst_n) begin
      assume (!sv1_valid || sv1_kind inside {SVC_ISSUE_READ, SVC_ISSUE_GC, SVC_POP_GROUP, SVC_POP_PROG,
          SVC_POP_ERASE, SVC_ISSUE_RECOV});
      assume (!sv1_issue || gq_busy[sv1_queue][sv1_die]);
      assume (!sv1_pop_op || oq_busy[sv1_pop_erase][sv1_die]);
      assume (s1_queue != 2'd3);
      assume (!(s1_fire && parity_take));
      assume (!group_push || (s1_read && !group_used[alloc_group]));
      assume (!(sv1_issue && gq_head[sv1_queue][sv1_die] != gq_tail[sv1_queue][sv1_die])
          || (group_used[issue_next] && group_queue[issue_next] == sv1_queue
              && group_die[issue_next] == sv1_die && issue_next != gq_head[sv1_queue][sv1_die]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_used <= '0;
    end else begin
      if (sv1_issue) begin
        group_used[gq_head[sv1_queue][sv1_die]] <= 1'b0;
      end
      if (group_push) begin
        group_used[alloc_group]  <= 1'b1;
        group_queue[alloc_group] <= s1_queue;
        group_die[alloc_group]   <= s1_die;
      end
    end
  end

  // Every busy queue starts and ends with a group of its own
  for (genvar q = 0; q < 3; q++) begin : g_queue
    for (genvar d = 0; d < DIES; d++) begin : g_die
      always_comb begin
        if (rst_n && gq_busy[q][d]) begin
          head_listed :
          assert (group_used[gq_head[q][d]] && group_queue[gq_head[q][d]] == 2'(q)
              && group_die[gq_head[q][d]] == DIE_IDX_W'(d));
          tail_listed :
          assert (group_used[gq_tail[q][d]] && group_queue[gq_tail[q][d]] == 2'(q)
              && group_die[gq_tail[q][d]] == DIE_IDX_W'(d));
        end
      end
    end
  end

  // Scan position of each die's GC head
  logic [$clog2(POSITIONS)-1:0] cursor;
  assign cursor = dut.scan_die * 3 + dut.scan_class;

  for (genvar d = 0; d < DIES; d++) begin : g_die
    localparam int unsigned POSITION = 3 * d;
    logic                         restart;
    logic [GROUP_W-1:0]           head;
    logic                         visit;
    logic [$clog2(POSITIONS + 1)-1:0] advances;
    logic                         due;
    logic                         expect_aged;

    assign restart = sv1_issue && sv1_queue == 2'(QUEUE_GC) && sv1_die == DIE_IDX_W'(d);
    assign head = gq_head[QUEUE_GC][d];

    // The scan reads this head when it moves on from its position
    assign visit = cursor == POSITION && !dut.ready_lookup;

    // Count the scan steps since the last visit, and flag a visit that finds the head past its limit
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        advances    <= POSITIONS - POSITION;
        due         <= 1'b0;
        expect_aged <= 1'b0;
      end else begin
        if (visit) begin
          advances <= 1;
        end else if (!dut.ready_lookup) begin
          advances <= advances + 1'b1;
        end
        due         <= visit && gq_busy[QUEUE_GC][d] && !queues[d].aged_gc && !restart
            && TIMER_W'(dut.now + 1'b1 - dut.u_stamp.g_model.mem[OPS + head][TIMER_W-1:0]) >= age_limit;
        expect_aged <= due && gq_busy[QUEUE_GC][d] && !restart;
      end
    end

    // Visit every head within one pass, flag a head past its limit two cycles after its visit,
    // and keep the flag until the head leaves
    always_comb begin
      if (rst_n) begin
        scan_every_head :
        assert (advances <= POSITIONS);
        flag_after_visit :
        assert (!expect_aged || queues[d].aged_gc);
      end
    end

    logic aged_q;
    logic held_q;

    always_ff @(posedge clk) begin
      aged_q <= queues[d].aged_gc;
      held_q <= rst_n && gq_busy[QUEUE_GC][d] && !restart;
    end

    always_comb begin
      if (rst_n && held_q && aged_q) begin
        flag_kept :
        assert (queues[d].aged_gc);
      end
    end

    // Invariants that make the proof inductive
    always_comb begin
      if (rst_n) begin
        scan_class_known :
        assert (dut.scan_class != 2'd3);
        advances_match :
        assert (advances == ((cursor + POSITIONS - POSITION - 1) % (POSITIONS)) + 1);
      end
    end
  end

endmodule
