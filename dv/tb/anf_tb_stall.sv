// Random stall on one valid/ready channel

module anf_tb_stall #(
    parameter logic [15:0] SEED = 16'h1D0F
) (
    input  logic       clk,
    input  logic       tb_rst_n,
    input  logic [7:0] stall_chance,
    input  logic       source_valid,
    output logic       source_ready,
    output logic       sink_valid,
    input  logic       sink_ready
);

  logic [15:0] lfsr;
  logic        held;
  logic        pass;

  // A transfer already offered to the sink stays offered until it is taken.
  // A chance of 255 holds the channel completely.
  assign pass = held || (stall_chance != 8'hFF && lfsr[7:0] >= stall_chance);
  assign sink_valid = source_valid && pass;
  assign source_ready = sink_ready && pass;

  always_ff @(posedge clk or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      lfsr <= SEED;
      held <= 1'b0;
    end else begin
      lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      held <= sink_valid && !sink_ready;
    end
  end

endmodule
