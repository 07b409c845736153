// Command queue RAM FIFO

module anf_cmdq_ramq #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 1024
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  localparam int unsigned WIDTH = $bits(T);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned BUFFER_DEPTH = 4;
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned CREDIT_W = BUFFER_COUNT_W + 1;

  logic [         PTR_W-1:0] write_ptr;
  logic [         PTR_W-1:0] read_ptr;
  logic                      empty;
  logic                      full;
  logic                      read_pending;
  logic [         WIDTH-1:0] read_data;
  logic                      bypass;
  logic                      store;
  logic                      fetch;
  logic [      CREDIT_W-1:0] buffer_used;
  logic                      buffer_in_valid;
  logic                      buffer_in_ready;
  T                          buffer_in_data;
  logic [BUFFER_COUNT_W-1:0] buffer_count;

  if (DEPTH < 2 || (1 << ADDR_W) != DEPTH) begin : g_depth_check
    $error("RAM queue depth must be a power of two");
  end

  // Compare pointers with a wrap bit, so that no late signal feeds a counter
  assign empty = write_ptr == read_ptr;
  assign full = write_ptr == {~read_ptr[ADDR_W], read_ptr[ADDR_W-1:0]};

  // Count the output buffer together with a read still in the RAM
  assign buffer_used = CREDIT_W'(buffer_count) + CREDIT_W'(read_pending);

  // Go straight to the output buffer while the RAM is empty
  assign in_ready = !full;
  assign bypass = in_valid && empty && !read_pending && buffer_used < CREDIT_W'(BUFFER_DEPTH);
  assign store = in_valid && in_ready && !bypass;
  assign fetch = !empty && buffer_used < CREDIT_W'(BUFFER_DEPTH);

  // Fill the output buffer
  assign buffer_in_valid = read_pending || bypass;
  assign buffer_in_data = read_pending ? T'(read_data) : in_data;

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      read_pending <= 1'b0;
    end else begin
      if (store) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (fetch) begin
        read_ptr <= read_ptr + 1'b1;
      end
      read_pending <= fetch;
    end
  end

  anf_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .write(store),
      .write_addr(write_ptr[ADDR_W-1:0]),
      .write_data(in_data),
      .read(fetch),
      .read_addr(read_ptr[ADDR_W-1:0]),
      .read_data(read_data)
  );

  anf_fifo #(
      .T(T),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(buffer_in_valid),
      .in_ready(buffer_in_ready),
      .in_data(buffer_in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(buffer_count)
  );

`ifndef SYNTHESIS
  buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_in_valid |-> buffer_in_ready);
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) PTR_W'(write_ptr - read_ptr) <= PTR_W'(DEPTH));
`endif

endmodule
