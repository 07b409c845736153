// Die queue age proof

module anf_formal_age
  import anf_pkg::*;
  import anf_dsched_pkg::*;
#(
    parameter int unsigned DIES = 2,
    parameter int unsigned OPS  = 8
) (
    input logic                          clk,
    input logic                          s1_fire,
    input logic                          s1_read,
    input logic                          s1_erase,
    input logic                          s1_job,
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
    input logic                          parity_take,
    input logic [       $clog2(OPS)-1:0] parity_op,
    input logic [       $clog2(OPS)-1:0] gc_head_op,
    input logic [           TIMER_W-1:0] age_limit_in
);

  localparam int unsigned DIE_IDX_W = $clog2(DIES);
  localparam int unsigned QUEUE_GC = 1;

  // Aged within the limit plus the three stages of a handed-on age and the flag register
  localparam int unsigned SLACK = 5;
  localparam int unsigned WAIT_W = TIMER_W + 2;

  function automatic anf_cfg_t small_cfg();
    anf_cfg_t cfg;
    cfg = ANF_CFG_CI;
    cfg.channels = 1;
    cfg.ces = DIES;
    cfg.die_ops = OPS;
    return cfg;
  endfunction

  localparam anf_cfg_t CFG = small_cfg();

  logic                                            rst_n = 1'b0;
  logic             [           TIMER_W-1:0]       age_limit;
  logic                                            sv1_issue;
  logic             [                   1:0]       sv1_queue;
  logic                                            sv1_pop_op;
  logic                                            sv1_pop_erase;
  logic                                            sv2_valid;
  anf_dsched_svc_e                                 sv2_kind;
  logic             [         DIE_IDX_W-1:0]       sv2_die;
  logic             [     $clog2(OPS/4)-1:0]       gc_head_group;
  logic             [                   2:0][DIES-1:0] gq_busy;
  logic             [     $clog2(OPS/4)-1:0]       gq_head       [3][DIES];
  logic             [     $clog2(OPS/4)-1:0]       gq_tail       [3][DIES];
  logic             [                   1:0][DIES-1:0] oq_busy;
  logic             [       $clog2(OPS)-1:0]       oq_head       [2][DIES];
  logic             [       $clog2(OPS)-1:0]       oq_tail       [2][DIES];
  anf_dsched_queue_t [DIES-1:0]                    queues;

  // Cycles the GC read at the head of each die has waited since it got there
  logic             [            WAIT_W-1:0]       waited        [DIES];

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
      .s1_job(s1_job),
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
      .parity_take(parity_take),
      .parity_op(parity_op),
      .gc_head_group(gc_head_group),
      .gc_head_op(gc_head_op),
      .gq_busy(gq_busy),
      .gq_head(gq_head),
      .gq_tail(gq_tail),
      .oq_busy(oq_busy),
      .oq_head(oq_head),
      .oq_tail(oq_tail),
      .queues(queues)
  );

  // Issue and pop only from a queue that holds something, as the op pool does
  always_comb begin
    if (rst_n) begin
      assume (!sv1_valid || sv1_kind inside {SVC_ISSUE_READ, SVC_ISSUE_GC, SVC_POP_GROUP, SVC_POP_PROG,
          SVC_POP_ERASE, SVC_ISSUE_RECOV});
      assume (!sv1_issue || gq_busy[sv1_queue][sv1_die]);
      assume (!sv1_pop_op || oq_busy[sv1_pop_erase][sv1_die]);
      assume (s1_queue != 2'd3);
    end
  end

  for (genvar d = 0; d < DIES; d++) begin : g_die
    logic restart;
    logic load_pending;

    assign restart = sv1_issue && sv1_queue == 2'(QUEUE_GC) && sv1_die == DIE_IDX_W'(d);

    always_ff @(posedge clk) begin
      if (!rst_n || !gq_busy[QUEUE_GC][d] || restart) begin
        waited[d] <= '0;
      end else if (waited[d] != '1) begin
        waited[d] <= waited[d] + 1'b1;
      end
    end

    // A GC read that waits at its head is aged within the bound
    always_comb begin
      if (rst_n && gq_busy[QUEUE_GC][d]) begin
        aged_in_time :
        assert (waited[d] < WAIT_W'(age_limit) + WAIT_W'(SLACK) || queues[d].aged_gc);
      end
    end

    // Invariants that make the proof inductive
    assign load_pending = (sv2_valid && dut.sv2_age_load && dut.sv2_age_class == 2'd0 && sv2_die == DIE_IDX_W'(d))
        || (dut.sv3_age_load && dut.sv3_age_class == 2'd0 && dut.sv3_die == DIE_IDX_W'(d))
        || (dut.sv4_age_load && dut.sv4_age_class == 2'd0 && dut.sv4_die == DIE_IDX_W'(d));

    always_comb begin
      if (rst_n && gq_busy[QUEUE_GC][d]) begin
        count_keeps_up :
        assert (dut.aged[d][0] || WAIT_W'(dut.age_count[d][0]) + WAIT_W'(SLACK - 1) >= waited[d]);
        load_soon :
        assert (!load_pending || waited[d] < WAIT_W'(4));
      end
    end
  end

endmodule
