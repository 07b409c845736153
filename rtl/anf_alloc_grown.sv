// Grown-defect table

module anf_alloc_grown
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic insert_valid,
    input anf_alloc_grown_t insert,
    output logic full,
    input logic window_write,
    input logic [$clog2(GROWN_ENTRIES)-1:0] window_index,
    input logic [63:0] window_data,
    input logic [$clog2(GROWN_ENTRIES)-1:0] read_index,
    output logic [63:0] read_data,
    input logic clear_valid,
    input logic [BLOCK_W-1:0] clear_block,
    input logic [BLOCK_W-1:0] mask_block,
    output logic [CFG.channels*CFG.ces-1:0] mask_dies,
    input logic [BLOCK_W-1:0] lookup_block,
    input logic [DIE_W-1:0] lookup_die,
    input logic [WL_W-1:0] lookup_wordline,
    output logic lookup_hit,
    output logic [GROWN_ENTRIES-1:0] used,
    output anf_alloc_grown_t [GROWN_ENTRIES-1:0] entries
);

  localparam int unsigned DIES = CFG.channels * CFG.ces;
  localparam int unsigned ENTRY_W = $clog2(GROWN_ENTRIES);
  localparam int unsigned DIE_LSB = 16;
  localparam int unsigned XOR_LSB = 32;
  localparam int unsigned FIRST_LSB = 48;
  localparam int unsigned VALID_BIT = 63;

  logic             [GROWN_ENTRIES-1:0] valid;
  anf_alloc_grown_t [GROWN_ENTRIES-1:0] entry;
  logic             [      ENTRY_W-1:0] free_index;
  logic             [GROWN_ENTRIES-1:0] clear_hit;

  // Find the lowest free entry
  always_comb begin
    free_index = '0;
    for (int i = GROWN_ENTRIES - 1; i >= 0; i--) begin
      if (!valid[i]) begin
        free_index = ENTRY_W'(i);
      end
    end
  end

  assign full = &valid;
  assign used = valid;
  assign entries = entry;

  // Match entries of one superblock
  always_comb begin
    mask_dies  = '0;
    lookup_hit = 1'b0;
    for (int i = 0; i < GROWN_ENTRIES; i++) begin
      clear_hit[i] = valid[i] && entry[i].block == clear_block;
      if (valid[i] && entry[i].block == mask_block) begin
        mask_dies = mask_dies | (DIES'(1) << entry[i].die);
      end
      if (valid[i] && entry[i].block == lookup_block && entry[i].die == lookup_die
          && lookup_wordline >= entry[i].xor_wordline) begin
        lookup_hit = 1'b1;
      end
    end
  end

  // Format a window read
  always_comb begin
    read_data                  = '0;
    read_data[VALID_BIT]       = valid[read_index];
    read_data[BLOCK_W-1:0]     = entry[read_index].block;
    read_data[DIE_LSB+:DIE_W]  = entry[read_index].die;
    read_data[XOR_LSB+:WL_W]   = entry[read_index].xor_wordline;
    read_data[FIRST_LSB+:WL_W] = entry[read_index].first_wordline;
  end

  // Insert, restore and free entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
      entry <= '0;
    end else begin
      if (clear_valid) begin
        valid <= valid & ~clear_hit;
      end
      if (insert_valid && !full) begin
        valid[free_index] <= 1'b1;
        entry[free_index] <= insert;
      end
      if (window_write) begin
        valid[window_index]                <= window_data[VALID_BIT];
        entry[window_index].block          <= window_data[BLOCK_W-1:0];
        entry[window_index].die            <= window_data[DIE_LSB+:DIE_W];
        entry[window_index].xor_wordline   <= window_data[XOR_LSB+:WL_W];
        entry[window_index].first_wordline <= window_data[FIRST_LSB+:WL_W];
      end
    end
  end

`ifndef SYNTHESIS
  no_insert_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) insert_valid |-> !full);
  one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {insert_valid, window_write, clear_valid}
  ));
`endif

endmodule
