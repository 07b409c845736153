// Die scheduler op pool and per-die queues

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
  localparam int unsigned JOBS = CFG.prog_jobs;
  localparam int unsigned OP_IDX_W = $clog2(OPS);
  localparam int unsigned GROUP_IDX_W = $clog2(GROUPS);
  localparam int unsigned JOB_IDX_W = $clog2(JOBS);
  localparam int unsigned DIE_IDX_W = $clog2(DIES);
  localparam int unsigned INTAKES = 4;
  localparam int unsigned QUEUE_READ = 0;
  localparam int unsigned QUEUE_GC = 1;
  localparam int unsigned QUEUE_RECOV = 2;
  localparam int unsigned GROUP_QUEUES = 3;
  // Ops and groups kept for recovery reads, one per recovery context
  localparam int unsigned RECOV_RESERVE = CFG.recov_contexts;

  typedef logic [OP_IDX_W-1:0] op_idx_t;
  typedef logic [GROUP_IDX_W-1:0] group_idx_t;
  typedef logic [DIE_IDX_W-1:0] die_idx_t;

  typedef enum logic [1:0] {
    INTAKE_READ  = 2'd0,
    INTAKE_JOB   = 2'd1,
    INTAKE_ERASE = 2'd2,
    INTAKE_RECOV = 2'd3
  } intake_e;

  // Links in a RAM, read at sv1 for the head that is popped, and freed ops in a
  // FIFO RAM with its head read ahead
  logic link_write;
  op_idx_t link_write_op;
  op_idx_t link_next;
  op_idx_t job_op[JOBS];
  op_idx_t free_head;
  logic free_head_valid;
  logic free_pending;
  op_idx_t free_read_data;
  op_idx_t free_now;
  logic free_now_valid;
  logic free_push;
  logic free_take;
  logic free_fetch;
  op_idx_t free_write_ptr;
  op_idx_t free_read_ptr;
  logic [OP_IDX_W:0] free_unread;
  logic [OP_IDX_W:0] free_count;
  logic [OP_IDX_W:0] fresh_op;

  // Read groups
  logic [GROUPS-1:0] group_valid;
  logic [GROUPS-1:0] group_issued;
  die_idx_t group_die[GROUPS];
  anf_read_class_e group_class[GROUPS];
  logic [BLOCK_W-1:0] group_block[GROUPS];
  logic [PAGE_W-1:0] group_page[GROUPS];
  logic [1:0] group_planes[GROUPS];
  logic [OFFSET_W-1:0] group_offset[GROUPS];
  logic [COUNT_W-1:0] group_count[GROUPS];
  logic [OWNER_W-1:0] group_owner[GROUPS];
  op_idx_t group_head[GROUPS];
  op_idx_t group_tail[GROUPS];
  group_idx_t group_next[GROUPS];
  group_idx_t group_free_head;
  logic [GROUP_IDX_W:0] group_free_count;
  logic [GROUP_IDX_W:0] fresh_group;

  // Per-die queues: groups for reads and GC reads, ops for programs and erases
  logic [GROUP_QUEUES-1:0][DIES-1:0] gq_busy;
  group_idx_t gq_head[GROUP_QUEUES][DIES];
  group_idx_t gq_tail[GROUP_QUEUES][DIES];
  logic [1:0] s1_queue;
  logic [1:0][DIES-1:0] oq_busy;
  op_idx_t oq_head[2][DIES];
  op_idx_t oq_tail[2][DIES];
  group_idx_t gc_head_group;
  op_idx_t gc_head_op;

  // Intake stage
  logic [INTAKES-1:0] intake_valid;
  logic [INTAKES-1:0] intake_ready;
  logic [INTAKES-1:0][1:0] intake_index;
  logic intake_pick_valid;
  logic [1:0] intake_pick;
  logic s1_take;
  // The slot field plays no part in grouping
  /* verilator lint_off UNUSEDSIGNAL */
  anf_ppa_t read_ppa;
  anf_ppa_t recov_ppa;
  /* verilator lint_on UNUSEDSIGNAL */
  anf_dsched_read_t host_payload;
  anf_dsched_read_t recov_payload;
  die_idx_t read_die;
  logic [GROUPS-1:0] read_match;
  logic read_follow;

  logic s1_valid;
  intake_e s1_kind;
  die_idx_t s1_die;
  logic [PAYLOAD_W-1:0] s1_payload;
  group_idx_t read_match_group;
  logic read_match_any;
  logic s1_follow;
  anf_read_class_e s1_class;
  logic [BLOCK_W-1:0] s1_block;
  logic [PAGE_W-1:0] s1_page;
  logic s1_plane;
  logic [OWNER_W-1:0] s1_owner;
  logic [OFFSET_W-1:0] s1_offset;
  logic [JOB_IDX_W-1:0] s1_job;
  logic s1_job_ready;
  group_idx_t last_group;

  // Intake decisions
  group_idx_t match_group;
  logic match_any;
  logic follow_ok;
  logic match_ok;
  logic join_group;
  group_idx_t target_group;
  logic need_group;
  logic op_avail;
  logic group_avail;
  op_idx_t alloc_op;
  logic alloc_op_freed;
  group_idx_t alloc_group;
  logic alloc_group_released;
  logic s1_fire;
  logic others_room;
  logic [OP_IDX_W:0] ops_used;
  logic [GROUP_IDX_W:0] groups_used;
  logic s1_read;

  // Service stages
  logic sv1_valid;
  anf_dsched_svc_req_t sv1;
  die_idx_t sv1_die;
  logic sv1_issue;
  logic [1:0] sv1_queue;
  logic sv1_pop_group;
  logic sv1_pop_op;
  logic sv1_pop_erase;
  group_idx_t sv1_group;
  op_idx_t sv1_op;
  logic group_release;
  group_idx_t issue_next;
  logic pop_join;
  logic sv2_released;
  logic sv2_valid;
  anf_dsched_svc_e sv2_kind;
  die_idx_t sv2_die;
  group_idx_t sv2_group;
  op_idx_t sv2_op;
  logic [PAYLOAD_W-1:0] ram_data;

  // Parity release
  op_idx_t parity_op;
  logic parity_take;
  logic [JOBS-1:0] job_present;
  // Only the job id of a popped program is read here
  /* verilator lint_off UNUSEDSIGNAL */
  anf_prog_job_t popped_job;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------

  // Host reads, jobs and erases leave the last ops and groups to recovery reads.
  // A failed host read holds its staging slot until its recovery read is
  // served, so a pool filled by host reads that wait for staging would stall.
  assign others_room = ops_used + (OP_IDX_W + 1)'(s1_valid) < (OP_IDX_W + 1)'(OPS - RECOV_RESERVE)
      && groups_used + (GROUP_IDX_W + 1)'(s1_valid) < (GROUP_IDX_W + 1)'(GROUPS - RECOV_RESERVE);
  assign intake_valid[INTAKE_READ] = enable && read_req_valid && others_room;
  assign intake_valid[INTAKE_JOB] = enable && job_valid && others_room;
  assign intake_valid[INTAKE_ERASE] = enable && erase_valid && others_room;
  assign intake_valid[INTAKE_RECOV] = enable && recov_read_valid;
  assign intake_index = {2'd3, 2'd2, 2'd1, 2'd0};

  anf_dsched_arb #(
      .T(logic [1:0]),
      .N(INTAKES)
  ) u_intake_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(intake_valid),
      .in_ready(intake_ready),
      .in_data(intake_index),
      .out_valid(intake_pick_valid),
      .out_ready(s1_take),
      .out_data(intake_pick)
  );

  assign read_req_ready = intake_ready[INTAKE_READ];
  assign job_ready = intake_ready[INTAKE_JOB];
  assign erase_ready = intake_ready[INTAKE_ERASE];
  assign recov_read_ready = intake_ready[INTAKE_RECOV];
  assign s1_take = !s1_valid || s1_fire;

  // Compare the arriving read with every open group. A host read may also join
  // an issued group whose page read covered its plane, while ops remain to move.
  assign read_ppa = anf_ppa_t'(read_req.ppa);
  assign read_die = die_idx_t'(read_ppa.die);
  assign recov_ppa = anf_ppa_t'(recov_read.desc.ppa);

  // Pool payloads of both read sources
  always_comb begin
    host_payload             = '0;
    host_payload.req         = read_req;
    recov_payload            = '0;
    recov_payload.req.rclass = RC_RECOV;
    recov_payload.req.owner  = recov_read.desc.owner;
    recov_payload.req.lpn    = recov_read.desc.lpn;
    recov_payload.req.ppa    = recov_read.desc.ppa;
    recov_payload.stg_slot   = recov_read.desc.stg_slot;
    recov_payload.cw_index   = recov_read.desc.cw_index;
    recov_payload.parity     = recov_read.desc.parity;
    recov_payload.raw_only   = recov_read.desc.raw_only;
    recov_payload.peer       = recov_read.desc.peer;
  end

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      read_match[g] = group_valid[g] && group_die[g] == read_die
          && group_class[g] == read_req.rclass && group_block[g] == read_ppa.block
          && group_page[g] == read_ppa.page
          && (!group_issued[g] || (read_req.rclass == RC_HOST && group_planes[g][read_ppa.plane]));
    end
  end

  // A read behind one of the same page joins whatever group that one lands in
  assign read_follow = s1_valid && s1_kind == INTAKE_READ && s1_die == read_die
      && s1_class == read_req.rclass && s1_block == read_ppa.block && s1_page == read_ppa.page;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (s1_take) begin
      s1_valid <= intake_pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_take) begin
      s1_kind      <= intake_e'(intake_pick);
      match_group  <= read_match_group;
      match_any    <= read_match_any;
      s1_follow    <= read_follow;
      s1_class     <= read_req.rclass;
      s1_block     <= read_ppa.block;
      s1_page      <= read_ppa.page;
      s1_plane     <= read_ppa.plane;
      s1_owner     <= read_req.owner;
      s1_offset    <= '0;
      s1_job       <= job.job[JOB_IDX_W-1:0];
      s1_job_ready <= job.ready;
      // A recovery read opens a group of its own, with its read offset
      if (intake_e'(intake_pick) == INTAKE_RECOV) begin
        s1_class  <= RC_RECOV;
        s1_block  <= recov_ppa.block;
        s1_page   <= recov_ppa.page;
        s1_plane  <= recov_ppa.plane;
        s1_owner  <= recov_read.desc.owner;
        s1_offset <= {recov_read.offset_valid, recov_read.offset};
      end
      case (intake_e'(intake_pick))
        INTAKE_JOB: begin
          s1_die     <= die_idx_t'(job.die);
          s1_payload <= PAYLOAD_W'(job);
        end
        INTAKE_ERASE: begin
          s1_die     <= die_idx_t'(erase.die);
          s1_payload <= PAYLOAD_W'(erase);
        end
        INTAKE_RECOV: begin
          s1_die     <= die_idx_t'(recov_ppa.die);
          s1_payload <= PAYLOAD_W'(recov_payload);
        end
        default: begin
          s1_die     <= read_die;
          s1_payload <= PAYLOAD_W'(host_payload);
        end
      endcase
    end
  end

  // Encode the first matching group, registered with the read
  always_comb begin
    read_match_group = '0;
    read_match_any   = 1'b0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (read_match[g]) begin
        read_match_group = group_idx_t'(g);
        read_match_any   = 1'b1;
      end
    end
  end

  // An issued group takes no join in the cycle its last op is popped. The page
  // is compared again, because the group may have been freed and taken by
  // another page since the registered match.
  function automatic logic group_open(group_idx_t g, anf_read_class_e rclass, logic plane);
    if (!group_valid[g] || group_die[g] != s1_die || group_class[g] != rclass
        || group_block[g] != s1_block || group_page[g] != s1_page) begin
      return 1'b0;
    end
    if (!group_issued[g]) begin
      return rclass == RC_HOST || group_count[g] < COUNT_W'(RESERVE_MAX);
    end
    return rclass == RC_HOST && group_planes[g][plane]
        && !(sv1_pop_group && sv1_group == g && group_count[g] == COUNT_W'(1));
  endfunction

  assign follow_ok = s1_follow && group_open(last_group, s1_class, s1_plane);
  assign match_ok = match_any && group_open(match_group, s1_class, s1_plane);
  assign s1_read = s1_kind == INTAKE_READ || s1_kind == INTAKE_RECOV;
  assign join_group = s1_kind == INTAKE_READ && (follow_ok || match_ok);
  assign need_group = s1_read && !join_group;
  assign s1_queue = (s1_class == RC_GC) ? 2'(QUEUE_GC) :
      (s1_class == RC_RECOV) ? 2'(QUEUE_RECOV) : 2'(QUEUE_READ);

  // Take freed entries first, then the free lists, then never-used entries
  assign op_avail = free_valid || free_now_valid || fresh_op != (OP_IDX_W + 1)'(OPS);
  assign alloc_op_freed = free_valid;
  assign alloc_op = free_valid ? op_idx_t'(free_op) :
      free_now_valid ? free_now : fresh_op[OP_IDX_W-1:0];
  assign group_avail = group_release || group_free_count != '0
      || fresh_group != (GROUP_IDX_W + 1)'(GROUPS);
  assign alloc_group_released = group_release;
  assign alloc_group = group_release ? sv1_group :
      (group_free_count != '0) ? group_free_head : fresh_group[GROUP_IDX_W-1:0];

  // A parity release owns the stamp write port for its cycle
  assign s1_fire = s1_valid && enable && op_avail && (!need_group || group_avail) && !parity_take;
  assign target_group = need_group ? alloc_group : follow_ok ? last_group : match_group;

  // ---------------------------------------------------------------------------
  // Service requests from the die contexts
  // ---------------------------------------------------------------------------

  assign svc_ready = 1'b1;
  assign free_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv1_valid <= 1'b0;
      sv2_valid <= 1'b0;
    end else begin
      sv1_valid <= svc_valid;
      sv2_valid <= sv1_valid;
    end
  end

  always_ff @(posedge clk) begin
    sv1 <= svc_req;
  end

  assign sv1_die = die_idx_t'(sv1.die);
  assign sv1_issue = sv1_valid && (sv1.kind == SVC_ISSUE_READ || sv1.kind == SVC_ISSUE_GC
      || sv1.kind == SVC_ISSUE_RECOV);
  assign sv1_queue = (sv1.kind == SVC_ISSUE_GC) ? 2'(QUEUE_GC) :
      (sv1.kind == SVC_ISSUE_RECOV) ? 2'(QUEUE_RECOV) : 2'(QUEUE_READ);
  assign sv1_pop_group = sv1_valid && sv1.kind == SVC_POP_GROUP;
  assign sv1_pop_op = sv1_valid && (sv1.kind == SVC_POP_PROG || sv1.kind == SVC_POP_ERASE);
  assign sv1_pop_erase = sv1.kind == SVC_POP_ERASE;
  assign sv1_group = sv1_issue ? gq_head[sv1_queue][sv1_die] : group_idx_t'(sv1.group);
  assign sv1_op = sv1_pop_group ? group_head[sv1_group] : oq_head[sv1_pop_erase][sv1_die];
  assign group_release = sv1_pop_group && group_count[sv1_group] == COUNT_W'(1);

  // Only one queue head moves per cycle, so its successor is looked up once
  assign issue_next = group_next[gq_head[sv1_queue][sv1_die]];

  // The next op of a popped list arrives from the link RAM in sv2, where the
  // list head moves. The same list is never popped in two cycles in a row,
  // because a die waits for the answer to its pop.
  anf_ram_1r1w #(
      .WIDTH(OP_IDX_W),
      .DEPTH(OPS)
  ) u_link (
      .clk(clk),
      .write(link_write),
      .write_addr(link_write_op),
      .write_data(alloc_op),
      .read(sv1_pop_group || sv1_pop_op),
      .read_addr(sv1_op),
      .read_data(link_next)
  );

  always_ff @(posedge clk) begin
    sv2_released <= group_release;
    sv2_kind     <= sv1.kind;
    sv2_die      <= sv1_die;
    sv2_group    <= sv1_group;
    sv2_op       <= sv1_op;
  end

  anf_ram_1r1w #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(OPS)
  ) u_payload (
      .clk(clk),
      .write(s1_fire),
      .write_addr(alloc_op),
      .write_data(s1_payload),
      .read(sv1_pop_group || sv1_pop_op),
      .read_addr(sv1_op),
      .read_data(ram_data)
  );

  // Group fields are read a cycle after the issue, once any join in that cycle has landed
  assign svc_rsp_valid = sv2_valid;
  always_comb begin
    svc_rsp         = '0;
    svc_rsp.kind    = sv2_kind;
    svc_rsp.die     = DIE_W'(sv2_die);
    svc_rsp.group   = GROUP_ID_W'(sv2_group);
    svc_rsp.rclass  = group_class[sv2_group];
    svc_rsp.owner   = group_owner[sv2_group];
    svc_rsp.block   = group_block[sv2_group];
    svc_rsp.page    = group_page[sv2_group];
    svc_rsp.planes  = group_planes[sv2_group];
    svc_rsp.offset  = group_offset[sv2_group];
    // A released group may already hold a new read in this cycle
    svc_rsp.count   = sv2_released ? '0 : group_count[sv2_group];
    svc_rsp.op      = OP_W'(sv2_op);
    svc_rsp.payload = ram_data;
  end

  // ---------------------------------------------------------------------------
  // List updates
  // ---------------------------------------------------------------------------

  // A release waits until its job is in the pool, so it never marks a stale op
  assign parity_go_ready = enable && job_present[parity_go.job[JOB_IDX_W-1:0]];
  assign parity_take = parity_go_valid && parity_go_ready;
  assign parity_op = job_op[parity_go.job[JOB_IDX_W-1:0]];

  // Free lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_head        <= '0;
      free_head_valid  <= 1'b0;
      free_pending     <= 1'b0;
      free_write_ptr   <= '0;
      free_read_ptr    <= '0;
      free_unread      <= '0;
      free_count       <= '0;
      fresh_op         <= '0;
      group_free_head  <= '0;
      group_free_count <= '0;
      fresh_group      <= '0;
    end else begin
      free_count <= free_count + (OP_IDX_W + 1)'(free_push) - (OP_IDX_W + 1)'(free_take);
      free_unread <= free_unread + (OP_IDX_W + 1)'(free_push) - (OP_IDX_W + 1)'(free_fetch);
      free_pending <= free_fetch;
      free_head_valid <= free_now_valid && !free_take;
      free_head <= free_now;
      if (free_push) begin
        free_write_ptr <= free_write_ptr + 1'b1;
      end
      if (free_fetch) begin
        free_read_ptr <= free_read_ptr + 1'b1;
      end
      if (s1_fire && !alloc_op_freed && !free_now_valid) begin
        fresh_op <= fresh_op + 1'b1;
      end

      if (group_release && !(s1_fire && need_group)) begin
        group_free_head  <= sv1_group;
        group_free_count <= group_free_count + 1'b1;
      end else if (s1_fire && need_group && !alloc_group_released) begin
        if (group_free_count != '0) begin
          group_free_head  <= group_next[group_free_head];
          group_free_count <= group_free_count - 1'b1;
        end else begin
          fresh_group <= fresh_group + 1'b1;
        end
      end
    end
  end

  // Ops and groups in use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ops_used    <= '0;
      groups_used <= '0;
    end else begin
      ops_used <= ops_used + (OP_IDX_W + 1)'(s1_fire) - (OP_IDX_W + 1)'(free_valid);
      groups_used <= groups_used + (GROUP_IDX_W + 1)'(s1_fire && need_group)
          - (GROUP_IDX_W + 1)'(group_release);
    end
  end

  // Freed ops wait in a FIFO RAM. Its head is read ahead, and a read issued in
  // the cycle the head is taken lands in time for the next allocation.
  assign free_push = free_valid && !(s1_fire && alloc_op_freed);
  assign free_now_valid = free_head_valid || free_pending;
  assign free_now = free_head_valid ? free_head : free_read_data;
  assign free_take = s1_fire && !alloc_op_freed && free_now_valid;
  assign free_fetch = free_unread != '0 && (!free_now_valid || free_take);

  anf_ram_1r1w #(
      .WIDTH(OP_IDX_W),
      .DEPTH(OPS)
  ) u_free (
      .clk(clk),
      .write(free_push),
      .write_addr(free_write_ptr),
      .write_data(op_idx_t'(free_op)),
      .read(free_fetch),
      .read_addr(free_read_ptr),
      .read_data(free_read_data)
  );

  // Chain the new op behind the tail of its list
  always_comb begin
    link_write    = 1'b0;
    link_write_op = '0;
    if (s1_fire) begin
      if (join_group) begin
        link_write    = 1'b1;
        link_write_op = group_tail[target_group];
      end else if (!s1_read) begin
        link_write = oq_busy[s1_kind == INTAKE_ERASE][s1_die] && !(sv1_pop_op
            && (s1_kind == INTAKE_ERASE) == sv1_pop_erase && sv1_die == s1_die
            && oq_head[sv1_pop_erase][sv1_die] == oq_tail[sv1_pop_erase][sv1_die]);
        link_write_op = oq_tail[s1_kind==INTAKE_ERASE][s1_die];
      end
    end
  end

  // Links hold no state of their own until an entry is placed in a list
  always_ff @(posedge clk) begin
    if (group_release && !(s1_fire && need_group)) begin
      group_next[sv1_group] <= group_free_head;
    end

    if (s1_fire && s1_read && !join_group) begin
      if (gq_busy[s1_queue][s1_die] && !(sv1_issue && s1_queue == sv1_queue && sv1_die == s1_die
            && gq_head[sv1_queue][sv1_die] == gq_tail[sv1_queue][sv1_die])) begin
        group_next[gq_tail[s1_queue][s1_die]] <= target_group;
      end
    end

    // Remember jobs for the parity release
    if (s1_fire && s1_kind == INTAKE_JOB) begin
      job_op[s1_job] <= alloc_op;
    end
  end

  // Jobs in the pool, from intake until their pop
  assign popped_job = anf_prog_job_t'(ram_data[$bits(anf_prog_job_t)-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_present <= '0;
    end else begin
      if (sv2_valid && sv2_kind == SVC_POP_PROG) begin
        job_present[popped_job.job[JOB_IDX_W-1:0]] <= 1'b0;
      end
      if (s1_fire && s1_kind == INTAKE_JOB) begin
        job_present[s1_job] <= 1'b1;
      end
    end
  end

  // Group table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid  <= '0;
      group_issued <= '0;
    end else begin
      if (sv1_issue) begin
        group_issued[sv1_group] <= 1'b1;
      end
      if (group_release) begin
        group_valid[sv1_group] <= 1'b0;
      end
      if (s1_fire && need_group) begin
        group_valid[alloc_group]  <= 1'b1;
        group_issued[alloc_group] <= 1'b0;
      end
    end
  end

  // A join and a pop of one group in the same cycle leave its count unchanged
  assign pop_join = sv1_pop_group && s1_fire && join_group && target_group == sv1_group;

  always_ff @(posedge clk) begin
    if (sv1_pop_group && !pop_join) begin
      group_count[sv1_group] <= group_count[sv1_group] - 1'b1;
    end
    if (sv2_valid && sv2_kind == SVC_POP_GROUP && !sv2_released) begin
      group_head[sv2_group] <= link_next;
    end
    if (s1_fire && s1_read) begin
      if (need_group) begin
        group_offset[alloc_group] <= s1_offset;
        group_die[alloc_group]    <= s1_die;
        group_class[alloc_group]  <= s1_class;
        group_block[alloc_group]  <= s1_block;
        group_page[alloc_group]   <= s1_page;
        group_owner[alloc_group]  <= s1_owner;
        group_planes[alloc_group] <= s1_plane ? 2'b10 : 2'b01;
        group_count[alloc_group]  <= COUNT_W'(1);
        group_head[alloc_group]   <= alloc_op;
        group_tail[alloc_group]   <= alloc_op;
      end else begin
        group_planes[target_group] <= group_planes[target_group] | (s1_plane ? 2'b10 : 2'b01);
        if (!pop_join) begin
          group_count[target_group] <= group_count[target_group] + 1'b1;
        end
        group_tail[target_group] <= alloc_op;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_fire) begin
      last_group <= target_group;
    end
  end

  // ---------------------------------------------------------------------------
  // Die queues and ages
  // ---------------------------------------------------------------------------

  assign gc_head_op = group_head[gc_head_group];

  anf_dsched_queues #(
      .CFG(CFG)
  ) u_queues (
      .clk(clk),
      .rst_n(rst_n),
      .age_limit(age_limit),
      .s1_fire(s1_fire),
      .s1_read(s1_read),
      .s1_erase(s1_kind == INTAKE_ERASE),
      .s1_job(s1_kind == INTAKE_JOB),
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

`ifndef SYNTHESIS
  pop_group_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv1_pop_group |-> group_valid[sv1_group] && group_issued[sv1_group]
      && group_count[sv1_group] != '0);
  join_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_fire && join_group |-> !group_issued[target_group]
      || (s1_class == RC_HOST && group_planes[target_group][s1_plane]));
  join_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_fire && join_group |-> !(group_release && sv1_group == target_group));
  list_pops_spaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv1_pop_op |=> !(sv1_pop_op && sv1_die == $past(
      sv1_die
  ) && sv1_pop_erase == $past(
      sv1_pop_erase
  )));
  group_pops_spaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv1_pop_group |=> !(sv1_pop_group && sv1_group == $past(
      sv1_group
  )));
  free_store_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) free_unread <= free_count);
  ops_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) ops_used <= (OP_IDX_W + 1)'(OPS));
  free_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= (OP_IDX_W + 1)'(OPS));
  hold_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req_valid && !read_req_ready |=> read_req_valid);
`endif

endmodule
