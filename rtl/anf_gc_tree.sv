// GC victim minimum tree

module anf_gc_tree #(
    parameter int unsigned LEAVES = 4096,
    parameter int unsigned KEY_W  = 38
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [$clog2(LEAVES)-1:0] clear_index,
    input logic leaf_valid,
    input logic [$clog2(LEAVES)-1:0] leaf_index,
    input logic [KEY_W-1:0] leaf_key,
    output logic root_valid,
    output logic [KEY_W-1:0] root_key
);

  localparam int unsigned LEVELS = $clog2(LEAVES);
  localparam int unsigned LEAF_W = $clog2(LEAVES);

  // Stage k holds the new value of node index >> k of level k. The low index
  // bits leave the path level by level.
  logic [LEVELS:0]             stage_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEVELS:0][LEAF_W-1:0] stage_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LEVELS:0][ KEY_W-1:0] stage_key;

  // Enter the leaf
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid[0] <= 1'b0;
      stage_index[0] <= '0;
      stage_key[0]   <= '0;
    end else begin
      stage_valid[0] <= leaf_valid;
      stage_index[0] <= leaf_index;
      stage_key[0]   <= leaf_key;
    end
  end

  for (genvar k = 0; k < LEVELS; k++) begin : g_level
    localparam int unsigned DEPTH = LEAVES >> k;
    localparam int unsigned AW = $clog2(DEPTH);

    logic             write;
    logic [   AW-1:0] write_addr;
    logic [KEY_W-1:0] write_data;
    logic             read;
    logic [   AW-1:0] read_addr;
    logic [KEY_W-1:0] read_data;
    logic [   AW-1:0] node;
    logic [   AW-1:0] sibling;
    logic             last_valid;
    logic [   AW-1:0] last_addr;
    logic [KEY_W-1:0] last_key;
    logic [KEY_W-1:0] sibling_key;
    logic [KEY_W-1:0] winner;

    assign node    = AW'(stage_index[k] >> k);
    assign sibling = node ^ AW'(1);

    // Read the sibling one stage ahead
    if (k == 0) begin : g_read_leaf
      assign read      = leaf_valid;
      assign read_addr = AW'(leaf_index) ^ AW'(1);
    end else begin : g_read_node
      assign read      = stage_valid[k-1];
      assign read_addr = AW'(stage_index[k-1] >> k) ^ AW'(1);
    end

    // Store the node, or clear it during the walk
    always_comb begin
      write      = stage_valid[k];
      write_addr = node;
      write_data = stage_key[k];
      if (clear) begin
        write      = 32'(clear_index) < DEPTH;
        write_addr = AW'(clear_index);
        write_data = '1;
      end
    end

    anf_ram_1r1w #(
        .WIDTH(KEY_W),
        .DEPTH(DEPTH)
    ) u_nodes (
        .clk(clk),
        .write(write),
        .write_addr(write_addr),
        .write_data(write_data),
        .read(read),
        .read_addr(read_addr),
        .read_data(read_data)
    );

    // Forward the write made while the sibling was being read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_valid <= 1'b0;
        last_addr  <= '0;
        last_key   <= '0;
      end else begin
        last_valid <= write;
        last_addr  <= write_addr;
        last_key   <= write_data;
      end
    end

    assign sibling_key = (last_valid && last_addr == sibling) ? last_key : read_data;
    assign winner = (stage_key[k] < sibling_key) ? stage_key[k] : sibling_key;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid[k+1] <= 1'b0;
        stage_index[k+1] <= '0;
        stage_key[k+1]   <= '0;
      end else begin
        stage_valid[k+1] <= stage_valid[k] && !clear;
        stage_index[k+1] <= stage_index[k];
        stage_key[k+1]   <= winner;
      end
    end
  end

  // Keep the latest root
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_valid <= 1'b0;
      root_key   <= '1;
    end else if (clear) begin
      root_valid <= 1'b0;
      root_key   <= '1;
    end else if (stage_valid[LEVELS]) begin
      root_valid <= 1'b1;
      root_key   <= stage_key[LEVELS];
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (LEAVES >= 2 && (LEAVES & (LEAVES - 1)) == 0)
    else $fatal(1, "anf_gc_tree needs a power of two of at least 2 leaves");
  end

  no_leaf_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !leaf_valid);
`endif

endmodule
