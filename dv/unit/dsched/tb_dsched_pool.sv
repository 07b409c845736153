// Op pool unit testbench top

module tb_dsched_pool
  import anf_pkg::*;
  import anf_dsched_pkg::*;
#(
    parameter int unsigned DIES = cfg_dies(ANF_CFG_CI)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [   TIMER_W-1:0] age_limit,
    input  logic                  rd_valid,
    output logic                  rd_ready,
    input  logic [           1:0] rd_rclass,
    input  logic [   OWNER_W-1:0] rd_owner,
    input  logic [     LPN_W-1:0] rd_lpn,
    input  logic [     PPA_W-1:0] rd_ppa,
    output logic [      DIES-1:0] q_read,
    output logic [      DIES-1:0] q_gc,
    output logic [      DIES-1:0] q_recov,
    input  logic                  sv_valid,
    output logic                  sv_ready,
    input  logic [           2:0] sv_kind,
    input  logic [     DIE_W-1:0] sv_die,
    input  logic [GROUP_ID_W-1:0] sv_group,
    output logic                  rs_valid,
    output logic [           2:0] rs_kind,
    output logic [     DIE_W-1:0] rs_die,
    output logic [GROUP_ID_W-1:0] rs_group,
    output logic [           1:0] rs_rclass,
    output logic [   OWNER_W-1:0] rs_owner,
    output logic [   BLOCK_W-1:0] rs_block,
    output logic [    PAGE_W-1:0] rs_page,
    output logic [           1:0] rs_planes,
    output logic [  OFFSET_W-1:0] rs_offset,
    output logic [   COUNT_W-1:0] rs_count,
    output logic [      OP_W-1:0] rs_op,
    output logic [     LPN_W-1:0] rs_lpn,
    output logic [     PPA_W-1:0] rs_ppa,
    input  logic                  rq_valid,
    output logic                  rq_ready,
    input  logic [     DIE_W-1:0] rq_die,
    input  logic [GROUP_ID_W-1:0] rq_group,
    input  logic                  rq_live,
    input  logic                  rq_op_valid,
    input  logic [      OP_W-1:0] rq_op,
    input  logic [           1:0] rq_rclass,
    input  logic [   OWNER_W-1:0] rq_owner,
    input  logic [   BLOCK_W-1:0] rq_block,
    input  logic [    PAGE_W-1:0] rq_page,
    input  logic [  OFFSET_W-1:0] rq_offset,
    input  logic [           1:0] rq_planes,
    input  logic                  fr_valid,
    input  logic [      OP_W-1:0] fr_op
);

  anf_read_req_t read_req;
  anf_dsched_queue_t [DIES-1:0] queues;
  anf_dsched_svc_req_t svc_req;
  anf_dsched_svc_rsp_t svc_rsp;
  anf_dsched_requeue_t requeue;
  anf_dsched_read_t popped;

  // Map flat test ports onto the pool structs
  assign read_req.rclass = anf_read_class_e'(rd_rclass);
  assign read_req.owner = rd_owner;
  assign read_req.lpn = rd_lpn;
  assign read_req.ppa = rd_ppa;

  assign svc_req.kind = anf_dsched_svc_e'(sv_kind);
  assign svc_req.die = sv_die;
  assign svc_req.group = sv_group;

  assign requeue.die = rq_die;
  assign requeue.group = rq_group;
  assign requeue.live = rq_live;
  assign requeue.op_valid = rq_op_valid;
  assign requeue.op = rq_op;
  assign requeue.rclass = anf_read_class_e'(rq_rclass);
  assign requeue.owner = rq_owner;
  assign requeue.block = rq_block;
  assign requeue.page = rq_page;
  assign requeue.offset = rq_offset;
  assign requeue.planes = rq_planes;

  assign popped = anf_dsched_read_t'(svc_rsp.payload);
  assign rs_kind = svc_rsp.kind;
  assign rs_die = svc_rsp.die;
  assign rs_group = svc_rsp.group;
  assign rs_rclass = svc_rsp.rclass;
  assign rs_owner = svc_rsp.owner;
  assign rs_block = svc_rsp.block;
  assign rs_page = svc_rsp.page;
  assign rs_planes = svc_rsp.planes;
  assign rs_offset = svc_rsp.offset;
  assign rs_count = svc_rsp.count;
  assign rs_op = svc_rsp.op;
  assign rs_lpn = popped.req.lpn;
  assign rs_ppa = popped.req.ppa;

  for (genvar die = 0; die < DIES; die++) begin : g_die
    assign q_read[die]  = queues[die].read;
    assign q_gc[die]    = queues[die].gc;
    assign q_recov[die] = queues[die].recov;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  anf_dsched_pool #(
      .CFG(ANF_CFG_CI)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .age_limit(age_limit),
      .enable(1'b1),
      .read_req_valid(rd_valid),
      .read_req_ready(rd_ready),
      .read_req(read_req),
      .recov_read_valid(1'b0),
      .recov_read_ready(),
      .recov_read('0),
      .job_valid(1'b0),
      .job_ready(),
      .job('0),
      .parity_go_valid(1'b0),
      .parity_go_ready(),
      .parity_go('0),
      .erase_valid(1'b0),
      .erase_ready(),
      .erase('0),
      .queues(queues),
      .svc_valid(sv_valid),
      .svc_ready(sv_ready),
      .svc_req(svc_req),
      .svc_rsp_valid(rs_valid),
      .svc_rsp(svc_rsp),
      .requeue_valid(rq_valid),
      .requeue_ready(rq_ready),
      .requeue(requeue),
      .free_valid(fr_valid),
      .free_ready(),
      .free_op(fr_op)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
