// GC relocation of a victim superblock

module anf_gc_move
  import anf_pkg::*;
#(
    parameter anf_cfg_t    CFG   = ANF_CFG_FULL,
    parameter int unsigned MOVES = 32
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // Only the GC staging minimum is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  anf_policy_t                        policy,
    /* verilator lint_on UNUSEDSIGNAL */
    // victim from anf_gc
    input  logic                               move_start_valid,
    output logic                               move_start_ready,
    input  logic              [   BLOCK_W-1:0] move_start_block,
    output logic                               move_done_valid,
    input  logic                               move_done_ready,
    output logic              [   EPOCH_W-1:0] move_done_epoch,
    output logic                               move_done_resolved,
    output logic              [          15:0] move_done_failed,
    // stripe record
    output logic                               stripe_query_valid,
    input  logic                               stripe_query_ready,
    output anf_stripe_query_t                  stripe_query,
    input  logic                               stripe_info_valid,
    // Open and no-parity stripes are read like any other
    /* verilator lint_off UNUSEDSIGNAL */
    input  anf_stripe_info_t                   stripe_info,
    /* verilator lint_on UNUSEDSIGNAL */
    // GC reads and their codeword results
    output logic                               read_req_valid,
    input  logic                               read_req_ready,
    output anf_read_req_t                      read_req,
    input  logic                               result_valid,
    output logic                               result_ready,
    // Only status, tag LPN and the slot fields of the descriptor are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  anf_cw_result_t                     result,
    /* verilator lint_on UNUSEDSIGNAL */
    // lookups and compare-and-swaps
    output logic                               map_req_valid,
    input  logic                               map_req_ready,
    output anf_map_req_t                       map_req,
    input  logic                               map_rsp_valid,
    output logic                               map_rsp_ready,
    // A dropped swap resolves its slot like a committed one
    /* verilator lint_off UNUSEDSIGNAL */
    input  anf_map_rsp_t                       map_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // GC stream of the allocator
    output logic                               alloc_req_valid,
    input  logic                               alloc_req_ready,
    output anf_alloc_req_t                     alloc_req,
    input  logic                               slot_done_valid,
    output logic                               slot_done_ready,
    output logic                               flush_valid,
    input  logic                               flush_ready,
    input  logic                               realloc_done,
    // The LPN comes back from the move table instead
    /* verilator lint_off UNUSEDSIGNAL */
    input  anf_slot_done_t                     slot_done,
    /* verilator lint_on UNUSEDSIGNAL */
    // staging slot release
    output logic                               stg_free_valid,
    output logic              [STG_SLOT_W-1:0] stg_free_slot,
    // uncorrectable events, kept out of the cycles the staging buffer reports one
    input  logic                               event_busy,
    output logic                               uncorrectable
);

  localparam int unsigned DIES = CFG.channels * CFG.ces;
  localparam int unsigned DIE_BITS = $clog2(DIES);
  localparam int unsigned ENTRY_W = $clog2(MOVES);
  localparam int unsigned COUNT_W = ENTRY_W + 1;
  localparam int unsigned STG_SLOTS = CFG.stage_slots;
  localparam int unsigned MAP_QUEUE = 4;

  typedef enum logic [2:0] {
    SCAN_IDLE,
    SCAN_QUERY,
    SCAN_INFO,
    SCAN_DIE,
    SCAN_READ,
    SCAN_DRAIN,
    SCAN_DONE
  } scan_state_e;

  typedef enum logic [1:0] {
    EVENT_NONE,
    EVENT_DONE,
    EVENT_MAP,
    EVENT_RESULT
  } event_e;

  // ---------------------------------------------------------------------------
  // Move table
  // ---------------------------------------------------------------------------

  logic        [    MOVES-1:0]                 entry_busy;
  logic        [    MOVES-1:0][     PPA_W-1:0] entry_ppa;
  logic        [    MOVES-1:0][     LPN_W-1:0] entry_lpn;
  logic        [    MOVES-1:0][STG_SLOT_W-1:0] entry_slot;
  logic        [    MOVES-1:0][           1:0] entry_count;
  logic        [    MOVES-1:0]                 entry_failed;
  logic        [STG_SLOTS-1:0][   ENTRY_W-1:0] slot_entry;
  logic        [  COUNT_W-1:0]                 in_use;
  logic        [  COUNT_W-1:0]                 limit;
  logic        [  ENTRY_W-1:0]                 lowest_free;
  logic                                        entry_take;
  logic                                        entry_release;
  logic        [  ENTRY_W-1:0]                 release_index;

  // ---------------------------------------------------------------------------
  // Scan of the victim
  // ---------------------------------------------------------------------------

  scan_state_e                                 scan_state;
  logic        [  BLOCK_W-1:0]                 block;
  logic        [     WL_W-1:0]                 wordline;
  logic        [   PAGE_W-1:0]                 page_base;
  logic        [     DIES-1:0]                 dies_left;
  logic        [     DIES-1:0]                 data_dies;
  logic        [     DIES-1:0]                 wordline_dies;
  logic        [    DIE_W-1:0]                 die;
  logic        [    DIE_W-1:0]                 lowest_die;
  logic        [          1:0]                 level;
  logic        [          2:0]                 index;
  logic                                        issue;
  anf_ppa_t                                    issue_ppa;
  logic                                        resolved_any;
  logic        [  EPOCH_W-1:0]                 last_epoch;
  logic        [         15:0]                 failed_count;

  // Find the lowest free entry and the lowest die left in the wordline
  always_comb begin
    lowest_free = '0;
    for (int entry = MOVES - 1; entry >= 0; entry--) begin
      if (!entry_busy[entry]) begin
        lowest_free = ENTRY_W'(entry);
      end
    end
  end

  always_comb begin
    lowest_die = '0;
    for (int candidate = DIES - 1; candidate >= 0; candidate--) begin
      if (dies_left[candidate]) begin
        lowest_die = DIE_W'(candidate);
      end
    end
  end

  // Data members only: the parity die and XORed-out members hold no live slot
  always_comb begin
    data_dies = stripe_info.members[DIES-1:0] & ~stripe_info.xored_out[DIES-1:0];
    if (32'(stripe_info.parity_die) < DIES) begin
      data_dies[stripe_info.parity_die[DIE_BITS-1:0]] = 1'b0;
    end
  end

  // Keep GC within its staging minimum. A die holds a GC read until all its
  // staging slots are granted, so asking beyond the guaranteed share could
  // leave the die waiting on slots that only its own programs would free.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit <= '0;
    end else if (32'(policy.stg_min_gc) < MOVES) begin
      limit <= COUNT_W'(policy.stg_min_gc);
    end else begin
      limit <= COUNT_W'(MOVES);
    end
  end

  assign move_start_ready = scan_state == SCAN_IDLE;
  assign stripe_query_valid = scan_state == SCAN_QUERY;
  assign stripe_query = '{block: block, wordline: wordline};
  assign move_done_valid = scan_state == SCAN_DONE;
  assign move_done_epoch = last_epoch;
  assign move_done_resolved = resolved_any;
  assign move_done_failed = failed_count;

  assign issue = scan_state == SCAN_READ && (!read_req_valid || read_req_ready) && in_use < limit;
  assign entry_take = issue;

  always_comb begin
    issue_ppa       = '0;
    issue_ppa.block = block;
    issue_ppa.page  = page_base + PAGE_W'(level);
    issue_ppa.plane = index[2];
    issue_ppa.slot  = index[1:0];
    issue_ppa.die   = die;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_state     <= SCAN_IDLE;
      block          <= '0;
      wordline       <= '0;
      page_base      <= '0;
      dies_left      <= '0;
      wordline_dies  <= '0;
      die            <= '0;
      level          <= '0;
      index          <= '0;
      read_req_valid <= 1'b0;
      read_req       <= '0;
    end else begin
      if (read_req_valid && read_req_ready) begin
        read_req_valid <= 1'b0;
      end

      case (scan_state)
        SCAN_IDLE: begin
          if (move_start_valid) begin
            block      <= move_start_block;
            wordline   <= '0;
            page_base  <= '0;
            scan_state <= SCAN_QUERY;
          end
        end

        SCAN_QUERY: begin
          if (stripe_query_ready) begin
            scan_state <= SCAN_INFO;
          end
        end

        SCAN_INFO: begin
          if (stripe_info_valid) begin
            dies_left     <= data_dies;
            wordline_dies <= data_dies;
            level         <= '0;
            scan_state    <= stripe_info.written ? SCAN_DIE : SCAN_DRAIN;
          end
        end

        // Take the dies level by level, so the reads of a wordline spread over
        // the channels instead of queueing on one die
        SCAN_DIE: begin
          if (dies_left != '0) begin
            die        <= lowest_die;
            index      <= '0;
            scan_state <= SCAN_READ;
          end else if (level != 2'(LEVELS - 1)) begin
            level     <= level + 1'b1;
            dies_left <= wordline_dies;
          end else if (32'(wordline) == CFG.wordlines - 1) begin
            scan_state <= SCAN_DRAIN;
          end else begin
            wordline   <= wordline + 1'b1;
            page_base  <= page_base + PAGE_W'(LEVELS);
            scan_state <= SCAN_QUERY;
          end
        end

        // Issue the eight slots of the page on both planes
        SCAN_READ: begin
          if (issue) begin
            read_req_valid <= 1'b1;
            read_req <= '{rclass: RC_GC, owner: OWNER_W'(lowest_free), lpn: '0, ppa: issue_ppa};
            index <= index + 1'b1;
            if (index == 3'(SLOTS_PER_PAGE * CFG.planes - 1)) begin
              dies_left[die[DIE_BITS-1:0]] <= 1'b0;
              scan_state                   <= SCAN_DIE;
            end
          end
        end

        SCAN_DRAIN: begin
          if (in_use == '0 && !read_req_valid) begin
            scan_state <= SCAN_DONE;
          end
        end

        SCAN_DONE: begin
          if (move_done_ready) begin
            scan_state <= SCAN_IDLE;
          end
        end

        default: scan_state <= SCAN_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Slot events, one a cycle
  // ---------------------------------------------------------------------------

  event_e                          event_pick;
  logic                            map_room;
  logic                            map_push;
  anf_map_req_t                    map_in;
  logic                            alloc_room;
  logic                            alloc_push;
  anf_alloc_req_t                  alloc_in;
  logic           [   ENTRY_W-1:0] result_entry;
  logic           [   ENTRY_W-1:0] map_entry;
  logic           [   ENTRY_W-1:0] done_entry;
  logic           [STG_SLOT_W-1:0] done_slot;
  logic                            result_bad;
  logic                            result_last;
  logic                            result_failed;
  logic           [     LPN_W-1:0] result_lpn;
  logic                            lookup_live;
  logic                            free_now;
  logic           [STG_SLOT_W-1:0] free_slot_now;
  logic                            resolve_epoch;
  logic                            resolve_failed;
  logic           [   COUNT_W-1:0] placed;
  logic                            flushed;
  logic                            flush_wanted;
  logic           [   COUNT_W-1:0] uncorrectable_owed;

  assign result_entry  = ENTRY_W'(result.desc.owner);
  assign map_entry     = ENTRY_W'(map_rsp.id);
  assign done_slot     = STG_SLOT_W'(slot_done.id);
  assign done_entry    = slot_entry[done_slot];

  assign result_bad    = result.status != DEC_OK;
  assign result_last   = entry_count[result_entry] == 2'd3;
  assign result_failed = entry_failed[result_entry] || result_bad;
  assign result_lpn    = result_bad ? entry_lpn[result_entry] : result.tag.lpn;
  assign lookup_live   = map_rsp.ppa == entry_ppa[map_entry];

  // Completions first, so the table drains before it fills
  always_comb begin
    event_pick = EVENT_NONE;
    if (slot_done_valid && (slot_done.ok ? map_room : alloc_room)) begin
      event_pick = EVENT_DONE;
    end else if (map_rsp_valid && alloc_room) begin
      event_pick = EVENT_MAP;
    end else if (result_valid && map_room) begin
      event_pick = EVENT_RESULT;
    end
  end

  assign slot_done_ready = event_pick == EVENT_DONE;
  assign map_rsp_ready   = event_pick == EVENT_MAP;
  assign result_ready    = event_pick == EVENT_RESULT;

  // Decide what each event does
  always_comb begin
    map_push = 1'b0;
    map_in = '0;
    alloc_push = 1'b0;
    alloc_in = '{owner: OWN_GC, id: OWNER_W'(entry_slot[map_entry]), lpn: entry_lpn[map_entry]};
    free_now = 1'b0;
    free_slot_now = '0;
    entry_release = 1'b0;
    release_index = '0;
    resolve_epoch = 1'b0;
    resolve_failed = 1'b0;
    unique case (event_pick)
      EVENT_DONE: begin
        // Write a slot that the allocator gave up again from the staging
        // slot, which is still held
        if (!slot_done.ok) begin
          alloc_push = 1'b1;
          alloc_in   = '{owner: OWN_GC, id: OWNER_W'(done_slot), lpn: entry_lpn[done_entry]};
        end else begin
          map_push = 1'b1;
          map_in = '{
              kind: MAP_UPDATE,
              id: OWNER_W'(done_entry),
              lpn: entry_lpn[done_entry],
              match_any: 1'b0,
              expect_ppa: entry_ppa[done_entry],
              new_ppa: slot_done.ppa
          };
          free_now = 1'b1;
          free_slot_now = done_slot;
        end
      end
      EVENT_MAP: begin
        if (map_rsp.kind == MAP_LOOKUP && lookup_live) begin
          alloc_push = 1'b1;
        end else begin
          entry_release = 1'b1;
          release_index = map_entry;
          resolve_epoch = 1'b1;
          if (map_rsp.kind == MAP_LOOKUP) begin
            free_now      = 1'b1;
            free_slot_now = entry_slot[map_entry];
          end
        end
      end
      EVENT_RESULT: begin
        if (result_last) begin
          if (result_failed || result_lpn == LPN_PAD) begin
            entry_release  = 1'b1;
            release_index  = result_entry;
            resolve_failed = result_failed;
            free_now       = 1'b1;
            free_slot_now  = result.desc.stg_slot;
          end else begin
            map_push = 1'b1;
            map_in = '{
                kind: MAP_LOOKUP,
                id: OWNER_W'(result_entry),
                lpn: result_lpn,
                match_any: 1'b0,
                expect_ppa: '0,
                new_ppa: '0
            };
          end
        end
      end
      default: ;
    endcase
  end

  // Table updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_busy   <= '0;
      entry_ppa    <= '0;
      entry_lpn    <= '0;
      entry_slot   <= '0;
      entry_count  <= '0;
      entry_failed <= '0;
      slot_entry   <= '0;
      in_use       <= '0;
    end else begin
      in_use <= in_use + COUNT_W'(entry_take) - COUNT_W'(entry_release);

      if (entry_take) begin
        entry_busy[lowest_free]   <= 1'b1;
        entry_ppa[lowest_free]    <= issue_ppa;
        entry_count[lowest_free]  <= '0;
        entry_failed[lowest_free] <= 1'b0;
      end

      if (entry_release) begin
        entry_busy[release_index] <= 1'b0;
      end

      if (event_pick == EVENT_RESULT) begin
        entry_count[result_entry]  <= entry_count[result_entry] + 2'd1;
        entry_failed[result_entry] <= result_failed;
        entry_lpn[result_entry]    <= result_lpn;
        entry_slot[result_entry]   <= result.desc.stg_slot;
      end

      if (alloc_push) begin
        slot_entry[entry_slot[map_entry]] <= map_entry;
      end
    end
  end

  // Pad the GC stream once every entry holds a slot that waits for its program.
  // The last moves of a victim would otherwise wait FILL_TIMEOUT for padding,
  // and the victim's erase with them. Pad again after every further
  // allocation, including the allocator's own after a failed program.
  assign flush_wanted = !flushed && !flush_valid && in_use != '0 && placed == in_use
      && !alloc_req_valid && (scan_state == SCAN_DRAIN || in_use == limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed      <= '0;
      flushed     <= 1'b0;
      flush_valid <= 1'b0;
    end else begin
      placed <= placed + COUNT_W'(event_pick == EVENT_MAP && alloc_push)
          - COUNT_W'(event_pick == EVENT_DONE && slot_done.ok);
      if (flush_valid && flush_ready) begin
        flush_valid <= 1'b0;
        flushed     <= 1'b1;
      end else if (flush_wanted) begin
        flush_valid <= 1'b1;
      end
      if (alloc_push || realloc_done) begin
        flushed <= 1'b0;
      end
    end
  end

  // Victim summary
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolved_any <= 1'b0;
      last_epoch   <= '0;
      failed_count <= '0;
    end else if (move_start_valid && move_start_ready) begin
      resolved_any <= 1'b0;
      last_epoch   <= '0;
      failed_count <= '0;
    end else begin
      if (resolve_epoch) begin
        resolved_any <= 1'b1;
        last_epoch   <= map_rsp.epoch;
      end
      if (resolve_failed && failed_count != '1) begin
        failed_count <= failed_count + 16'd1;
      end
    end
  end

  // Count each failed slot as an uncorrectable event. The staging buffer
  // reports host reads on the same event line, so wait for a cycle it leaves free.
  assign uncorrectable = uncorrectable_owed != '0 && !event_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncorrectable_owed <= '0;
    end else begin
      uncorrectable_owed <= uncorrectable_owed + COUNT_W'(resolve_failed) - COUNT_W'(uncorrectable);
    end
  end

  // Release staging slots a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_free_valid <= 1'b0;
      stg_free_slot  <= '0;
    end else begin
      stg_free_valid <= free_now;
      stg_free_slot  <= free_slot_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Request queues
  // ---------------------------------------------------------------------------

  anf_fifo #(
      .T(anf_map_req_t),
      .DEPTH(MAP_QUEUE)
  ) u_map_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(map_push),
      .in_ready(map_room),
      .in_data(map_in),
      .out_valid(map_req_valid),
      .out_ready(map_req_ready),
      .out_data(map_req),
      .count()
  );

  // Room for every entry, so a stalled GC stream never blocks map responses
  anf_fifo #(
      .T(anf_alloc_req_t),
      .DEPTH(MOVES)
  ) u_alloc_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(alloc_push),
      .in_ready(alloc_room),
      .in_data(alloc_in),
      .out_valid(alloc_req_valid),
      .out_ready(alloc_req_ready),
      .out_data(alloc_req),
      .count()
  );

`ifndef SYNTHESIS
  read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req_valid && !read_req_ready |=> read_req_valid && $stable(
      read_req
  ));
  query_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      stripe_query_valid && !stripe_query_ready |=> stripe_query_valid && $stable(
      stripe_query
  ));
  done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      move_done_valid && !move_done_ready |=> move_done_valid && $stable(
      {move_done_epoch, move_done_resolved, move_done_failed}
  ));
  take_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) entry_take |-> !entry_busy[lowest_free]);
  result_for_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> result.desc.rclass == RC_GC && entry_busy[result_entry]);
  result_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> 32'(result.desc.owner) < MOVES);
  map_for_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_rsp_valid |-> entry_busy[map_entry] && map_rsp.kind != MAP_EPOCH);
  done_for_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_done_valid |-> slot_done.owner == OWN_GC && entry_busy[done_entry]);
  in_use_matches :
  assert property (@(posedge clk) disable iff (!rst_n) in_use == COUNT_W'($countones(entry_busy)));
  done_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) move_done_valid |-> entry_busy == '0);
  placed_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) placed <= in_use);
  owed_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) uncorrectable_owed <= COUNT_W'(MOVES));
  no_start_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) scan_state == SCAN_IDLE |-> in_use == '0);
`endif

endmodule
