// Garbage collector count tables and victim choice

module anf_gc
  import anf_pkg::*;
  import anf_gc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL,
    parameter int unsigned SCORE_W = 25
) (
    input logic clk,
    input logic rst_n,
    // Only the GC fields and the intake enable are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_policy_t policy,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic init_done,
    input logic vc_valid,
    output logic vc_ready,
    input anf_vc_update_t vc,
    // Only the PPA's block is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic read_valid,
    input anf_read_req_t read_req,
    input logic recov_read_valid,
    input logic [PPA_W-1:0] recov_read_ppa,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic read_ready,
    output logic recov_read_ready,
    // Block numbers keep the full-size width in every build
    /* verilator lint_off UNUSEDSIGNAL */
    input logic closed_valid,
    input logic [BLOCK_W-1:0] closed_block,
    input logic closed,
    input logic idle_valid,
    input logic [BLOCK_W-1:0] idle_block,
    input logic idle,
    input logic [BLOCK_W-1:0] refetch_fail_block,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic refetch_fail_valid,
    output logic refetch_fail_room,
    input logic tbl_wr_valid,
    input anf_tbl_wr_t tbl_wr,
    input logic tbl_rd_valid,
    input anf_tbl_rd_t tbl_rd,
    output logic tbl_rsp_valid,
    output logic [63:0] tbl_rsp_data,
    output logic victim_valid,
    output logic [BLOCK_W-1:0] victim_block,
    output logic [SCORE_W-1:0] victim_score,
    input logic [BLOCK_W:0] free_count,
    input logic refresh_flag_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [BLOCK_W-1:0] refresh_flag,
    input logic no_parity_valid,
    output logic no_parity_ready,
    input logic [BLOCK_W-1:0] no_parity_block,
    input logic l1_result_valid,
    output logic l1_result_ready,
    input logic [PPA_W-1:0] l1_result_ppa,
    input logic [ERRCNT_W-1:0] l1_result_errors,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic move_start_valid,
    input logic move_start_ready,
    output logic [BLOCK_W-1:0] move_start_block,
    input logic move_done_valid,
    output logic move_done_ready,
    input logic [EPOCH_W-1:0] move_done_epoch,
    input logic move_done_resolved,
    // Failed slots leave the valid count above zero, which parks the victim
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [15:0] move_done_failed,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic move_map_req_valid,
    output logic move_map_req_ready,
    input anf_map_req_t move_map_req,
    output logic move_map_rsp_valid,
    input logic move_map_rsp_ready,
    output anf_map_rsp_t move_map_rsp,
    output logic map_req_valid,
    input logic map_req_ready,
    output anf_map_req_t map_req,
    input logic map_rsp_valid,
    output logic map_rsp_ready,
    input anf_map_rsp_t map_rsp,
    input logic [EPOCHS-1:0] epoch_busy,
    input logic lookup_valid,
    input logic [EPOCH_W-1:0] lookup_epoch,
    output logic release_valid,
    input logic release_ready,
    output logic [BLOCK_W-1:0] release_block,
    input logic erased_valid,
    input logic [BLOCK_W-1:0] erased_block,
    output anf_gc_status_t status
);

  localparam int unsigned BLOCKS = CFG.blocks;
  localparam int unsigned ROW_W = $clog2(BLOCKS);
  localparam int unsigned KEY_W = 1 + SCORE_W + BLOCK_W;
  localparam int unsigned VICTIMS = 2;

  // Init walk
  logic                                               walking;
  logic             [           ROW_W-1:0]            walk_index;

  // Window decode
  logic                                               window_write;
  logic                                               window_read;
  logic                                               window_range;

  // Rescoring events
  logic                                               closed_event;
  logic             [           ROW_W-1:0]            closed_event_block;
  logic                                               closed_event_state;
  logic                                               idle_event;
  logic             [           ROW_W-1:0]            idle_event_block;
  logic                                               idle_event_state;
  logic                                               closed_q_valid;
  logic             [           ROW_W-1:0]            closed_q_block;
  logic                                               idle_q_valid;
  logic             [           ROW_W-1:0]            idle_q_block;
  logic                                               new_q_valid;
  logic                                               new_full;
  logic             [           ROW_W-1:0]            new_q_block;
  logic                                               rescan_valid;
  logic             [           ROW_W-1:0]            rescan_index;
  logic             [                 7:0]            weight_q;

  // Issue
  anf_gc_count_op_e                                   issue_op;
  logic             [           ROW_W-1:0]            issue_old;
  logic             [           ROW_W-1:0]            issue_new;
  logic                                               issue_old_map;
  logic                                               issue_new_map;
  logic                                               pop_closed;
  logic                                               pop_idle;
  logic                                               pop_new;
  logic                                               take_rescan;
  // Only the block of a PPA is used here
  /* verilator lint_off UNUSEDSIGNAL */
  anf_ppa_t                                           vc_old;
  anf_ppa_t                                           vc_new;
  anf_ppa_t                                           read_ppa;
  anf_ppa_t                                           recov_ppa;
  anf_ppa_t                                           l1_ppa;
  /* verilator lint_on UNUSEDSIGNAL */

  // Tables
  logic             [        GC_READS_W:0]            reads_entry;
  logic                                               leaf_valid;
  logic             [           ROW_W-1:0]            leaf_index;
  logic             [           KEY_W-1:0]            leaf_key;
  logic                                               root_valid;
  logic             [           KEY_W-1:0]            root_key;
  logic                                               flagged_valid;
  logic             [           ROW_W-1:0]            flagged_block;
  logic                                               error_valid;
  logic                                               error_ready;
  logic             [           ROW_W-1:0]            error_block;
  logic                                               error_live;
  logic                                               drop_valid;
  logic             [           ROW_W-1:0]            drop_block;
  logic                                               reads_write;

  // Victim control
  logic                                               ctrl_op_valid;
  logic                                               ctrl_op_ready;
  anf_gc_op_e                                         ctrl_op;
  logic             [           ROW_W-1:0]            ctrl_block;
  logic                                               check_valid;
  logic                                               check_cand;
  logic                                               check_zero;
  logic                                               check_flagged;
  logic                                               check_parked;
  logic             [         VICTIMS-1:0]            mark_valid;
  logic             [         VICTIMS-1:0][ROW_W-1:0] mark_block;
  logic             [$clog2(BLOCKS+1)-1:0]            flag_count;
  logic                                               flag_pop;
  logic             [           ROW_W-1:0]            flag_block;
  logic                                               flag_resolve_valid;
  logic                                               flag_resolve_ready;
  logic                                               flag_resolve_keep;
  logic                                               flag_resolve_taken;

  // Map port sharing
  logic                                               advance_valid;
  logic                                               advance_ready;
  logic                                               advance_done;
  logic                                               pick_advance;
  logic                                               map_locked;
  logic                                               map_lock_advance;
  anf_map_req_t                                       advance_req;

  function automatic logic is_mine(anf_table_e table_id);
    return table_id == TBL_VALID_CNT || table_id == TBL_ERASE_CNT || table_id == TBL_READ_CNT;
  endfunction

  // Clear every table after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking    <= 1'b1;
      walk_index <= '0;
    end else if (walking) begin
      walk_index <= walk_index + 1'b1;
      if (walk_index == ROW_W'(BLOCKS - 1)) begin
        walking <= 1'b0;
      end
    end
  end

  assign init_done = !walking;

  // Decode the table window
  assign window_write = tbl_wr_valid && init_done && is_mine(
      tbl_wr.table_id
  ) && 32'(tbl_wr.index) < BLOCKS;
  assign window_read = tbl_rd_valid && init_done && is_mine(tbl_rd.table_id);
  assign window_range = 32'(tbl_rd.index) < BLOCKS;

  // Queue the superblocks to rescore
  assign vc_old = anf_ppa_t'(vc.old_ppa);
  assign vc_new = anf_ppa_t'(vc.new_ppa);
  assign read_ppa = anf_ppa_t'(read_req.ppa);
  assign recov_ppa = anf_ppa_t'(recov_read_ppa);
  assign l1_ppa = anf_ppa_t'(l1_result_ppa);

  anf_gc_events #(
      .BLOCKS(BLOCKS)
  ) u_events (
      .clk(clk),
      .rst_n(rst_n),
      .walking(walking),
      .wear_weight(policy.gc_wear_weight),
      .closed_valid(closed_valid),
      .closed_block(closed_block),
      .closed(closed),
      .idle_valid(idle_valid),
      .idle_block(idle_block),
      .idle(idle),
      .vc_taken(vc_valid && vc_ready && vc.new_ppa != PPA_UNMAPPED),
      .vc_new_block(ROW_W'(vc_new.block)),
      .closed_event(closed_event),
      .closed_event_block(closed_event_block),
      .closed_event_state(closed_event_state),
      .idle_event(idle_event),
      .idle_event_block(idle_event_block),
      .idle_event_state(idle_event_state),
      .closed_q_valid(closed_q_valid),
      .closed_q_pop(pop_closed),
      .closed_q_block(closed_q_block),
      .idle_q_valid(idle_q_valid),
      .idle_q_pop(pop_idle),
      .idle_q_block(idle_q_block),
      .new_q_valid(new_q_valid),
      .new_q_full(new_full),
      .new_q_pop(pop_new),
      .new_q_block(new_q_block),
      .rescan_valid(rescan_valid),
      .rescan_take(take_rescan),
      .rescan_index(rescan_index),
      .weight(weight_q)
  );

  // Pick one operation per cycle. The window has no ready, so it goes first.
  assign vc_ready = init_done && !window_write && !window_read && !closed_q_valid
      && !idle_q_valid && !new_full && !rescan_valid;
  assign ctrl_op_ready = vc_ready && !vc_valid;

  always_comb begin
    issue_op      = OP_NONE;
    issue_old     = ROW_W'(tbl_wr.index);
    issue_new     = ROW_W'(tbl_wr.index);
    issue_old_map = 1'b0;
    issue_new_map = 1'b0;
    pop_closed    = 1'b0;
    pop_idle      = 1'b0;
    pop_new       = 1'b0;
    take_rescan   = 1'b0;
    if (!init_done) begin
      issue_op = OP_NONE;
    end else if (window_write) begin
      case (tbl_wr.table_id)
        TBL_VALID_CNT: issue_op = OP_SET_VALID;
        TBL_ERASE_CNT: issue_op = OP_SET_ERASE;
        default: issue_op = OP_SET_PARKED;
      endcase
    end else if (window_read) begin
      issue_old = ROW_W'(tbl_rd.index);
      issue_new = ROW_W'(tbl_rd.index);
      case (tbl_rd.table_id)
        TBL_VALID_CNT: issue_op = OP_GET_VALID;
        TBL_ERASE_CNT: issue_op = OP_GET_ERASE;
        default: issue_op = OP_GET_READS;
      endcase
    end else if (closed_q_valid) begin
      issue_op   = OP_REFRESH;
      issue_old  = closed_q_block;
      issue_new  = closed_q_block;
      pop_closed = 1'b1;
    end else if (idle_q_valid) begin
      issue_op  = OP_REFRESH;
      issue_old = idle_q_block;
      issue_new = idle_q_block;
      pop_idle  = 1'b1;
    end else if (new_full) begin
      issue_op  = OP_REFRESH;
      issue_old = new_q_block;
      issue_new = new_q_block;
      pop_new   = 1'b1;
    end else if (rescan_valid) begin
      issue_op    = OP_REFRESH;
      issue_old   = rescan_index;
      issue_new   = rescan_index;
      take_rescan = 1'b1;
    end else if (vc_valid) begin
      issue_op      = OP_VC;
      issue_old     = ROW_W'(vc_old.block);
      issue_new     = ROW_W'(vc_new.block);
      issue_old_map = vc.old_ppa != PPA_UNMAPPED;
      issue_new_map = vc.new_ppa != PPA_UNMAPPED;
    end else if (ctrl_op_valid) begin
      case (ctrl_op)
        GC_OP_CHECK: issue_op = OP_CHECK;
        GC_OP_MARK: issue_op = OP_MARK;
        GC_OP_PARK: issue_op = OP_PARK;
        default: issue_op = OP_ERASED;
      endcase
      issue_old = ctrl_block;
      issue_new = ctrl_block;
    end else if (new_q_valid) begin
      issue_op  = OP_REFRESH;
      issue_old = new_q_block;
      issue_new = new_q_block;
      pop_new   = 1'b1;
    end
  end

  // Valid, erase and candidate tables with the score pipeline
  anf_gc_counts #(
      .BLOCKS (BLOCKS),
      .SCORE_W(SCORE_W),
      .VICTIMS(VICTIMS)
  ) u_counts (
      .clk(clk),
      .rst_n(rst_n),
      .walking(walking),
      .walk_index(walk_index),
      .issue_op(issue_op),
      .issue_old(issue_old),
      .issue_new(issue_new),
      .issue_old_map(issue_old_map),
      .issue_new_map(issue_new_map),
      .issue_range(!window_read || window_range),
      .issue_data(tbl_wr.data),
      .closed_event(closed_event),
      .closed_event_block(closed_event_block),
      .closed_event_state(closed_event_state),
      .idle_event(idle_event),
      .idle_event_block(idle_event_block),
      .idle_event_state(idle_event_state),
      .reads_entry(reads_entry),
      .weight(weight_q),
      .mark_valid(mark_valid),
      .mark_block(mark_block),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp_data(tbl_rsp_data),
      .check_valid(check_valid),
      .check_cand(check_cand),
      .check_zero(check_zero),
      .check_flagged(check_flagged),
      .check_parked(check_parked),
      .leaf_valid(leaf_valid),
      .leaf_index(leaf_index),
      .leaf_key(leaf_key)
  );

  // Queue superblocks whose codewords needed many corrections
  assign reads_write = (window_write && tbl_wr.table_id == TBL_READ_CNT) || issue_op == OP_ERASED;

  anf_gc_errors #(
      .BLOCKS(BLOCKS)
  ) u_errors (
      .clk(clk),
      .rst_n(rst_n),
      .limit(policy.refresh_error_limit),
      .forget(reads_write),
      .drop_valid(drop_valid),
      .drop_block(drop_block),
      .result_valid(l1_result_valid),
      .result_ready(l1_result_ready),
      .result_block(ROW_W'(l1_ppa.block)),
      .result_errors(l1_result_errors),
      .flag_valid(error_valid),
      .flag_ready(error_ready),
      .flag_block(error_block),
      .flag_live(error_live)
  );

  // Count every array read per superblock
  anf_gc_reads #(
      .BLOCKS (BLOCKS),
      .COUNT_W(GC_READS_W)
  ) u_reads (
      .clk(clk),
      .rst_n(rst_n),
      .clear(walking),
      .clear_index(walk_index),
      .limit(policy.read_disturb_limit),
      .drop_valid(drop_valid),
      .drop_block(drop_block),
      .read_valid(read_valid && init_done),
      .read_ready(read_ready),
      .read_block(ROW_W'(read_ppa.block)),
      .recov_read_valid(recov_read_valid && init_done),
      .recov_read_ready(recov_read_ready),
      .recov_read_block(ROW_W'(recov_ppa.block)),
      .flag_valid(refresh_flag_valid && init_done),
      .flag_block(ROW_W'(refresh_flag)),
      .error_valid(error_valid && init_done),
      .error_ready(error_ready),
      .error_block(error_block),
      .error_live(error_live),
      .no_parity_valid(no_parity_valid && init_done),
      .no_parity_ready(no_parity_ready),
      .no_parity_block(ROW_W'(no_parity_block)),
      .refetch_valid(refetch_fail_valid && init_done),
      .refetch_room(refetch_fail_room),
      .refetch_block(ROW_W'(refetch_fail_block)),
      .window_write(reads_write),
      .window_read((window_read && window_range && tbl_rd.table_id == TBL_READ_CNT)
                   || issue_op == OP_CHECK),
      .window_index(issue_old),
      .window_data(issue_op == OP_ERASED ? '0
                   : {tbl_wr.data[GC_FLAGGED_BIT], tbl_wr.data[GC_READS_W-1:0]}),
      .entry(reads_entry),
      .flagged_valid(flagged_valid),
      .flagged_block(flagged_block)
  );

  // Keep the lowest key at the root
  anf_gc_tree #(
      .LEAVES(BLOCKS),
      .KEY_W (KEY_W)
  ) u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .clear(walking),
      .clear_index(walk_index),
      .leaf_valid(leaf_valid && !walking),
      .leaf_index(leaf_index),
      .leaf_key(leaf_key),
      .root_valid(root_valid),
      .root_key(root_key)
  );

  // Offer the victim
  assign victim_valid = root_valid && !root_key[KEY_W-1];
  assign victim_score = root_key[BLOCK_W+:SCORE_W];
  assign victim_block = root_key[BLOCK_W-1:0];

  // Queue superblocks as their refresh flag is set
  anf_gc_refresh #(
      .BLOCKS(BLOCKS)
  ) u_refresh (
      .clk(clk),
      .rst_n(rst_n),
      .clear(walking),
      .clear_index(walk_index),
      .flag_valid(flagged_valid),
      .flag_block(flagged_block),
      .count(flag_count),
      .pop(flag_pop),
      .pop_block(flag_block),
      .resolve_valid(flag_resolve_valid),
      .resolve_ready(flag_resolve_ready),
      .resolve_keep(flag_resolve_keep),
      .resolve_taken(flag_resolve_taken)
  );

  // Select, relocate, guard and release victims
  anf_gc_ctrl #(
      .BLOCKS(BLOCKS)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .enable(policy.intake_enable),
      .start_free(policy.gc_start_free),
      .stop_free(policy.gc_stop_free),
      .free_count(free_count),
      .tree_valid(victim_valid),
      .tree_block(ROW_W'(victim_block)),
      .flag_count(flag_count),
      .flag_pop(flag_pop),
      .flag_block(flag_block),
      .flag_resolve_valid(flag_resolve_valid),
      .flag_resolve_ready(flag_resolve_ready),
      .flag_resolve_keep(flag_resolve_keep),
      .flag_resolve_taken(flag_resolve_taken),
      .op_valid(ctrl_op_valid),
      .op_ready(ctrl_op_ready),
      .op(ctrl_op),
      .op_block(ctrl_block),
      .check_valid(check_valid),
      .check_cand(check_cand),
      .check_zero(check_zero),
      .check_flagged(check_flagged),
      .check_parked(check_parked),
      .mark_valid(mark_valid),
      .mark_block(mark_block),
      .vc_pending(vc_valid),
      .move_start_valid(move_start_valid),
      .move_start_ready(move_start_ready),
      .move_start_block(move_start_block),
      .move_done_valid(move_done_valid),
      .move_done_ready(move_done_ready),
      .move_done_epoch(move_done_epoch),
      .move_done_resolved(move_done_resolved),
      .advance_valid(advance_valid),
      .advance_ready(advance_ready),
      .advance_done(advance_done),
      .advance_epoch(map_rsp.epoch),
      .epoch_busy(epoch_busy),
      .lookup_valid(lookup_valid),
      .lookup_epoch(lookup_epoch),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_block(release_block),
      .erased_valid(erased_valid),
      .erased_block(erased_block),
      .drop_valid(drop_valid),
      .drop_block(drop_block),
      .status(status)
  );

  // Share the map port with relocation. A request that has been offered
  // stays on the port until it is taken.
  always_comb begin
    advance_req      = '0;
    advance_req.kind = MAP_EPOCH;
  end

  assign pick_advance = map_locked ? map_lock_advance : advance_valid;
  assign map_req_valid = pick_advance || move_map_req_valid;
  assign map_req = pick_advance ? advance_req : move_map_req;
  assign advance_ready = pick_advance && map_req_ready;
  assign move_map_req_ready = !pick_advance && map_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_locked       <= 1'b0;
      map_lock_advance <= 1'b0;
    end else begin
      map_locked       <= map_req_valid && !map_req_ready;
      map_lock_advance <= pick_advance;
    end
  end

  // Steer the results by kind
  assign advance_done = map_rsp_valid && map_rsp.kind == MAP_EPOCH;
  assign move_map_rsp_valid = map_rsp_valid && map_rsp.kind != MAP_EPOCH;
  assign move_map_rsp = map_rsp;
  assign map_rsp_ready = map_rsp.kind == MAP_EPOCH || move_map_rsp_ready;

`ifndef SYNTHESIS
  vc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      vc_valid && !vc_ready |=> vc_valid && $stable(
      vc
  ));
  vc_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      vc_valid |-> (vc.old_ppa == PPA_UNMAPPED || 32'(vc_old.block) < BLOCKS)
      && (vc.new_ppa == PPA_UNMAPPED || 32'(vc_new.block) < BLOCKS));
  read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> 32'(read_ppa.block) < BLOCKS);
  recov_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      recov_read_valid |-> 32'(recov_ppa.block) < BLOCKS);
  l1_result_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_result_valid |-> 32'(l1_ppa.block) < BLOCKS);
  no_parity_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      no_parity_valid |-> 32'(no_parity_block) < BLOCKS);
  one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {pop_closed, pop_idle, pop_new, take_rescan, vc_valid && vc_ready}
  ));
  map_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_req_valid && !map_req_ready |=> map_req_valid && $stable(
      map_req
  ));
  ctrl_op_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_op_valid |-> 32'(ctrl_block) < BLOCKS);
`endif

endmodule
