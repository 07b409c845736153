// Die scheduler op pool

(* keep_hierarchy *)
module anf_dsched_pool
  import anf_pkg::*;
  import anf_dsched_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic [TIMER_W-1:0] age_limit,
    input logic enable,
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
    input logic erase_valid,
    output logic erase_ready,
    input anf_erase_job_t erase,
    output anf_dsched_queue_t [cfg_dies(CFG)-1:0] queues,
    input logic svc_valid,
    output logic svc_ready,
    input anf_dsched_svc_req_t svc_req,
    output logic svc_rsp_valid,
    output anf_dsched_svc_rsp_t svc_rsp,
    input logic requeue_valid,
    output logic requeue_ready,
    input anf_dsched_requeue_t requeue,
    input logic free_valid,
    output logic free_ready,
    // Op ids are narrower than the message field at small sizes
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [OP_W-1:0] free_op
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned DIES = cfg_dies(CFG);
  localparam int unsigned OPS = CFG.die_ops;
  localparam int unsigned GROUPS = CFG.die_ops / 4;
  localparam int unsigned OP_IDX_W = $clog2(OPS);
  localparam int unsigned GROUP_IDX_W = $clog2(GROUPS);
  localparam int unsigned JOB_IDX_W = $clog2(CFG.prog_jobs);
  localparam int unsigned DIE_IDX_W = $clog2(DIES);
  localparam int unsigned QUEUE_READ = 0;
  localparam int unsigned QUEUE_GC = 1;
  localparam int unsigned QUEUE_RECOV = 2;

  typedef logic [OP_IDX_W-1:0] op_idx_t;
  typedef logic [GROUP_IDX_W-1:0] group_idx_t;
  typedef logic [DIE_IDX_W-1:0] die_idx_t;

  // Group fields that never change after the group opens
  typedef struct packed {
    logic [DIE_IDX_W-1:0] die;
    anf_read_class_e      rclass;
    logic [BLOCK_W-1:0]   block;
    logic [PAGE_W-1:0]    page;
    logic [OFFSET_W-1:0]  offset;
    logic [OWNER_W-1:0]   owner;
  } group_key_t;

  typedef anf_dsched_group_state_t group_state_t;

  // Per-die queues from anf_dsched_queues
  logic [2:0][DIES-1:0] gq_busy;
  group_idx_t gq_head[3][DIES];
  group_idx_t gq_tail[3][DIES];
  logic [1:0][DIES-1:0] oq_busy;
  op_idx_t oq_head[2][DIES];
  op_idx_t oq_tail[2][DIES];

  logic [OP_IDX_W:0] ops_used;
  logic [GROUP_IDX_W:0] groups_used;

  // Look stage: compares an entry with its die's candidates, one per cycle.
  // Entries carry full-size ids, and the look reads only their key fields.
  /* verilator lint_off UNUSEDSIGNAL */
  anf_dsched_intake_t source;
  anf_dsched_intake_t s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic look_capture;
  die_idx_t source_die;
  logic source_read;
  logic source_erase;
  logic [1:0] source_queue;
  logic source_hazard;
  logic look_join_issued;
  logic look_join_tail;
  group_idx_t look_join_target;
  group_state_t look_join_state;
  logic look_list_busy;
  group_idx_t look_queue_tail;
  op_idx_t look_list_tail;
  logic forward_group;
  logic forward_op;

  // Apply stage
  logic s1_valid;
  logic s1_fresh;
  logic s1_fire;
  anf_dsched_intake_e s1_kind;
  die_idx_t s1_die;
  anf_read_class_e s1_class;
  logic [JOB_IDX_W-1:0] s1_job;
  logic s1_job_ready;
  logic [1:0] s1_queue;
  logic s1_read;
  logic s1_erase;
  logic [1:0] s1_plane_bit;
  logic die_hazard;

  // Look results kept for the apply stage
  logic join_tail;
  logic join_issued;
  group_idx_t join_target;
  group_state_t join_state;
  logic list_busy;
  group_idx_t queue_tail;
  op_idx_t list_tail;

  // Apply
  logic join_group;
  logic need_group;
  group_idx_t target_group;
  group_state_t target_state;
  logic op_avail;
  op_idx_t alloc_op;
  logic group_avail;
  group_idx_t alloc_group;
  logic link_write;
  op_idx_t link_write_op;

  // Service stages: sv1 reads the group state, sv2 reads the op, sv3 answers
  logic sv1_valid;
  anf_dsched_svc_req_t sv1;
  anf_dsched_svc_req_t sv1_next;
  die_idx_t sv1_die;
  logic sv1_issue;
  logic [1:0] sv1_queue;
  logic sv1_pop_group;
  group_idx_t sv1_group;

  logic sv2_valid;
  anf_dsched_svc_e sv2_kind;
  die_idx_t sv2_die;
  group_idx_t sv2_group;
  logic sv2_issue;
  logic [1:0] sv2_queue;
  logic sv2_pop_group;
  logic sv2_pop_op;
  logic sv2_pop_erase;
  group_state_t sv2_state;
  op_idx_t sv2_head;
  group_idx_t issue_next;
  op_idx_t sv2_op;
  logic group_release;

  logic sv3_valid;
  anf_dsched_svc_e sv3_kind;
  die_idx_t sv3_die;
  group_idx_t sv3_group;
  logic sv3_released;
  group_state_t sv3_state;
  op_idx_t sv3_op;
  group_key_t sv3_key;
  op_idx_t link_next;
  logic [PAYLOAD_W-1:0] ram_data;
  logic sv3_pop_group;
  logic sv3_group_write;
  logic sv3_load_issued;

  // Requeue, carried along the service stages
  logic requeue_take;
  logic requeue_open;
  anf_dsched_requeue_t sv1_requeue;
  anf_dsched_requeue_t sv2_requeue;
  // The die and group of a requeue travel in the service fields
  /* verilator lint_off UNUSEDSIGNAL */
  anf_dsched_requeue_t sv3_requeue;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sv2_is_requeue;
  logic sv3_is_requeue;
  logic [1:0] sv3_requeue_queue;
  logic sv3_requeue_busy;
  group_state_t sv3_requeue_state;
  group_key_t requeue_key;
  logic sv3_write;
  // Only the address of a popped read is used here
  /* verilator lint_off UNUSEDSIGNAL */
  anf_dsched_read_t popped_read;
  anf_ppa_t popped_ppa;
  /* verilator lint_on UNUSEDSIGNAL */

  // Group RAM ports
  group_key_t new_key;
  logic state_write;
  group_idx_t state_write_group;
  group_state_t state_write_data;
  group_state_t state_read_data;
  logic head_write;
  group_idx_t head_write_group;
  op_idx_t head_write_data;
  op_idx_t head_read_data;
  logic next_write;

  // Parity release
  logic parity_take;

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------

  anf_dsched_pool_intake #(
      .CFG(CFG)
  ) u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .read_req_valid(read_req_valid),
      .read_req_ready(read_req_ready),
      .read_req(read_req),
      .recov_read_valid(recov_read_valid),
      .recov_read_ready(recov_read_ready),
      .recov_read(recov_read),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job(job),
      .erase_valid(erase_valid),
      .erase_ready(erase_ready),
      .erase(erase),
      .ops_used(ops_used),
      .groups_used(groups_used),
      .source_hazard(source_hazard),
      .die_hazard(die_hazard),
      .s1_fire(s1_fire),
      .source(source),
      .look_capture(look_capture),
      .s1_valid(s1_valid),
      .s1_fresh(s1_fresh),
      .s1(s1)
  );

  // Keep the look results with the entry
  always_ff @(posedge clk) begin
    if (look_capture) begin
      join_issued <= look_join_issued;
      join_tail   <= look_join_tail;
      join_target <= look_join_target;
      join_state  <= look_join_state;
      list_busy   <= look_list_busy;
      queue_tail  <= look_queue_tail;
      list_tail   <= look_list_tail;
    end
  end

  assign s1_kind = s1.kind;
  assign s1_die = die_idx_t'(s1.die);
  assign s1_class = s1.rclass;
  assign s1_job = s1.job[JOB_IDX_W-1:0];
  assign s1_job_ready = s1.job_ready;
  assign s1_read = s1_kind == INTAKE_READ || s1_kind == INTAKE_RECOV;
  assign s1_erase = s1_kind == INTAKE_ERASE;
  assign s1_plane_bit = s1.plane ? 2'b10 : 2'b01;
  assign s1_queue = (s1_class == RC_GC) ? 2'(QUEUE_GC) :
      (s1_class == RC_RECOV) ? 2'(QUEUE_RECOV) : 2'(QUEUE_READ);

  assign source_die = die_idx_t'(source.die);
  assign source_read = source.kind == INTAKE_READ || source.kind == INTAKE_RECOV;
  assign source_erase = source.kind == INTAKE_ERASE;
  assign source_queue = (source.rclass == RC_GC) ? 2'(QUEUE_GC) :
      (source.rclass == RC_RECOV) ? 2'(QUEUE_RECOV) : 2'(QUEUE_READ);

  // A service of a die in flight has read the group state and may still
  // change the die's queues and records. A read of that die neither looks nor
  // fires meanwhile, so the join and the close of a group are never decided
  // apart.
  assign die_hazard = (sv1_valid && sv1_die == s1_die) || (sv2_valid && sv2_die == s1_die)
      || (sv3_valid && sv3_die == s1_die);
  assign source_hazard = (sv1_valid && sv1_die == source_die) || (sv2_valid && sv2_die == source_die)
      || (sv3_valid && sv3_die == source_die);

  // Compare the read with its die's join candidates
  anf_dsched_join #(
      .CFG(CFG)
  ) u_join (
      .clk(clk),
      .rst_n(rst_n),
      .look_joinable(source.kind == INTAKE_READ),
      .look_class(source.rclass),
      .look_queue(source_queue),
      .look_die(source_die),
      .look_block(source.block),
      .look_page(source.page),
      .look_offset(source.offset),
      .look_plane(source.plane),
      .look_slot(source.slot),
      .gq_busy(gq_busy),
      .gq_tail(gq_tail),
      .join_issued(look_join_issued),
      .join_tail(look_join_tail),
      .join_target(look_join_target),
      .join_state(look_join_state),
      .fire(s1_fire && s1_read),
      .fire_queue(s1_queue),
      .fire_die(s1_die),
      .fire_block(s1.block),
      .fire_page(s1.page),
      .fire_offset(s1.offset),
      .fire_join_issued(join_issued),
      .fire_need_group(need_group),
      .target_group(target_group),
      .target_state(target_state),
      .load_issued(sv3_load_issued),
      .pop_group(sv3_pop_group),
      .released(sv3_released),
      .service_die(sv3_die),
      .service_group(sv3_group),
      .service_block(sv3_key.block),
      .service_page(sv3_key.page),
      .service_state(sv3_state),
      .popped_plane(popped_ppa.plane),
      .popped_slot(popped_ppa.slot),
      .requeue(sv3_is_requeue),
      .requeue_live(sv3_requeue.live),
      .requeue_queue(sv3_requeue_queue),
      .requeue_tail(!sv3_requeue_busy),
      .requeue_block(sv3_requeue.block),
      .requeue_page(sv3_requeue.page),
      .requeue_offset(sv3_requeue.offset),
      .requeue_state(sv3_requeue_state)
  );

  // Find the list tails of the die, with the entry that fires now forwarded
  assign forward_group = s1_fire && need_group && s1_queue == source_queue && s1_die == source_die;
  assign forward_op = s1_fire && !s1_read && s1_erase == source_erase && s1_die == source_die;
  assign look_queue_tail = forward_group ? alloc_group : gq_tail[source_queue][source_die];
  assign look_list_tail = forward_op ? alloc_op : oq_tail[source_erase][source_die];
  assign look_list_busy = source_read ? gq_busy[source_queue][source_die] || forward_group
      : oq_busy[source_erase][source_die] || forward_op;

  assign join_group = join_issued || join_tail;
  assign need_group = s1_read && !join_group;
  assign target_group = need_group ? alloc_group : join_target;
  always_comb begin
    target_state.tail   = OP_W'(alloc_op);
    target_state.count  = need_group ? COUNT_W'(1) : join_state.count + 1'b1;
    target_state.planes = need_group ? s1_plane_bit : join_state.planes | s1_plane_bit;
  end

  // A parity release owns the stamp write port for its cycle, a pop or a
  // requeue owns the group ports in sv3, and a requeue that opens a group owns
  // the free list in the cycle it is taken
  assign s1_fire = s1_valid && s1_fresh && !die_hazard && enable && op_avail
      && (!need_group || group_avail) && !parity_take && !sv3_write && !requeue_open;

  // ---------------------------------------------------------------------------
  // Free ops and groups
  // ---------------------------------------------------------------------------

  assign free_ready = 1'b1;

  anf_dsched_free #(
      .DEPTH(OPS)
  ) u_free_ops (
      .clk(clk),
      .rst_n(rst_n),
      .release_valid(free_valid),
      .release_id(op_idx_t'(free_op)),
      .take(s1_fire),
      .avail(op_avail),
      .id(alloc_op)
  );

  anf_dsched_free #(
      .DEPTH(GROUPS)
  ) u_free_groups (
      .clk(clk),
      .rst_n(rst_n),
      .release_valid(group_release),
      .release_id(sv2_group),
      .take((s1_fire && need_group) || requeue_open),
      .avail(group_avail),
      .id(alloc_group)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ops_used    <= '0;
      groups_used <= '0;
    end else begin
      ops_used <= ops_used + (OP_IDX_W + 1)'(s1_fire) - (OP_IDX_W + 1)'(free_valid);
      groups_used <= groups_used + (GROUP_IDX_W + 1)'((s1_fire && need_group) || requeue_open)
          - (GROUP_IDX_W + 1)'(group_release);
    end
  end

  // ---------------------------------------------------------------------------
  // Group RAMs
  // ---------------------------------------------------------------------------

  always_comb begin
    new_key.die    = s1_die;
    new_key.rclass = s1_class;
    new_key.block  = s1.block;
    new_key.page   = s1.page;
    new_key.offset = s1.offset;
    new_key.owner  = s1.owner;
  end

  // A requeue opens its new group from the key the die hands back
  always_comb begin
    requeue_key.die    = sv3_die;
    requeue_key.rclass = sv3_requeue.rclass;
    requeue_key.block  = sv3_requeue.block;
    requeue_key.page   = sv3_requeue.page;
    requeue_key.offset = sv3_requeue.offset;
    requeue_key.owner  = sv3_requeue.owner;
  end

  anf_ram_1r1w #(
      .WIDTH($bits(group_key_t)),
      .DEPTH(GROUPS)
  ) u_group_key (
      .clk(clk),
      .write((s1_fire && need_group) || (sv3_is_requeue && !sv3_requeue.live)),
      .write_addr(sv3_is_requeue ? sv3_group : alloc_group),
      .write_data(sv3_is_requeue ? requeue_key : new_key),
      .read(sv2_valid),
      .read_addr(sv2_group),
      .read_data(sv3_key)
  );

  // The state and head of a group are written by its reads on intake and by
  // its pops and requeues in sv3, never both in one cycle
  assign state_write = (s1_fire && s1_read) || sv3_write;
  assign state_write_group = sv3_write ? sv3_group : target_group;
  always_comb begin
    state_write_data = target_state;
    if (sv3_group_write) begin
      state_write_data       = sv3_state;
      state_write_data.count = sv3_state.count - 1'b1;
    end
    if (sv3_is_requeue) begin
      state_write_data = sv3_requeue_state;
    end
  end

  anf_ram_1r1w #(
      .WIDTH($bits(group_state_t)),
      .DEPTH(GROUPS)
  ) u_group_state (
      .clk(clk),
      .write(state_write),
      .write_addr(state_write_group),
      .write_data(state_write_data),
      .read(sv1_valid),
      .read_addr(sv1_group),
      .read_data(state_read_data)
  );

  assign head_write = (s1_fire && need_group) || sv3_group_write
      || (sv3_is_requeue && sv3_requeue.op_valid);
  assign head_write_group = sv3_write ? sv3_group : alloc_group;
  assign head_write_data = sv3_is_requeue ? op_idx_t'(sv3_requeue.op)
      : sv3_group_write ? link_next : alloc_op;

  anf_ram_1r1w #(
      .WIDTH(OP_IDX_W),
      .DEPTH(GROUPS)
  ) u_group_head (
      .clk(clk),
      .write(head_write),
      .write_addr(head_write_group),
      .write_data(head_write_data),
      .read(sv1_valid),
      .read_addr(sv1_group),
      .read_data(head_read_data)
  );

  // Queue links between groups, written when a group opens behind another
  // or is requeued in front of one
  assign next_write = (s1_fire && need_group && list_busy) || (sv3_is_requeue && sv3_requeue_busy);

  anf_ram_1r1w #(
      .WIDTH(GROUP_IDX_W),
      .DEPTH(GROUPS)
  ) u_group_next (
      .clk(clk),
      .write(next_write),
      .write_addr(sv3_is_requeue ? sv3_group : queue_tail),
      .write_data(sv3_is_requeue ? gq_head[sv3_requeue_queue][sv3_die] : alloc_group),
      .read(sv1_valid && sv1_issue),
      .read_addr(sv1_group),
      .read_data(issue_next)
  );

  // ---------------------------------------------------------------------------
  // Op RAMs
  // ---------------------------------------------------------------------------

  // Chain the new op behind the tail of its group or list, or put a requeued
  // op in front of its group's remaining ops
  always_comb begin
    link_write    = 1'b0;
    link_write_op = list_tail;
    if (sv3_is_requeue) begin
      link_write    = sv3_requeue.op_valid && sv3_requeue.live;
      link_write_op = op_idx_t'(sv3_requeue.op);
    end
    if (s1_fire) begin
      if (join_group) begin
        link_write    = 1'b1;
        link_write_op = op_idx_t'(join_state.tail);
      end else if (!s1_read) begin
        link_write = list_busy;
      end
    end
  end

  anf_ram_1r1w #(
      .WIDTH(OP_IDX_W),
      .DEPTH(OPS)
  ) u_link (
      .clk(clk),
      .write(link_write),
      .write_addr(link_write_op),
      .write_data(sv3_is_requeue ? sv3_op : alloc_op),
      .read(sv2_pop_group || sv2_pop_op),
      .read_addr(sv2_op),
      .read_data(link_next)
  );

  anf_ram_1r1w #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(OPS)
  ) u_payload (
      .clk(clk),
      .write(s1_fire),
      .write_addr(alloc_op),
      .write_data(s1.payload),
      .read(sv2_pop_group || sv2_pop_op),
      .read_addr(sv2_op),
      .read_data(ram_data)
  );

  // ---------------------------------------------------------------------------
  // Service requests from the die contexts
  // ---------------------------------------------------------------------------

  // Take a requeue ahead of a service request. A requeue that needs a new
  // group waits for a free one, and services go on meanwhile.
  assign requeue_ready = requeue.live || group_avail;
  assign requeue_take = requeue_valid && requeue_ready;
  assign requeue_open = requeue_take && !requeue.live;
  assign svc_ready = !requeue_take;

  always_comb begin
    sv1_next = svc_req;
    if (requeue_take) begin
      sv1_next.kind  = SVC_REQUEUE;
      sv1_next.die   = requeue.die;
      sv1_next.group = requeue.live ? requeue.group : GROUP_ID_W'(alloc_group);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv1_valid <= 1'b0;
      sv2_valid <= 1'b0;
      sv3_valid <= 1'b0;
    end else begin
      sv1_valid <= svc_valid || requeue_take;
      sv2_valid <= sv1_valid;
      sv3_valid <= sv2_valid;
    end
  end

  // Find the group: an issue takes the head of its queue, a pop names it
  assign sv1_die = die_idx_t'(sv1.die);
  assign sv1_issue = sv1.kind == SVC_ISSUE_READ || sv1.kind == SVC_ISSUE_GC
      || sv1.kind == SVC_ISSUE_RECOV;
  assign sv1_queue = (sv1.kind == SVC_ISSUE_GC) ? 2'(QUEUE_GC) :
      (sv1.kind == SVC_ISSUE_RECOV) ? 2'(QUEUE_RECOV) : 2'(QUEUE_READ);
  assign sv1_pop_group = sv1.kind == SVC_POP_GROUP;
  assign sv1_group = sv1_issue ? gq_head[sv1_queue][sv1_die] : group_idx_t'(sv1.group);

  always_ff @(posedge clk) begin
    sv1           <= sv1_next;
    sv1_requeue   <= requeue;
    sv2_requeue   <= sv1_requeue;
    sv3_requeue   <= sv2_requeue;
    sv2_kind      <= sv1.kind;
    sv2_die       <= sv1_die;
    sv2_group     <= sv1_group;
    sv2_issue     <= sv1_issue;
    sv2_queue     <= sv1_queue;
    sv2_pop_group <= sv1_pop_group;
    sv2_pop_op    <= sv1.kind == SVC_POP_PROG || sv1.kind == SVC_POP_ERASE;
    sv2_pop_erase <= sv1.kind == SVC_POP_ERASE;
  end

  // Read the op at the head of the group or list, and release a group whose
  // last op leaves
  assign sv2_state = state_read_data;
  assign sv2_head = head_read_data;
  assign sv2_is_requeue = sv2_valid && sv2_kind == SVC_REQUEUE;
  assign sv2_op = (sv2_pop_group || sv2_is_requeue) ? sv2_head : oq_head[sv2_pop_erase][sv2_die];
  assign group_release = sv2_valid && sv2_pop_group && sv2_state.count == COUNT_W'(1);

  always_ff @(posedge clk) begin
    sv3_kind     <= sv2_kind;
    sv3_die      <= sv2_die;
    sv3_group    <= sv2_group;
    sv3_released <= group_release;
    sv3_state    <= sv2_state;
    sv3_op       <= sv2_op;
  end

  // Answer, and move the head of a group that keeps ops
  assign sv3_pop_group = sv3_valid && sv3_kind == SVC_POP_GROUP;
  assign sv3_group_write = sv3_pop_group && !sv3_released;
  assign sv3_write = sv3_group_write || sv3_is_requeue;

  // Place a requeued group at the head of its class queue. A live group keeps
  // its ops and planes, and its handed-back op goes in front of them.
  assign sv3_is_requeue = sv3_valid && sv3_kind == SVC_REQUEUE;
  assign sv3_requeue_queue = (sv3_requeue.rclass == RC_GC) ? 2'(QUEUE_GC) :
      (sv3_requeue.rclass == RC_RECOV) ? 2'(QUEUE_RECOV) : 2'(QUEUE_READ);
  assign sv3_requeue_busy = gq_busy[sv3_requeue_queue][sv3_die];
  always_comb begin
    sv3_requeue_state.tail   = OP_W'(sv3_requeue.op);
    sv3_requeue_state.count  = COUNT_W'(1);
    sv3_requeue_state.planes = sv3_requeue.planes;
    if (sv3_requeue.live) begin
      sv3_requeue_state.tail   = sv3_state.tail;
      sv3_requeue_state.count  = sv3_state.count + COUNT_W'(sv3_requeue.op_valid);
      sv3_requeue_state.planes = sv3_state.planes | sv3_requeue.planes;
    end
  end

  assign svc_rsp_valid = sv3_valid;
  always_comb begin
    svc_rsp         = '0;
    svc_rsp.kind    = sv3_kind;
    svc_rsp.die     = DIE_W'(sv3_die);
    svc_rsp.group   = GROUP_ID_W'(sv3_group);
    svc_rsp.rclass  = sv3_key.rclass;
    svc_rsp.owner   = sv3_key.owner;
    svc_rsp.block   = sv3_key.block;
    svc_rsp.page    = sv3_key.page;
    svc_rsp.planes  = sv3_state.planes;
    svc_rsp.offset  = sv3_key.offset;
    svc_rsp.count   = (sv3_kind == SVC_POP_GROUP) ? sv3_state.count - 1'b1 : sv3_state.count;
    svc_rsp.op      = OP_W'(sv3_op);
    svc_rsp.payload = ram_data;
    if (sv3_kind == SVC_REQUEUE) begin
      svc_rsp.rclass = sv3_requeue.rclass;
      svc_rsp.owner  = sv3_requeue.owner;
      svc_rsp.block  = sv3_requeue.block;
      svc_rsp.page   = sv3_requeue.page;
      svc_rsp.offset = sv3_requeue.offset;
      svc_rsp.planes = sv3_requeue_state.planes;
      svc_rsp.count  = sv3_requeue_state.count;
      svc_rsp.op     = sv3_requeue_state.tail;
    end
  end

  assign popped_read = anf_dsched_read_t'(ram_data);
  assign popped_ppa = anf_ppa_t'(popped_read.req.ppa);
  assign sv3_load_issued = sv3_valid && sv3_kind == SVC_ISSUE_READ;

  // ---------------------------------------------------------------------------
  // Die queues and ages
  // ---------------------------------------------------------------------------

  anf_dsched_queues #(
      .CFG(CFG)
  ) u_queues (
      .clk(clk),
      .rst_n(rst_n),
      .age_limit(age_limit),
      .s1_fire(s1_fire),
      .s1_read(s1_read),
      .s1_erase(s1_erase),
      .enable(enable),
      .s1_job(s1_kind == INTAKE_JOB),
      .s1_job_id(s1_job),
      .s1_job_ready(s1_job_ready),
      .need_group(need_group),
      .s1_queue(s1_queue),
      .s1_die(s1_die),
      .alloc_group(alloc_group),
      .alloc_op(alloc_op),
      .sv1_issue(sv2_valid && sv2_issue),
      .sv1_queue(sv2_queue),
      .sv1_pop_op(sv2_valid && sv2_pop_op),
      .sv1_pop_erase(sv2_pop_erase),
      .sv1_die(sv2_die),
      .issue_next(issue_next),
      .sv2_valid(sv3_valid),
      .sv2_kind(sv3_kind),
      .sv2_die(sv3_die),
      .link_next(link_next),
      .parity_go_valid(parity_go_valid),
      .parity_go_ready(parity_go_ready),
      .parity_go(parity_go),
      .parity_take(parity_take),
      .popped(ram_data),
      .requeue(sv3_is_requeue),
      .requeue_open(sv3_is_requeue && !sv3_requeue.live),
      .requeue_queue(sv3_requeue_queue),
      .requeue_die(sv3_die),
      .requeue_group(sv3_group),
      .gq_busy(gq_busy),
      .gq_head(gq_head),
      .gq_tail(gq_tail),
      .oq_busy(oq_busy),
      .oq_head(oq_head),
      .oq_tail(oq_tail),
      .queues(queues)
  );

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

  group_of_die :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sv3_valid && sv3_kind inside {SVC_POP_GROUP, SVC_ISSUE_READ, SVC_ISSUE_GC, SVC_ISSUE_RECOV}
      |-> sv3_key.die == sv3_die);
  pop_group_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sv2_valid && sv2_pop_group |-> sv2_state.count != '0);
  join_not_recovery :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s1_fire && join_group |-> s1_kind == INTAKE_READ && s1_class != RC_RECOV);
  state_port_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(s1_fire && sv3_group_write));
  group_pops_spaced :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sv1_valid && sv1_pop_group |-> !(sv2_valid && sv2_pop_group && sv2_group == sv1_group)
      && !(sv3_valid && sv3_pop_group && sv3_group == sv1_group));
  list_pops_spaced :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sv2_valid && sv2_pop_op |=> !(sv2_valid && sv2_pop_op && sv2_die == $past(
      sv2_die
  ) && sv2_pop_erase == $past(
      sv2_pop_erase
  )));
  ops_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ops_used <= (OP_IDX_W + 1)'(OPS));
`endif

endmodule
