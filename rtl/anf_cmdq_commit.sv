// Per-LPN commit order

module anf_cmdq_commit
  import anf_pkg::*;
#(
    parameter int unsigned SLOTS = 1024
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // Slot table
    input  logic                               table_write,
    input  logic           [$clog2(SLOTS)-1:0] table_slot,
    input  logic           [        LPN_W-1:0] table_lpn,
    // Entries from the apply stage
    input  logic                               insert_valid,
    output logic                               insert_ready,
    input  logic           [$clog2(SLOTS)-1:0] insert_slot,
    input  logic           [        LPN_W-1:0] insert_lpn,
    input  logic                               insert_read,
    input  logic                               insert_trim,
    input  logic                               insert_linked,
    input  logic           [$clog2(SLOTS)-1:0] insert_link,
    // Program results
    input  logic                               slot_done_valid,
    output logic                               slot_done_ready,
    input  anf_slot_done_t                     slot_done,
    input  logic                               fetch_err_valid,
    output logic                               fetch_err_ready,
    input  anf_fetch_err_t                     fetch_err,
    // Map update results
    input  logic                               updated_valid,
    output logic                               updated_ready,
    input  logic           [$clog2(SLOTS)-1:0] updated_slot,
    // Map requests in commit order
    output logic                               commit_req_valid,
    input  logic                               commit_req_ready,
    output anf_map_req_t                       commit_req,
    // Retirement
    output logic                               retire_valid,
    output logic           [$clog2(SLOTS)-1:0] retire_slot,
    output logic                               finish_valid,
    output anf_status_e                        finish_status
);

  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);

  typedef enum logic [1:0] {
    ENTRY_READ  = 2'd0,
    ENTRY_WRITE = 2'd1,
    ENTRY_TRIM  = 2'd2
  } entry_kind_e;

  typedef struct packed {
    entry_kind_e             kind;
    logic [SLOT_INDEX_W-1:0] slot;
  } link_t;

  typedef struct packed {
    logic                    lookup;
    logic [SLOT_INDEX_W-1:0] slot;
    logic [LPN_W-1:0]        lpn;
    logic [PPA_W-1:0]        ppa;
  } commit_t;

  // Entry state
  logic        [       SLOTS-1:0] blocked;
  logic        [       SLOTS-1:0] done;
  logic        [       SLOTS-1:0] failed;
  logic        [       SLOTS-1:0] has_next;

  // Retire stage
  logic                           retire_q;
  logic        [SLOT_INDEX_W-1:0] retire_slot_q;
  logic                           finish_q;
  anf_status_e                    finish_status_q;
  logic                           follow;
  link_t                          next_link;

  // Release stage
  logic                           release_valid;
  logic        [SLOT_INDEX_W-1:0] release_slot;
  logic                           release_done;
  logic                           release_failed;
  logic                           release_push;
  logic                           release_lookup;
  logic                           chain_valid;
  logic                           chain_finish;
  logic                           push_q;
  logic                           push_lookup_q;
  logic                           push_trim_q;
  logic        [SLOT_INDEX_W-1:0] push_slot_q;
  logic        [       LPN_W-1:0] table_lpn_data;
  logic        [       PPA_W-1:0] ppa_data;

  // Program results
  logic        [SLOT_INDEX_W-1:0] done_slot;
  logic                           done_conflict;
  logic                           done_blocked;
  logic                           done_failed;
  logic                           done_park;
  logic                           done_fail_go;
  logic                           done_push_go;
  logic                           done_starved;
  logic                           insert_go;
  logic                           insert_push;
  logic                           updated_go;

  // Commit queue
  logic                           queue_in_valid;
  logic                           queue_in_ready;
  commit_t                        queue_in;
  commit_t                        queue_out;

  // Hold a program result for a cycle while its slot is being released
  assign done_slot = slot_done.id[SLOT_INDEX_W-1:0];
  assign done_conflict = release_valid && release_slot == done_slot;
  assign done_blocked = blocked[done_slot];
  assign done_failed = failed[done_slot] || !slot_done.ok
      || (fetch_err_valid && fetch_err.slot[SLOT_INDEX_W-1:0] == done_slot);

  // Release the entry the retired one points to. A released read retires at
  // once and sends its lookup through the commit queue, so the lookup reaches
  // the map ahead of any younger update of the same LPN.
  assign release_done = done[release_slot];
  assign release_failed = failed[release_slot];

  always_comb begin
    chain_valid = 1'b0;
    chain_finish = 1'b0;
    release_push = 1'b0;
    release_lookup = 1'b0;
    if (release_valid) begin
      case (next_link.kind)
        ENTRY_READ: begin
          chain_valid = 1'b1;
          release_push = 1'b1;
          release_lookup = 1'b1;
        end
        ENTRY_TRIM: begin
          release_push = 1'b1;
        end
        default: begin
          if (release_done && release_failed) begin
            chain_valid  = 1'b1;
            chain_finish = 1'b1;
          end else if (release_done) begin
            release_push = 1'b1;
          end
        end
      endcase
    end
  end

  // Share the queue port: releases, then trims, then program results
  assign insert_push = insert_trim && !insert_linked;
  assign insert_ready = !(insert_push && (push_q || done_starved));
  assign insert_go = insert_valid && insert_ready;

  always_comb begin
    slot_done_ready = 1'b0;
    if (!done_conflict) begin
      if (done_blocked) begin
        slot_done_ready = 1'b1;
      end else if (done_failed) begin
        slot_done_ready = !chain_valid;
      end else begin
        slot_done_ready = !push_q && !(insert_valid && insert_push);
      end
    end
  end

  assign done_park = slot_done_valid && slot_done_ready && done_blocked;
  assign done_fail_go = slot_done_valid && slot_done_ready && !done_blocked && done_failed;
  assign done_push_go = slot_done_valid && slot_done_ready && !done_blocked && !done_failed;
  assign fetch_err_ready = 1'b1;

  // Give a program result that lost the port to a trim the next turn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_starved <= 1'b0;
    end else begin
      done_starved <= slot_done_valid && !slot_done_ready && !done_conflict && !done_blocked
          && !done_failed;
    end
  end

  // Retire one entry per cycle
  assign updated_ready = !chain_valid && !done_fail_go;
  assign updated_go = updated_valid && updated_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_q        <= 1'b0;
      retire_slot_q   <= '0;
      finish_q        <= 1'b0;
      finish_status_q <= ST_OK;
    end else begin
      retire_q <= chain_valid || done_fail_go || updated_go;
      if (chain_valid) begin
        retire_slot_q   <= release_slot;
        finish_q        <= chain_finish;
        finish_status_q <= ST_BUS_ERROR;
      end else if (done_fail_go) begin
        retire_slot_q   <= done_slot;
        finish_q        <= 1'b1;
        finish_status_q <= ST_BUS_ERROR;
      end else begin
        retire_slot_q   <= updated_slot;
        finish_q        <= 1'b1;
        finish_status_q <= ST_OK;
      end
    end
  end

  assign retire_valid = retire_q;
  assign retire_slot = retire_slot_q;
  assign finish_valid = retire_q && finish_q;
  assign finish_status = finish_status_q;
  assign follow = retire_q && has_next[retire_slot_q];

  // Step the release and push stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
      push_q        <= 1'b0;
      push_lookup_q <= 1'b0;
      push_trim_q   <= 1'b0;
      push_slot_q   <= '0;
    end else begin
      release_valid <= follow;
      push_q        <= release_push;
      push_lookup_q <= release_lookup;
      push_trim_q   <= release_valid && next_link.kind == ENTRY_TRIM;
      push_slot_q   <= release_slot;
    end
  end

  assign release_slot = next_link.slot;

  // Update entry flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked  <= '0;
      done     <= '0;
      failed   <= '0;
      has_next <= '0;
    end else begin
      if (release_valid) begin
        blocked[release_slot] <= 1'b0;
      end
      if (done_park) begin
        done[done_slot]   <= 1'b1;
        failed[done_slot] <= done_failed;
      end
      if (insert_go && insert_linked) begin
        has_next[insert_link] <= 1'b1;
      end
      if (insert_go) begin
        blocked[insert_slot]  <= insert_linked;
        done[insert_slot]     <= 1'b0;
        failed[insert_slot]   <= 1'b0;
        has_next[insert_slot] <= 1'b0;
      end
      if (fetch_err_valid) begin
        failed[fetch_err.slot[SLOT_INDEX_W-1:0]] <= 1'b1;
      end
    end
  end

  // Tables
  anf_ram_1r1w #(
      .WIDTH($bits(link_t)),
      .DEPTH(SLOTS)
  ) u_link (
      .clk(clk),
      .write(insert_go && insert_linked),
      .write_addr(insert_link),
      .write_data({
        insert_read ? ENTRY_READ : (insert_trim ? ENTRY_TRIM : ENTRY_WRITE), insert_slot
      }),
      .read(follow),
      .read_addr(retire_slot_q),
      .read_data(next_link)
  );

  anf_ram_1r1w #(
      .WIDTH(LPN_W),
      .DEPTH(SLOTS)
  ) u_lpn (
      .clk(clk),
      .write(table_write),
      .write_addr(table_slot),
      .write_data(table_lpn),
      .read(release_valid),
      .read_addr(release_slot),
      .read_data(table_lpn_data)
  );

  anf_ram_1r1w #(
      .WIDTH(PPA_W),
      .DEPTH(SLOTS)
  ) u_ppa (
      .clk(clk),
      .write(done_park),
      .write_addr(done_slot),
      .write_data(slot_done.ppa),
      .read(release_valid),
      .read_addr(release_slot),
      .read_data(ppa_data)
  );

  // Queue map requests in commit order
  always_comb begin
    queue_in_valid = 1'b1;
    queue_in = '0;
    if (push_q) begin
      queue_in.lookup = push_lookup_q;
      queue_in.slot = push_slot_q;
      queue_in.lpn = table_lpn_data;
      queue_in.ppa = (push_trim_q || push_lookup_q) ? PPA_UNMAPPED : ppa_data;
    end else if (insert_valid && insert_push) begin
      queue_in.slot = insert_slot;
      queue_in.lpn  = insert_lpn;
      queue_in.ppa  = PPA_UNMAPPED;
    end else if (done_push_go) begin
      queue_in.slot = done_slot;
      queue_in.lpn  = slot_done.lpn;
      queue_in.ppa  = slot_done.ppa;
    end else begin
      queue_in_valid = 1'b0;
    end
  end

  anf_cmdq_ramq #(
      .T(commit_t),
      .DEPTH(SLOTS)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(queue_in_valid),
      .in_ready(queue_in_ready),
      .in_data(queue_in),
      .out_valid(commit_req_valid),
      .out_ready(commit_req_ready),
      .out_data(queue_out)
  );

  always_comb begin
    commit_req = '0;
    commit_req.kind = queue_out.lookup ? MAP_LOOKUP : MAP_UPDATE;
    commit_req.id = OWNER_W'(queue_out.slot);
    commit_req.lpn = queue_out.lpn;
    commit_req.match_any = !queue_out.lookup;
    commit_req.expect_ppa = PPA_UNMAPPED;
    commit_req.new_ppa = queue_out.ppa;
  end

`ifndef SYNTHESIS
  // Entries of one LPN leave strictly in acceptance order
  retire_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n) retire_q |-> !blocked[retire_slot_q]);
  update_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n) done_push_go |-> !blocked[done_slot]);
  release_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> blocked[release_slot]);
  insert_not_retiring :
  assert property (@(posedge clk) disable iff (!rst_n)
      insert_go && insert_linked && retire_q |-> insert_link != retire_slot_q);
  link_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      insert_go && insert_linked |-> !has_next[insert_link]);
  done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done_park |-> !done[done_slot]);
  host_owner :
  assert property (@(posedge clk) disable iff (!rst_n) slot_done_valid |-> slot_done.owner == OWN_HOST);
  queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_in_valid |-> queue_in_ready);
  one_queue_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {push_q, insert_valid && insert_push && insert_ready, done_push_go}
  ));
`endif

endmodule
