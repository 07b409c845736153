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
    input logic enable,

    // Queries
    input  logic              [PORTS-1:0] query_valid,
    output logic              [PORTS-1:0] query_ready,
    input  anf_stripe_query_t [PORTS-1:0] query,
    output logic              [PORTS-1:0] info_valid,
    output anf_stripe_info_t  [PORTS-1:0] info,

    // Writes of the frozen-row and superblock tables
    input logic                                     row_write,
    input logic          [  $clog2(CFG.blocks)-1:0] row_write_addr,
    input logic          [CFG.channels*CFG.ces-1:0] row_write_data,
    input logic                                     state_write,
    input logic          [  $clog2(CFG.blocks)-1:0] state_write_addr,
    input anf_sb_entry_t                            state_write_data,

    // Grown-defect table
    input logic             [GROWN_ENTRIES-1:0] grown_used,
    input anf_alloc_grown_t [GROWN_ENTRIES-1:0] grown_entry,

    // Streams
    input logic [STREAMS-1:0][  BLOCK_W-1:0] stream_block,
    input logic [STREAMS-1:0][WRITTEN_W-1:0] stream_written,

    // Open stripes
    input logic        [STREAMS-1:0]           acc_open_valid,
    input logic        [STREAMS-1:0]           acc_open_index,
    input logic        [STREAMS-1:0][WL_W-1:0] acc_open_wordline,
    input logic                                parity_job_valid,
    input anf_stream_e                         parity_job_stream,
    input logic                                parity_job_acc,
    input logic        [  JOB_W-1:0]           parity_job_id,
    input logic                                pass_valid,
    input logic        [  JOB_W-1:0]           pass_job,
    input logic                                member_pass_valid,
    input anf_stream_e                         member_pass_stream,
    input logic                                member_pass_acc,
    input logic        [  DIE_W-1:0]           member_pass_die,
    input logic        [STREAMS-1:0]           parity_done_valid,
    input logic                                parity_done_acc,

    // Stripes left without parity
    input logic                      refetch_fail_valid,
    input anf_stream_e               refetch_fail_stream,
    input logic                      refetch_fail_acc,
    input logic                      seal_valid,
    input logic        [BLOCK_W-1:0] seal_block
);

  localparam int unsigned DIES = CFG.channels * CFG.ces;
  localparam int unsigned DIE_IDX_W = $clog2(DIES);
  localparam int unsigned COUNT_W = $clog2(DIES + 1);
  localparam int unsigned BLOCKS = CFG.blocks;
  localparam int unsigned ROW_W = $clog2(BLOCKS);
  localparam int unsigned PORT_W = (PORTS <= 1) ? 1 : $clog2(PORTS);
  localparam int unsigned MOD_STEPS = 2;
  // WL_W must be a multiple of MOD_STEPS
  localparam int unsigned MOD_STAGES = WL_W / MOD_STEPS;
  localparam int unsigned SELECT_STAGES = DIE_IDX_W;
  localparam int unsigned LOST_IDX_W = $clog2(LOST_ENTRIES);

  // Carried down the pipeline
  typedef struct packed {
    logic [PORT_W-1:0]    port;
    logic [WL_W-1:0]      wordline;
    logic [DIES-1:0]      members;
    logic [DIES-1:0]      xored_out;
    logic                 open;
    logic                 lost;
    logic                 written;
    logic [DIES-1:0]      programmed;
    anf_stream_e          stream;
    logic                 acc;
    logic [COUNT_W-1:0]   count;
    logic [COUNT_W:0]     remainder;
    logic [DIES-1:0]      window;
    logic [DIE_IDX_W-1:0] position;
  } stage_t;

  // Open stripe records, one per stream accumulator
  logic              [      STREAMS-1:0][   ACCS-1:0]              stripe_busy;
  logic              [      STREAMS-1:0][   ACCS-1:0][BLOCK_W-1:0] stripe_block;
  logic              [      STREAMS-1:0][   ACCS-1:0][   WL_W-1:0] stripe_wordline;
  logic              [      STREAMS-1:0][   ACCS-1:0][   DIES-1:0] stripe_programmed;
  logic              [      STREAMS-1:0][   ACCS-1:0]              stripe_job_known;
  logic              [      STREAMS-1:0][   ACCS-1:0][  JOB_W-1:0] stripe_parity_job;
  logic              [      STREAMS-1:0][   ACCS-1:0]              stripe_lost;
  logic              [      STREAMS-1:0][   ACCS-1:0]              stripe_closing;
  logic              [      STREAMS-1:0][   ACCS-1:0]              stripe_marking;

  // Closed stripes without parity
  logic              [ LOST_ENTRIES-1:0]                           lost_used;
  logic              [ LOST_ENTRIES-1:0][BLOCK_W-1:0]              lost_block;
  logic              [ LOST_ENTRIES-1:0][   WL_W-1:0]              lost_wordline;
  logic              [ LOST_ENTRIES-1:0]                           lost_clear;
  logic              [   LOST_IDX_W-1:0]                           lost_free;
  logic                                                            lost_insert;
  logic              [      BLOCK_W-1:0]                           insert_block;
  logic              [         WL_W-1:0]                           insert_wordline;

  // Pipeline
  logic                                                            take;
  logic              [       PORT_W-1:0]                           pick;
  logic              [       PORT_W-1:0]                           last_port;
  logic                                                            a_valid;
  logic              [       PORT_W-1:0]                           a_port;
  anf_stripe_query_t                                               a_query;
  logic              [         DIES-1:0]                           row_read_data;
  anf_sb_entry_t                                                   state_read_data;
  logic                                                            b_valid;
  logic              [       PORT_W-1:0]                           b_port;
  logic              [         WL_W-1:0]                           b_wordline;
  logic              [         DIES-1:0]                           b_frozen;
  logic              [GROWN_ENTRIES-1:0]                           b_excluded;
  logic              [GROWN_ENTRIES-1:0]                           b_xored;
  logic                                                            b_open;
  logic                                                            b_lost;
  logic                                                            b_written;
  logic              [         DIES-1:0]                           b_programmed;
  anf_stream_e                                                     b_stream;
  logic                                                            b_acc;
  logic              [      STREAMS-1:0]                           live;
  logic              [    WRITTEN_W-1:0]                           written_count;
  logic                                                            c_valid;
  stage_t                                                          c_stage;
  logic              [         DIES-1:0]                           excluded_mask;
  logic              [         DIES-1:0]                           xored_mask;
  logic                                                            d_valid;
  stage_t                                                          d_stage;
  logic              [     MOD_STAGES:0]                           mod_valid;
  stage_t            [     MOD_STAGES:0]                           mod_stage;
  logic              [  SELECT_STAGES:0]                           select_valid;
  stage_t            [  SELECT_STAGES:0]                           select_stage;
  // The answer needs the masks, count and position only
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t                                                          out_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                            out_valid;
  logic              [         DIES-1:0]                           parity_bit;
  logic              [         DIES-1:0]                           kept_xored;

  // Keep copies of the frozen rows and superblock entries, written with the tables
  // themselves, so that queries have their own read port
  anf_ram_1r1w #(
      .WIDTH(DIES),
      .DEPTH(BLOCKS)
  ) u_rows (
      .clk       (clk),
      .write     (row_write),
      .write_addr(row_write_addr),
      .write_data(row_write_data),
      .read      (take),
      .read_addr (ROW_W'(query[pick].block)),
      .read_data (row_read_data)
  );

  anf_ram_1r1w #(
      .WIDTH($bits(anf_sb_entry_t)),
      .DEPTH(BLOCKS)
  ) u_states (
      .clk       (clk),
      .write     (state_write),
      .write_addr(state_write_addr),
      .write_data(state_write_data),
      .read      (take),
      .read_addr (ROW_W'(query[pick].block)),
      .read_data (state_read_data)
  );

  // Find the open stripes that close or lose their parity in this cycle
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      for (int a = 0; a < ACCS; a++) begin
        stripe_closing[s][a] = stripe_busy[s][a]
            && ((pass_valid && stripe_job_known[s][a] && pass_job == stripe_parity_job[s][a])
                || (parity_done_valid[s] && parity_done_acc == 1'(a)));
        stripe_marking[s][a] = stripe_busy[s][a]
            && ((refetch_fail_valid && refetch_fail_stream == anf_stream_e'(s)
                 && refetch_fail_acc == 1'(a))
                || (seal_valid && stripe_block[s][a] == seal_block));
      end
    end
  end

  // Track the open stripes of each stream. A stripe closes in the cycle its parity program
  // reports a pass. A failed parity program closes it once its grown defect is recorded.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stripe_busy       <= '0;
      stripe_block      <= '0;
      stripe_wordline   <= '0;
      stripe_programmed <= '0;
      stripe_job_known  <= '0;
      stripe_parity_job <= '0;
      stripe_lost       <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        for (int a = 0; a < ACCS; a++) begin
          if (member_pass_valid && member_pass_stream == anf_stream_e'(s)
              && member_pass_acc == 1'(a)) begin
            stripe_programmed[s][a] <= stripe_programmed[s][a] | (DIES'(1) << member_pass_die);
          end
          if (parity_job_valid && parity_job_stream == anf_stream_e'(s)
              && parity_job_acc == 1'(a)) begin
            stripe_job_known[s][a]  <= 1'b1;
            stripe_parity_job[s][a] <= parity_job_id;
          end
          if (stripe_marking[s][a]) begin
            stripe_lost[s][a] <= 1'b1;
          end
          if (stripe_closing[s][a]) begin
            stripe_busy[s][a] <= 1'b0;
          end
          if (acc_open_valid[s] && acc_open_index[s] == 1'(a)) begin
            stripe_busy[s][a]       <= 1'b1;
            stripe_block[s][a]      <= stream_block[s];
            stripe_wordline[s][a]   <= acc_open_wordline[s];
            stripe_programmed[s][a] <= '0;
            stripe_job_known[s][a]  <= 1'b0;
            stripe_lost[s][a]       <= 1'b0;
          end
        end
      end
    end
  end

  // Pick the stripe that closes without parity and a free entry for it
  always_comb begin
    lost_insert     = 1'b0;
    insert_block    = '0;
    insert_wordline = '0;
    for (int s = 0; s < STREAMS; s++) begin
      for (int a = 0; a < ACCS; a++) begin
        if (stripe_closing[s][a] && (stripe_lost[s][a] || stripe_marking[s][a])) begin
          lost_insert     = 1'b1;
          insert_block    = stripe_block[s][a];
          insert_wordline = stripe_wordline[s][a];
        end
      end
    end
    lost_free = '0;
    for (int i = LOST_ENTRIES - 1; i >= 0; i--) begin
      if (!lost_used[i]) begin
        lost_free = LOST_IDX_W'(i);
      end
    end
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      lost_clear[i] = state_write && state_write_data.state inside {SB_FREE, SB_RETIRED}
          && ROW_W'(lost_block[i]) == state_write_addr;
    end
  end

  // Keep closed stripes without parity until their superblock is erased. When every entry
  // is taken the stripe is not kept, and a rebuild through it fails its CRC check instead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_used     <= '0;
      lost_block    <= '0;
      lost_wordline <= '0;
    end else begin
      lost_used <= lost_used & ~lost_clear;
      if (lost_insert && !lost_used[lost_free]) begin
        lost_used[lost_free]     <= 1'b1;
        lost_block[lost_free]    <= insert_block;
        lost_wordline[lost_free] <= insert_wordline;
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
    take = enable && |query_valid;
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

  // Take the wordline count of a superblock from its stream while the stream holds it
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      live[s] = state_read_data.state == SB_OPEN && state_read_data.stream == anf_stream_e'(s)
          && stream_block[s] == a_query.block;
    end
    written_count = state_read_data.written;
    for (int s = 0; s < STREAMS; s++) begin
      if (live[s]) begin
        written_count = stream_written[s];
      end
    end
  end

  // Match the grown defects and the open stripes
  always_ff @(posedge clk) begin
    b_port     <= a_port;
    b_wordline <= a_query.wordline;
    b_frozen   <= row_read_data;
    b_written  <= WRITTEN_W'(a_query.wordline) < written_count;
    for (int i = 0; i < GROWN_ENTRIES; i++) begin
      b_excluded[i] <= grown_used[i] && grown_entry[i].block == a_query.block
          && a_query.wordline >= grown_entry[i].first_wordline;
      b_xored[i] <= grown_used[i] && grown_entry[i].block == a_query.block
          && a_query.wordline >= grown_entry[i].xor_wordline
          && a_query.wordline < grown_entry[i].first_wordline;
    end
    b_open       <= 1'b0;
    b_lost       <= 1'b0;
    b_programmed <= '0;
    b_stream     <= STREAM_HOST;
    b_acc        <= 1'b0;
    for (int s = 0; s < STREAMS; s++) begin
      for (int a = 0; a < ACCS; a++) begin
        if (stripe_busy[s][a] && stripe_block[s][a] == a_query.block
            && stripe_wordline[s][a] == a_query.wordline) begin
          b_open       <= 1'b1;
          b_lost       <= stripe_lost[s][a];
          b_programmed <= stripe_programmed[s][a];
          b_stream     <= anf_stream_e'(s);
          b_acc        <= 1'(a);
        end
      end
    end
    for (int i = 0; i < LOST_ENTRIES; i++) begin
      if (lost_used[i] && lost_block[i] == a_query.block && lost_wordline[i] == a_query.wordline)
      begin
        b_lost <= 1'b1;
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
    c_stage            <= '0;
    c_stage.port       <= b_port;
    c_stage.wordline   <= b_wordline;
    c_stage.members    <= ~b_frozen & ~excluded_mask;
    c_stage.xored_out  <= ~b_frozen & ~excluded_mask & xored_mask;
    c_stage.open       <= b_open;
    c_stage.lost       <= b_lost;
    c_stage.written    <= b_written;
    c_stage.programmed <= b_programmed;
    c_stage.stream     <= b_stream;
    c_stage.acc        <= b_acc;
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

  // Answer on the port that asked. A stripe whose parity die was XORed out or
  // that was marked lost has no parity, and a stripe of fewer than two members
  // never had one.
  assign out_valid  = select_valid[SELECT_STAGES];
  assign out_stage  = select_stage[SELECT_STAGES];
  assign parity_bit = DIES'(1) << out_stage.position;
  assign kept_xored = out_stage.xored_out & ~parity_bit;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      info_valid[p] = out_valid && out_stage.port == PORT_W'(p);
      info[p].members = DIES_MAX'(out_stage.members);
      info[p].xored_out = DIES_MAX'(kept_xored);
      info[p].parity_die = DIE_W'(out_stage.position);
      info[p].open = out_stage.open;
      info[p].written = out_stage.written;
      info[p].no_parity  = out_stage.count < COUNT_W'(2) || out_stage.xored_out[out_stage.position]
          || out_stage.lost;
      info[p].programmed = DIES_MAX'(out_stage.programmed);
      info[p].stream = out_stage.stream;
      info[p].acc = out_stage.acc;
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
  one_lost_close :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      stripe_closing & (stripe_lost | stripe_marking)
  ));
  refetch_of_open_stripe :
  assert property (@(posedge clk) disable iff (!rst_n)
      refetch_fail_valid |-> stripe_busy[refetch_fail_stream][refetch_fail_acc]);
  pass_of_open_stripe :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_pass_valid |-> stripe_busy[member_pass_stream][member_pass_acc]);
`endif

endmodule
