// GC read counts

module anf_gc_reads
  import anf_pkg::*;
#(
    parameter int unsigned BLOCKS  = 4096,
    parameter int unsigned COUNT_W = 24
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [$clog2(BLOCKS)-1:0] clear_index,
    input logic [TIMER_W-1:0] limit,
    input logic read_valid,
    input logic [$clog2(BLOCKS)-1:0] read_block,
    input logic flag_valid,
    input logic [$clog2(BLOCKS)-1:0] flag_block,
    input logic window_write,
    input logic window_read,
    input logic [$clog2(BLOCKS)-1:0] window_index,
    input logic [COUNT_W:0] window_data,
    output logic [COUNT_W:0] entry,
    output logic flagged_valid,
    output logic [$clog2(BLOCKS)-1:0] flagged_block
);

  localparam int unsigned ROW_W = $clog2(BLOCKS);
  localparam int unsigned QUEUE_DEPTH = 4;

  // Entry is {flagged, count}
  localparam int unsigned ENTRY_W = COUNT_W + 1;

  typedef enum logic [2:0] {
    RD_NONE,
    RD_COUNT,
    RD_FLAG,
    RD_WRITE,
    RD_READ
  } read_op_e;

  logic                   queue_valid;
  logic                   queue_ready;
  logic     [  ROW_W-1:0] queue_block;
  logic                   flag_q_valid;
  logic                   flag_q_ready;
  logic     [  ROW_W-1:0] flag_q_block;
  read_op_e               issue_op;
  logic     [  ROW_W-1:0] issue_addr;
  read_op_e               held_op;
  logic     [  ROW_W-1:0] held_addr;
  logic     [  COUNT_W:0] held_data;
  logic                   ram_write;
  logic     [  ROW_W-1:0] ram_write_addr;
  logic     [ENTRY_W-1:0] ram_write_data;
  logic     [ENTRY_W-1:0] ram_read_data;
  logic                   last_valid;
  logic     [  ROW_W-1:0] last_addr;
  logic     [ENTRY_W-1:0] last_data;
  logic     [ENTRY_W-1:0] current;
  logic     [COUNT_W-1:0] counted;
  logic                   reached;
  logic     [TIMER_W-1:0] limit_less_one;
  logic                   limit_zero;

  // Queue read events behind window accesses
  anf_fifo #(
      .T(logic [ROW_W-1:0]),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_valid),
      .in_ready(queue_ready),
      .in_data(read_block),
      .out_valid(queue_valid),
      .out_ready(issue_op == RD_COUNT),
      .out_data(queue_block),
      .count()
  );

  // Queue refresh flags from recovery, which has no ready
  anf_fifo #(
      .T(logic [ROW_W-1:0]),
      .DEPTH(QUEUE_DEPTH)
  ) u_flag_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(flag_valid),
      .in_ready(flag_q_ready),
      .in_data(flag_block),
      .out_valid(flag_q_valid),
      .out_ready(issue_op == RD_FLAG),
      .out_data(flag_q_block),
      .count()
  );

  // Give the window priority
  always_comb begin
    issue_op   = RD_NONE;
    issue_addr = queue_block;
    if (window_write) begin
      issue_op   = RD_WRITE;
      issue_addr = window_index;
    end else if (window_read) begin
      issue_op   = RD_READ;
      issue_addr = window_index;
    end else if (queue_valid && !clear) begin
      issue_op = RD_COUNT;
    end else if (flag_q_valid && !clear) begin
      issue_op   = RD_FLAG;
      issue_addr = flag_q_block;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_op        <= RD_NONE;
      held_addr      <= '0;
      held_data      <= '0;
      limit_less_one <= '0;
      limit_zero     <= 1'b1;
    end else begin
      held_op        <= issue_op;
      held_addr      <= issue_addr;
      held_data      <= window_data;
      limit_less_one <= limit - 1'b1;
      limit_zero     <= limit == '0;
    end
  end

  // Count with saturation, and flag at the limit
  assign current = (last_valid && last_addr == held_addr) ? last_data : ram_read_data;
  assign counted = (current[COUNT_W-1:0] == '1) ? current[COUNT_W-1:0]
      : current[COUNT_W-1:0] + 1'b1;
  assign reached = limit_zero || TIMER_W'(current[COUNT_W-1:0]) >= limit_less_one;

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
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> queue_ready);
  no_lost_flag :
  assert property (@(posedge clk) disable iff (!rst_n) flag_valid |-> flag_q_ready);
  one_window_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(window_write && window_read));
`endif

endmodule
