// Flop FIFO

module anf_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  T                           in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output T                           out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  T                 entries   [DEPTH];
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;
  logic             push;
  logic             pop;

  assign in_ready  = count != CNT_W'(DEPTH);
  assign out_valid = count != '0;
  assign out_data  = entries[read_ptr];
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      count <= count + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // Store entry
  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_ptr] <= in_data;
    end
  end

`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count != CNT_W'(DEPTH));
  hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);
`endif

endmodule
