// GC refresh flag queue

module anf_gc_flags #(
    parameter int unsigned BLOCKS = 4096,
    parameter int unsigned DEPTH  = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       drop_valid,
    input  logic [ $clog2(BLOCKS)-1:0] drop_block,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [ $clog2(BLOCKS)-1:0] in_block,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [ $clog2(BLOCKS)-1:0] out_block,
    output logic                       out_live,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned ROW_W = $clog2(BLOCKS);
  localparam int unsigned PTR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [ROW_W-1:0] blocks    [DEPTH];
  logic [DEPTH-1:0] live;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;
  logic             push;
  logic             pop;

  assign in_ready  = count != COUNT_W'(DEPTH);
  assign out_valid = count != '0;
  assign out_block = blocks[read_ptr];
  assign out_live  = live[read_ptr];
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
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Store entries
  always_ff @(posedge clk) begin
    if (push) begin
      blocks[write_ptr] <= in_block;
    end
  end

  // Drop every flag of the superblock being erased. An entry stays in the
  // queue and is taken without effect, so the handshake is not disturbed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (drop_valid && blocks[i] == drop_block) begin
          live[i] <= 1'b0;
        end
      end
      if (push) begin
        live[write_ptr] <= !(drop_valid && in_block == drop_block);
      end
    end
  end

`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count != COUNT_W'(DEPTH));
  hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_block
  ));
  head_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && drop_valid && out_block == drop_block |=> !out_live);
`endif

endmodule
