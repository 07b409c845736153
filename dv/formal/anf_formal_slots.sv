// Staging slot allocator proof

module anf_formal_slots
  import anf_pkg::*;
#(
    parameter int unsigned SLOTS  = 4,
    parameter int unsigned FREERS = 3
) (
    input logic                                                clk,
    input logic                                                ext_valid,
    input anf_stg_alloc_req_t                                  ext_req,
    input logic                                                grant_ready,
    input logic                                                fetch_valid,
    input logic               [   OWNER_W-1:0]                 fetch_owner,
    input logic               [    FREERS-1:0]                 free_valid,
    input logic               [    FREERS-1:0][STG_SLOT_W-1:0] free_slot,
    input logic                                                gc_free_valid,
    input logic               [STG_SLOT_W-1:0]                 gc_free_slot,
    input logic                                                move_valid,
    input logic               [STG_SLOT_W-1:0]                 move_slot
);

  logic                                              rst_n = 1'b0;
  anf_policy_t                                       policy;
  logic               [  STG_SLOT_W:0]               minimum_host_read;
  logic               [  STG_SLOT_W:0]               minimum_host_write;
  logic               [  STG_SLOT_W:0]               minimum_gc;
  logic               [  STG_SLOT_W:0]               minimum_recov;
  logic                                              ext_ready;
  logic                                              grant_valid;
  anf_stg_alloc_rsp_t                                grant;
  logic                                              fetch_ready;
  logic               [STG_SLOT_W-1:0]               fetch_slot;
  logic               [     SLOTS-1:0][ OWNER_W-1:0] slot_owner;
  logic               [     SLOTS-1:0]               slot_gc;

  // Shadow of the slots the rest of the stage holds
  logic               [     SLOTS-1:0]               held;
  logic               [     SLOTS-1:0]               held_now;
  logic               [     SLOTS-1:0]               released;
  logic                                              ext_taken_q;
  logic                                              fetch_take;
  logic                                              grant_new;
  logic                                              any_free_q;
  logic                                              took_q;
  logic                                              past_valid;
  logic               [           2:0]               held_count;

  // Shadow of the classes and of the order in which slots wait to move
  anf_stg_class_e     [     SLOTS-1:0]               held_class;
  logic               [     SLOTS-1:0][   SLOTS-1:0] older;
  logic               [     SLOTS-1:0][STG_SLOT_W:0] class_count;
  logic               [           1:0]               moved;
  logic               [STG_SLOT_W+2:0]               recov_reserve;
  logic                                              recov_room;
  logic                                              waiting_ranked;
  logic                                              waiting_ordered;
  logic                                              waiting_host_reads;
  logic                                              classes_match;

  // Hold reset for the first cycle
  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Drive a fixed policy. The minimums start at any value and keep it.
  always_ff @(posedge clk) begin
    minimum_host_read  <= minimum_host_read;
    minimum_host_write <= minimum_host_write;
    minimum_gc         <= minimum_gc;
    minimum_recov      <= minimum_recov;
  end

  always_comb begin
    policy = '0;
    policy.stg_min_host_read = minimum_host_read;
    policy.stg_min_host_write = minimum_host_write;
    policy.stg_min_gc = minimum_gc;
    policy.stg_min_recov = minimum_recov;
  end

  // Two waiting requests per class keep the proof small
  anf_stage_slots #(
      .SLOTS(SLOTS),
      .FREERS(FREERS),
      .HOST_READ_WAIT(2),
      .GC_WAIT(2),
      .OTHER_WAIT(2)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .ext_valid(ext_valid),
      .ext_ready(ext_ready),
      .ext_req(ext_req),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant(grant),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_owner(fetch_owner),
      .fetch_slot(fetch_slot),
      .free_valid(free_valid),
      .free_slot(free_slot),
      .gc_free_valid(gc_free_valid),
      .gc_free_slot(gc_free_slot),
      .move_valid(move_valid),
      .move_slot(move_slot),
      .slot_owner(slot_owner),
      .slot_gc(slot_gc)
  );

  // Track hand-outs and releases
  assign fetch_take = fetch_valid && fetch_ready;
  assign grant_new  = ext_taken_q;

  always_comb begin
    held_now = held;
    if (grant_new) begin
      held_now[grant.stg_slot[1:0]] = 1'b1;
    end
    released = '0;
    for (int source = 0; source < FREERS; source++) begin
      if (free_valid[source]) begin
        released[free_slot[source][1:0]] = 1'b1;
      end
    end
    if (gc_free_valid) begin
      released[gc_free_slot[1:0]] = 1'b1;
    end
    held_count = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      held_count = held_count + 3'(held_now[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held        <= '0;
      ext_taken_q <= 1'b0;
      any_free_q  <= 1'b0;
      took_q      <= 1'b0;
      past_valid  <= 1'b0;
    end else begin
      held        <= (held_now & ~released) | (fetch_take ? SLOTS'(1) << fetch_slot[1:0] : '0);
      ext_taken_q <= dut.take_ext;
      any_free_q  <= held_count != 3'(SLOTS);
      took_q      <= fetch_take || dut.take_ext || dut.take_move;
      past_valid  <= 1'b1;
    end
  end

  // Find the slot that moves, and count the held slots of each class
  always_comb begin
    moved = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (dut.move_head[slot]) begin
        moved = 2'(slot);
      end
    end
    class_count   = '0;
    classes_match = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      anf_stg_class_e shadow;
      shadow = (grant_new && grant.stg_slot[1:0] == 2'(slot)) ? grant.sclass : held_class[slot];
      if (held_now[slot]) begin
        class_count[shadow] = class_count[shadow] + 1'b1;
        if (dut.slot_class[slot] != shadow) begin
          classes_match = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_class <= '0;
      older      <= '0;
    end else begin
      if (grant_new) begin
        held_class[grant.stg_slot[1:0]] <= grant.sclass;
      end
      if (fetch_take) begin
        held_class[fetch_slot[1:0]] <= SC_HOST_WRITE;
      end
      if (dut.take_move) begin
        held_class[moved] <= SC_RECOV;
      end
      if (dut.notice_join) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          older[slot][dut.notice_slot[1:0]] <= 1'b1;
          older[dut.notice_slot[1:0]][slot] <= 1'b0;
        end
      end
    end
  end

  // Check the room the recovery class has, and the ranks of waiting slots
  always_comb begin
    recov_reserve = '0;
    for (int class_index = 0; class_index < 4; class_index++) begin
      if (class_index != 32'(SC_RECOV) && dut.used[class_index] < dut.minimum[class_index]) begin
        recov_reserve = recov_reserve + (STG_SLOT_W + 3)'(dut.minimum[class_index] - dut.used[class_index]);
      end
    end
    recov_room = dut.used[SC_RECOV] < dut.minimum[SC_RECOV]
        || (STG_SLOT_W + 3)'(dut.free_count) > recov_reserve;
    waiting_ranked = 1'b1;
    waiting_ordered = 1'b1;
    waiting_host_reads = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (dut.move_wait[slot]) begin
        if (32'(dut.move_rank[slot]) >= 32'(dut.move_count)) begin
          waiting_ranked = 1'b0;
        end
        if (!held[slot] || held_class[slot] != SC_HOST_READ) begin
          waiting_host_reads = 1'b0;
        end
        for (int other = 0; other < SLOTS; other++) begin
          if (other != slot && dut.move_wait[other]) begin
            if (dut.move_rank[slot] == dut.move_rank[other]) begin
              waiting_ranked = 1'b0;
            end
            if (older[slot][other] != (dut.move_rank[slot] < dut.move_rank[other])) begin
              waiting_ordered = 1'b0;
            end
          end
        end
      end
    end
  end

  // Release only held slots, each once, and GC slots only from the GC
  always_comb begin
    if (rst_n) begin
      for (int source = 0; source < FREERS; source++) begin
        assume (!free_valid[source] || (free_slot[source] < STG_SLOT_W'(SLOTS)
            && held[free_slot[source][1:0]]));
        for (int other = 0; other < source; other++) begin
          assume (!(free_valid[source] && free_valid[other] && free_slot[source] == free_slot[other]));
        end
        assume (!(free_valid[source] && gc_free_valid && free_slot[source] == gc_free_slot));
      end
      assume (!gc_free_valid || (gc_free_slot < STG_SLOT_W'(SLOTS) && held[gc_free_slot[1:0]]
          && held_class[gc_free_slot[1:0]] == SC_GC));
      assume (!move_valid || move_slot < STG_SLOT_W'(SLOTS));
    end
  end

  // Check the allocator against the shadow
  always_comb begin
    if (rst_n) begin
      slot_not_twice_fetch :
      assert (!fetch_take || (fetch_slot < STG_SLOT_W'(SLOTS) && !held_now[fetch_slot[1:0]]));
      slot_not_twice_grant :
      assert (!grant_new || (grant.stg_slot < STG_SLOT_W'(SLOTS) && !held[grant.stg_slot[1:0]]));
      slot_not_lost : assert (dut.free_mask == ~held_now);
      count_matches_shadow : assert (dut.free_count == 3'(SLOTS) - held_count);
      settling_after_take : assert (!past_valid || dut.settling == took_q);
      grant_follows_take : assert (!grant_new || grant_valid);
      class_served_alone :
      assert (!(past_valid && !took_q && !fetch_valid && (dut.wait_valid & dut.allowed) != '0
                && (!grant_valid || grant_ready)) || dut.take_ext || dut.take_move);
      slot_given_when_free :
      assert (!(past_valid && any_free_q && !took_q && fetch_valid && dut.wait_valid == '0
                && policy.stg_min_host_read == '0 && policy.stg_min_host_write == '0
                && policy.stg_min_gc == '0 && policy.stg_min_recov == '0) || fetch_ready
                || dut.take_move);
      class_counts_match : assert (dut.used == class_count && classes_match);
      move_with_room : assert (!dut.take_move || recov_room);
      move_of_held_host_read :
      assert (!dut.take_move || (held[moved] && held_class[moved] == SC_HOST_READ));
      waiting_slots_ranked :
      assert (waiting_ranked && dut.move_count == 3'($countones(dut.move_wait)));
      waiting_in_notice_order : assert (waiting_ordered);
      waiting_slots_held : assert (waiting_host_reads);
      move_when_room :
      assert (!(past_valid && !took_q && dut.move_wait != '0 && dut.allowed[SC_RECOV])
              || dut.take_move);
    end
  end

endmodule
