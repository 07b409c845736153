// Die scheduler join candidates

(* keep_hierarchy *)
module anf_dsched_join
  import anf_pkg::*;
  import anf_dsched_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic look_joinable,
    input anf_read_class_e look_class,
    input logic [1:0] look_queue,
    input logic [$clog2(cfg_dies(CFG))-1:0] look_die,
    input logic [BLOCK_W-1:0] look_block,
    input logic [PAGE_W-1:0] look_page,
    input logic [OFFSET_W-1:0] look_offset,
    input logic look_plane,
    input logic [SLOT_W-1:0] look_slot,
    input logic [2:0][cfg_dies(CFG)-1:0] gq_busy,
    input logic [$clog2(CFG.die_ops/4)-1:0] gq_tail[3][cfg_dies(CFG)],
    output logic join_issued,
    output logic join_tail,
    output logic [$clog2(CFG.die_ops/4)-1:0] join_target,
    output anf_dsched_group_state_t join_state,
    input logic fire,
    input logic [1:0] fire_queue,
    input logic [$clog2(cfg_dies(CFG))-1:0] fire_die,
    input logic [BLOCK_W-1:0] fire_block,
    input logic [PAGE_W-1:0] fire_page,
    input logic [OFFSET_W-1:0] fire_offset,
    input logic fire_join_issued,
    input logic fire_need_group,
    input logic [$clog2(CFG.die_ops/4)-1:0] target_group,
    input anf_dsched_group_state_t target_state,
    input logic load_issued,
    input logic pop_group,
    input logic released,
    input logic [$clog2(cfg_dies(CFG))-1:0] service_die,
    input logic [$clog2(CFG.die_ops/4)-1:0] service_group,
    input logic [BLOCK_W-1:0] service_block,
    input logic [PAGE_W-1:0] service_page,
    input anf_dsched_group_state_t service_state,
    input logic popped_plane,
    input logic [SLOT_W-1:0] popped_slot,
    input logic requeue,
    input logic requeue_live,
    input logic [1:0] requeue_queue,
    input logic requeue_tail,
    input logic [BLOCK_W-1:0] requeue_block,
    input logic [PAGE_W-1:0] requeue_page,
    input logic [OFFSET_W-1:0] requeue_offset,
    input anf_dsched_group_state_t requeue_state
);

  localparam int unsigned DIES = cfg_dies(CFG);
  localparam int unsigned GROUP_IDX_W = $clog2(CFG.die_ops / 4);
  localparam int unsigned QUEUE_GC = 1;
  localparam int unsigned QUEUE_RECOV = 2;
  // Only the read and GC queues take joins, so only they keep a tail record
  localparam int unsigned JOIN_QUEUES = 2;

  typedef logic [GROUP_IDX_W-1:0] group_idx_t;

  // Unissued group at the tail of a read or GC queue
  typedef struct packed {
    logic [BLOCK_W-1:0]      block;
    logic [PAGE_W-1:0]       page;
    logic [OFFSET_W-1:0]     offset;
    anf_dsched_group_state_t state;
  } tail_record_t;

  // Host group that a die has issued, with the highest slot popped on each plane
  typedef struct packed {
    group_idx_t              group;
    logic [BLOCK_W-1:0]      block;
    logic [PAGE_W-1:0]       page;
    anf_dsched_group_state_t state;
    logic [1:0]              popped;
    logic [1:0][SLOT_W-1:0]  last_slot;
  } issued_record_t;

  tail_record_t tail_record[JOIN_QUEUES][DIES];
  issued_record_t issued_record[DIES];
  logic [DIES-1:0] issued_valid;
  logic look_tail_queue;
  logic fire_tail_queue;
  logic forward_tail;
  logic forward_issued;
  tail_record_t view_tail;
  logic view_busy;
  group_idx_t view_tail_group;
  issued_record_t view_issued;
  logic tail_hit;
  logic issued_hit;
  logic issued_pop;
  logic issued_requeue;
  logic requeue_opens_tail;

  assign look_tail_queue = look_queue == 2'(QUEUE_GC);
  assign fire_tail_queue = fire_queue == 2'(QUEUE_GC);

  // Forward the read that fires in this cycle to the read behind it, because
  // its record writes land only at the edge
  assign forward_tail = fire && !fire_join_issued && fire_queue != 2'(QUEUE_RECOV)
      && fire_queue == look_queue && fire_die == look_die;
  assign forward_issued = fire && fire_join_issued && fire_die == look_die;

  always_comb begin
    view_tail       = tail_record[look_tail_queue][look_die];
    view_busy       = gq_busy[look_queue][look_die];
    view_tail_group = gq_tail[look_queue][look_die];
    if (forward_tail) begin
      view_tail.state = target_state;
      view_busy       = 1'b1;
      view_tail_group = target_group;
      if (fire_need_group) begin
        view_tail.block  = fire_block;
        view_tail.page   = fire_page;
        view_tail.offset = fire_offset;
      end
    end
    view_issued = issued_record[look_die];
    if (forward_issued) begin
      view_issued.state = target_state;
    end
  end

  // Compare the read with its own die's candidates only. Recovery reads never
  // join, and the read setting is part of the key. A host read joins the
  // issued group only if its plane was read and no later slot of that plane
  // has been popped.
  assign tail_hit = look_joinable && look_queue != 2'(QUEUE_RECOV) && view_busy
      && view_tail.block == look_block && view_tail.page == look_page
      && view_tail.offset == look_offset
      && (look_class == RC_HOST || view_tail.state.count < COUNT_W'(RESERVE_MAX));
  assign issued_hit = look_joinable && look_class == RC_HOST && look_offset == '0
      && issued_valid[look_die] && view_issued.block == look_block && view_issued.page == look_page
      && view_issued.state.planes[look_plane]
      && !(view_issued.popped[look_plane] && look_slot <= view_issued.last_slot[look_plane]);

  assign join_issued = issued_hit;
  assign join_tail = tail_hit && !issued_hit;
  assign join_target = issued_hit ? view_issued.group : view_tail_group;
  assign join_state = issued_hit ? view_issued.state : view_tail.state;

  // The last host group a die issues is its join candidate, until its last
  // op is popped
  assign issued_pop = pop_group && issued_valid[service_die]
      && issued_record[service_die].group == service_group;

  // A requeued group is no longer issued. Only a live group can still be the
  // record's group, because a released id may already belong to another group.
  assign issued_requeue = requeue && requeue_live && issued_valid[service_die]
      && issued_record[service_die].group == service_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_valid <= '0;
    end else begin
      if (load_issued) begin
        issued_valid[service_die] <= 1'b1;
      end
      if ((issued_pop && released) || issued_requeue) begin
        issued_valid[service_die] <= 1'b0;
      end
    end
  end

  // A group requeued into an empty queue becomes its open tail
  assign requeue_opens_tail = requeue && requeue_tail && requeue_queue != 2'(QUEUE_RECOV);

  // Records hold no state of their own until their die has a candidate
  always_ff @(posedge clk) begin
    if (fire && fire_queue != 2'(QUEUE_RECOV) && !fire_join_issued) begin
      tail_record[fire_tail_queue][fire_die].state <= target_state;
      if (fire_need_group) begin
        tail_record[fire_tail_queue][fire_die].block  <= fire_block;
        tail_record[fire_tail_queue][fire_die].page   <= fire_page;
        tail_record[fire_tail_queue][fire_die].offset <= fire_offset;
      end
    end
    if (requeue_opens_tail) begin
      tail_record[requeue_queue == 2'(QUEUE_GC)][service_die].state  <= requeue_state;
      tail_record[requeue_queue == 2'(QUEUE_GC)][service_die].block  <= requeue_block;
      tail_record[requeue_queue == 2'(QUEUE_GC)][service_die].page   <= requeue_page;
      tail_record[requeue_queue == 2'(QUEUE_GC)][service_die].offset <= requeue_offset;
    end

    if (fire && fire_join_issued) begin
      issued_record[fire_die].state <= target_state;
    end
    if (load_issued) begin
      issued_record[service_die].group  <= service_group;
      issued_record[service_die].block  <= service_block;
      issued_record[service_die].page   <= service_page;
      issued_record[service_die].state  <= service_state;
      issued_record[service_die].popped <= '0;
    end
    if (issued_pop) begin
      issued_record[service_die].state.count          <= service_state.count - 1'b1;
      issued_record[service_die].popped[popped_plane] <= 1'b1;
      if (!issued_record[service_die].popped[popped_plane]
          || popped_slot > issued_record[service_die].last_slot[popped_plane]) begin
        issued_record[service_die].last_slot[popped_plane] <= popped_slot;
      end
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

  join_one :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(join_issued && join_tail));
  fire_issued_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fire && fire_join_issued |-> issued_valid[fire_die]
      && target_group == issued_record[fire_die].group);
  requeue_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(fire && requeue));
  fire_tail_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fire && !fire_need_group && !fire_join_issued |-> gq_busy[fire_queue][fire_die]
      && target_group == gq_tail[fire_queue][fire_die]);
`endif

endmodule
