// Free superblock count

module anf_alloc_free #(
    parameter int unsigned BLOCKS = 16
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        write,
    input  logic [  $clog2(BLOCKS)-1:0] write_addr,
    input  logic                        write_free,
    output logic [$clog2(BLOCKS+1)-1:0] count,
    output logic [$clog2(BLOCKS+1)-1:0] count_q
);

  localparam int unsigned COUNT_W = $clog2(BLOCKS + 1);

  logic [ BLOCKS-1:0] flags;
  logic               was_free;
  logic [COUNT_W-1:0] added;
  logic [COUNT_W-1:0] removed;

  // Keep one FREE flag per superblock beside the state table, in flops, so that the old flag
  // is known in the cycle of every state write, a window write included. The count then
  // changes with the write and does not wait for the free pool rebuild.
  assign was_free = flags[write_addr];

  // Count the change with the write
  assign added = COUNT_W'(write && write_free);
  assign removed = COUNT_W'(write && was_free);
  assign count = count_q + added - removed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags   <= '0;
      count_q <= '0;
    end else begin
      if (write) begin
        flags[write_addr] <= write_free;
      end
      count_q <= count;
    end
  end

`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) count_q + added <= COUNT_W'(BLOCKS) + removed);
  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) count_q + added >= removed);
`endif

endmodule
