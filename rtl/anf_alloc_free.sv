// Free superblock count

module anf_alloc_free #(
    parameter int unsigned BLOCKS = 16
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        added,
    input  logic                        removed,
    input  logic                        state_write,
    input  logic [  $clog2(BLOCKS)-1:0] state_write_addr,
    input  logic                        state_write_free,
    input  logic                        window_write,
    input  logic [  $clog2(BLOCKS)-1:0] window_addr,
    input  logic                        window_free,
    output logic [$clog2(BLOCKS+1)-1:0] count
);

  localparam int unsigned ROW_W = $clog2(BLOCKS);
  localparam int unsigned COUNT_W = $clog2(BLOCKS + 1);

  logic [ BLOCKS-1:0] flags;
  logic               flag_write;
  logic [  ROW_W-1:0] flag_write_addr;
  logic               flag_write_free;
  logic               was_free;
  logic               window_added;
  logic               window_removed;

  // Write the FREE flags a cycle after the state table, so that the open grant does not
  // reach the flag decoders. Only window writes read a flag, by the window index alone,
  // and a window write right behind a state write of the same superblock takes its flag
  // from the write still on its way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_write      <= 1'b0;
      flag_write_addr <= '0;
      flag_write_free <= 1'b0;
      flags           <= '0;
    end else begin
      flag_write      <= state_write;
      flag_write_addr <= state_write_addr;
      flag_write_free <= state_write_free;
      if (flag_write) begin
        flags[flag_write_addr] <= flag_write_free;
      end
    end
  end

  assign was_free = (flag_write && flag_write_addr == window_addr) ? flag_write_free : flags[window_addr];
  assign window_added = window_write && window_free && !was_free;
  assign window_removed = window_write && !window_free && was_free;

  // Count every change in the cycle after its state write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + COUNT_W'(added) + COUNT_W'(window_added) - COUNT_W'(removed) - COUNT_W'(window_removed);
    end
  end

`ifndef SYNTHESIS
  window_alone :
  assert property (@(posedge clk) disable iff (!rst_n) window_write |-> !added && !removed);
  window_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_write |-> state_write && state_write_addr == window_addr && state_write_free == window_free);
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) + 32'(added) + 32'(window_added) <= BLOCKS + 32'(removed) + 32'(window_removed));
  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) + 32'(added) + 32'(window_added) >= 32'(removed) + 32'(window_removed));
`endif

endmodule
