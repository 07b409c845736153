// Garbage collector count tables and victim choice

module anf_gc
  import anf_pkg::*;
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
    /* verilator lint_on UNUSEDSIGNAL */
    // Block numbers keep the full-size width in every build
    /* verilator lint_off UNUSEDSIGNAL */
    input logic closed_valid,
    input logic [BLOCK_W-1:0] closed_block,
    input logic closed,
    input logic idle_valid,
    input logic [BLOCK_W-1:0] idle_block,
    input logic idle,
    /* verilator lint_on UNUSEDSIGNAL */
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
  localparam int unsigned VALID_W = 24;
  localparam int unsigned ERASE_W = 16;
  localparam int unsigned READS_W = 24;
  localparam int unsigned WEAR_W = ERASE_W + 8;
  localparam int unsigned KEY_W = 1 + SCORE_W + BLOCK_W;
  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned NEW_DEPTH = 4;
  localparam int unsigned FLAGGED_BIT = 32;
  localparam int unsigned PARKED_BIT = 33;

  typedef enum logic [3:0] {
    OP_NONE,
    OP_VC,
    OP_REFRESH,
    OP_SET_VALID,
    OP_SET_ERASE,
    OP_SET_PARKED,
    OP_GET_VALID,
    OP_GET_ERASE,
    OP_GET_READS,
    OP_CHECK,
    OP_MARK,
    OP_PARK,
    OP_ERASED
  } op_e;

  // Init walk
  logic                                    walking;
  logic         [    ROW_W-1:0]            walk_index;

  // Window decode
  logic                                    window_write;
  logic                                    window_read;
  logic                                    window_range;

  // Refresh sources
  logic                                    closed_event;
  logic         [    ROW_W-1:0]            closed_event_block;
  logic                                    closed_event_state;
  logic                                    idle_event;
  logic         [    ROW_W-1:0]            idle_event_block;
  logic                                    idle_event_state;
  logic                                    closed_q_valid;
  logic                                    closed_q_ready;
  logic         [    ROW_W-1:0]            closed_q_block;
  logic                                    idle_q_valid;
  logic                                    idle_q_ready;
  logic         [    ROW_W-1:0]            idle_q_block;
  logic                                    new_q_valid;
  logic         [    ROW_W-1:0]            new_q_block;
  logic                                    new_q_push;
  logic         [NEW_DEPTH-1:0]            new_used;
  logic         [NEW_DEPTH-1:0][ROW_W-1:0] new_entry;
  logic         [NEW_DEPTH-1:0]            new_match;
  logic         [NEW_DEPTH-1:0]            new_first_used;
  logic         [NEW_DEPTH-1:0]            new_first_free;
  logic                                    new_full;
  logic         [          7:0]            weight_q;
  logic                                    rescan;
  logic         [    ROW_W-1:0]            rescan_index;
  logic                                    rescan_turn;

  // Issue
  op_e                                     issue_op;
  logic         [    ROW_W-1:0]            issue_old;
  logic         [    ROW_W-1:0]            issue_new;
  logic                                    issue_old_map;
  logic                                    issue_new_map;
  logic                                    pop_closed;
  logic                                    pop_idle;
  logic                                    pop_new;
  logic                                    take_rescan;
  // Only the block of a PPA is used here
  /* verilator lint_off UNUSEDSIGNAL */
  anf_ppa_t                                vc_old;
  anf_ppa_t                                vc_new;
  anf_ppa_t                                read_ppa;
  /* verilator lint_on UNUSEDSIGNAL */

  // Count stage
  op_e                                     m_op;
  logic         [    ROW_W-1:0]            m_old;
  logic         [    ROW_W-1:0]            m_new;
  logic                                    m_old_map;
  logic                                    m_new_map;
  logic                                    m_range;
  logic         [         63:0]            m_data;
  logic         [  VALID_W-1:0]            inc_read_data;
  logic         [  VALID_W-1:0]            inc_copy_read_data;
  logic         [  VALID_W-1:0]            dec_read_data;
  logic         [  ERASE_W-1:0]            erase_read_data;
  logic                                    parked_read_data;
  logic                                    closed_read_data;
  logic                                    idle_read_data;
  logic         [  VALID_W-1:0]            inc_now;
  logic         [  VALID_W-1:0]            inc_copy_now;
  logic         [  VALID_W-1:0]            dec_now;
  logic         [  ERASE_W-1:0]            erase_now;
  logic                                    parked_now;
  logic                                    inc_write;
  logic         [  VALID_W-1:0]            inc_next;
  logic                                    dec_write;
  logic         [  VALID_W-1:0]            dec_next;
  logic         [  VALID_W-1:0]            inc_old;
  logic         [  ERASE_W-1:0]            erase_next;
  logic                                    parked_next;
  logic         [    READS_W:0]            reads_entry;

  // Last writes, for forwarding
  logic                                    inc_last_valid;
  logic         [    ROW_W-1:0]            inc_last_addr;
  logic         [  VALID_W-1:0]            inc_last_data;
  logic                                    dec_last_valid;
  logic         [    ROW_W-1:0]            dec_last_addr;
  logic         [  VALID_W-1:0]            dec_last_data;
  logic                                    erase_last_valid;
  logic         [    ROW_W-1:0]            erase_last_addr;
  logic         [  ERASE_W-1:0]            erase_last_data;
  logic                                    parked_last_valid;
  logic         [    ROW_W-1:0]            parked_last_addr;
  logic                                    parked_last_data;

  // RAM write ports
  logic                                    inc_ram_write;
  logic         [    ROW_W-1:0]            inc_ram_addr;
  logic         [  VALID_W-1:0]            inc_ram_data;
  logic                                    dec_ram_write;
  logic         [    ROW_W-1:0]            dec_ram_addr;
  logic         [  VALID_W-1:0]            dec_ram_data;
  logic                                    erase_ram_write;
  logic         [    ROW_W-1:0]            erase_ram_addr;
  logic         [  ERASE_W-1:0]            erase_ram_data;
  logic                                    parked_ram_write;
  logic         [    ROW_W-1:0]            parked_ram_addr;
  logic                                    parked_ram_data;
  logic                                    closed_ram_write;
  logic         [    ROW_W-1:0]            closed_ram_addr;
  logic                                    closed_ram_data;
  logic                                    idle_ram_write;
  logic         [    ROW_W-1:0]            idle_ram_addr;
  logic                                    idle_ram_data;

  // Score stages
  op_e                                     s_op;
  logic                                    s_leaf;
  logic                                    s_range;
  logic         [    ROW_W-1:0]            s_addr;
  logic         [  VALID_W-1:0]            s_inc;
  logic         [  VALID_W-1:0]            s_dec;
  logic         [         15:0]            s_wear_low;
  logic         [         15:0]            s_wear_high;
  logic                                    s_cand;
  logic         [  ERASE_W-1:0]            s_erase;
  logic                                    s_parked;
  logic         [    READS_W:0]            s_reads;
  logic         [  VALID_W-1:0]            s_valid_count;
  logic         [   WEAR_W-1:0]            s_wear;
  logic         [         63:0]            rsp_data;
  logic                                    t_leaf;
  logic         [    ROW_W-1:0]            t_addr;
  logic         [  VALID_W-1:0]            t_valid_count;
  logic         [   WEAR_W-1:0]            t_wear;
  logic                                    t_cand;
  logic         [  SCORE_W-1:0]            t_score;
  logic         [    KEY_W-1:0]            t_key;
  logic                                    root_valid;
  logic         [    KEY_W-1:0]            root_key;

  // Victim control
  logic                                    ctrl_op_valid;
  logic                                    ctrl_op_ready;
  anf_gc_op_e                              ctrl_op;
  logic         [    ROW_W-1:0]            ctrl_block;
  logic                                    check_valid;
  logic                                    check_cand;
  logic                                    check_zero;
  logic                                    check_flagged;
  logic                                    check_parked;
  logic                                    mark_valid;
  logic         [    ROW_W-1:0]            mark_block;
  logic                                    flagged_valid;
  logic         [    ROW_W-1:0]            flagged_block;
  logic                                    s_zero;

  // Map port sharing
  logic                                    advance_valid;
  logic                                    advance_ready;
  logic                                    advance_done;
  logic                                    pick_advance;
  logic                                    map_locked;
  logic                                    map_lock_advance;
  anf_map_req_t                            advance_req;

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

  // Register allocator events, which leave its RAM outputs late in the cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_event       <= 1'b0;
      closed_event_block <= '0;
      closed_event_state <= 1'b0;
      idle_event         <= 1'b0;
      idle_event_block   <= '0;
      idle_event_state   <= 1'b0;
    end else begin
      closed_event       <= closed_valid;
      closed_event_block <= ROW_W'(closed_block);
      closed_event_state <= closed;
      idle_event         <= idle_valid;
      idle_event_block   <= ROW_W'(idle_block);
      idle_event_state   <= idle;
    end
  end

  // Queue superblock state and commit changes from the allocator
  anf_fifo #(
      .T(logic [ROW_W-1:0]),
      .DEPTH(EVENT_DEPTH)
  ) u_closed_q (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(closed_event && init_done),
      .in_ready(closed_q_ready),
      .in_data(closed_event_block),
      .out_valid(closed_q_valid),
      .out_ready(pop_closed),
      .out_data(closed_q_block),
      .count()
  );

  anf_fifo #(
      .T(logic [ROW_W-1:0]),
      .DEPTH(EVENT_DEPTH)
  ) u_idle_q (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(idle_event && init_done),
      .in_ready(idle_q_ready),
      .in_data(idle_event_block),
      .out_valid(idle_q_valid),
      .out_ready(pop_idle),
      .out_data(idle_q_block),
      .count()
  );

  // Keep the set of new superblocks still to rescore. Updates into a
  // superblock already in the set add nothing, and the set drains when
  // updates pause, so the open superblocks of both streams cost no update
  // slot. Their scores matter only once they are closed, which queues them
  // again.
  assign vc_old   = anf_ppa_t'(vc.old_ppa);
  assign vc_new   = anf_ppa_t'(vc.new_ppa);
  assign read_ppa = anf_ppa_t'(read_req.ppa);

  always_comb begin
    new_first_used = '0;
    new_first_free = '0;
    for (int i = NEW_DEPTH - 1; i >= 0; i--) begin
      new_match[i] = new_used[i] && new_entry[i] == ROW_W'(vc_new.block);
      if (new_used[i]) begin
        new_first_used = NEW_DEPTH'(1) << i;
      end else begin
        new_first_free = NEW_DEPTH'(1) << i;
      end
    end
    new_q_block = '0;
    for (int i = 0; i < NEW_DEPTH; i++) begin
      if (new_first_used[i]) begin
        new_q_block = new_entry[i];
      end
    end
  end

  assign new_q_valid = |new_used;
  assign new_full = &new_used;
  assign new_q_push = vc_valid && vc_ready && vc.new_ppa != PPA_UNMAPPED && !(|new_match);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_used  <= '0;
      new_entry <= '0;
    end else begin
      for (int i = 0; i < NEW_DEPTH; i++) begin
        if (new_q_push && new_first_free[i]) begin
          new_used[i]  <= 1'b1;
          new_entry[i] <= ROW_W'(vc_new.block);
        end
        if (pop_new && new_first_used[i]) begin
          new_used[i] <= 1'b0;
        end
      end
    end
  end

  // Rescore every superblock after a change of the wear weight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_q     <= '0;
      rescan       <= 1'b0;
      rescan_index <= '0;
      rescan_turn  <= 1'b0;
    end else begin
      rescan_turn <= !rescan_turn;
      if (walking) begin
        weight_q <= policy.gc_wear_weight;
      end else if (policy.gc_wear_weight != weight_q) begin
        weight_q     <= policy.gc_wear_weight;
        rescan       <= 1'b1;
        rescan_index <= '0;
      end else if (take_rescan) begin
        rescan_index <= rescan_index + 1'b1;
        if (rescan_index == ROW_W'(BLOCKS - 1)) begin
          rescan <= 1'b0;
        end
      end
    end
  end

  // Pick one operation per cycle. The window has no ready, so it goes first.
  // A rescan takes every other cycle so that updates keep flowing.
  assign vc_ready = init_done && !window_write && !window_read && !closed_q_valid
      && !idle_q_valid && !new_full && !(rescan && rescan_turn);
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
    end else if (rescan && rescan_turn) begin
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_op      <= OP_NONE;
      m_old     <= '0;
      m_new     <= '0;
      m_old_map <= 1'b0;
      m_new_map <= 1'b0;
      m_range   <= 1'b0;
      m_data    <= '0;
    end else begin
      m_op      <= issue_op;
      m_old     <= issue_old;
      m_new     <= issue_new;
      m_old_map <= issue_old_map;
      m_new_map <= issue_new_map;
      m_range   <= !window_read || window_range;
      m_data    <= tbl_wr.data;
    end
  end

  // Read the tables
  anf_ram_1r1w #(
      .WIDTH(VALID_W),
      .DEPTH(BLOCKS)
  ) u_inc (
      .clk(clk),
      .write(inc_ram_write),
      .write_addr(inc_ram_addr),
      .write_data(inc_ram_data),
      .read(issue_op != OP_NONE),
      .read_addr(issue_new),
      .read_data(inc_read_data)
  );

  anf_ram_1r1w #(
      .WIDTH(VALID_W),
      .DEPTH(BLOCKS)
  ) u_inc_copy (
      .clk(clk),
      .write(inc_ram_write),
      .write_addr(inc_ram_addr),
      .write_data(inc_ram_data),
      .read(issue_op != OP_NONE),
      .read_addr(issue_old),
      .read_data(inc_copy_read_data)
  );

  anf_ram_1r1w #(
      .WIDTH(VALID_W),
      .DEPTH(BLOCKS)
  ) u_dec (
      .clk(clk),
      .write(dec_ram_write),
      .write_addr(dec_ram_addr),
      .write_data(dec_ram_data),
      .read(issue_op != OP_NONE),
      .read_addr(issue_old),
      .read_data(dec_read_data)
  );

  anf_ram_1r1w #(
      .WIDTH(ERASE_W),
      .DEPTH(BLOCKS)
  ) u_erase (
      .clk(clk),
      .write(erase_ram_write),
      .write_addr(erase_ram_addr),
      .write_data(erase_ram_data),
      .read(issue_op != OP_NONE),
      .read_addr(issue_old),
      .read_data(erase_read_data)
  );

  anf_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(BLOCKS)
  ) u_parked (
      .clk(clk),
      .write(parked_ram_write),
      .write_addr(parked_ram_addr),
      .write_data(parked_ram_data),
      .read(issue_op != OP_NONE),
      .read_addr(issue_old),
      .read_data(parked_read_data)
  );

  anf_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(BLOCKS)
  ) u_closed (
      .clk(clk),
      .write(closed_ram_write),
      .write_addr(closed_ram_addr),
      .write_data(closed_ram_data),
      .read(issue_op != OP_NONE),
      .read_addr(issue_old),
      .read_data(closed_read_data)
  );

  anf_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(BLOCKS)
  ) u_idle (
      .clk(clk),
      .write(idle_ram_write),
      .write_addr(idle_ram_addr),
      .write_data(idle_ram_data),
      .read(issue_op != OP_NONE),
      .read_addr(issue_old),
      .read_data(idle_read_data)
  );

  // Forward the write made while this operation read
  assign inc_now = (inc_last_valid && inc_last_addr == m_new) ? inc_last_data : inc_read_data;
  assign inc_copy_now = (inc_last_valid && inc_last_addr == m_old) ? inc_last_data
      : inc_copy_read_data;
  assign dec_now = (dec_last_valid && dec_last_addr == m_old) ? dec_last_data : dec_read_data;
  assign erase_now = (erase_last_valid && erase_last_addr == m_old) ? erase_last_data
      : erase_read_data;
  assign parked_now = (parked_last_valid && parked_last_addr == m_old) ? parked_last_data
      : parked_read_data;

  // Count the update
  always_comb begin
    inc_write   = m_op == OP_VC && m_new_map;
    inc_next    = inc_now + 1'b1;
    dec_write   = m_op == OP_VC && m_old_map;
    dec_next    = dec_now + 1'b1;
    erase_next  = erase_now;
    parked_next = parked_now;
    case (m_op)
      OP_SET_VALID: begin
        inc_write = 1'b1;
        inc_next  = m_data[VALID_W-1:0];
        dec_write = 1'b1;
        dec_next  = '0;
      end
      OP_SET_ERASE: erase_next = m_data[ERASE_W-1:0];
      OP_SET_PARKED: parked_next = m_data[PARKED_BIT];
      OP_PARK: parked_next = 1'b1;
      OP_ERASED: begin
        erase_next  = (erase_now == '1) ? erase_now : erase_now + 1'b1;
        parked_next = 1'b0;
      end
      default: ;
    endcase
    inc_old = (inc_write && m_new == m_old) ? inc_next : inc_copy_now;
  end

  // Steer the write ports
  always_comb begin
    inc_ram_write    = inc_write;
    inc_ram_addr     = m_new;
    inc_ram_data     = inc_next;
    dec_ram_write    = dec_write;
    dec_ram_addr     = m_old;
    dec_ram_data     = dec_next;
    erase_ram_write  = m_op == OP_SET_ERASE || m_op == OP_ERASED;
    erase_ram_addr   = m_old;
    erase_ram_data   = erase_next;
    parked_ram_write = m_op == OP_SET_PARKED || m_op == OP_PARK || m_op == OP_ERASED;
    parked_ram_addr  = m_old;
    parked_ram_data  = parked_next;
    closed_ram_write = closed_event;
    closed_ram_addr  = closed_event_block;
    closed_ram_data  = closed_event_state;
    idle_ram_write   = idle_event;
    idle_ram_addr    = idle_event_block;
    idle_ram_data    = idle_event_state;
    if (walking) begin
      inc_ram_write    = 1'b1;
      inc_ram_addr     = walk_index;
      inc_ram_data     = '0;
      dec_ram_write    = 1'b1;
      dec_ram_addr     = walk_index;
      dec_ram_data     = '0;
      erase_ram_write  = 1'b1;
      erase_ram_addr   = walk_index;
      erase_ram_data   = '0;
      parked_ram_write = 1'b1;
      parked_ram_addr  = walk_index;
      parked_ram_data  = 1'b0;
      closed_ram_write = 1'b1;
      closed_ram_addr  = walk_index;
      closed_ram_data  = 1'b0;
      idle_ram_write   = 1'b1;
      idle_ram_addr    = walk_index;
      idle_ram_data    = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_last_valid    <= 1'b0;
      inc_last_addr     <= '0;
      inc_last_data     <= '0;
      dec_last_valid    <= 1'b0;
      dec_last_addr     <= '0;
      dec_last_data     <= '0;
      erase_last_valid  <= 1'b0;
      erase_last_addr   <= '0;
      erase_last_data   <= '0;
      parked_last_valid <= 1'b0;
      parked_last_addr  <= '0;
      parked_last_data  <= 1'b0;
    end else begin
      inc_last_valid    <= inc_ram_write;
      inc_last_addr     <= inc_ram_addr;
      inc_last_data     <= inc_ram_data;
      dec_last_valid    <= dec_ram_write;
      dec_last_addr     <= dec_ram_addr;
      dec_last_data     <= dec_ram_data;
      erase_last_valid  <= erase_ram_write;
      erase_last_addr   <= erase_ram_addr;
      erase_last_data   <= erase_ram_data;
      parked_last_valid <= parked_ram_write;
      parked_last_addr  <= parked_ram_addr;
      parked_last_data  <= parked_ram_data;
    end
  end

  // Count reads per superblock
  anf_gc_reads #(
      .BLOCKS (BLOCKS),
      .COUNT_W(READS_W)
  ) u_reads (
      .clk(clk),
      .rst_n(rst_n),
      .clear(walking),
      .clear_index(walk_index),
      .limit(policy.read_disturb_limit),
      .read_valid(read_valid && init_done),
      .read_block(ROW_W'(read_ppa.block)),
      .flag_valid(refresh_flag_valid && init_done),
      .flag_block(ROW_W'(refresh_flag)),
      .window_write((window_write && tbl_wr.table_id == TBL_READ_CNT) || issue_op == OP_ERASED),
      .window_read((window_read && window_range && tbl_rd.table_id == TBL_READ_CNT)
                   || issue_op == OP_CHECK),
      .window_index(issue_old),
      .window_data(issue_op == OP_ERASED ? '0
                   : {tbl_wr.data[FLAGGED_BIT], tbl_wr.data[READS_W-1:0]}),
      .entry(reads_entry),
      .flagged_valid(flagged_valid),
      .flagged_block(flagged_block)
  );

  // Multiply the erase count by the weight in two halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_op        <= OP_NONE;
      s_leaf      <= 1'b0;
      s_range     <= 1'b0;
      s_addr      <= '0;
      s_inc       <= '0;
      s_dec       <= '0;
      s_wear_low  <= '0;
      s_wear_high <= '0;
      s_cand      <= 1'b0;
      s_erase     <= '0;
      s_parked    <= 1'b0;
      s_reads     <= '0;
    end else begin
      s_op <= m_op;
      s_leaf <= (m_op == OP_VC && m_old_map) || m_op == OP_REFRESH || m_op == OP_SET_VALID
          || m_op == OP_SET_ERASE || m_op == OP_SET_PARKED || m_op == OP_CHECK || m_op == OP_MARK
          || m_op == OP_PARK || m_op == OP_ERASED;
      s_range <= m_range;
      s_addr <= m_old;
      s_inc <= inc_old;
      s_dec <= dec_write ? dec_next : dec_now;
      s_wear_low <= erase_next[7:0] * weight_q;
      s_wear_high <= erase_next[15:8] * weight_q;
      s_cand <= closed_read_data && idle_read_data;
      s_erase <= erase_next;
      s_parked <= parked_next;
      s_reads <= reads_entry;
    end
  end

  assign s_valid_count = s_inc - s_dec;
  assign s_zero = s_inc == s_dec;
  assign s_wear = {s_wear_high, 8'b0} + WEAR_W'(s_wear_low);

  // Answer window reads three cycles after the request
  always_comb begin
    rsp_data = '0;
    case (s_op)
      OP_GET_VALID: rsp_data[VALID_W-1:0] = s_valid_count;
      OP_GET_ERASE: rsp_data[ERASE_W-1:0] = s_erase;
      default: begin
        rsp_data[READS_W-1:0] = s_reads[READS_W-1:0];
        rsp_data[FLAGGED_BIT] = s_reads[READS_W];
        rsp_data[PARKED_BIT]  = s_parked;
      end
    endcase
    if (!s_range) begin
      rsp_data = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp_valid <= 1'b0;
      tbl_rsp_data  <= '0;
    end else begin
      tbl_rsp_valid <= s_op == OP_GET_VALID || s_op == OP_GET_ERASE || s_op == OP_GET_READS;
      tbl_rsp_data  <= rsp_data;
    end
  end

  // Score the superblock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_leaf        <= 1'b0;
      t_addr        <= '0;
      t_valid_count <= '0;
      t_wear        <= '0;
      t_cand        <= 1'b0;
    end else begin
      t_leaf        <= s_leaf;
      t_addr        <= s_addr;
      t_valid_count <= s_valid_count;
      t_wear        <= s_wear;
      t_cand        <= s_cand && (!s_parked || s_zero) && !(mark_valid && s_addr == mark_block);
    end
  end

  // Answer control checks with the state read for them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid   <= 1'b0;
      check_cand    <= 1'b0;
      check_zero    <= 1'b0;
      check_flagged <= 1'b0;
      check_parked  <= 1'b0;
    end else begin
      check_valid   <= s_op == OP_CHECK;
      check_cand    <= s_cand && (!s_parked || s_zero);
      check_zero    <= s_zero;
      check_flagged <= s_reads[READS_W];
      check_parked  <= s_parked;
    end
  end

  assign t_score = SCORE_W'(t_valid_count) + SCORE_W'(t_wear);
  assign t_key   = {!t_cand, t_score, BLOCK_W'(t_addr)};

  anf_gc_tree #(
      .LEAVES(BLOCKS),
      .KEY_W (KEY_W)
  ) u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .clear(walking),
      .clear_index(walk_index),
      .leaf_valid(t_leaf && !walking),
      .leaf_index(t_addr),
      .leaf_key(t_key),
      .root_valid(root_valid),
      .root_key(root_key)
  );

  // Offer the victim
  assign victim_valid = root_valid && !root_key[KEY_W-1];
  assign victim_score = root_key[BLOCK_W+:SCORE_W];
  assign victim_block = root_key[BLOCK_W-1:0];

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
      .flagged_valid(flagged_valid),
      .flagged_block(flagged_block),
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
  no_lost_closed :
  assert property (@(posedge clk) disable iff (!rst_n) closed_event && init_done |-> closed_q_ready);
  no_lost_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle_event && init_done |-> idle_q_ready);
  no_event_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) walking |-> !closed_event && !idle_event);
  no_lost_new :
  assert property (@(posedge clk) disable iff (!rst_n) new_q_push |-> !new_full && !pop_new);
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
  no_valid_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_op == OP_VC && m_old_map |-> inc_copy_now != dec_now || (inc_write && m_new == m_old));
`endif

endmodule
