// Single-port RAM wrapper

module anf_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  // Behavioural model, replaced by the macro in layout
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        mem[addr] <= write_data;
      end else begin
        read_data <= mem[addr];
      end
    end
  end

endmodule
