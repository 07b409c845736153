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
  localparam int unsigned INTAKES = 3;
  localparam int unsigned QUEUE_READ = 0;
  localparam int unsigned QUEUE_GC = 1;
  localparam int unsigned QUEUE_PROG = 0;
  localparam int unsigned QUEUE_ERASE = 1;
  localparam int unsigned AGE_GC = 0;
  localparam int unsigned AGE_PROG = 1;
  localparam int unsigned AGE_ERASE = 2;
  localparam int unsigned AGE_CLASSES = 3;

  typedef logic [OP_IDX_W-1:0] op_idx_t;
  typedef logic [GROUP_IDX_W-1:0] group_idx_t;
  typedef logic [DIE_IDX_W-1:0] die_idx_t;

  typedef enum logic [1:0] {
    INTAKE_READ  = 2'd0,
    INTAKE_JOB   = 2'd1,
    INTAKE_ERASE = 2'd2
  } intake_e;

  // Links and free lists
  op_idx_t op_next[OPS];
  logic [OPS-1:0] op_ready;
  op_idx_t job_op[JOBS];
  op_idx_t free_head;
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
  logic [COUNT_W-1:0] group_count[GROUPS];
  logic [OWNER_W-1:0] group_owner[GROUPS];
  op_idx_t group_head[GROUPS];
  op_idx_t group_tail[GROUPS];
  group_idx_t group_next[GROUPS];
  group_idx_t group_free_head;
  logic [GROUP_IDX_W:0] group_free_count;
  logic [GROUP_IDX_W:0] fresh_group;

  // Per-die queues: groups for reads and GC reads, ops for programs and erases
  logic [1:0][DIES-1:0] gq_busy;
  group_idx_t gq_head[2][DIES];
  group_idx_t gq_tail[2][DIES];
  logic [1:0][DIES-1:0] oq_busy;
  op_idx_t oq_head[2][DIES];
  op_idx_t oq_tail[2][DIES];
  logic [DIES-1:0] head_ready;

  // Ages, from the arrival stamp of each queue head
  logic [TIMER_W-1:0] now;
  logic stamp_write;
  op_idx_t stamp_write_op;
  op_idx_t stamp_read_op;
  logic [TIMER_W-1:0] stamp;
  logic sv1_age_load;
  logic [1:0] sv1_age_class;
  logic sv2_age_load;
  logic [1:0] sv2_age_class;
  logic sv3_age_load;
  logic [1:0] sv3_age_class;
  die_idx_t sv3_die;
  logic sv4_age_load;
  logic [1:0] sv4_age_class;
  die_idx_t sv4_die;
  logic [TIMER_W-1:0] sv4_stamp;
  logic [TIMER_W-1:0] sv4_elapsed;
  logic [TIMER_W-1:0] age_count[DIES][AGE_CLASSES];
  logic [AGE_CLASSES-1:0] aged[DIES];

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
  /* verilator lint_on UNUSEDSIGNAL */
  die_idx_t read_die;
  logic [GROUPS-1:0] read_match;
  logic read_follow;

  logic s1_valid;
  intake_e s1_kind;
  die_idx_t s1_die;
  logic [PAYLOAD_W-1:0] s1_payload;
  logic [GROUPS-1:0] s1_match;
  logic s1_follow;
  anf_read_class_e s1_class;
  logic [BLOCK_W-1:0] s1_block;
  logic [PAGE_W-1:0] s1_page;
  logic s1_plane;
  logic [OWNER_W-1:0] s1_owner;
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

  // Service stages
  logic sv1_valid;
  anf_dsched_svc_req_t sv1;
  die_idx_t sv1_die;
  logic sv1_issue;
  logic sv1_issue_gc;
  logic sv1_pop_group;
  logic sv1_pop_op;
  logic sv1_pop_erase;
  group_idx_t sv1_group;
  op_idx_t sv1_op;
  logic group_release;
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
  logic [DIES-1:0] parity_hit;

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------

  assign intake_valid[INTAKE_READ] = enable && read_req_valid;
  assign intake_valid[INTAKE_JOB] = enable && job_valid;
  assign intake_valid[INTAKE_ERASE] = enable && erase_valid;
  assign intake_index = {2'd2, 2'd1, 2'd0};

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
  assign s1_take = !s1_valid || s1_fire;

  // Compare the arriving read with every open group
  assign read_ppa = anf_ppa_t'(read_req.ppa);
  assign read_die = die_idx_t'(read_ppa.die);

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      read_match[g] = group_valid[g] && !group_issued[g] && group_die[g] == read_die
          && group_class[g] == read_req.rclass && group_block[g] == read_ppa.block
          && group_page[g] == read_ppa.page;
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
      s1_match     <= read_match;
      s1_follow    <= read_follow;
      s1_class     <= read_req.rclass;
      s1_block     <= read_ppa.block;
      s1_page      <= read_ppa.page;
      s1_plane     <= read_ppa.plane;
      s1_owner     <= read_req.owner;
      s1_job       <= job.job[JOB_IDX_W-1:0];
      s1_job_ready <= job.ready;
      case (intake_e'(intake_pick))
        INTAKE_JOB: begin
          s1_die     <= die_idx_t'(job.die);
          s1_payload <= PAYLOAD_W'(job);
        end
        INTAKE_ERASE: begin
          s1_die     <= die_idx_t'(erase.die);
          s1_payload <= PAYLOAD_W'(erase);
        end
        default: begin
          s1_die     <= read_die;
          s1_payload <= PAYLOAD_W'(read_req);
        end
      endcase
    end
  end

  // Find the group to join
  always_comb begin
    match_group = '0;
    match_any   = 1'b0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (s1_match[g]) begin
        match_group = group_idx_t'(g);
        match_any   = 1'b1;
      end
    end
  end

  function automatic logic group_open(group_idx_t g, anf_read_class_e rclass);
    return group_valid[g] && !group_issued[g]
        && (rclass == RC_HOST || group_count[g] < COUNT_W'(RESERVE_MAX));
  endfunction

  assign follow_ok = s1_follow && group_open(last_group, s1_class);
  assign match_ok = match_any && group_open(match_group, s1_class);
  assign join_group = s1_kind == INTAKE_READ && (follow_ok || match_ok);
  assign need_group = s1_kind == INTAKE_READ && !join_group;

  // Take freed entries first, then the free lists, then never-used entries
  assign op_avail = free_valid || free_count != '0 || fresh_op != (OP_IDX_W + 1)'(OPS);
  assign alloc_op_freed = free_valid;
  assign alloc_op = free_valid ? op_idx_t'(free_op) :
      (free_count != '0) ? free_head : fresh_op[OP_IDX_W-1:0];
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
  assign sv1_issue = sv1_valid && (sv1.kind == SVC_ISSUE_READ || sv1.kind == SVC_ISSUE_GC);
  assign sv1_issue_gc = sv1.kind == SVC_ISSUE_GC;
  assign sv1_pop_group = sv1_valid && sv1.kind == SVC_POP_GROUP;
  assign sv1_pop_op = sv1_valid && (sv1.kind == SVC_POP_PROG || sv1.kind == SVC_POP_ERASE);
  assign sv1_pop_erase = sv1.kind == SVC_POP_ERASE;
  assign sv1_group = sv1_issue ? gq_head[sv1_issue_gc][sv1_die] : group_idx_t'(sv1.group);
  assign sv1_op = sv1_pop_group ? group_head[sv1_group] : oq_head[sv1_pop_erase][sv1_die];
  assign group_release = sv1_pop_group && group_count[sv1_group] == COUNT_W'(1);

  always_ff @(posedge clk) begin
    sv2_kind      <= sv1.kind;
    sv2_die       <= sv1_die;
    sv2_group     <= sv1_group;
    sv2_op        <= sv1_op;
    sv2_age_load  <= sv1_age_load;
    sv2_age_class <= sv1_age_class;
    sv3_age_class <= sv2_age_class;
    sv3_die       <= sv2_die;
    sv4_age_class <= sv3_age_class;
    sv4_die       <= sv3_die;
    sv4_stamp     <= stamp;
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
    svc_rsp.count   = group_count[sv2_group];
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

  always_comb begin
    for (int unsigned d = 0; d < DIES; d++) begin
      parity_hit[d] = parity_take && oq_busy[QUEUE_PROG][d] && oq_head[QUEUE_PROG][d] == parity_op;
    end
  end

  // Free lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_head        <= '0;
      free_count       <= '0;
      fresh_op         <= '0;
      group_free_head  <= '0;
      group_free_count <= '0;
      fresh_group      <= '0;
    end else begin
      if (free_valid && !(s1_fire && alloc_op_freed)) begin
        free_head  <= op_idx_t'(free_op);
        free_count <= free_count + 1'b1;
      end else if (s1_fire && !alloc_op_freed) begin
        if (free_count != '0) begin
          free_head  <= op_next[free_head];
          free_count <= free_count - 1'b1;
        end else begin
          fresh_op <= fresh_op + 1'b1;
        end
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

  // Links hold no state of their own until an entry is placed in a list
  always_ff @(posedge clk) begin
    if (free_valid && !(s1_fire && alloc_op_freed)) begin
      op_next[op_idx_t'(free_op)] <= free_head;
    end
    if (group_release && !(s1_fire && need_group)) begin
      group_next[sv1_group] <= group_free_head;
    end

    // Chain the new op behind the tail of its list
    if (s1_fire) begin
      if (join_group) begin
        op_next[group_tail[target_group]] <= alloc_op;
      end else if (s1_kind != INTAKE_READ) begin
        if (oq_busy[s1_kind == INTAKE_ERASE][s1_die] && !(sv1_pop_op
            && (s1_kind == INTAKE_ERASE) == sv1_pop_erase && sv1_die == s1_die
            && oq_head[sv1_pop_erase][sv1_die] == oq_tail[sv1_pop_erase][sv1_die])) begin
          op_next[oq_tail[s1_kind==INTAKE_ERASE][s1_die]] <= alloc_op;
        end
      end else if (gq_busy[s1_class == RC_GC][s1_die] && !(sv1_issue
            && (s1_class == RC_GC) == sv1_issue_gc && sv1_die == s1_die
            && gq_head[sv1_issue_gc][sv1_die] == gq_tail[sv1_issue_gc][sv1_die])) begin
        group_next[gq_tail[s1_class==RC_GC][s1_die]] <= target_group;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_ready <= '0;
    end else begin
      if (s1_fire && s1_kind == INTAKE_JOB) begin
        op_ready[alloc_op] <= s1_job_ready;
      end
      if (parity_take) begin
        op_ready[parity_op] <= 1'b1;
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

  always_ff @(posedge clk) begin
    if (sv1_pop_group) begin
      group_head[sv1_group]  <= op_next[sv1_op];
      group_count[sv1_group] <= group_count[sv1_group] - 1'b1;
    end
    if (s1_fire && s1_kind == INTAKE_READ) begin
      if (need_group) begin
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
        group_count[target_group]  <= group_count[target_group] + 1'b1;
        group_tail[target_group]   <= alloc_op;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_fire) begin
      last_group <= target_group;
    end
  end

  // Die queues, with a push and a pop in the same cycle allowed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gq_busy <= '0;
      oq_busy <= '0;
    end else begin
      for (int unsigned q = 0; q < 2; q++) begin
        for (int unsigned d = 0; d < DIES; d++) begin
          logic push;
          logic pop;
          push = s1_fire && need_group && (s1_class == RC_GC) == (q == QUEUE_GC) && s1_die == die_idx_t'(d);
          pop = sv1_issue && sv1_issue_gc == (q == QUEUE_GC) && sv1_die == die_idx_t'(d);
          if (push) begin
            gq_busy[q][d] <= 1'b1;
          end else if (pop && gq_head[q][d] == gq_tail[q][d]) begin
            gq_busy[q][d] <= 1'b0;
          end

          push = s1_fire && s1_kind != INTAKE_READ && (s1_kind == INTAKE_ERASE) == (q == QUEUE_ERASE)
              && s1_die == die_idx_t'(d);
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
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned d = 0; d < DIES; d++) begin
        logic push;
        logic pop;
        logic single;
        push = s1_fire && need_group && (s1_class == RC_GC) == (q == QUEUE_GC) && s1_die == die_idx_t'(d);
        pop = sv1_issue && sv1_issue_gc == (q == QUEUE_GC) && sv1_die == die_idx_t'(d);
        single = gq_head[q][d] == gq_tail[q][d];
        if (push && (!gq_busy[q][d] || (pop && single))) begin
          gq_head[q][d] <= alloc_group;
        end else if (pop) begin
          gq_head[q][d] <= group_next[gq_head[q][d]];
        end
        if (push) begin
          gq_tail[q][d] <= alloc_group;
        end

        push = s1_fire && s1_kind != INTAKE_READ && (s1_kind == INTAKE_ERASE) == (q == QUEUE_ERASE)
            && s1_die == die_idx_t'(d);
        pop = sv1_pop_op && sv1_pop_erase == (q == QUEUE_ERASE) && sv1_die == die_idx_t'(d);
        single = oq_head[q][d] == oq_tail[q][d];
        if (push && (!oq_busy[q][d] || (pop && single))) begin
          oq_head[q][d] <= alloc_op;
        end else if (pop) begin
          oq_head[q][d] <= op_next[oq_head[q][d]];
        end
        if (push) begin
          oq_tail[q][d] <= alloc_op;
        end
      end
    end
  end

  // Program head readiness: a popped head is rechecked a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ready <= '0;
    end else begin
      for (int unsigned d = 0; d < DIES; d++) begin
        logic push;
        logic pop;
        push = s1_fire && s1_kind == INTAKE_JOB && s1_die == die_idx_t'(d);
        pop  = sv1_pop_op && !sv1_pop_erase && sv1_die == die_idx_t'(d);
        if (sv2_valid && sv2_kind == SVC_POP_PROG && sv2_die == die_idx_t'(d)) begin
          head_ready[d] <= oq_busy[QUEUE_PROG][d] && op_ready[oq_head[QUEUE_PROG][d]];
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
  // Ages of the queue heads
  // ---------------------------------------------------------------------------

  // Stamp every op at arrival, and a parity job again when it becomes ready
  assign stamp_write = (s1_fire && s1_kind != INTAKE_READ) || (s1_fire && need_group)
      || parity_take;
  assign stamp_write_op = parity_take ? parity_op : alloc_op;

  // A head that leaves with others behind it hands its age to the next head,
  // whose stamp is read once the head pointer has moved
  always_comb begin
    sv1_age_load  = 1'b0;
    sv1_age_class = 2'(AGE_GC);
    if (sv1_issue && sv1_issue_gc) begin
      sv1_age_load = gq_head[QUEUE_GC][sv1_die] != gq_tail[QUEUE_GC][sv1_die];
    end else if (sv1_pop_op) begin
      sv1_age_load  = oq_head[sv1_pop_erase][sv1_die] != oq_tail[sv1_pop_erase][sv1_die];
      sv1_age_class = sv1_pop_erase ? 2'(AGE_ERASE) : 2'(AGE_PROG);
    end
  end

  always_comb begin
    unique case (sv2_age_class)
      2'(AGE_PROG): stamp_read_op = oq_head[QUEUE_PROG][sv2_die];
      2'(AGE_ERASE): stamp_read_op = oq_head[QUEUE_ERASE][sv2_die];
      default: stamp_read_op = group_head[gq_head[QUEUE_GC][sv2_die]];
    endcase
  end

  anf_ram_1r1w #(
      .WIDTH(TIMER_W),
      .DEPTH(OPS)
  ) u_stamp (
      .clk(clk),
      .write(stamp_write),
      .write_addr(stamp_write_op),
      .write_data(now),
      .read(sv2_valid && sv2_age_load),
      .read_addr(stamp_read_op),
      .read_data(stamp)
  );
  assign sv4_elapsed = now - sv4_stamp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now          <= '0;
      sv3_age_load <= 1'b0;
      sv4_age_load <= 1'b0;
    end else begin
      now          <= now + 1'b1;
      sv3_age_load <= sv2_valid && sv2_age_load;
      sv4_age_load <= sv3_age_load;
    end
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned d = 0; d < DIES; d++) begin
        aged[d] <= '0;
        for (int unsigned c = 0; c < AGE_CLASSES; c++) begin
          age_count[d][c] <= '0;
        end
      end
    end else begin
      for (int unsigned d = 0; d < DIES; d++) begin
        for (int unsigned c = 0; c < AGE_CLASSES; c++) begin
          logic waiting;
          logic restart;
          case (c)
            AGE_GC: begin
              waiting = gq_busy[QUEUE_GC][d];
              restart = sv1_issue && sv1_issue_gc && sv1_die == die_idx_t'(d);
            end
            AGE_PROG: begin
              waiting = oq_busy[QUEUE_PROG][d] && head_ready[d];
              restart = sv1_pop_op && !sv1_pop_erase && sv1_die == die_idx_t'(d);
            end
            default: begin
              waiting = oq_busy[QUEUE_ERASE][d];
              restart = sv1_pop_op && sv1_pop_erase && sv1_die == die_idx_t'(d);
            end
          endcase
          if (!waiting || restart) begin
            age_count[d][c] <= '0;
            aged[d][c] <= 1'b0;
          end else if (sv4_age_load && sv4_die == die_idx_t'(d) && sv4_age_class == 2'(c)) begin
            age_count[d][c] <= sv4_elapsed;
            aged[d][c] <= 1'b0;
          end else if (!aged[d][c]) begin
            age_count[d][c] <= age_count[d][c] + 1'b1;
            aged[d][c] <= age_count[d][c] >= age_limit;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < DIES; d++) begin
      queues[d].read_tail  = GROUP_ID_W'(gq_tail[QUEUE_READ][d]);
      queues[d].read       = gq_busy[QUEUE_READ][d];
      queues[d].gc         = gq_busy[QUEUE_GC][d];
      queues[d].prog       = oq_busy[QUEUE_PROG][d] && head_ready[d];
      queues[d].erase      = oq_busy[QUEUE_ERASE][d];
      queues[d].aged_gc    = aged[d][AGE_GC];
      queues[d].aged_prog  = aged[d][AGE_PROG];
      queues[d].aged_erase = aged[d][AGE_ERASE];
    end
  end

`ifndef SYNTHESIS
  issue_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv1_issue |-> gq_busy[sv1_issue_gc][sv1_die]);
  pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv1_pop_op |-> oq_busy[sv1_pop_erase][sv1_die]);
  pop_group_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv1_pop_group |-> group_valid[sv1_group] && group_issued[sv1_group]
      && group_count[sv1_group] != '0);
  join_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_fire && join_group |-> !group_issued[target_group]);
  free_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= (OP_IDX_W + 1)'(OPS));
  hold_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req_valid && !read_req_ready |=> read_req_valid);
`endif

endmodule
