// Superblock tables

module anf_alloc_sb
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic [BLOCK_W-1:0] host_stall,
    input logic [BLOCK_W-1:0] gc_reserved,
    output logic init_done,
    input logic [STREAMS-1:0] open_valid,
    output logic [STREAMS-1:0] open_ready,
    output logic [STREAMS-1:0] opened_valid,
    output logic [BLOCK_W-1:0] opened_block,
    output logic [CFG.channels*CFG.ces-1:0] opened_bad,
    input logic [STREAMS-1:0] close_valid,
    output logic [STREAMS-1:0] close_ready,
    input logic [STREAMS-1:0][BLOCK_W-1:0] stream_block,
    input logic [STREAMS-1:0][WRITTEN_W-1:0] stream_written,
    input logic grown_valid,
    output logic grown_ready,
    input anf_alloc_grown_t grown,
    output logic grown_full,
    input logic mark_valid,
    output logic mark_ready,
    // Only the table's row bits of the block are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [BLOCK_W-1:0] mark_block,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [DIE_W-1:0] mark_die,
    input logic [BLOCK_W-1:0] lookup_block,
    input logic [DIE_W-1:0] lookup_die,
    input logic [WL_W-1:0] lookup_wordline,
    output logic lookup_hit,
    input logic count_valid,
    output logic count_ready,
    input anf_alloc_count_t count,
    input logic victim_valid,
    output logic victim_ready,
    input logic [BLOCK_W-1:0] victim_block,
    output logic erase_valid,
    input logic erase_ready,
    output anf_erase_job_t erase,
    input logic erase_done_valid,
    output logic erase_done_ready,
    input anf_erase_done_t erase_done,
    input logic tbl_wr_valid,
    input anf_tbl_wr_t tbl_wr,
    input logic tbl_rd_valid,
    input anf_tbl_rd_t tbl_rd,
    output logic tbl_rsp_valid,
    output logic [63:0] tbl_rsp_data,
    output logic [BLOCK_W:0] free_count,
    output logic closed_valid,
    output logic [BLOCK_W-1:0] closed_block,
    output logic closed,
    output logic idle_valid,
    output logic [BLOCK_W-1:0] idle_block,
    output logic idle,
    output logic erased_valid,
    output logic [BLOCK_W-1:0] erased_block,
    output logic row_write,
    output logic [$clog2(CFG.blocks)-1:0] row_write_addr,
    output logic [CFG.channels*CFG.ces-1:0] row_write_data,
    output logic entry_write,
    output logic [$clog2(CFG.blocks)-1:0] entry_write_addr,
    output anf_sb_entry_t entry_write_data,
    output logic [GROWN_ENTRIES-1:0] grown_used,
    output anf_alloc_grown_t [GROWN_ENTRIES-1:0] grown_entry
);

  localparam int unsigned DIES = CFG.channels * CFG.ces;
  localparam int unsigned BLOCKS = CFG.blocks;
  localparam int unsigned ROW_W = $clog2(BLOCKS);
  localparam int unsigned POOL_W = $clog2(BLOCKS + 1);
  localparam int unsigned GROWN_IDX_W = $clog2(GROWN_ENTRIES);
  localparam int unsigned STREAM_BIT = 2;
  localparam int unsigned WRITTEN_LSB = 16;

  // Window decode
  logic                        window_busy;
  logic                        wr_bad;
  logic                        wr_pending;
  logic                        wr_state;
  logic                        wr_grown;
  logic                        rd_ok;
  logic                        rd_bad;
  logic                        rd_pending;
  logic                        rd_state;
  logic                        rd_in_range;
  logic          [       63:0] rsp_grown_data;

  // Init walk
  logic                        walking;
  logic          [  ROW_W-1:0] walk_index;

  // RAM ports
  logic                        bad_write;
  logic          [  ROW_W-1:0] bad_write_addr;
  logic          [   DIES-1:0] bad_write_data;
  logic                        bad_read;
  logic          [  ROW_W-1:0] bad_read_addr;
  logic          [   DIES-1:0] bad_read_data;
  logic                        pending_write;
  logic          [  ROW_W-1:0] pending_write_addr;
  logic          [   DIES-1:0] pending_write_data;
  logic                        pending_read;
  logic          [  ROW_W-1:0] pending_read_addr;
  logic          [   DIES-1:0] pending_read_data;
  logic                        state_write;
  logic          [  ROW_W-1:0] state_write_addr;
  anf_sb_entry_t               state_write_data;
  logic                        state_read;
  logic          [  ROW_W-1:0] state_read_addr;
  anf_sb_entry_t               state_read_data;
  // Pool
  logic                        pool_clear;
  logic                        pool_push;
  logic          [  ROW_W-1:0] pool_push_data;
  logic                        pool_pop;
  logic                        pool_head_valid;
  logic          [  ROW_W-1:0] pool_head;
  logic          [ POOL_W-1:0] pool_count;
  logic                        free_added;
  logic          [ POOL_W-1:0] free_total;

  // Operations
  logic                        op_req;
  logic                        op_grant;
  logic                        op_idle;
  logic                        op_serve;
  logic                        open_ok;
  logic          [STREAMS-1:0] open_allowed;
  logic                        open_pick;
  logic                        close_pick;
  logic          [  ROW_W-1:0] opened_row;
  logic          [  ROW_W-1:0] pending_block;
  logic          [   DIES-1:0] pending_row;
  logic                        pending_update;
  logic                        grown_insert;

  // Grown-defect table
  logic                        grown_clear;
  logic          [   DIES-1:0] grown_dies;

  // Erase
  logic                        erase_read_req;
  logic                        erase_write_req;
  logic                        erase_req;
  logic                        erase_grant;
  logic                        erase_busy;
  logic          [  ROW_W-1:0] erase_block;
  logic          [   DIES-1:0] erase_new_row;
  logic                        erase_retire;
  logic                        erase_merge;
  logic          [   DIES-1:0] erase_merge_row;

  // Rebuild
  logic                        rebuild_clear;
  logic                        rebuild_req;
  logic                        rebuild_grant;
  logic                        rebuild_active;
  logic          [  ROW_W-1:0] rebuild_index;
  logic                        rebuild_push;
  logic          [  ROW_W-1:0] rebuild_push_index;

  // Frozen-row window writes, held until the superblock state is known
  logic          [  ROW_W-1:0] frozen_block;
  logic          [   DIES-1:0] frozen_data;
  logic          [   DIES-1:0] frozen_merged;
  logic                        frozen_read_grant;
  logic                        frozen_write_grant;
  logic                        frozen_busy;
  logic                        frozen_direct;
  logic                        table_access;

  anf_alloc_window #(
      .BLOCKS(BLOCKS)
  ) u_window (
      .init_done(init_done),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .tbl_rd_valid(tbl_rd_valid),
      .tbl_rd(tbl_rd),
      .table_access(table_access),
      .wr_bad(wr_bad),
      .wr_pending(wr_pending),
      .wr_state(wr_state),
      .wr_grown(wr_grown),
      .rd_ok(rd_ok),
      .rd_in_range(rd_in_range),
      .rd_bad(rd_bad),
      .rd_pending(rd_pending),
      .rd_state(rd_state)
  );

  // Grant one internal table user per cycle. The window has no ready, so any table access on it
  // holds every internal user for that cycle.
  assign window_busy = table_access || frozen_busy;
  assign open_allowed[STREAM_HOST] = pool_head_valid
      && (BLOCK_W + 1)'(free_total) > (BLOCK_W + 1)'(host_stall)
      && (BLOCK_W + 1)'(free_total) > (BLOCK_W + 1)'(gc_reserved);
  assign open_allowed[STREAM_GC] = pool_head_valid;
  assign open_ok = |(open_valid & open_allowed) && !rebuild_active;
  assign open_pick = (open_valid[STREAM_GC] && open_allowed[STREAM_GC]) ? STREAM_GC : STREAM_HOST;
  assign erase_req = erase_read_req || (erase_write_req && !rebuild_active);
  assign erase_grant = erase_req && !op_req && !window_busy;
  assign rebuild_grant = rebuild_req && !op_req && !erase_req && !window_busy;

  // Serve grown defects, marks, closes and opens
  anf_alloc_ops #(
      .BLOCKS(BLOCKS),
      .DIES  (DIES)
  ) u_ops (
      .clk(clk),
      .rst_n(rst_n),
      .window_busy(window_busy),
      .open_ok(open_ok),
      .open_pick(open_pick),
      .open_ready(open_ready),
      .opened_valid(opened_valid),
      .opened_block(opened_row),
      .close_valid(close_valid),
      .close_ready(close_ready),
      .close_pick(close_pick),
      .grown_valid(grown_valid),
      .grown_ready(grown_ready),
      .grown_row(ROW_W'(grown.block)),
      .grown_die(grown.die),
      .grown_timeout(grown.timeout),
      .grown_full(grown_full),
      .grown_insert(grown_insert),
      .mark_valid(mark_valid),
      .mark_ready(mark_ready),
      .mark_row(ROW_W'(mark_block)),
      .mark_die(mark_die),
      .pool_head(pool_head),
      .pool_pop(pool_pop),
      .pending_write(pending_write),
      .pending_write_addr(pending_write_addr),
      .pending_write_data(pending_write_data),
      .pending_read_data(pending_read_data),
      .op_req(op_req),
      .op_grant(op_grant),
      .op_idle(op_idle),
      .op_serve(op_serve),
      .pending_update(pending_update),
      .pending_block(pending_block),
      .pending_row(pending_row)
  );

  assign opened_block = BLOCK_W'(opened_row);
  assign opened_bad   = bad_read_data;

  anf_alloc_grown #(
      .CFG(CFG)
  ) u_grown (
      .clk(clk),
      .rst_n(rst_n),
      .insert_valid(grown_insert),
      .insert(grown),
      .full(grown_full),
      .window_write(wr_grown),
      .window_index(GROWN_IDX_W'(tbl_wr.index)),
      .window_data(tbl_wr.data),
      .read_index(GROWN_IDX_W'(tbl_rd.index)),
      .read_data(rsp_grown_data),
      .clear_valid(grown_clear),
      .clear_block(BLOCK_W'(erase_block)),
      .mask_block(BLOCK_W'(erase_block)),
      .mask_dies(grown_dies),
      .lookup_block(lookup_block),
      .lookup_die(lookup_die),
      .lookup_wordline(lookup_wordline),
      .lookup_hit(lookup_hit),
      .used(grown_used),
      .entries(grown_entry)
  );

  // A frozen-row write takes effect only on a FREE or RETIRED superblock. For
  // one that holds data it is ORed into the pending row, or into the row of an
  // erase in progress, so the frozen row changes only at an erase.
  anf_alloc_frozen #(
      .BLOCKS(BLOCKS),
      .DIES  (DIES)
  ) u_frozen (
      .clk(clk),
      .rst_n(rst_n),
      .write_valid(wr_bad),
      .write_block(ROW_W'(tbl_wr.index)),
      .write_row(tbl_wr.data[DIES-1:0]),
      .table_access(table_access),
      .window_write(tbl_wr_valid),
      .op_idle(op_idle),
      .entry_empty(state_read_data.state == SB_FREE || state_read_data.state == SB_RETIRED),
      .pending_row(pending_read_data),
      .read_grant(frozen_read_grant),
      .write_grant(frozen_write_grant),
      .busy(frozen_busy),
      .direct(frozen_direct),
      .block(frozen_block),
      .row(frozen_data),
      .merged_row(frozen_merged)
  );

  // Erase one superblock at a time. A pending-row write that lands while its
  // superblock is erased goes into the new frozen row, because the erase clears
  // the pending row when it ends.
  assign erase_merge = erase_busy && ((frozen_write_grant && !frozen_direct
      && erase_block == frozen_block) || (pending_update && erase_block == pending_block));
  assign erase_merge_row = frozen_write_grant ? frozen_data : pending_row;
  assign grown_clear = erase_grant && erase_write_req;

  anf_alloc_erase #(
      .CFG(CFG)
  ) u_erase (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .victim_valid(victim_valid),
      .victim_ready(victim_ready),
      .victim_block(ROW_W'(victim_block)),
      .read_req(erase_read_req),
      .write_req(erase_write_req),
      .grant(erase_grant),
      .block(erase_block),
      .busy(erase_busy),
      .frozen_row(bad_read_data),
      .pending_row(pending_read_data),
      .grown_dies(grown_dies),
      .merge_valid(erase_merge),
      .merge_row(erase_merge_row),
      .new_row(erase_new_row),
      .retire(erase_retire),
      .erase_valid(erase_valid),
      .erase_ready(erase_ready),
      .erase(erase),
      .erase_done_valid(erase_done_valid),
      .erase_done_ready(erase_done_ready),
      .erase_done(erase_done)
  );

  // Rebuild the free pool from the state table after firmware rewrites it
  anf_alloc_rebuild #(
      .BLOCKS(BLOCKS)
  ) u_rebuild (
      .clk(clk),
      .rst_n(rst_n),
      .state_written(wr_state),
      .start_ok(op_idle && !erase_write_req),
      .grant(rebuild_grant),
      .entry_free(state_read_data.state == SB_FREE),
      .clear(rebuild_clear),
      .read_req(rebuild_req),
      .read_index(rebuild_index),
      .active(rebuild_active),
      .push(rebuild_push),
      .push_index(rebuild_push_index)
  );

  // Clear every table after reset and fill the pool in ascending order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking <= 1'b1;
      walk_index <= '0;
    end else if (walking) begin
      walk_index <= walk_index + 1'b1;
      if (walk_index == ROW_W'(BLOCKS - 1)) begin
        walking <= 1'b0;
      end
    end
  end

  assign init_done = !walking;

  // Steer the RAM ports
  always_comb begin
    bad_write          = 1'b0;
    bad_write_addr     = walk_index;
    bad_write_data     = '0;
    pending_write      = 1'b0;
    pending_write_addr = walk_index;
    pending_write_data = '0;
    state_write        = 1'b0;
    state_write_addr   = walk_index;
    state_write_data   = '0;
    bad_read           = 1'b0;
    bad_read_addr      = ROW_W'(tbl_rd.index);
    pending_read       = 1'b0;
    pending_read_addr  = ROW_W'(tbl_rd.index);
    state_read         = 1'b0;
    state_read_addr    = ROW_W'(tbl_rd.index);
    pool_clear         = rebuild_clear;
    pool_push          = 1'b0;
    pool_push_data     = walk_index;
    if (walking) begin
      bad_write = 1'b1;
      pending_write = 1'b1;
      state_write = 1'b1;
      pool_push = 1'b1;
    end
    if (wr_pending) begin
      pending_write      = 1'b1;
      pending_write_addr = ROW_W'(tbl_wr.index);
      pending_write_data = tbl_wr.data[DIES-1:0];
    end
    if (wr_state) begin
      state_write              = 1'b1;
      state_write_addr         = ROW_W'(tbl_wr.index);
      state_write_data.state   = anf_sb_state_e'(tbl_wr.data[1:0]);
      state_write_data.stream  = anf_stream_e'(tbl_wr.data[STREAM_BIT]);
      state_write_data.written = tbl_wr.data[WRITTEN_LSB+:WRITTEN_W];
    end
    bad_read = rd_bad;
    pending_read = rd_pending;
    state_read = rd_state;
    if (op_serve) begin
      if (grown_valid) begin
        pending_read      = grown_full || grown.timeout;
        pending_read_addr = ROW_W'(grown.block);
      end else if (mark_valid) begin
        pending_read      = 1'b1;
        pending_read_addr = ROW_W'(mark_block);
      end else if (|close_valid) begin
        state_write              = 1'b1;
        state_write_addr         = ROW_W'(stream_block[close_pick]);
        state_write_data.state   = (stream_written[close_pick] == '0) ? SB_RETIRED : SB_CLOSED;
        state_write_data.stream  = anf_stream_e'(close_pick);
        state_write_data.written = stream_written[close_pick];
      end else begin
        bad_read                = 1'b1;
        bad_read_addr           = pool_head;
        state_write             = 1'b1;
        state_write_addr        = pool_head;
        state_write_data.state  = SB_OPEN;
        state_write_data.stream = anf_stream_e'(open_pick);
      end
    end
    if (pending_update) begin
      pending_write      = 1'b1;
      pending_write_addr = pending_block;
      pending_write_data = pending_row;
    end
    if (erase_grant && erase_read_req) begin
      bad_read          = 1'b1;
      bad_read_addr     = erase_block;
      pending_read      = 1'b1;
      pending_read_addr = erase_block;
    end
    if (erase_grant && erase_write_req) begin
      bad_write              = 1'b1;
      bad_write_addr         = erase_block;
      bad_write_data         = erase_new_row;
      pending_write          = 1'b1;
      pending_write_addr     = erase_block;
      pending_write_data     = '0;
      state_write            = 1'b1;
      state_write_addr       = erase_block;
      state_write_data.state = erase_retire ? SB_RETIRED : SB_FREE;
      pool_push              = !erase_retire;
      pool_push_data         = erase_block;
    end
    if (rebuild_grant) begin
      state_read      = 1'b1;
      state_read_addr = rebuild_index;
    end
    if (frozen_read_grant) begin
      state_read        = 1'b1;
      state_read_addr   = frozen_block;
      pending_read      = 1'b1;
      pending_read_addr = frozen_block;
    end
    if (frozen_write_grant && frozen_direct) begin
      bad_write      = 1'b1;
      bad_write_addr = frozen_block;
      bad_write_data = frozen_data;
    end
    if (frozen_write_grant && !frozen_direct) begin
      pending_write      = 1'b1;
      pending_write_addr = frozen_block;
      pending_write_data = frozen_merged;
    end
    if (rebuild_push) begin
      pool_push      = 1'b1;
      pool_push_data = rebuild_push_index;
    end
  end

  anf_ram_1r1w #(
      .WIDTH(DIES),
      .DEPTH(BLOCKS)
  ) u_bad (
      .clk(clk),
      .write(bad_write),
      .write_addr(bad_write_addr),
      .write_data(bad_write_data),
      .read(bad_read),
      .read_addr(bad_read_addr),
      .read_data(bad_read_data)
  );

  anf_ram_1r1w #(
      .WIDTH(DIES),
      .DEPTH(BLOCKS)
  ) u_pending (
      .clk(clk),
      .write(pending_write),
      .write_addr(pending_write_addr),
      .write_data(pending_write_data),
      .read(pending_read),
      .read_addr(pending_read_addr),
      .read_data(pending_read_data)
  );

  anf_ram_1r1w #(
      .WIDTH($bits(anf_sb_entry_t)),
      .DEPTH(BLOCKS)
  ) u_state (
      .clk(clk),
      .write(state_write),
      .write_addr(state_write_addr),
      .write_data(state_write_data),
      .read(state_read),
      .read_addr(state_read_addr),
      .read_data(state_read_data)
  );

  anf_alloc_pool #(
      .WIDTH(ROW_W),
      .DEPTH(BLOCKS)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .clear(pool_clear),
      .push(pool_push),
      .push_data(pool_push_data),
      .pop(pool_pop),
      .head_valid(pool_head_valid),
      .head_data(pool_head),
      .count(pool_count)
  );

  // Count FREE entries apart from the pool, which is partly built while the rebuild walks
  assign free_added = walking || (erase_grant && erase_write_req && !erase_retire);

  anf_alloc_free #(
      .BLOCKS(BLOCKS)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .added(free_added),
      .removed(pool_pop),
      .state_write(state_write),
      .state_write_addr(state_write_addr),
      .state_write_free(state_write_data.state == SB_FREE),
      .window_write(wr_state),
      .window_addr(ROW_W'(tbl_wr.index)),
      .window_free(anf_sb_state_e'(tbl_wr.data[1:0]) == SB_FREE),
      .count(free_total)
  );

  assign free_count = (BLOCK_W + 1)'(free_total);

  anf_alloc_count #(
      .CFG(CFG)
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .walking(walking),
      .walk_index(walk_index),
      .count_valid(count_valid),
      .count_ready(count_ready),
      .count(count),
      .idle_valid(idle_valid),
      .idle_block(idle_block),
      .idle(idle)
  );

  // Report the end of an erase as the superblock leaves it
  assign erased_valid = erase_grant && erase_write_req;
  assign erased_block = BLOCK_W'(erase_block);

  // Report state writes and uncommitted counts reaching or leaving zero
  assign closed_valid = state_write && !walking;
  assign closed_block = BLOCK_W'(state_write_addr);
  assign closed = state_write_data.state == SB_CLOSED;

  // Give the stripe record the table writes
  assign row_write = bad_write;
  assign row_write_addr = bad_write_addr;
  assign row_write_data = bad_write_data;
  assign entry_write = state_write;
  assign entry_write_addr = state_write_addr;
  assign entry_write_data = state_write_data;

  anf_alloc_answer #(
      .CFG(CFG)
  ) u_answer (
      .clk(clk),
      .rst_n(rst_n),
      .rd_ok(rd_ok),
      .rd_in_range(rd_in_range),
      .tbl_rd(tbl_rd),
      .bad_read_data(bad_read_data),
      .pending_read_data(pending_read_data),
      .state_read_data(state_read_data),
      .grown_read_data(rsp_grown_data),
      .stream_block(stream_block),
      .stream_written(stream_written),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp_data(tbl_rsp_data)
  );

`ifndef SYNTHESIS
  pending_merge_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(frozen_write_grant && pending_update));
  one_table_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {op_grant, erase_grant, rebuild_grant}
  ));
  pool_pop_safe :
  assert property (@(posedge clk) disable iff (!rst_n) pool_pop |-> pool_head_valid && !rebuild_active);
  pool_holds_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && !rebuild_active |-> pool_count == free_total);
  victim_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) victim_valid |-> 32'(victim_block) < BLOCKS);
  grown_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      grown_valid |-> 32'(grown.block) < BLOCKS && 32'(grown.die) < DIES);
`endif

endmodule
