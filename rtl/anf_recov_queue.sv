// Recovery request queue

module anf_recov_queue
  import anf_pkg::*;
#(
    parameter int unsigned DEPTH = 256
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               push,
    input  anf_cw_desc_t                       push_data,
    input  logic                               pop,
    output anf_cw_desc_t                       pop_data,
    output logic         [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  logic             write;

  // Drop a push into a full queue, which the sizing rules out
  assign write = push && count != COUNT_W'(DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (write) begin
        tail <= tail + 1'b1;
      end
      if (pop) begin
        head <= head + 1'b1;
      end
      count <= count + COUNT_W'(write) - COUNT_W'(pop);
    end
  end

  // Requests, read data one cycle after the pop
  anf_ram_1r1w #(
      .WIDTH($bits(anf_cw_desc_t)),
      .DEPTH(DEPTH)
  ) entries (
      .clk       (clk),
      .write     (write),
      .write_addr(tail),
      .write_data(push_data),
      .read      (pop),
      .read_addr (head),
      .read_data (pop_data)
  );

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == 2 ** PTR_W)
    else $fatal(1, "queue depth must be a power of two");
  end
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count != COUNT_W'(DEPTH));
  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);
`endif

endmodule
