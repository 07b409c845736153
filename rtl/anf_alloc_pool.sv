// Free superblock FIFO

module anf_alloc_pool #(
    parameter int unsigned WIDTH = 12,
    parameter int unsigned DEPTH = 4096
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic                       push,
    input  logic [          WIDTH-1:0] push_data,
    input  logic                       pop,
    output logic                       head_valid,
    output logic [          WIDTH-1:0] head_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [CNT_W-1:0] stored;
  logic             in_flight;
  logic             fetch;
  logic [WIDTH-1:0] read_data;

  // Refill the head register one entry at a time
  assign fetch = !head_valid && !in_flight && stored != '0 && !clear;
  assign count = stored + CNT_W'(head_valid) + CNT_W'(in_flight);
  assign head_data = read_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      stored     <= '0;
      in_flight  <= 1'b0;
      head_valid <= 1'b0;
    end else if (clear) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      stored     <= '0;
      in_flight  <= 1'b0;
      head_valid <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (fetch) begin
        read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      stored    <= stored + CNT_W'(push) - CNT_W'(fetch);
      in_flight <= fetch;
      if (in_flight) begin
        head_valid <= 1'b1;
      end else if (pop) begin
        head_valid <= 1'b0;
      end
    end
  end

  anf_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_entries (
      .clk(clk),
      .write(push && !clear),
      .write_addr(write_ptr),
      .write_data(push_data),
      .read(fetch),
      .read_addr(read_ptr),
      .read_data(read_data)
  );

`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && !clear |-> count < CNT_W'(DEPTH));
  pop_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);
`endif

endmodule
