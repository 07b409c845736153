// GC read tally queue

module anf_gc_tally
  import anf_gc_pkg::*;
#(
    parameter int unsigned BLOCKS = 4096,
    parameter int unsigned DEPTH  = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    output logic                      in_ready,
    input  logic [$clog2(BLOCKS)-1:0] in_block,
    output logic                      out_valid,
    input  logic                      out_ready,
    output logic [$clog2(BLOCKS)-1:0] out_block,
    output logic [   GC_AMOUNT_W-1:0] out_amount,
    output logic                      crowded,
    output logic                      spare
);

  localparam int unsigned ROW_W = $clog2(BLOCKS);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [  DEPTH-1:0][      ROW_W-1:0] entry_block;
  logic [  DEPTH-1:0][GC_AMOUNT_W-1:0] entry_amount;
  logic [  PTR_W-1:0]                  head;
  logic [  PTR_W-1:0]                  tail;
  logic [  PTR_W-1:0]                  newest;
  logic [COUNT_W-1:0]                  count;
  logic                                pop;
  logic                                merge;
  logic                                push;

  // Add a read to the newest entry when it is of the same superblock and is
  // not leaving, so bursts on one superblock take one slot. The ready depends on
  // the fill level alone, so a source held back by it keeps its offer up.
  assign newest = tail - 1'b1;
  assign pop = out_valid && out_ready;
  assign merge = in_valid && count != '0 && entry_block[newest] == in_block
      && entry_amount[newest] != '1 && !(pop && count == COUNT_W'(1));
  assign push = in_valid && !merge && count != COUNT_W'(DEPTH);
  assign in_ready = count != COUNT_W'(DEPTH);

  assign out_valid = count != '0;
  assign out_block = entry_block[head];
  assign out_amount = entry_amount[head];
  assign crowded = count >= COUNT_W'(DEPTH / 2);
  assign spare = count < COUNT_W'(DEPTH - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_block  <= '0;
      entry_amount <= '0;
      head         <= '0;
      tail         <= '0;
      count        <= '0;
    end else begin
      if (merge) begin
        entry_amount[newest] <= entry_amount[newest] + 1'b1;
      end
      if (push) begin
        entry_block[tail]  <= in_block;
        entry_amount[tail] <= GC_AMOUNT_W'(1);
        tail               <= tail + 1'b1;
      end
      if (pop) begin
        head <= head + 1'b1;
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "anf_gc_tally needs a power of two of at least 2 entries");
  end

  no_merge_into_leaving :
  assert property (@(posedge clk) disable iff (!rst_n) merge |-> !(pop && head == newest));
`endif

endmodule
