// GC read counts

module anf_gc_reads
  import anf_pkg::*;
  import anf_gc_pkg::*;
#(
    parameter int unsigned BLOCKS  = 4096,
    parameter int unsigned COUNT_W = 24
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [$clog2(BLOCKS)-1:0] clear_index,
    input logic [TIMER_W-1:0] limit,
    input logic drop_valid,
    input logic [$clog2(BLOCKS)-1:0] drop_block,
    input logic read_valid,
    output logic read_ready,
    input logic [$clog2(BLOCKS)-1:0] read_block,
    input logic recov_read_valid,
    output logic recov_read_ready,
    input logic [$clog2(BLOCKS)-1:0] recov_read_block,
    input logic flag_valid,
    input logic [$clog2(BLOCKS)-1:0] flag_block,
    input logic error_valid,
    output logic error_ready,
    input logic [$clog2(BLOCKS)-1:0] error_block,
    input logic error_live,
    input logic no_parity_valid,
    output logic no_parity_ready,
    input logic [$clog2(BLOCKS)-1:0] no_parity_block,
    input logic refetch_valid,
    output logic refetch_room,
    input logic [$clog2(BLOCKS)-1:0] refetch_block,
    input logic window_write,
    input logic window_read,
    input logic [$clog2(BLOCKS)-1:0] window_index,
    input logic [COUNT_W:0] window_data,
    output logic [COUNT_W:0] entry,
    output logic flagged_valid,
    output logic [$clog2(BLOCKS)-1:0] flagged_block
);

  localparam int unsigned ROW_W = $clog2(BLOCKS);
  localparam int unsigned HOST_DEPTH = 16;
  localparam int unsigned RECOV_DEPTH = 8;
  localparam int unsigned FLAG_DEPTH = 4;
  localparam int unsigned SUM_W = GC_AMOUNT_W + 1;

  // Entry is {flagged, count}
  localparam int unsigned ENTRY_W = COUNT_W + 1;

  typedef enum logic [2:0] {
    RD_NONE,
    RD_COUNT,
    RD_FLAG,
    RD_WRITE,
    RD_READ
  } read_op_e;

  logic                       host_staged;
  logic     [      ROW_W-1:0] host_staged_block;
  logic                       host_spare;
  logic                       host_valid;
  logic                       host_ready;
  logic                       host_take;
  logic     [      ROW_W-1:0] host_block;
  logic     [GC_AMOUNT_W-1:0] host_amount;
  logic                       recov_valid;
  logic                       recov_ready;
  logic                       recov_take;
  logic     [      ROW_W-1:0] recov_block;
  logic     [GC_AMOUNT_W-1:0] recov_amount;
  logic                       recov_crowded;
  logic                       recov_turn;
  logic                       flag_q_valid;
  logic                       flag_q_ready;
  logic     [      ROW_W-1:0] flag_q_block;
  logic                       flag_q_live;
  logic                       flag_q_take;
  read_op_e                   issue_op;
  logic     [      ROW_W-1:0] issue_addr;
  logic     [      SUM_W-1:0] issue_amount;
  logic     [    COUNT_W+1:0] host_threshold;
  logic     [    COUNT_W+1:0] recov_threshold;
  logic     [    COUNT_W+1:0] both_threshold;
  logic     [    COUNT_W+1:0] issue_threshold;
  read_op_e                   held_op;
  logic     [      ROW_W-1:0] held_addr;
  logic     [      COUNT_W:0] held_data;
  logic     [      SUM_W-1:0] held_amount;
  logic     [    COUNT_W+1:0] held_threshold;
  logic                       ram_write;
  logic     [      ROW_W-1:0] ram_write_addr;
  logic     [    ENTRY_W-1:0] ram_write_data;
  logic     [    ENTRY_W-1:0] ram_read_data;
  logic                       last_valid;
  logic     [      ROW_W-1:0] last_addr;
  logic     [    ENTRY_W-1:0] last_data;
  logic     [    ENTRY_W-1:0] current;
  logic     [      COUNT_W:0] sum;
  logic     [    COUNT_W-1:0] counted;
  logic                       reached;
  logic     [    TIMER_W-1:0] limit_q;
  logic                       refetch_held;
  logic                       refetch_take;
  logic     [      ROW_W-1:0] refetch_held_block;

  // Register host and GC reads ahead of their tally. The read handshake comes
  // late from the die scheduler's intake, and the tally's merge and entry
  // write would not fit behind it in one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_staged       <= 1'b0;
      host_staged_block <= '0;
    end else begin
      host_staged       <= read_valid;
      host_staged_block <= read_block;
    end
  end

  // Tally host and GC reads, and recovery reads, which can arrive together
  anf_gc_tally #(
      .BLOCKS(BLOCKS),
      .DEPTH (HOST_DEPTH)
  ) u_host_tally (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(host_staged),
      .in_ready(host_ready),
      .in_block(host_staged_block),
      .out_valid(host_valid),
      .out_ready(host_take),
      .out_block(host_block),
      .out_amount(host_amount),
      .crowded(),
      .spare(host_spare)
  );

  anf_gc_tally #(
      .BLOCKS(BLOCKS),
      .DEPTH (RECOV_DEPTH)
  ) u_recov_tally (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(recov_read_valid),
      .in_ready(recov_ready),
      .in_block(recov_read_block),
      .out_valid(recov_valid),
      .out_ready(recov_take),
      .out_block(recov_block),
      .out_amount(recov_amount),
      .crowded(recov_crowded),
      .spare()
  );

  // Keep room for the staged read as well as the next one
  assign read_ready = host_staged ? host_spare : host_ready;
  assign recov_read_ready = recov_ready;

  // Queue refresh flags from recovery, which has no ready
  anf_gc_flags #(
      .BLOCKS(BLOCKS),
      .DEPTH (FLAG_DEPTH)
  ) u_flag_queue (
      .clk(clk),
      .rst_n(rst_n),
      .drop_valid(drop_valid),
      .drop_block(drop_block),
      .in_valid(flag_valid),
      .in_ready(flag_q_ready),
      .in_block(flag_block),
      .out_valid(flag_q_valid),
      .out_ready(flag_q_take || !flag_q_live),
      .out_block(flag_q_block),
      .out_live(flag_q_live),
      .count()
  );

  // Give the window priority, then host and GC reads. Recovery reads wait
  // until host reads pause or their tally fills up, because a rebuild queues
  // its peer reads of one superblock back to back and these then merge into
  // one entry. Heads of one superblock are counted together. A flag dropped
  // at an erase is taken without a table access.
  always_comb begin
    issue_op        = RD_NONE;
    issue_addr      = host_block;
    issue_amount    = SUM_W'(host_amount);
    host_take       = 1'b0;
    recov_take      = 1'b0;
    flag_q_take     = 1'b0;
    error_ready     = !error_live;
    no_parity_ready = 1'b0;
    refetch_take    = 1'b0;
    if (window_write) begin
      issue_op   = RD_WRITE;
      issue_addr = window_index;
    end else if (window_read) begin
      issue_op   = RD_READ;
      issue_addr = window_index;
    end else if (clear) begin
      issue_op = RD_NONE;
    end else if (host_valid && recov_valid && host_block == recov_block) begin
      issue_op     = RD_COUNT;
      issue_amount = SUM_W'(host_amount) + SUM_W'(recov_amount);
      host_take    = 1'b1;
      recov_take   = 1'b1;
    end else if (host_valid && !(recov_crowded && recov_turn)) begin
      issue_op  = RD_COUNT;
      host_take = 1'b1;
    end else if (recov_valid) begin
      issue_op     = RD_COUNT;
      issue_addr   = recov_block;
      issue_amount = SUM_W'(recov_amount);
      recov_take   = 1'b1;
    end else if (flag_q_valid && flag_q_live) begin
      issue_op    = RD_FLAG;
      issue_addr  = flag_q_block;
      flag_q_take = 1'b1;
    end else if (error_valid && error_live) begin
      issue_op    = RD_FLAG;
      issue_addr  = error_block;
      error_ready = 1'b1;
    end else if (no_parity_valid) begin
      issue_op        = RD_FLAG;
      issue_addr      = no_parity_block;
      no_parity_ready = 1'b1;
    end else if (refetch_held) begin
      issue_op     = RD_FLAG;
      issue_addr   = refetch_held_block;
      refetch_take = 1'b1;
    end
  end

  // Hold one failed XOR-out refetch until its flag is set or dropped. The
  // source waits on refetch_room, which depends on this register alone.
  assign refetch_room = !refetch_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refetch_held       <= 1'b0;
      refetch_held_block <= '0;
    end else if (refetch_valid) begin
      refetch_held       <= 1'b1;
      refetch_held_block <= refetch_block;
    end else if (refetch_take || (drop_valid && refetch_held_block == drop_block)) begin
      refetch_held <= 1'b0;
    end
  end

  // Compare against the limit less the reads added, so the add and the
  // compare run side by side. A negative threshold always flags. The three
  // thresholds are formed before the pick is known, because the window decode
  // arrives late in the cycle.
  assign host_threshold = (COUNT_W + 2)'(limit_q) - (COUNT_W + 2)'(host_amount);
  assign recov_threshold = (COUNT_W + 2)'(limit_q) - (COUNT_W + 2)'(recov_amount);
  assign both_threshold = (COUNT_W + 2)'(limit_q) - (COUNT_W + 2)'(host_amount)
      - (COUNT_W + 2)'(recov_amount);

  always_comb begin
    issue_threshold = host_threshold;
    if (host_take && recov_take) begin
      issue_threshold = both_threshold;
    end else if (recov_take) begin
      issue_threshold = recov_threshold;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_op        <= RD_NONE;
      held_addr      <= '0;
      held_data      <= '0;
      held_amount    <= '0;
      held_threshold <= '0;
      limit_q        <= '0;
      recov_turn     <= 1'b0;
    end else begin
      held_op        <= issue_op;
      held_addr      <= issue_addr;
      held_data      <= window_data;
      held_amount    <= issue_amount;
      held_threshold <= issue_threshold;
      limit_q        <= limit;
      if (host_take || recov_take) begin
        recov_turn <= !recov_take;
      end
    end
  end

  // Count with saturation, and flag at the limit
  assign current = (last_valid && last_addr == held_addr) ? last_data : ram_read_data;
  assign sum = (COUNT_W + 1)'(current[COUNT_W-1:0]) + (COUNT_W + 1)'(held_amount);
  assign counted = sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  assign reached = held_threshold[COUNT_W+1]
      || (COUNT_W + 1)'(current[COUNT_W-1:0]) >= held_threshold[COUNT_W:0];

  always_comb begin
    ram_write      = 1'b0;
    ram_write_addr = held_addr;
    ram_write_data = '0;
    if (clear) begin
      ram_write      = 1'b1;
      ram_write_addr = clear_index;
    end else if (held_op == RD_COUNT) begin
      ram_write      = 1'b1;
      ram_write_data = {current[COUNT_W] || reached, counted};
    end else if (held_op == RD_FLAG) begin
      ram_write      = 1'b1;
      ram_write_data = {1'b1, current[COUNT_W-1:0]};
    end else if (held_op == RD_WRITE) begin
      ram_write      = 1'b1;
      ram_write_data = held_data;
    end
  end

  // Report a flag as it is set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flagged_valid <= 1'b0;
      flagged_block <= '0;
    end else begin
      flagged_valid <= !clear && !current[COUNT_W]
          && ((held_op == RD_COUNT && reached) || held_op == RD_FLAG);
      flagged_block <= held_addr;
    end
  end

  anf_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(BLOCKS)
  ) u_counts (
      .clk(clk),
      .write(ram_write),
      .write_addr(ram_write_addr),
      .write_data(ram_write_data),
      .read(issue_op != RD_NONE),
      .read_addr(issue_addr),
      .read_data(ram_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_addr  <= '0;
      last_data  <= '0;
    end else begin
      last_valid <= ram_write;
      last_addr  <= ram_write_addr;
      last_data  <= ram_write_data;
    end
  end

  assign entry = current;

`ifndef SYNTHESIS
  no_lost_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> read_ready);
  no_lost_staged_read :
  assert property (@(posedge clk) disable iff (!rst_n) host_staged |-> host_ready);
  no_lost_recovery_read :
  assert property (@(posedge clk) disable iff (!rst_n) recov_read_valid |-> recov_ready);
  refetch_taken_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) refetch_valid |-> refetch_room);
  read_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n) read_ready && !read_valid |=> read_ready);
  recovery_read_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      recov_read_ready && !recov_read_valid |=> recov_read_ready);
  no_lost_flag :
  assert property (@(posedge clk) disable iff (!rst_n) flag_valid |-> flag_q_ready);
  one_window_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(window_write && window_read));
  error_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      error_valid && !error_ready |=> error_valid && $stable(
      error_block
  ));
  no_parity_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      no_parity_valid && !no_parity_ready |=> no_parity_valid && $stable(
      no_parity_block
  ));
`endif

endmodule
