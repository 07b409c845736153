// Die scheduler per-die queues and ages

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
    input logic s1_job,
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
    input logic parity_take,
    input logic [$clog2(CFG.die_ops)-1:0] parity_op,
    output logic [$clog2(CFG.die_ops/4)-1:0] gc_head_group,
    input logic [$clog2(CFG.die_ops)-1:0] gc_head_op,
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
  localparam int unsigned OP_IDX_W = $clog2(OPS);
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

  // Program readiness
  logic [OPS-1:0] op_ready;
  logic [DIES-1:0] head_ready;
  logic [DIES-1:0] parity_hit;
  logic sv2_single;
  logic sv2_pop_erase;
  op_idx_t prog_head;
  logic prog_head_ready;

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

  assign gc_head_group = gq_head[QUEUE_GC][sv2_die];

  // A popped program head is rechecked with its successor from the link RAM
  assign prog_head = sv2_single ? oq_head[QUEUE_PROG][sv2_die] : link_next;
  assign prog_head_ready = op_ready[prog_head] || (parity_take && parity_op == prog_head);

  always_ff @(posedge clk) begin
    sv2_single    <= oq_head[sv1_pop_erase][sv1_die] == oq_tail[sv1_pop_erase][sv1_die];
    sv2_pop_erase <= sv1_pop_erase;
    sv2_age_load  <= sv1_age_load;
    sv2_age_class <= sv1_age_class;
    sv3_age_class <= sv2_age_class;
    sv3_die       <= sv2_die;
    sv4_age_class <= sv3_age_class;
    sv4_die       <= sv3_die;
    sv4_stamp     <= stamp;
  end

  // Jobs wait for their release, parity jobs until parity_go
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_ready <= '0;
    end else begin
      if (s1_fire && s1_job) begin
        op_ready[alloc_op] <= s1_job_ready;
      end
      if (parity_take) begin
        op_ready[parity_op] <= 1'b1;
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
          if (push) begin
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
        push = s1_fire && need_group && s1_queue == 2'(q) && s1_die == die_idx_t'(d);
        pop = sv1_issue && sv1_queue == 2'(q) && sv1_die == die_idx_t'(d);
        single = gq_head[q][d] == gq_tail[q][d];
        if (push && (!gq_busy[q][d] || (pop && single))) begin
          gq_head[q][d] <= alloc_group;
        end else if (pop) begin
          gq_head[q][d] <= issue_next;
        end
        if (push) begin
          gq_tail[q][d] <= alloc_group;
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

  // Program head readiness: a popped head is rechecked a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ready <= '0;
    end else begin
      for (int unsigned d = 0; d < DIES; d++) begin
        logic push;
        logic pop;
        push = s1_fire && s1_job && s1_die == die_idx_t'(d);
        pop  = sv1_pop_op && !sv1_pop_erase && sv1_die == die_idx_t'(d);
        if (sv2_valid && sv2_kind == SVC_POP_PROG && sv2_die == die_idx_t'(d)) begin
          head_ready[d] <= oq_busy[QUEUE_PROG][d] && prog_head_ready;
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
  assign stamp_write = (s1_fire && !s1_read) || (s1_fire && need_group) || parity_take;
  assign stamp_write_op = parity_take ? parity_op : alloc_op;

  // A head that leaves with others behind it hands its age to the next head,
  // whose stamp is read with the next op from the link RAM
  always_comb begin
    sv1_age_load  = 1'b0;
    sv1_age_class = 2'(AGE_GC);
    if (sv1_issue && sv1_queue == 2'(QUEUE_GC)) begin
      sv1_age_load = gq_head[QUEUE_GC][sv1_die] != gq_tail[QUEUE_GC][sv1_die];
    end else if (sv1_pop_op) begin
      sv1_age_load  = oq_head[sv1_pop_erase][sv1_die] != oq_tail[sv1_pop_erase][sv1_die];
      sv1_age_class = sv1_pop_erase ? 2'(AGE_ERASE) : 2'(AGE_PROG);
    end
  end

  always_comb begin
    unique case (sv2_age_class)
      2'(AGE_PROG), 2'(AGE_ERASE): stamp_read_op = link_next;
      default: stamp_read_op = gc_head_op;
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
              restart = sv1_issue && sv1_queue == 2'(QUEUE_GC) && sv1_die == die_idx_t'(d);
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
  issue_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) sv1_issue |-> gq_busy[sv1_queue][sv1_die]);
  pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv1_pop_op |-> oq_busy[sv1_pop_erase][sv1_die]);
`endif

endmodule
