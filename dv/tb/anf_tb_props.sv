// Proof properties in simulation

// Hazard CAM: a search reports the youngest live entry of its LPN
module anf_tb_props_cam
  import anf_pkg::*;
#(
    parameter int unsigned ENTRIES = 1024,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               advance,
    input logic [  LPN_W-1:0] search_lpn,
    input logic               retire_valid,
    input logic [INDEX_W-1:0] retire_index,
    input logic               insert_valid,
    input logic [INDEX_W-1:0] insert_index,
    input logic [  LPN_W-1:0] insert_lpn,
    input logic               hit,
    input logic [INDEX_W-1:0] hit_index
);

  typedef struct packed {
    logic               found;
    logic [INDEX_W-1:0] index;
  } reference_t;

  reference_t         youngest   [logic [LPN_W-1:0]];
  logic [  LPN_W-1:0] entry_lpn  [ENTRIES];
  reference_t         search_ref;
  reference_t         stage      [3];
  reference_t         stage_live [3];

  // Drop the entries that retire in this cycle from the stages
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      stage_live[k] = stage[k];
      if (retire_valid && retire_index == stage[k].index) begin
        stage_live[k].found = 1'b0;
      end
    end
  end

  // Look the search up before this cycle's changes, then keep the youngest entry of every LPN.
  // The table is read and written in this block only, because a dynamic array takes no
  // nonblocking assignment.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      youngest.delete();
      for (int k = 0; k < 3; k++) begin
        stage[k] <= '0;
      end
    end else begin
      search_ref = '0;
      if (youngest.exists(search_lpn)) begin
        search_ref = youngest[search_lpn];
        if (retire_valid && retire_index == search_ref.index) begin
          search_ref.found = 1'b0;
        end
      end
      if (advance) begin
        stage[0] <= search_ref;
        stage[1] <= stage_live[0];
        stage[2] <= stage_live[1];
      end else begin
        for (int k = 0; k < 3; k++) begin
          stage[k] <= stage_live[k];
        end
      end

      if (retire_valid && youngest.exists(entry_lpn[retire_index])
          && youngest[entry_lpn[retire_index]].index == retire_index) begin
        youngest.delete(entry_lpn[retire_index]);
      end
      if (insert_valid) begin
        youngest[insert_lpn]    = '{found: 1'b1, index: insert_index};
        entry_lpn[insert_index] <= insert_lpn;
      end
    end
  end

  search_hit :
  assert property (@(posedge clk) disable iff (!rst_n) hit == stage_live[2].found);
  search_index :
  assert property (@(posedge clk) disable iff (!rst_n) hit |-> hit_index == stage_live[2].index);

endmodule

// Commit stage: each retirement releases exactly the next younger entry of its LPN
module anf_tb_props_commit #(
    parameter int unsigned SLOTS = 1024,
    localparam int unsigned INDEX_W = $clog2(SLOTS)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               insert_go,
    input logic [INDEX_W-1:0] insert_slot,
    input logic               insert_linked,
    input logic [INDEX_W-1:0] insert_link,
    input logic               retire_valid,
    input logic [INDEX_W-1:0] retire_slot,
    input logic               release_valid,
    input logic [INDEX_W-1:0] release_slot,
    input logic               push_update,
    input logic [INDEX_W-1:0] push_slot
);

  logic [  SLOTS-1:0] live;
  logic [  SLOTS-1:0] behind;
  logic [  SLOTS-1:0] next_valid;
  logic [INDEX_W-1:0] next_slot   [SLOTS];
  logic               expect_valid;
  logic [INDEX_W-1:0] expect_slot;

  // Follow the links from each entry to the next younger one of its LPN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live         <= '0;
      behind       <= '0;
      next_valid   <= '0;
      expect_valid <= 1'b0;
      expect_slot  <= '0;
    end else begin
      expect_valid <= retire_valid && next_valid[retire_slot];
      expect_slot  <= next_slot[retire_slot];
      if (retire_valid) begin
        live[retire_slot] <= 1'b0;
        if (next_valid[retire_slot]) begin
          behind[next_slot[retire_slot]] <= 1'b0;
        end
      end
      if (insert_go && insert_linked) begin
        next_valid[insert_link] <= 1'b1;
        next_slot[insert_link]  <= insert_slot;
      end
      if (insert_go) begin
        live[insert_slot]       <= 1'b1;
        behind[insert_slot]     <= insert_linked;
        next_valid[insert_slot] <= 1'b0;
      end
    end
  end

  release_next :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid == expect_valid);
  release_slot_next :
  assert property (@(posedge clk) disable iff (!rst_n) expect_valid |-> release_slot == expect_slot);
  retire_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> live[retire_slot] && !behind[retire_slot]
      && !(expect_valid && expect_slot == retire_slot));
  update_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_update |-> (live[push_slot] || (insert_go && insert_slot == push_slot)) && !behind[push_slot]
      && !(expect_valid && expect_slot == push_slot));
  link_to_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      insert_go && insert_linked |-> live[insert_link] && !next_valid[insert_link]);

endmodule

// Map compare-and-swap: exclusive ownership of each physical page
module anf_tb_props_cas
  import anf_pkg::*;
#(
    parameter int unsigned WAYS = 4,
    parameter int unsigned SET_W = 2,
    parameter int unsigned LINE_W = LPN_W - 2,
    localparam int unsigned WAY_W = $clog2(WAYS),
    localparam int unsigned TAG_W = LINE_W - SET_W,
    localparam int unsigned TAG_ROW_W = WAY_W + WAYS * (TAG_W + 2),
    localparam int unsigned DATA_ROW_W = WAYS * MAP_DATA_W
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [ TAG_ROW_W-1:0] tag_bits,
    input logic [DATA_ROW_W-1:0] data_bits,
    input anf_map_req_t          req,
    input logic                  apply,
    input logic                  swap,
    input logic                  stamp,
    input logic                  write_back
);

  typedef struct packed {
    logic             valid;
    logic             dirty;
    logic [TAG_W-1:0] tag;
  } way_tag_t;

  typedef struct packed {
    logic [WAY_W-1:0]    victim;
    way_tag_t [WAYS-1:0] ways;
  } tag_row_t;

  typedef logic [WAYS-1:0][MAP_DATA_W-1:0] data_row_t;

  tag_row_t              tags;
  data_row_t             data;
  logic [    LINE_W-1:0] line;
  logic                  cached;
  logic [     PPA_W-1:0] current;
  typedef struct packed {
    logic             read;
    logic             host_since;
    logic [PPA_W-1:0] ppa;
  } history_t;

  typedef struct packed {
    logic             valid;
    logic [LPN_W-1:0] lpn;
  } owner_t;

  history_t              history   [logic [LPN_W-1:0]];
  owner_t                owner     [logic [PPA_W-1:0]];
  logic                  stale_move;
  logic                  taken;
  logic                  stale_move_q;
  logic                  taken_q;
  logic                  swap_q;

  // Find the entry of the request in the set
  assign tags = tag_row_t'(tag_bits);
  assign data = data_row_t'(data_bits);
  assign line = req.lpn[LPN_W-1:2];

  always_comb begin
    cached  = 1'b0;
    current = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (tags.ways[way].valid && tags.ways[way].tag == line[LINE_W-1:SET_W]) begin
        cached  = 1'b1;
        current = data[way][req.lpn[1:0]*PPA_W+:PPA_W];
      end
    end
  end

  // Follow the lookups and swaps of every LPN, and the LPN that owns each page. The
  // tables take no nonblocking assignment, so each check is made here before the
  // update and registered for its assertion a cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history.delete();
      owner.delete();
      stale_move_q <= 1'b0;
      taken_q      <= 1'b0;
      swap_q       <= 1'b0;
    end else begin
      stale_move = apply && req.kind == MAP_UPDATE && !req.match_any && history.exists(req.lpn)
          && history[req.lpn].read && history[req.lpn].host_since && req.expect_ppa == history[req.lpn].ppa;
      taken = swap && req.new_ppa != PPA_UNMAPPED && owner.exists(req.new_ppa) && owner[req.new_ppa].valid
          && owner[req.new_ppa].lpn != req.lpn;
      stale_move_q <= stale_move;
      taken_q      <= taken;
      swap_q       <= swap;

      if (stamp) begin
        history[req.lpn] = '{read: 1'b1, host_since: 1'b0, ppa: current};
      end else if (swap) begin
        if (req.match_any && history.exists(req.lpn)) begin
          history[req.lpn].host_since = 1'b1;
        end
        if (owner.exists(current) && owner[current].lpn == req.lpn) begin
          owner[current].valid = 1'b0;
        end
        if (req.new_ppa != PPA_UNMAPPED) begin
          owner[req.new_ppa] = '{valid: 1'b1, lpn: req.lpn};
        end
      end
    end
  end

  swap_on_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply && req.kind == MAP_UPDATE |-> cached && swap == (req.match_any || current == req.expect_ppa));
  swap_only_applied :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> apply);
  gc_move_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) stale_move_q |-> !swap_q);
  one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !taken_q);

  // The write-back port is not followed here
  logic unused_write_back;
  assign unused_write_back = write_back;

endmodule

// Staging slots: none lost or handed out twice
module anf_tb_props_slots
  import anf_pkg::*;
#(
    parameter int unsigned SLOTS = 64,
    parameter int unsigned FREERS = 3
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  ext_take,
    input logic                                  grant_take,
    input logic [STG_SLOT_W-1:0]                 grant_slot,
    input logic                                  fetch_take,
    input logic [STG_SLOT_W-1:0]                 fetch_slot,
    input logic [    FREERS-1:0]                 free_valid,
    input logic [    FREERS-1:0][STG_SLOT_W-1:0] free_slot,
    input logic                                  gc_free_valid,
    input logic [STG_SLOT_W-1:0]                 gc_free_slot,
    input logic [     SLOTS-1:0]                 free_mask
);

  logic [SLOTS-1:0] held;
  logic [SLOTS-1:0] held_now;
  logic [SLOTS-1:0] released;
  logic             granted;

  // A taken request holds its slot from the next cycle, as the grant shows it
  always_comb begin
    held_now = held;
    if (granted) begin
      held_now[grant_slot] = 1'b1;
    end
    released = '0;
    for (int source = 0; source < FREERS; source++) begin
      if (free_valid[source]) begin
        released[free_slot[source]] = 1'b1;
      end
    end
    if (gc_free_valid) begin
      released[gc_free_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held    <= '0;
      granted <= 1'b0;
    end else begin
      held    <= (held_now & ~released) | (fetch_take ? SLOTS'(1) << fetch_slot : '0);
      granted <= ext_take;
    end
  end

  slot_not_twice_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_take |-> !held_now[fetch_slot]);
  slot_not_twice_grant :
  assert property (@(posedge clk) disable iff (!rst_n) granted |-> !held[grant_slot]);
  slot_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) free_mask == ~held_now);
  release_held :
  assert property (@(posedge clk) disable iff (!rst_n) (released & ~held_now) == '0);

  logic unused_grant_take;
  assign unused_grant_take = grant_take;

endmodule

// Exit CRC gate: no beat leaves without its pass
module anf_tb_props_gate #(
    parameter int unsigned BUFFERS = 2,
    localparam int unsigned BUFFER_W = $clog2(BUFFERS)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                check_valid,
    input logic [BUFFER_W-1:0] check_id,
    input logic                check_match,
    input logic                fill_start,
    input logic [BUFFER_W-1:0] fill_buffer,
    input logic                load_buffer,
    input logic [BUFFER_W-1:0] checked_buffer,
    input logic                load_data,
    input logic [BUFFER_W-1:0] load_from
);

  logic [BUFFERS-1:0] passed;
  logic [BUFFERS-1:0] passed_now;

  // Record each check result until the buffer is filled again
  always_comb begin
    passed_now = passed;
    if (check_valid) begin
      passed_now[check_id] = check_match;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed <= '0;
    end else begin
      passed <= passed_now;
      if (fill_start) begin
        passed[fill_buffer] <= 1'b0;
      end
    end
  end

  burst_has_pass :
  assert property (@(posedge clk) disable iff (!rst_n) load_buffer |-> passed_now[checked_buffer]);
  beat_has_pass :
  assert property (@(posedge clk) disable iff (!rst_n) load_data |-> passed[load_from]);

endmodule

// Die queues: a GC read at a queue head ages within its limit
module anf_tb_props_age
  import anf_pkg::*;
  import anf_dsched_pkg::*;
#(
    parameter int unsigned DIES = 8,
    localparam int unsigned DIE_IDX_W = $clog2(DIES)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [           TIMER_W-1:0] age_limit,
    input logic [              DIES-1:0] gc_waiting,
    input anf_dsched_queue_t [DIES-1:0] queues,
    input logic                          gc_issue,
    input logic [         DIE_IDX_W-1:0] issue_die,
    input logic                          lookup
);

  // One pass of the head scan over every die and class, the stamp read and the flag register.
  // A ready lookup holds the scan for its cycle, so each one adds a cycle.
  localparam int unsigned SLACK = 3 * DIES + 2;
  localparam int unsigned WAIT_W = TIMER_W + 2;

  // Count again when a register write changes the limit
  logic [TIMER_W-1:0] limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= '0;
    end else begin
      limit_q <= age_limit;
    end
  end

  for (genvar d = 0; d < DIES; d++) begin : g_die
    logic [WAIT_W-1:0] waited;
    logic [WAIT_W-1:0] stalls;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waited <= '0;
        stalls <= '0;
      end else if (!gc_waiting[d] || (gc_issue && issue_die == DIE_IDX_W'(d)) || age_limit != limit_q) begin
        waited <= '0;
        stalls <= '0;
      end else begin
        if (waited != '1) begin
          waited <= waited + 1'b1;
        end
        if (lookup && stalls != '1) begin
          stalls <= stalls + 1'b1;
        end
      end
    end

    aged_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        gc_waiting[d] && waited >= WAIT_W'(age_limit) + WAIT_W'(SLACK) + stalls |-> queues[d].aged_gc);
  end

endmodule

// An idle die starts its aged GC read first
module anf_tb_props_die (
    input logic clk,
    input logic rst_n,
    input logic idle,
    input logic gc_aged,
    input logic read_issue
);

  aged_read_first :
  assert property (@(posedge clk) disable iff (!rst_n) idle && gc_aged |=> read_issue);

endmodule

// Bind every checker into each instance of its unit
bind anf_cmdq_cam anf_tb_props_cam #(
    .ENTRIES(ENTRIES)
) u_props (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .search_lpn(search_lpn),
    .retire_valid(retire_valid),
    .retire_index(retire_index),
    .insert_valid(insert_valid),
    .insert_index(insert_index),
    .insert_lpn(insert_lpn),
    .hit(hit),
    .hit_index(hit_index)
);

bind anf_cmdq_commit anf_tb_props_commit #(
    .SLOTS(SLOTS)
) u_props (
    .clk(clk),
    .rst_n(rst_n),
    .insert_go(insert_go),
    .insert_slot(insert_slot),
    .insert_linked(insert_linked),
    .insert_link(insert_link),
    .retire_valid(retire_valid),
    .retire_slot(retire_slot),
    .release_valid(release_valid),
    .release_slot(release_slot),
    .push_update(queue_in_valid && !queue_in.lookup),
    .push_slot(queue_in.slot)
);

bind anf_map anf_tb_props_cas #(
    .WAYS(WAYS),
    .SET_W(SET_W),
    .LINE_W(LINE_W)
) u_props (
    .clk(clk),
    .rst_n(rst_n),
    .tag_bits(u_set.cur_tag_bits),
    .data_bits(u_set.cur_data_bits),
    .req(u_set.req),
    .apply(u_set.apply),
    .swap(u_set.swap),
    .stamp(u_set.stamp),
    .write_back(u_set.wb_push)
);

bind anf_stage_slots anf_tb_props_slots #(
    .SLOTS (SLOTS),
    .FREERS(FREERS)
) u_props (
    .clk(clk),
    .rst_n(rst_n),
    .ext_take(take_ext),
    .grant_take(grant_valid && grant_ready),
    .grant_slot(grant.stg_slot),
    .fetch_take(fetch_valid && fetch_ready),
    .fetch_slot(fetch_slot),
    .free_valid(free_valid),
    .free_slot(free_slot),
    .gc_free_valid(gc_free_valid),
    .gc_free_slot(gc_free_slot),
    .free_mask(free_mask)
);

bind anf_stage_outbuf anf_tb_props_gate #(
    .BUFFERS(BUFFERS)
) u_props (
    .clk(clk),
    .rst_n(rst_n),
    .check_valid(check_valid),
    .check_id(check_id),
    .check_match(check_match),
    .fill_start(fill_start),
    .fill_buffer(free_pick),
    .load_buffer(load_buffer),
    .checked_buffer(checked_buffer),
    .load_data(load && !current.zero),
    .load_from(current.buffer)
);

bind anf_dsched_queues anf_tb_props_age #(
    .DIES(DIES)
) u_props (
    .clk(clk),
    .rst_n(rst_n),
    .age_limit(age_limit),
    .gc_waiting(gq_busy[QUEUE_GC]),
    .queues(queues),
    .gc_issue(sv1_issue && sv1_queue == 2'(QUEUE_GC)),
    .issue_die(sv1_die),
    .lookup(ready_lookup)
);

bind anf_dsched_die anf_tb_props_die u_props (
    .clk(clk),
    .rst_n(rst_n),
    .idle(state == DIE_IDLE),
    .gc_aged(gc_aged),
    .read_issue(state == DIE_READ_ISSUE)
);
