// Uncommitted count testbench top

module anf_alloc_count_tb
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter bit FULL = 1'b0,
    localparam anf_cfg_t CFG = FULL ? ANF_CFG_FULL : ANF_CFG_CI,
    localparam int unsigned ROW_W = $clog2(CFG.blocks)
) (
    input logic clk,
    input logic rst_n,
    output logic ready,
    input logic in_valid,
    output logic in_ready,
    input logic [BLOCK_W-1:0] in_block,
    input logic [INDEX_W-1:0] in_amount,
    input logic done_valid,
    output logic done_ready,
    input logic [BLOCK_W-1:0] done_block,
    input logic [INDEX_W-1:0] done_amount,
    output logic sb_valid,
    output logic sb_ready,
    output logic [BLOCK_W-1:0] sb_block,
    output logic sb_decrement,
    output logic [INDEX_W-1:0] sb_amount,
    output logic idle_valid,
    output logic [BLOCK_W-1:0] idle_block,
    output logic idle,
    output logic [15:0] blocks
);

  localparam int unsigned COUNT_QUEUE = 4;

  logic                         walking;
  logic             [ROW_W-1:0] walk_index;
  anf_alloc_count_t             count_in;
  anf_alloc_count_t             done_count;
  anf_alloc_count_t             sb_count;

  // Clear the count table after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking    <= 1'b1;
      walk_index <= '0;
    end else if (walking) begin
      walk_index <= walk_index + 1'b1;
      if (walk_index == ROW_W'(CFG.blocks - 1)) begin
        walking <= 1'b0;
      end
    end
  end

  assign ready = !walking;
  assign blocks = 16'(CFG.blocks);
  assign count_in = '{block: in_block, decrement: 1'b0, amount: in_amount};
  assign done_count = '{block: done_block, decrement: 1'b1, amount: done_amount};
  assign sb_block = sb_count.block;
  assign sb_decrement = sb_count.decrement;
  assign sb_amount = sb_count.amount;

  anf_alloc_count_order #(
      .DEPTH(COUNT_QUEUE)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .count_in_valid(in_valid),
      .count_in_ready(in_ready),
      .count_in(count_in),
      .done_count_valid(done_valid),
      .done_count_ready(done_ready),
      .done_count(done_count),
      .sb_count_valid(sb_valid),
      .sb_count_ready(sb_ready),
      .sb_count(sb_count)
  );

  anf_alloc_count #(
      .CFG(CFG)
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .walking(walking),
      .walk_index(walk_index),
      .count_valid(sb_valid),
      .count_ready(sb_ready),
      .count(sb_count),
      .idle_valid(idle_valid),
      .idle_block(idle_block),
      .idle(idle)
  );

endmodule
