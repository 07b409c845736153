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
    output logic [BLOCK_W-1:0] erased_block
);

  localparam int unsigned DIES = CFG.channels * CFG.ces;
  localparam int unsigned BLOCKS = CFG.blocks;
  localparam int unsigned ROW_W = $clog2(BLOCKS);
  localparam int unsigned POOL_W = $clog2(BLOCKS + 1);
  localparam int unsigned UNCOMMITTED_W = $clog2(CFG.wordlines * DIES * SLOTS_PER_DIE_WL + 1);
  localparam int unsigned GROWN_IDX_W = $clog2(GROWN_ENTRIES);
  localparam int unsigned PENDING_BIT = 12;
  localparam int unsigned STREAM_BIT = 2;
  localparam int unsigned WRITTEN_LSB = 16;

  typedef enum logic [1:0] {
    OP_IDLE,
    OP_PENDING_DATA,
    OP_PENDING_WRITE
  } op_state_e;

  typedef enum logic [2:0] {
    ERASE_IDLE,
    ERASE_READ,
    ERASE_ROW,
    ERASE_ISSUE,
    ERASE_WAIT,
    ERASE_CHECK,
    ERASE_WRITE
  } erase_state_e;

  typedef enum logic [1:0] {
    REBUILD_IDLE,
    REBUILD_CLEAR,
    REBUILD_READ
  } rebuild_state_e;

  typedef enum logic {
    COUNT_READ,
    COUNT_WRITE
  } count_state_e;

  typedef enum logic [1:0] {
    FROZEN_IDLE,
    FROZEN_READ,
    FROZEN_LATCH,
    FROZEN_WRITE
  } frozen_state_e;

  // Window decode
  logic                                 window_busy;
  logic                                 wr_ok;
  logic                                 wr_bad;
  logic                                 wr_pending;
  logic                                 wr_state;
  logic                                 wr_grown;
  logic                                 rd_ok;
  logic                                 rd_bad;
  logic                                 rd_pending;
  logic                                 rd_state;
  logic                                 rd_in_range;
  logic                                 rsp_stage;
  logic                                 rsp_range;
  anf_table_e                           rsp_table;
  logic                                 rsp_pending;
  logic             [      BLOCK_W-1:0] rsp_block;
  logic             [             63:0] rsp_grown_data;
  logic             [             63:0] rsp_data;
  anf_sb_entry_t                        rsp_entry;

  // Init walk
  logic                                 walking;
  logic             [        ROW_W-1:0] walk_index;

  // RAM ports
  logic                                 bad_write;
  logic             [        ROW_W-1:0] bad_write_addr;
  logic             [         DIES-1:0] bad_write_data;
  logic                                 bad_read;
  logic             [        ROW_W-1:0] bad_read_addr;
  logic             [         DIES-1:0] bad_read_data;
  logic                                 pending_write;
  logic             [        ROW_W-1:0] pending_write_addr;
  logic             [         DIES-1:0] pending_write_data;
  logic                                 pending_read;
  logic             [        ROW_W-1:0] pending_read_addr;
  logic             [         DIES-1:0] pending_read_data;
  logic                                 state_write;
  logic             [        ROW_W-1:0] state_write_addr;
  anf_sb_entry_t                        state_write_data;
  logic                                 state_read;
  logic             [        ROW_W-1:0] state_read_addr;
  anf_sb_entry_t                        state_read_data;
  logic                                 count_write;
  logic             [        ROW_W-1:0] count_write_addr;
  logic             [UNCOMMITTED_W-1:0] count_write_data;
  logic                                 count_read;
  logic             [UNCOMMITTED_W-1:0] count_read_data;

  // Pool
  logic                                 pool_clear;
  logic                                 pool_push;
  logic             [        ROW_W-1:0] pool_push_data;
  logic                                 pool_pop;
  logic                                 pool_head_valid;
  logic             [        ROW_W-1:0] pool_head;
  logic             [       POOL_W-1:0] pool_count;

  // Operations
  op_state_e                            op_state;
  logic                                 op_req;
  logic                                 op_grant;
  logic                                 open_ok;
  logic             [      STREAMS-1:0] open_allowed;
  logic                                 open_pick;
  logic                                 close_pick;
  logic             [      STREAMS-1:0] opened_q;
  logic             [        ROW_W-1:0] opened_block_q;
  logic             [        ROW_W-1:0] pending_block_q;
  logic             [        DIE_W-1:0] pending_die_q;
  logic             [         DIES-1:0] pending_row;
  logic                                 grown_insert;

  // Grown-defect table
  logic                                 grown_clear;
  logic             [         DIES-1:0] grown_dies;

  // Erase
  erase_state_e                         erase_state;
  logic                                 erase_req;
  logic                                 erase_grant;
  logic             [        ROW_W-1:0] erase_block;
  logic             [         DIES-1:0] erase_row;
  logic             [         DIES-1:0] erase_left;
  logic             [         DIES-1:0] erase_outstanding;
  logic             [         DIES-1:0] erase_failed;
  logic             [         DIES-1:0] erase_done_bit;
  logic             [         DIES-1:0] erase_issue_bit;
  logic             [         DIES-1:0] erase_good;
  logic                                 erase_retire;

  // Rebuild
  rebuild_state_e                       rebuild_state;
  logic                                 rebuild_pending;
  logic                                 rebuild_req;
  logic                                 rebuild_grant;
  logic                                 rebuild_active;
  logic             [        ROW_W-1:0] rebuild_index;
  logic                                 rebuild_check;
  logic             [        ROW_W-1:0] rebuild_check_index;

  // Frozen-row window writes, held until the superblock state is known
  frozen_state_e                        frozen_state;
  logic             [        ROW_W-1:0] frozen_block;
  logic             [         DIES-1:0] frozen_data;
  logic                                 frozen_read_grant;
  logic                                 frozen_write_grant;
  logic                                 frozen_busy;
  logic                                 frozen_direct;
  logic                                 frozen_erasing;
  logic             [         DIES-1:0] frozen_pending;
  logic                                 table_access;

  // Uncommitted counts
  count_state_e                         count_state;
  anf_alloc_count_t                     count_q;
  logic             [UNCOMMITTED_W-1:0] count_value;

  function automatic logic [$clog2(DIES)-1:0] lowest(logic [DIES-1:0] mask);
    logic [$clog2(DIES)-1:0] found;
    found = '0;
    for (int i = DIES - 1; i >= 0; i--) begin
      if (mask[i]) begin
        found = ($clog2(DIES))'(i);
      end
    end
    return found;
  endfunction

  function automatic logic is_mine(anf_table_e table_id);
    return table_id == TBL_BAD_DIE || table_id == TBL_SB_STATE || table_id == TBL_GROWN;
  endfunction

  function automatic logic in_range(anf_table_e table_id, logic [15:0] index);
    case (table_id)
      TBL_BAD_DIE: return 32'(index[PENDING_BIT-1:0]) < BLOCKS && index[15:PENDING_BIT+1] == '0;
      TBL_SB_STATE: return 32'(index) < BLOCKS;
      default: return 32'(index) < GROWN_ENTRIES;
    endcase
  endfunction

  // Decode the table window
  assign wr_ok = tbl_wr_valid && init_done && is_mine(
      tbl_wr.table_id
  ) && in_range(
      tbl_wr.table_id, tbl_wr.index
  );
  assign wr_bad = wr_ok && tbl_wr.table_id == TBL_BAD_DIE && !tbl_wr.index[PENDING_BIT];
  assign table_access = tbl_wr_valid || tbl_rd_valid || !init_done;
  assign wr_pending = wr_ok && tbl_wr.table_id == TBL_BAD_DIE && tbl_wr.index[PENDING_BIT];
  assign wr_state = wr_ok && tbl_wr.table_id == TBL_SB_STATE;
  assign wr_grown = wr_ok && tbl_wr.table_id == TBL_GROWN;
  assign rd_ok = tbl_rd_valid && init_done && is_mine(tbl_rd.table_id);
  assign rd_in_range = in_range(tbl_rd.table_id, tbl_rd.index);
  assign rd_bad = rd_ok && rd_in_range && tbl_rd.table_id == TBL_BAD_DIE
      && !tbl_rd.index[PENDING_BIT];
  assign rd_pending = rd_ok && rd_in_range && tbl_rd.table_id == TBL_BAD_DIE
      && tbl_rd.index[PENDING_BIT];
  assign rd_state = rd_ok && rd_in_range && tbl_rd.table_id == TBL_SB_STATE;

  // Grant one internal table user per cycle. The window has no ready, so any table access on it
  // holds every internal user for that cycle.
  assign window_busy = table_access || frozen_busy;
  assign open_allowed[STREAM_HOST] = pool_head_valid
      && (BLOCK_W + 1)'(pool_count) > (BLOCK_W + 1)'(host_stall)
      && (BLOCK_W + 1)'(pool_count) > (BLOCK_W + 1)'(gc_reserved);
  assign open_allowed[STREAM_GC] = pool_head_valid;
  assign open_ok = |(open_valid & open_allowed) && !rebuild_active;
  assign close_pick = close_valid[STREAM_HOST] ? STREAM_HOST : STREAM_GC;
  assign open_pick = (open_valid[STREAM_GC] && open_allowed[STREAM_GC]) ? STREAM_GC : STREAM_HOST;
  assign op_req = (op_state == OP_IDLE) ? (grown_valid || |close_valid || open_ok)
      : (op_state == OP_PENDING_WRITE);
  assign op_grant = op_req && !window_busy;
  assign erase_req = erase_state == ERASE_READ || (erase_state == ERASE_WRITE && !rebuild_active);
  assign erase_grant = erase_req && !op_req && !window_busy;
  assign rebuild_req = rebuild_state == REBUILD_READ;
  assign rebuild_grant = rebuild_req && !op_req && !erase_req && !window_busy;
  assign rebuild_active = rebuild_state != REBUILD_IDLE || rebuild_pending || rebuild_check;

  // Serve operations, grown defects first
  always_comb begin
    grown_ready  = 1'b0;
    grown_insert = 1'b0;
    close_ready  = '0;
    open_ready   = '0;
    pool_pop     = 1'b0;
    if (op_grant && op_state == OP_IDLE) begin
      if (grown_valid) begin
        grown_ready  = 1'b1;
        grown_insert = !grown_full;
      end else if (|close_valid) begin
        close_ready[close_pick] = 1'b1;
      end else begin
        open_ready[open_pick] = 1'b1;
        pool_pop = 1'b1;
      end
    end
  end

  // A failure that finds the grown-defect table full is kept in the pending row
  // instead. A die timeout goes into the pending row as well.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_state        <= OP_IDLE;
      opened_q        <= '0;
      opened_block_q  <= '0;
      pending_block_q <= '0;
      pending_die_q   <= '0;
      pending_row     <= '0;
    end else begin
      opened_q <= open_ready;
      if (pool_pop) begin
        opened_block_q <= pool_head;
      end
      case (op_state)
        OP_IDLE: begin
          if (grown_ready && (grown_full || grown.timeout)) begin
            pending_block_q <= ROW_W'(grown.block);
            pending_die_q   <= grown.die;
            op_state        <= OP_PENDING_DATA;
          end
        end
        OP_PENDING_DATA: begin
          pending_row <= pending_read_data | (DIES'(1) << pending_die_q);
          op_state    <= OP_PENDING_WRITE;
        end
        OP_PENDING_WRITE: begin
          if (op_grant) begin
            op_state <= OP_IDLE;
          end
        end
        default: op_state <= OP_IDLE;
      endcase
    end
  end

  assign opened_valid = opened_q;
  assign opened_block = BLOCK_W'(opened_block_q);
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
      .lookup_hit(lookup_hit)
  );

  // A frozen-row write takes effect only on a FREE or RETIRED superblock. For
  // one that holds data it is ORed into the pending row, or into the row of an
  // erase in progress, so the frozen row changes only at an erase. The state
  // read and the row write hold every other table user, so no open can take
  // the row in between.
  assign frozen_read_grant = frozen_state == FROZEN_READ && !table_access && op_state == OP_IDLE;
  assign frozen_write_grant = frozen_state == FROZEN_WRITE && !tbl_wr_valid;
  assign frozen_busy = frozen_read_grant || frozen_state == FROZEN_LATCH
      || frozen_state == FROZEN_WRITE;
  assign frozen_erasing = erase_state != ERASE_IDLE && erase_state != ERASE_READ
      && erase_block == frozen_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_state   <= FROZEN_IDLE;
      frozen_block   <= '0;
      frozen_data    <= '0;
      frozen_direct  <= 1'b0;
      frozen_pending <= '0;
    end else begin
      case (frozen_state)
        FROZEN_IDLE: begin
          if (wr_bad) begin
            frozen_block <= ROW_W'(tbl_wr.index);
            frozen_data  <= tbl_wr.data[DIES-1:0];
            frozen_state <= FROZEN_READ;
          end
        end
        FROZEN_READ: begin
          if (frozen_read_grant) begin
            frozen_state <= FROZEN_LATCH;
          end
        end
        FROZEN_LATCH: begin
          frozen_direct  <= state_read_data.state == SB_FREE || state_read_data.state == SB_RETIRED;
          frozen_pending <= pending_read_data;
          frozen_state   <= FROZEN_WRITE;
        end
        FROZEN_WRITE: begin
          if (frozen_write_grant) begin
            frozen_state <= FROZEN_IDLE;
          end
        end
        default: frozen_state <= FROZEN_IDLE;
      endcase
    end
  end

  // Erase every die that stays good, one superblock at a time
  assign victim_ready = init_done && erase_state == ERASE_IDLE;
  assign erase_issue_bit = DIES'(1) << lowest(erase_left);
  assign erase_done_bit = erase_done_valid ? DIES'(1) << erase_done.die : '0;
  assign erase_good = ~(erase_row | erase_failed);
  assign erase_valid = erase_state == ERASE_ISSUE && |erase_left;
  assign erase.die = DIE_W'(lowest(erase_left));
  assign erase.block = BLOCK_W'(erase_block);
  assign erase_done_ready = init_done;
  assign grown_clear = erase_grant && erase_state == ERASE_WRITE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erase_state       <= ERASE_IDLE;
      erase_block       <= '0;
      erase_row         <= '0;
      erase_left        <= '0;
      erase_outstanding <= '0;
      erase_failed      <= '0;
      erase_retire      <= 1'b0;
    end else begin
      if (erase_done_valid) begin
        erase_outstanding <= erase_outstanding & ~erase_done_bit;
        if (!erase_done.pass) begin
          erase_failed <= erase_failed | erase_done_bit;
        end
      end
      case (erase_state)
        ERASE_IDLE: begin
          if (victim_valid && victim_ready) begin
            erase_block <= ROW_W'(victim_block);
            erase_state <= ERASE_READ;
          end
        end
        ERASE_READ: begin
          if (erase_grant) begin
            erase_state <= ERASE_ROW;
          end
        end
        ERASE_ROW: begin
          erase_row    <= bad_read_data | pending_read_data | grown_dies;
          erase_left   <= ~(bad_read_data | pending_read_data | grown_dies);
          erase_failed <= '0;
          erase_state  <= ERASE_ISSUE;
        end
        ERASE_ISSUE: begin
          if (erase_left == '0) begin
            erase_state <= ERASE_WAIT;
          end else if (erase_ready) begin
            erase_left        <= erase_left & ~erase_issue_bit;
            erase_outstanding <= (erase_outstanding & ~erase_done_bit) | erase_issue_bit;
          end
        end
        ERASE_WAIT: begin
          if (erase_outstanding == '0) begin
            erase_state <= ERASE_CHECK;
          end
        end
        // Retire a superblock left with fewer than two good dies
        ERASE_CHECK: begin
          erase_retire <= (erase_good & (erase_good - 1'b1)) == '0;
          erase_state  <= ERASE_WRITE;
        end
        ERASE_WRITE: begin
          if (erase_grant) begin
            erase_state <= ERASE_IDLE;
          end
        end
        default: erase_state <= ERASE_IDLE;
      endcase
      if (frozen_write_grant && !frozen_direct && frozen_erasing) begin
        erase_row <= erase_row | frozen_data;
      end
    end
  end

  // Rebuild the free pool from the state table after firmware rewrites it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_state       <= REBUILD_IDLE;
      rebuild_pending     <= 1'b0;
      rebuild_index       <= '0;
      rebuild_check       <= 1'b0;
      rebuild_check_index <= '0;
    end else begin
      rebuild_check       <= rebuild_grant;
      rebuild_check_index <= rebuild_index;
      if (wr_state) begin
        rebuild_pending <= 1'b1;
      end else if (rebuild_state == REBUILD_CLEAR) begin
        rebuild_pending <= 1'b0;
      end
      case (rebuild_state)
        REBUILD_IDLE: begin
          if (rebuild_pending && op_state == OP_IDLE && erase_state != ERASE_WRITE) begin
            rebuild_state <= REBUILD_CLEAR;
          end
        end
        REBUILD_CLEAR: begin
          rebuild_index <= '0;
          rebuild_state <= REBUILD_READ;
        end
        REBUILD_READ: begin
          if (rebuild_pending) begin
            rebuild_state <= REBUILD_IDLE;
          end else if (rebuild_grant) begin
            rebuild_index <= rebuild_index + 1'b1;
            if (rebuild_index == ROW_W'(BLOCKS - 1)) begin
              rebuild_state <= REBUILD_IDLE;
            end
          end
        end
        default: rebuild_state <= REBUILD_IDLE;
      endcase
    end
  end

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
    pool_clear         = rebuild_state == REBUILD_CLEAR;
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
    if (op_grant && op_state == OP_IDLE) begin
      if (grown_valid) begin
        pending_read      = grown_full || grown.timeout;
        pending_read_addr = ROW_W'(grown.block);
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
    if (op_grant && op_state == OP_PENDING_WRITE) begin
      pending_write      = 1'b1;
      pending_write_addr = pending_block_q;
      pending_write_data = pending_row;
    end
    if (erase_grant && erase_state == ERASE_READ) begin
      bad_read          = 1'b1;
      bad_read_addr     = erase_block;
      pending_read      = 1'b1;
      pending_read_addr = erase_block;
    end
    if (erase_grant && erase_state == ERASE_WRITE) begin
      bad_write              = 1'b1;
      bad_write_addr         = erase_block;
      bad_write_data         = erase_row | erase_failed;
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
      pending_write_data = frozen_pending | frozen_data;
    end
    if (rebuild_check && state_read_data.state == SB_FREE) begin
      pool_push      = 1'b1;
      pool_push_data = rebuild_check_index;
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

  assign free_count = (BLOCK_W + 1)'(pool_count);

  // Update uncommitted counts, read then write
  assign count_ready = count_state == COUNT_READ && init_done;
  assign count_value = count_q.decrement ? count_read_data - UNCOMMITTED_W'(count_q.amount)
      : count_read_data + UNCOMMITTED_W'(count_q.amount);
  assign count_read = count_valid && count_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_state <= COUNT_READ;
      count_q     <= '0;
    end else begin
      case (count_state)
        COUNT_READ: begin
          if (count_read) begin
            count_q     <= count;
            count_state <= COUNT_WRITE;
          end
        end
        default: count_state <= COUNT_READ;
      endcase
    end
  end

  assign count_write = walking || count_state == COUNT_WRITE;
  assign count_write_addr = walking ? walk_index : ROW_W'(count_q.block);
  assign count_write_data = walking ? '0 : count_value;

  anf_ram_1r1w #(
      .WIDTH(UNCOMMITTED_W),
      .DEPTH(BLOCKS)
  ) u_uncommitted (
      .clk(clk),
      .write(count_write),
      .write_addr(count_write_addr),
      .write_data(count_write_data),
      .read(count_read),
      .read_addr(ROW_W'(count.block)),
      .read_data(count_read_data)
  );

  // Report the end of an erase as the superblock leaves it
  assign erased_valid = erase_grant && erase_state == ERASE_WRITE;
  assign erased_block = BLOCK_W'(erase_block);

  // Report state writes and uncommitted counts reaching or leaving zero
  assign closed_valid = state_write && !walking;
  assign closed_block = BLOCK_W'(state_write_addr);
  assign closed = state_write_data.state == SB_CLOSED;
  assign idle_valid = count_write && !walking && ((count_read_data == '0) != (count_value == '0));
  assign idle_block = count_q.block;
  assign idle = count_value == '0;

  // Show the live wordline count of an open superblock
  always_comb begin
    rsp_entry = state_read_data;
    if (state_read_data.state == SB_OPEN && stream_block[state_read_data.stream] == rsp_block) begin
      rsp_entry.written = stream_written[state_read_data.stream];
    end
  end

  // Answer table reads two cycles later
  always_comb begin
    rsp_data = '0;
    case (rsp_table)
      TBL_BAD_DIE: begin
        rsp_data[DIES-1:0] = rsp_pending ? pending_read_data : bad_read_data;
      end
      TBL_SB_STATE: begin
        rsp_data[1:0] = rsp_entry.state;
        rsp_data[STREAM_BIT] = rsp_entry.stream;
        rsp_data[WRITTEN_LSB+:WRITTEN_W] = rsp_entry.written;
      end
      default: begin
        rsp_data = rsp_grown_data;
      end
    endcase
    if (!rsp_range) begin
      rsp_data = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_stage     <= 1'b0;
      rsp_range     <= 1'b0;
      rsp_table     <= TBL_BAD_DIE;
      rsp_pending   <= 1'b0;
      rsp_block     <= '0;
      tbl_rsp_valid <= 1'b0;
      tbl_rsp_data  <= '0;
    end else begin
      rsp_stage     <= rd_ok;
      rsp_range     <= rd_in_range;
      rsp_table     <= tbl_rd.table_id;
      rsp_pending   <= tbl_rd.index[PENDING_BIT];
      rsp_block     <= BLOCK_W'(tbl_rd.index);
      tbl_rsp_valid <= rsp_stage;
      tbl_rsp_data  <= rsp_data;
    end
  end

`ifndef SYNTHESIS
  erase_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      erase_valid && !erase_ready |=> erase_valid && $stable(
      erase
  ));
  erase_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      erase_done_valid |-> (erase_outstanding & erase_done_bit) != '0
      && erase_done.block == BLOCK_W'(erase_block));
  count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_state == COUNT_WRITE && count_q.decrement |-> count_read_data >= UNCOMMITTED_W'(count_q.amount));
  frozen_not_in_erase_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      frozen_write_grant |-> erase_state != ERASE_ROW);
  frozen_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) wr_bad |-> frozen_state == FROZEN_IDLE);
  one_table_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {op_grant, erase_grant, rebuild_grant}
  ));
  pool_pop_safe :
  assert property (@(posedge clk) disable iff (!rst_n) pool_pop |-> pool_head_valid && !rebuild_active);
  victim_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) victim_valid |-> 32'(victim_block) < BLOCKS);
  grown_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      grown_valid |-> 32'(grown.block) < BLOCKS && 32'(grown.die) < DIES);
`endif

endmodule
