// Stripe record query

module anf_alloc_stripe
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter anf_cfg_t    CFG   = ANF_CFG_FULL,
    parameter int unsigned PORTS = 2
) (
    input logic clk,
    input logic rst_n,

    // Queries
    input  logic              [PORTS-1:0] query_valid,
    output logic              [PORTS-1:0] query_ready,
    input  anf_stripe_query_t [PORTS-1:0] query,
    output logic              [PORTS-1:0] info_valid,
    output anf_stripe_info_t  [PORTS-1:0] info,

    // Frozen rows
    input logic                                   opened_valid,
    input logic        [             BLOCK_W-1:0] opened_block,
    input logic        [CFG.channels*CFG.ces-1:0] opened_bad,
    input logic                                   window_valid,
    input anf_tbl_wr_t                            window,

    // Grown defects
    input logic                           grown_valid,
    input anf_alloc_grown_t               grown,
    input logic                           erase_valid,
    input logic             [BLOCK_W-1:0] erase_block,

    // Open stripes of the streams
    input logic [STREAMS-1:0]                acc_open_valid,
    input logic [STREAMS-1:0]                acc_open_index,
    input logic [STREAMS-1:0]                parity_done_valid,
    input logic                              parity_done_acc,
    input logic [STREAMS-1:0]                stream_opened,
    input logic [STREAMS-1:0]                stream_closed,
    input logic [STREAMS-1:0][  BLOCK_W-1:0] stream_block,
    input logic [STREAMS-1:0][WRITTEN_W-1:0] stream_written
);

  localparam int unsigned DIES = CFG.channels * CFG.ces;
  localparam int unsigned DIE_IDX_W = $clog2(DIES);
  localparam int unsigned COUNT_W = $clog2(DIES + 1);
  localparam int unsigned BLOCKS = CFG.blocks;
  localparam int unsigned ROW_W = $clog2(BLOCKS);
  localparam int unsigned ENTRY_W = $clog2(GROWN_ENTRIES);
  localparam int unsigned PORT_W = (PORTS <= 1) ? 1 : $clog2(PORTS);
  localparam int unsigned MOD_STEPS = 2;
  // WL_W must be a multiple of MOD_STEPS
  localparam int unsigned MOD_STAGES = WL_W / MOD_STEPS;
  localparam int unsigned SELECT_STAGES = DIE_IDX_W;
  localparam int unsigned DIE_LSB = 16;
  localparam int unsigned XOR_LSB = 32;
  localparam int unsigned FIRST_LSB = 48;
  localparam int unsigned VALID_BIT = 63;
  localparam int unsigned PENDING_BIT = 12;

  // Carried down the pipeline
  typedef struct packed {
    logic [PORT_W-1:0]    port;
    logic [WL_W-1:0]      wordline;
    logic [DIES-1:0]      members;
    logic [DIES-1:0]      xored_out;
    logic                 open;
    logic                 written;
    logic [COUNT_W-1:0]   count;
    logic [COUNT_W:0]     remainder;
    logic [DIES-1:0]      window;
    logic [DIE_IDX_W-1:0] position;
  } stage_t;

  // Table window writes
  logic                                                         bad_write_valid;
  logic              [        ROW_W-1:0]                        bad_write_block;
  logic                                                         grown_write_valid;
  logic              [      ENTRY_W-1:0]                        grown_write_index;

  // Walk and shadow rows
  logic                                                         walking;
  logic              [        ROW_W-1:0]                        walk_index;
  logic                                                         row_write;
  logic              [        ROW_W-1:0]                        row_write_addr;
  logic              [         DIES-1:0]                        row_write_data;
  logic                                                         bad_pending;
  logic              [        ROW_W-1:0]                        bad_pending_block;
  logic              [         DIES-1:0]                        bad_pending_row;
  logic              [         DIES-1:0]                        row_read_data;

  // Grown defects
  logic              [GROWN_ENTRIES-1:0]                        grown_used;
  anf_alloc_grown_t  [GROWN_ENTRIES-1:0]                        grown_entry;
  logic              [      ENTRY_W-1:0]                        grown_free;

  // Open stripes
  logic              [      STREAMS-1:0]                        holding;
  logic              [      STREAMS-1:0][ACCS-1:0]              stripe_busy;
  logic              [      STREAMS-1:0][ACCS-1:0][BLOCK_W-1:0] stripe_block;
  logic              [      STREAMS-1:0][ACCS-1:0][   WL_W-1:0] stripe_wordline;

  // Pipeline
  logic                                                         take;
  logic              [       PORT_W-1:0]                        pick;
  logic              [       PORT_W-1:0]                        last_port;
  logic                                                         a_valid;
  logic              [       PORT_W-1:0]                        a_port;
  anf_stripe_query_t                                            a_query;
  logic                                                         b_valid;
  logic              [       PORT_W-1:0]                        b_port;
  logic              [         WL_W-1:0]                        b_wordline;
  logic              [         DIES-1:0]                        b_frozen;
  logic              [GROWN_ENTRIES-1:0]                        b_excluded;
  logic              [GROWN_ENTRIES-1:0]                        b_xored;
  logic                                                         b_open;
  logic                                                         b_written;
  logic                                                         c_valid;
  stage_t                                                       c_stage;
  logic              [         DIES-1:0]                        excluded_mask;
  logic              [         DIES-1:0]                        xored_mask;
  logic                                                         d_valid;
  stage_t                                                       d_stage;
  logic              [     MOD_STAGES:0]                        mod_valid;
  stage_t            [     MOD_STAGES:0]                        mod_stage;
  logic              [  SELECT_STAGES:0]                        select_valid;
  stage_t            [  SELECT_STAGES:0]                        select_stage;
  // The answer needs the masks, count and position only
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t                                                       out_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                         out_valid;
  logic              [         DIES-1:0]                        parity_bit;
  logic              [         DIES-1:0]                        kept_xored;

  // Decode frozen-row and grown-defect writes as the superblock table does
  assign bad_write_valid = window_valid && window.table_id == TBL_BAD_DIE
      && !window.index[PENDING_BIT] && window.index[15:PENDING_BIT+1] == '0
      && 32'(window.index[PENDING_BIT-1:0]) < BLOCKS;
  assign bad_write_block = ROW_W'(window.index);
  assign grown_write_valid = window_valid && window.table_id == TBL_GROWN
      && 32'(window.index) < GROWN_ENTRIES;
  assign grown_write_index = ENTRY_W'(window.index);

  // Clear the shadow rows after reset, as the superblock table does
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

  // Hold a window write that meets an open
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_pending       <= 1'b0;
      bad_pending_block <= '0;
      bad_pending_row   <= '0;
    end else begin
      if (bad_write_valid) begin
        bad_pending       <= 1'b1;
        bad_pending_block <= bad_write_block;
        bad_pending_row   <= window.data[DIES-1:0];
      end else if (!walking && !opened_valid) begin
        bad_pending <= 1'b0;
      end
    end
  end

  // The frozen row of a superblock is fixed from its erase to its next erase,
  // so the row seen when a stream opens it holds for all of its data
  always_comb begin
    row_write      = 1'b0;
    row_write_addr = ROW_W'(opened_block);
    row_write_data = opened_bad;
    if (walking) begin
      row_write      = 1'b1;
      row_write_addr = walk_index;
      row_write_data = '0;
    end else if (opened_valid) begin
      row_write = 1'b1;
    end else if (bad_pending) begin
      row_write      = 1'b1;
      row_write_addr = bad_pending_block;
      row_write_data = bad_pending_row;
    end
  end

  anf_ram_1r1w #(
      .WIDTH(DIES),
      .DEPTH(BLOCKS)
  ) frozen_rows (
      .clk       (clk),
      .write     (row_write),
      .write_addr(row_write_addr),
      .write_data(row_write_data),
      .read      (take),
      .read_addr (ROW_W'(query[pick].block)),
      .read_data (row_read_data)
  );

  // Find the lowest free grown-defect entry
  always_comb begin
    grown_free = '0;
    for (int i = GROWN_ENTRIES - 1; i >= 0; i--) begin
      if (!grown_used[i]) begin
        grown_free = ENTRY_W'(i);
      end
    end
  end

  // Mirror the grown-defect table, dropping a superblock's entries at its erase or open
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grown_used  <= '0;
      grown_entry <= '0;
    end else begin
      for (int i = 0; i < GROWN_ENTRIES; i++) begin
        if ((erase_valid && grown_entry[i].block == erase_block)
            || (opened_valid && grown_entry[i].block == opened_block)) begin
          grown_used[i] <= 1'b0;
        end
      end
      if (grown_valid && !(&grown_used)) begin
        grown_used[grown_free]  <= 1'b1;
        grown_entry[grown_free] <= grown;
      end
      if (grown_write_valid) begin
        grown_used[grown_write_index]                 <= window.data[VALID_BIT];
        grown_entry[grown_write_index].block          <= window.data[BLOCK_W-1:0];
        grown_entry[grown_write_index].die            <= window.data[DIE_LSB+:DIE_W];
        grown_entry[grown_write_index].xor_wordline   <= window.data[XOR_LSB+:WL_W];
        grown_entry[grown_write_index].first_wordline <= window.data[FIRST_LSB+:WL_W];
      end
    end
  end

  // Track the stripes each stream has open until their parity programs finish
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holding         <= '0;
      stripe_busy     <= '0;
      stripe_block    <= '0;
      stripe_wordline <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (stream_opened[s]) begin
          holding[s] <= 1'b1;
        end else if (stream_closed[s]) begin
          holding[s] <= 1'b0;
        end
        for (int a = 0; a < ACCS; a++) begin
          if (parity_done_valid[s] && parity_done_acc == 1'(a)) begin
            stripe_busy[s][a] <= 1'b0;
          end
          if (acc_open_valid[s] && acc_open_index[s] == 1'(a)) begin
            stripe_busy[s][a]     <= 1'b1;
            stripe_block[s][a]    <= stream_block[s];
            stripe_wordline[s][a] <= WL_W'(stream_written[s]);
          end
        end
      end
    end
  end

  // Take one query per cycle in turn
  always_comb begin
    pick = last_port;
    for (int step = PORTS; step >= 1; step--) begin
      int unsigned candidate;
      candidate = int'(last_port) + step;
      if (candidate >= PORTS) begin
        candidate = candidate - PORTS;
      end
      if (query_valid[candidate]) begin
        pick = PORT_W'(candidate);
      end
    end
    take = !walking && |query_valid;
    query_ready = '0;
    query_ready[pick] = take;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_port <= PORT_W'(PORTS - 1);
      a_valid   <= 1'b0;
      b_valid   <= 1'b0;
      c_valid   <= 1'b0;
      d_valid   <= 1'b0;
    end else begin
      if (take) begin
        last_port <= pick;
      end
      a_valid <= take;
      b_valid <= a_valid;
      c_valid <= b_valid;
      d_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      a_port  <= pick;
      a_query <= query[pick];
    end
  end

  // Match the grown defects and the open stripes
  always_ff @(posedge clk) begin
    b_port     <= a_port;
    b_wordline <= a_query.wordline;
    b_frozen   <= row_read_data;
    for (int i = 0; i < GROWN_ENTRIES; i++) begin
      b_excluded[i] <= grown_used[i] && grown_entry[i].block == a_query.block
          && a_query.wordline >= grown_entry[i].first_wordline;
      b_xored[i] <= grown_used[i] && grown_entry[i].block == a_query.block
          && a_query.wordline >= grown_entry[i].xor_wordline
          && a_query.wordline < grown_entry[i].first_wordline;
    end
    b_open    <= 1'b0;
    b_written <= 1'b1;
    for (int s = 0; s < STREAMS; s++) begin
      for (int a = 0; a < ACCS; a++) begin
        if (stripe_busy[s][a] && stripe_block[s][a] == a_query.block
            && stripe_wordline[s][a] == a_query.wordline) begin
          b_open <= 1'b1;
        end
      end
      if (holding[s] && stream_block[s] == a_query.block
          && WRITTEN_W'(a_query.wordline) >= stream_written[s]) begin
        b_written <= 1'b0;
      end
    end
  end

  // Fold the matches into die masks
  always_comb begin
    excluded_mask = '0;
    xored_mask    = '0;
    for (int i = 0; i < GROWN_ENTRIES; i++) begin
      if (b_excluded[i]) begin
        excluded_mask = excluded_mask | (DIES'(1) << grown_entry[i].die);
      end
      if (b_xored[i]) begin
        xored_mask = xored_mask | (DIES'(1) << grown_entry[i].die);
      end
    end
  end

  always_ff @(posedge clk) begin
    c_stage           <= '0;
    c_stage.port      <= b_port;
    c_stage.wordline  <= b_wordline;
    c_stage.members   <= ~b_frozen & ~excluded_mask;
    c_stage.xored_out <= ~b_frozen & ~excluded_mask & xored_mask;
    c_stage.open      <= b_open;
    c_stage.written   <= b_written;
  end

  // Count the members
  always_ff @(posedge clk) begin
    d_stage       <= c_stage;
    d_stage.count <= COUNT_W'($countones(c_stage.members));
  end

  // Take wordline mod count, a few remainder steps per stage
  assign mod_valid[0] = d_valid;
  assign mod_stage[0] = d_stage;

  for (genvar m = 0; m < MOD_STAGES; m++) begin : g_mod
    stage_t               next;
    logic   [COUNT_W+1:0] shifted;

    always_comb begin
      next    = mod_stage[m];
      shifted = '0;
      for (int step = 0; step < MOD_STEPS; step++) begin
        shifted = {next.remainder, next.wordline[WL_W-1-m*MOD_STEPS-step]};
        if (shifted >= (COUNT_W + 2)'(next.count)) begin
          shifted = shifted - (COUNT_W + 2)'(next.count);
        end
        next.remainder = shifted[COUNT_W:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mod_valid[m+1] <= 1'b0;
      end else begin
        mod_valid[m+1] <= mod_valid[m];
      end
    end

    always_ff @(posedge clk) begin
      mod_stage[m+1] <= next;
    end
  end

  // Find the member with that index, halving the window per stage
  assign select_valid[0] = mod_valid[MOD_STAGES];

  always_comb begin
    select_stage[0]          = mod_stage[MOD_STAGES];
    select_stage[0].window   = mod_stage[MOD_STAGES].members;
    select_stage[0].position = '0;
  end

  for (genvar level = 0; level < SELECT_STAGES; level++) begin : g_select
    localparam int unsigned HALF = DIES >> (level + 1);
    localparam logic [DIES-1:0] LOWER_HALF = {{(DIES - HALF) {1'b0}}, {HALF{1'b1}}};
    stage_t               next;
    logic   [COUNT_W-1:0] lower_count;

    always_comb begin
      next        = select_stage[level];
      lower_count = COUNT_W'($countones(select_stage[level].window[HALF-1:0]));
      if ((COUNT_W + 1)'(lower_count) <= select_stage[level].remainder) begin
        next.remainder = select_stage[level].remainder - (COUNT_W + 1)'(lower_count);
        next.window = select_stage[level].window >> HALF;
        next.position[DIE_IDX_W-1-level] = 1'b1;
      end else begin
        next.window = select_stage[level].window & LOWER_HALF;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        select_valid[level+1] <= 1'b0;
      end else begin
        select_valid[level+1] <= select_valid[level];
      end
    end

    always_ff @(posedge clk) begin
      select_stage[level+1] <= next;
    end
  end

  // Answer on the port that asked. A stripe whose parity die was XORed out
  // has lost its parity, and a stripe of fewer than two members never had one.
  assign out_valid  = select_valid[SELECT_STAGES];
  assign out_stage  = select_stage[SELECT_STAGES];
  assign parity_bit = DIES'(1) << out_stage.position;
  assign kept_xored = out_stage.xored_out & ~parity_bit;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      info_valid[p]      = out_valid && out_stage.port == PORT_W'(p);
      info[p].members    = DIES_MAX'(out_stage.members);
      info[p].xored_out  = DIES_MAX'(kept_xored);
      info[p].parity_die = DIE_W'(out_stage.position);
      info[p].open       = out_stage.open;
      info[p].written    = out_stage.written;
      info[p].no_parity  = out_stage.count < COUNT_W'(2) || out_stage.xored_out[out_stage.position];
    end
  end

`ifndef SYNTHESIS
  one_query :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(query_ready));
  query_taken :
  assert property (@(posedge clk) disable iff (!rst_n) |query_ready |-> |(query_valid & query_ready));
  parity_is_member :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_stage.count != '0 |-> out_stage.members[out_stage.position]);
  no_window_write_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) bad_write_valid |-> !walking);
`endif

endmodule
