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
    input logic look,
    input logic joinable,
    input anf_read_class_e rclass,
    input logic [1:0] queue,
    input logic [$clog2(cfg_dies(CFG))-1:0] die,
    input logic [BLOCK_W-1:0] block,
    input logic [PAGE_W-1:0] page,
    input logic [OFFSET_W-1:0] offset,
    input logic plane,
    input logic [SLOT_W-1:0] slot,
    input logic [2:0][cfg_dies(CFG)-1:0] gq_busy,
    input logic [$clog2(CFG.die_ops/4)-1:0] gq_tail[3][cfg_dies(CFG)],
    output logic join_issued,
    output logic join_tail,
    output logic [$clog2(CFG.die_ops/4)-1:0] join_target,
    output anf_dsched_group_state_t join_state,
    input logic fire,
    input logic need_group,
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
    input logic [SLOT_W-1:0] popped_slot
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

  // Host group that a die has issued, with the last slot popped on each plane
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
  logic tail_queue;
  tail_record_t look_tail;
  issued_record_t look_issued;
  logic tail_hit;
  logic issued_hit;
  logic issued_pop;

  // Compare the read with its own die's candidates only. Recovery reads never
  // join, and the read setting is part of the key. A host read joins the
  // issued group only if its plane was read and no later slot of that plane
  // has been popped.
  assign tail_queue = queue == 2'(QUEUE_GC);
  assign look_tail = tail_record[tail_queue][die];
  assign look_issued = issued_record[die];
  assign tail_hit = joinable && queue != 2'(QUEUE_RECOV) && gq_busy[queue][die]
      && look_tail.block == block && look_tail.page == page && look_tail.offset == offset
      && (rclass == RC_HOST || look_tail.state.count < COUNT_W'(RESERVE_MAX));
  assign issued_hit = joinable && rclass == RC_HOST && offset == '0 && issued_valid[die]
      && look_issued.block == block && look_issued.page == page && look_issued.state.planes[plane]
      && !(look_issued.popped[plane] && slot <= look_issued.last_slot[plane]);

  // Keep the choice for the apply cycle
  always_ff @(posedge clk) begin
    if (look) begin
      join_issued <= issued_hit;
      join_tail   <= tail_hit && !issued_hit;
      join_target <= issued_hit ? look_issued.group : gq_tail[queue][die];
      join_state  <= issued_hit ? look_issued.state : look_tail.state;
    end
  end

  // The last host group a die issues is its join candidate, until its last
  // op is popped
  assign issued_pop = pop_group && issued_valid[service_die]
      && issued_record[service_die].group == service_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_valid <= '0;
    end else begin
      if (load_issued) begin
        issued_valid[service_die] <= 1'b1;
      end
      if (issued_pop && released) begin
        issued_valid[service_die] <= 1'b0;
      end
    end
  end

  // Records hold no state of their own until their die has a candidate
  always_ff @(posedge clk) begin
    if (fire && queue != 2'(QUEUE_RECOV) && !join_issued) begin
      tail_record[tail_queue][die].state <= target_state;
      if (need_group) begin
        tail_record[tail_queue][die].block  <= block;
        tail_record[tail_queue][die].page   <= page;
        tail_record[tail_queue][die].offset <= offset;
      end
    end

    if (fire && join_issued) begin
      issued_record[die].state <= target_state;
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
      issued_record[service_die].popped[popped_plane]    <= 1'b1;
      issued_record[service_die].last_slot[popped_plane] <= popped_slot;
    end
  end

`ifndef SYNTHESIS
  join_issued_plane :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && join_issued |-> issued_valid[die] && join_state.planes[plane]
      && join_target == issued_record[die].group);
  join_tail_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && join_tail |-> gq_busy[queue][die] && join_target == gq_tail[queue][die]);
  join_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(join_issued && join_tail));
`endif

endmodule
