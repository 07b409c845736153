// Randomizer sequence, 256 bits per step

module anf_ldpc_rand
  import anf_ldpc_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         load,
    input  logic [ 63:0] seed,
    input  logic         advance,
    output logic [255:0] mask
);

  localparam int unsigned STATE_W = 64;
  localparam int unsigned MASK_W = 256;

  logic [STATE_W-1:0] state;
  logic [STATE_W-1:0] skipped;
  logic [STATE_W-1:0] stepped;

  // Skip the first 1,024 steps of a new seed
  always_comb begin
    for (int i = 0; i < STATE_W; i++) begin
      skipped[i] = ^(RANDOMIZER_JUMP_1024[i] & seed);
      stepped[i] = ^(RANDOMIZER_JUMP_256[i] & state);
    end
  end

  // Expand the state into the next 256 sequence bits
  always_comb begin
    for (int i = 0; i < MASK_W; i++) begin
      mask[i] = ^(RANDOMIZER_OUTPUT[i] & state);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= '0;
    end else if (load) begin
      state <= skipped;
    end else if (advance) begin
      state <= stepped;
    end
  end

`ifndef SYNTHESIS
  seeded :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> seed[STATE_W-1]);
  one_command :
  assert property (@(posedge clk) disable iff (!rst_n) !(load && advance));
`endif

endmodule
