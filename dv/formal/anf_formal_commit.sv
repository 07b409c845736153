// Commit order proof

module anf_formal_commit
  import anf_pkg::*;
#(
    parameter int unsigned SLOTS   = 4,
    parameter int unsigned INDEX_W = $clog2(SLOTS)
) (
    input logic                 clk,
    input logic                 table_write,
    input logic [  INDEX_W-1:0] table_slot,
    input logic [    LPN_W-1:0] table_lpn,
    input logic                 insert_valid,
    input logic [  INDEX_W-1:0] insert_slot,
    input logic [    LPN_W-1:0] insert_lpn,
    input logic                 insert_read,
    input logic                 insert_trim,
    input logic                 insert_linked,
    input logic [  INDEX_W-1:0] insert_link,
    input logic                 slot_done_valid,
    input anf_slot_done_t       slot_done,
    input logic                 fetch_err_valid,
    input anf_fetch_err_t       fetch_err,
    input logic                 updated_valid,
    input logic [  INDEX_W-1:0] updated_slot,
    input logic                 commit_req_ready
);

  localparam logic [1:0] KIND_READ = 2'd0;
  localparam logic [1:0] KIND_WRITE = 2'd1;
  localparam logic [1:0] KIND_TRIM = 2'd2;

  logic                     rst_n = 1'b0;
  logic                     insert_ready;
  logic                     slot_done_ready;
  logic                     fetch_err_ready;
  logic                     updated_ready;
  logic                     commit_req_valid;
  anf_map_req_t             commit_req;
  logic                     retire_valid;
  logic       [INDEX_W-1:0] retire_slot;
  logic                     finish_valid;
  anf_status_e              finish_status;

  // Shadow of the entries and of the link from each entry to the next younger one
  logic       [  SLOTS-1:0] live;
  logic       [        1:0] kind            [SLOTS];
  logic       [  SLOTS-1:0] next_valid;
  logic       [INDEX_W-1:0] next_slot       [SLOTS];
  logic       [  SLOTS-1:0] done_seen;
  logic       [  SLOTS-1:0] update_owed;
  logic       [  SLOTS-1:0] older_live;
  logic       [  SLOTS-1:0] waiting;
  logic                     expect_valid;
  logic       [INDEX_W-1:0] expect_slot;
  logic                     insert_go;
  logic                     done_go;
  logic       [INDEX_W-1:0] done_slot;
  logic       [INDEX_W-1:0] fetch_slot;
  logic       [INDEX_W-1:0] push_slot;
  logic                     push_update;

  // Hold reset for the first cycle
  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  anf_cmdq_commit #(
      .SLOTS(SLOTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .table_write(table_write),
      .table_slot(table_slot),
      .table_lpn(table_lpn),
      .insert_valid(insert_valid),
      .insert_ready(insert_ready),
      .insert_slot(insert_slot),
      .insert_lpn(insert_lpn),
      .insert_read(insert_read),
      .insert_trim(insert_trim),
      .insert_linked(insert_linked),
      .insert_link(insert_link),
      .slot_done_valid(slot_done_valid),
      .slot_done_ready(slot_done_ready),
      .slot_done(slot_done),
      .fetch_err_valid(fetch_err_valid),
      .fetch_err_ready(fetch_err_ready),
      .fetch_err(fetch_err),
      .updated_valid(updated_valid),
      .updated_ready(updated_ready),
      .updated_slot(updated_slot),
      .commit_req_valid(commit_req_valid),
      .commit_req_ready(commit_req_ready),
      .commit_req(commit_req),
      .retire_valid(retire_valid),
      .retire_slot(retire_slot),
      .finish_valid(finish_valid),
      .finish_status(finish_status)
  );

  assign insert_go = insert_valid && insert_ready;
  assign done_slot = INDEX_W'(slot_done.id);
  assign done_go = slot_done_valid && slot_done_ready;
  assign fetch_slot = INDEX_W'(fetch_err.slot);

  // Watch the commit queue input, because the map answers an update only after it
  assign push_slot = INDEX_W'(dut.queue_in.slot);
  assign push_update = dut.queue_in_valid && !dut.queue_in.lookup;

  // Find the entries behind a live older one or a release still on its way
  always_comb begin
    older_live = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (live[s] && next_valid[s]) begin
        older_live[next_slot[s]] = 1'b1;
      end
    end
    waiting = older_live;
    if (expect_valid) begin
      waiting[expect_slot] = 1'b1;
    end
  end

  // Link and complete entries as the apply stage, allocator and map do. The apply
  // stage offers an entry only when the commit stage is ready for it.
  always_comb begin
    if (rst_n) begin
      assume (!insert_valid || insert_ready);
      assume (!insert_valid || !live[insert_slot]);
      assume (!insert_valid || !(insert_read && insert_trim));
      assume (!(insert_valid && insert_read) || insert_linked);
      assume (!(insert_valid && insert_linked) || (live[insert_link] && !next_valid[insert_link]
          && !(retire_valid && retire_slot == insert_link)));
      assume (!slot_done_valid || (slot_done.id == OWNER_W'(done_slot) && slot_done.owner == OWN_HOST
          && live[done_slot] && kind[done_slot] == KIND_WRITE && !done_seen[done_slot]));
      assume (!fetch_err_valid || (fetch_err.slot == CMD_SLOT_W'(fetch_slot) && live[fetch_slot]
          && kind[fetch_slot] == KIND_WRITE && !done_seen[fetch_slot]));
      assume (!updated_valid || (live[updated_slot] && update_owed[updated_slot]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live         <= '0;
      next_valid   <= '0;
      done_seen    <= '0;
      update_owed  <= '0;
      expect_valid <= 1'b0;
      expect_slot  <= '0;
    end else begin
      expect_valid <= retire_valid && next_valid[retire_slot];
      expect_slot  <= next_slot[retire_slot];
      if (retire_valid) begin
        live[retire_slot] <= 1'b0;
      end
      if (done_go) begin
        done_seen[done_slot] <= 1'b1;
      end
      if (updated_valid && updated_ready) begin
        update_owed[updated_slot] <= 1'b0;
      end
      if (push_update) begin
        update_owed[push_slot] <= 1'b1;
      end
      if (insert_go && insert_linked) begin
        next_valid[insert_link] <= 1'b1;
        next_slot[insert_link]  <= insert_slot;
      end
      if (insert_go) begin
        live[insert_slot]       <= 1'b1;
        kind[insert_slot]       <= insert_read ? KIND_READ : (insert_trim ? KIND_TRIM : KIND_WRITE);
        next_valid[insert_slot] <= 1'b0;
        done_seen[insert_slot]  <= 1'b0;
        update_owed[insert_slot] <= 1'b0;
      end
    end
  end

  // Order of the entries of one LPN
  always_comb begin
    if (rst_n) begin
      release_next :
      assert (dut.release_valid == expect_valid);
      release_slot :
      assert (!expect_valid || dut.release_slot == expect_slot);
      retire_in_order :
      assert (!retire_valid || (live[retire_slot] && !waiting[retire_slot]));
      update_in_order :
      assert (!push_update || ((live[push_slot] || (insert_go && insert_slot == push_slot))
          && !waiting[push_slot]));
    end
  end

  // Invariants that make the proof inductive
  always_comb begin
    if (rst_n) begin
      release_kind :
      assert (!expect_valid || dut.next_link.kind == kind[expect_slot]);
      expect_live :
      assert (!expect_valid || live[expect_slot]);
      expect_first :
      assert (!expect_valid || !older_live[expect_slot]);
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_entry
    always_comb begin
      if (rst_n && live[s]) begin
        blocked_waiting :
        assert (dut.blocked[s] == waiting[s]);
        has_next :
        assert (dut.has_next[s] == next_valid[s]);
        kind_known :
        assert (kind[s] != 2'd3);
        write_result :
        assert (kind[s] == KIND_WRITE || (!dut.failed[s] && !dut.done[s]));
        next_live :
        assert (!next_valid[s] || (live[next_slot[s]] && next_slot[s] != INDEX_W'(s)));
        link_stored :
        assert (!next_valid[s] || dut.u_link.g_model.mem[s] == {kind[next_slot[s]], next_slot[s]});
        done_after_result :
        assert (!dut.done[s] || done_seen[s]);
        owed_unblocked :
        assert (!update_owed[s] || !waiting[s]);
        owed_pushed :
        assert (!update_owed[s] || (kind[s] != KIND_READ && !dut.failed[s]
            && (kind[s] != KIND_WRITE || done_seen[s])));
        parked_result :
        assert (!(kind[s] == KIND_WRITE && done_seen[s] && waiting[s]) || dut.done[s]);
      end
    end

    for (genvar t = s + 1; t < SLOTS; t++) begin : g_other
      always_comb begin
        if (rst_n && live[s] && live[t] && next_valid[s] && next_valid[t]) begin
          one_older :
          assert (next_slot[s] != next_slot[t]);
        end
      end
    end
  end

endmodule
