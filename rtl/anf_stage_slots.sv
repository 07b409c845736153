// Staging slot allocator

module anf_stage_slots
  import anf_pkg::*;
#(
    parameter int unsigned SLOTS          = 64,
    parameter int unsigned FREERS         = 3,
    parameter int unsigned HOST_READ_WAIT = 64,
    parameter int unsigned GC_WAIT        = 32,
    parameter int unsigned OTHER_WAIT     = 4
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Each unit reads only its own policy fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  anf_policy_t                                         policy,
    /* verilator lint_on UNUSEDSIGNAL */
    // scheduler requests, answered in order within each class
    input  logic                                                ext_valid,
    output logic                                                ext_ready,
    input  anf_stg_alloc_req_t                                  ext_req,
    output logic                                                grant_valid,
    input  logic                                                grant_ready,
    output anf_stg_alloc_rsp_t                                  grant,
    // fetch requests, answered at once
    input  logic                                                fetch_valid,
    output logic                                                fetch_ready,
    input  logic               [   OWNER_W-1:0]                 fetch_owner,
    output logic               [STG_SLOT_W-1:0]                 fetch_slot,
    // releases
    input  logic               [    FREERS-1:0]                 free_valid,
    input  logic               [    FREERS-1:0][STG_SLOT_W-1:0] free_slot,
    // GC releases, always of SC_GC slots
    input  logic                                                gc_free_valid,
    input  logic               [STG_SLOT_W-1:0]                 gc_free_slot,
    // host-read slots with a codeword gone to recovery
    input  logic                                                move_valid,
    input  logic               [STG_SLOT_W-1:0]                 move_slot,
    // slot owners for the completion path
    output logic               [     SLOTS-1:0][   OWNER_W-1:0] slot_owner,
    output logic               [     SLOTS-1:0]                 slot_gc
);

  localparam int unsigned CLASSES = 4;
  localparam int unsigned COUNT_W = STG_SLOT_W + 1;
  localparam int unsigned CLASS_W = 2;
  localparam int unsigned RANK_W = (SLOTS <= 2) ? 1 : $clog2(SLOTS);

  typedef struct packed {
    logic [STG_TAG_W-1:0] tag;
    logic [OWNER_W-1:0]   owner;
  } waiting_t;

  function automatic int unsigned wait_depth(int unsigned class_index);
    if (class_index == 32'(SC_HOST_READ)) begin
      return HOST_READ_WAIT;
    end else if (class_index == 32'(SC_GC)) begin
      return GC_WAIT;
    end
    return OTHER_WAIT;
  endfunction

  logic           [   CLASSES-1:0]              wait_in_ready;
  logic           [   CLASSES-1:0]              wait_valid;
  waiting_t       [   CLASSES-1:0]              wait_head;
  logic           [   CLASSES-1:0]              wait_pop;
  logic           [   CLASSES-1:0]              grantable;
  logic           [   CLASS_W-1:0]              last_class;
  logic           [   CLASS_W-1:0]              pick_class;
  logic                                         pick_found;
  waiting_t                                     picked;

  logic           [     SLOTS-1:0]              free_mask;
  anf_stg_class_e [     SLOTS-1:0]              slot_class;
  logic           [   CLASSES-1:0][COUNT_W-1:0] used;
  logic           [   CLASSES-1:0][COUNT_W-1:0] minimum;
  logic           [   CLASSES-1:0][COUNT_W-1:0] shortfall;
  logic           [   CLASSES-1:0]              allowed;
  logic           [   CLASSES-1:0]              allowed_next;
  logic                                         settling;
  logic           [   COUNT_W-1:0]              free_count;
  logic           [   COUNT_W-1:0]              released_count;
  logic           [STG_SLOT_W-1:0]              lowest_free;
  logic                                         ext_can;
  logic                                         fetch_can;
  logic                                         prefer_fetch;
  logic                                         take_ext;
  logic                                         take_fetch;
  logic           [   CLASSES-1:0][        2:0] released;

  // Slots waiting to move to the recovery class, ranked by age
  logic                                         notice_valid;
  logic           [STG_SLOT_W-1:0]              notice_slot;
  logic                                         notice_join;
  logic           [     SLOTS-1:0]              release_mask;
  logic           [     SLOTS-1:0]              move_wait;
  logic           [     SLOTS-1:0][ RANK_W-1:0] move_rank;
  logic           [   COUNT_W-1:0]              move_count;
  logic           [     SLOTS-1:0]              move_head;
  logic           [    FREERS-1:0]              leave;
  logic           [    FREERS-1:0][ RANK_W-1:0] leave_rank;
  logic           [   COUNT_W-1:0]              leave_count;
  logic                                         take_move;
  logic                                         move_counted;

  assign minimum[SC_HOST_READ]  = policy.stg_min_host_read;
  assign minimum[SC_HOST_WRITE] = policy.stg_min_host_write;
  assign minimum[SC_GC]         = policy.stg_min_gc;
  assign minimum[SC_RECOV]      = policy.stg_min_recov;

  // Find the lowest free slot
  always_comb begin
    lowest_free = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (free_mask[slot]) begin
        lowest_free = STG_SLOT_W'(slot);
      end
    end
  end

  // Keep each other class's unmet minimum in reserve. The check is registered,
  // so no grant is given in the cycle after a grant while it catches up. A
  // release can only make the registered answer more cautious than the new one.
  always_comb begin
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      shortfall[class_index] = (used[class_index] < minimum[class_index]) ?
          minimum[class_index] - used[class_index] : '0;
    end
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      logic [COUNT_W+1:0] reserve;
      reserve = '0;
      for (int other = 0; other < CLASSES; other++) begin
        if (other != class_index) begin
          reserve = reserve + (COUNT_W + 2)'(shortfall[other]);
        end
      end
      allowed_next[class_index] = free_count != '0 &&
          (used[class_index] < minimum[class_index] || (COUNT_W + 2)'(free_count) > reserve);
    end
  end

  // Queue each request with its class. The depths cover every request that
  // the scheduler can have waiting, so a full class never holds up the port.
  assign ext_ready = wait_in_ready[ext_req.sclass];

  for (genvar class_index = 0; class_index < CLASSES; class_index++) begin : g_wait
    waiting_t entry;

    assign entry.tag   = ext_req.tag;
    assign entry.owner = ext_req.owner;

    /* verilator lint_off PINCONNECTEMPTY */
    anf_fifo #(
        .T(waiting_t),
        .DEPTH(wait_depth(class_index))
    ) u_wait (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(ext_valid && ext_req.sclass == anf_stg_class_e'(class_index)),
        .in_ready(wait_in_ready[class_index]),
        .in_data(entry),
        .out_valid(wait_valid[class_index]),
        .out_ready(wait_pop[class_index]),
        .out_data(wait_head[class_index]),
        .count()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Pick a class whose oldest request can be granted, after the last one served
  assign ext_can   = !settling && !take_move && (!grant_valid || grant_ready);
  assign grantable = wait_valid & allowed;

  always_comb begin
    pick_found = 1'b0;
    pick_class = last_class;
    for (int step = 1; step <= CLASSES; step++) begin
      logic [CLASS_W-1:0] candidate;
      candidate = last_class + CLASS_W'(step);
      if (!pick_found && grantable[candidate]) begin
        pick_found = 1'b1;
        pick_class = candidate;
      end
    end
    picked = wait_head[pick_class];
  end

  assign fetch_can = allowed[SC_HOST_WRITE] && !settling && !take_move;

  // Alternate between the fetch port and the scheduler
  assign take_fetch = fetch_valid && fetch_can && (prefer_fetch || !pick_found || !ext_can);
  assign take_ext = pick_found && ext_can && !take_fetch;
  assign fetch_ready = take_fetch;
  assign fetch_slot = lowest_free;

  always_comb begin
    wait_pop = '0;
    wait_pop[pick_class] = take_ext;
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_gc_slot
    assign slot_gc[slot] = slot_class[slot] == SC_GC;
  end

  // Register the recovery notice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_valid <= 1'b0;
      notice_slot  <= '0;
    end else begin
      notice_valid <= move_valid;
      notice_slot  <= move_slot;
    end
  end

  // Mark every slot released this cycle
  always_comb begin
    release_mask = '0;
    for (int source = 0; source < FREERS; source++) begin
      if (free_valid[source]) begin
        release_mask[free_slot[source]] = 1'b1;
      end
    end
    if (gc_free_valid) begin
      release_mask[gc_free_slot] = 1'b1;
    end
  end

  // A slot joins the waiting slots once, on the first notice while it is a
  // held host-read slot. Later notices of a waiting or moved slot are dropped.
  assign notice_join = notice_valid && slot_class[notice_slot] == SC_HOST_READ
      && !free_mask[notice_slot] && !move_wait[notice_slot] && !release_mask[notice_slot];

  // Find the oldest waiting slot
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_move_head
    assign move_head[slot] = move_wait[slot] && move_rank[slot] == '0;
  end

  // Move the oldest waiting slot when the recovery class could be granted one.
  // The move takes a grant turn, so the registered class check catches up
  // before the next grant or move. A slot released in the cycle of its move
  // is not counted in the recovery class, which keeps releases off this path.
  assign take_move = move_head != '0 && allowed[SC_RECOV] && !settling;
  assign move_counted = take_move && (move_head & release_mask) == '0;

  // Waiting slots released before their move leave the ranking
  always_comb begin
    leave_count = COUNT_W'(take_move);
    for (int source = 0; source < FREERS; source++) begin
      leave[source] = free_valid[source] && move_wait[free_slot[source]]
          && !(take_move && move_head[free_slot[source]]);
      leave_rank[source] = move_rank[free_slot[source]];
      leave_count = leave_count + COUNT_W'(leave[source]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_wait  <= '0;
      move_rank  <= '0;
      move_count <= '0;
    end else begin
      move_count <= move_count - leave_count + COUNT_W'(notice_join);

      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [RANK_W-1:0] ahead;
        ahead = RANK_W'(take_move);
        for (int source = 0; source < FREERS; source++) begin
          ahead = ahead + RANK_W'(leave[source] && leave_rank[source] < move_rank[slot]);
        end
        if (move_wait[slot]) begin
          move_rank[slot] <= move_rank[slot] - ahead;
        end
      end

      move_wait <= move_wait & ~release_mask & ~(take_move ? move_head : '0);

      if (notice_join) begin
        move_wait[notice_slot] <= 1'b1;
        move_rank[notice_slot] <= RANK_W'(move_count - leave_count);
      end
    end
  end

  // Sum releases per class. A GC release needs no class lookup, which keeps
  // it off the path through slot_class.
  always_comb begin
    released = '0;
    released_count = COUNT_W'(gc_free_valid);
    released[SC_GC] = 3'(gc_free_valid);
    for (int source = 0; source < FREERS; source++) begin
      if (free_valid[source]) begin
        released[slot_class[free_slot[source]]] = released[slot_class[free_slot[source]]] + 3'd1;
        released_count = released_count + COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_mask    <= '1;
      free_count   <= COUNT_W'(SLOTS);
      allowed      <= '0;
      settling     <= 1'b0;
      used         <= '0;
      prefer_fetch <= 1'b0;
      last_class   <= CLASS_W'(CLASSES - 1);
      grant_valid  <= 1'b0;
      grant        <= '0;
      slot_class   <= '0;
      slot_owner   <= '0;
    end else begin
      if (grant_valid && grant_ready) begin
        grant_valid <= 1'b0;
      end

      allowed    <= allowed_next;
      settling   <= take_fetch || take_ext || take_move;
      free_count <= free_count + released_count - COUNT_W'(take_fetch || take_ext);

      for (int source = 0; source < FREERS; source++) begin
        if (free_valid[source]) begin
          free_mask[free_slot[source]] <= 1'b1;
        end
      end
      if (gc_free_valid) begin
        free_mask[gc_free_slot] <= 1'b1;
      end

      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        used[class_index] <= used[class_index] - COUNT_W'(released[class_index])
            + COUNT_W'(take_fetch && class_index == 32'(SC_HOST_WRITE))
            + COUNT_W'(take_ext && class_index == 32'(pick_class))
            + COUNT_W'(move_counted && class_index == 32'(SC_RECOV))
            - COUNT_W'(move_counted && class_index == 32'(SC_HOST_READ));
      end

      if (take_move) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (move_head[slot]) begin
            slot_class[slot] <= SC_RECOV;
          end
        end
      end

      if (take_fetch || take_ext) begin
        free_mask[lowest_free] <= 1'b0;
        prefer_fetch           <= take_ext;
      end

      if (take_fetch) begin
        slot_class[lowest_free] <= SC_HOST_WRITE;
        slot_owner[lowest_free] <= fetch_owner;
      end

      if (take_ext) begin
        slot_class[lowest_free] <= anf_stg_class_e'(pick_class);
        slot_owner[lowest_free] <= picked.owner;
        last_class              <= pick_class;
        grant_valid             <= 1'b1;
        grant.stg_slot          <= lowest_free;
        grant.sclass            <= anf_stg_class_e'(pick_class);
        grant.tag               <= picked.tag;
      end
    end
  end

`ifndef SYNTHESIS
  logic [CLASSES-1:0][COUNT_W-1:0] held_count;
  logic [COUNT_W+1:0]              used_total;
  logic                            waiting_held;

  // Count the held slots of each class
  always_comb begin
    held_count   = '0;
    used_total   = '0;
    waiting_held = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!free_mask[slot]) begin
        held_count[slot_class[slot]] = held_count[slot_class[slot]] + COUNT_W'(1);
      end
      if (move_wait[slot] && (free_mask[slot] || slot_class[slot] != SC_HOST_READ)) begin
        waiting_held = 1'b0;
      end
    end
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      used_total = used_total + (COUNT_W + 2)'(used[class_index]);
    end
  end

  classes_within_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      used_total + (COUNT_W + 2)'(free_count) == (COUNT_W + 2)'(SLOTS));
  class_counts_match :
  assert property (@(posedge clk) disable iff (!rst_n) used == held_count);
  waiting_are_host_reads :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_held);
  waiting_counted :
  assert property (@(posedge clk) disable iff (!rst_n) move_count == COUNT_W'($countones(
      move_wait
  )));
  one_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) move_count != '0 |-> $onehot(move_head));
  notice_of_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n) notice_valid |-> !free_mask[notice_slot]);
  move_alone :
  assert property (@(posedge clk) disable iff (!rst_n) take_move |-> !take_ext && !take_fetch);
  free_only_used :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid[0] |-> !free_mask[free_slot[0]]);
  gc_free_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_free_valid |-> !free_mask[gc_free_slot] && slot_class[gc_free_slot] == SC_GC);
  grant_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_ready |=> grant_valid && $stable(
      grant
  ));
  wait_room :
  assert property (@(posedge clk) disable iff (!rst_n) ext_valid |-> ext_ready);
  grant_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) take_ext |-> allowed[pick_class] && wait_valid[pick_class]);
  one_taker :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_ext && take_fetch));
  take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_ext || take_fetch |-> free_mask[lowest_free]);
  count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == COUNT_W'($countones(
      free_mask
  )));
`endif

endmodule
