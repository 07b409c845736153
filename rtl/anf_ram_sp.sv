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

`ifdef ANF_ASAP7_MACROS
  // Arrays up to the flow's memory limit stay in flops
  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned MACROS = 5;

  // ASAP7 fakeram7 shapes and areas in um2
  localparam int unsigned MACRO_DEPTH[MACROS] = '{256, 64, 2048, 256, 128};
  localparam int unsigned MACRO_WIDTH[MACROS] = '{256, 256, 39, 32, 64};
  localparam int unsigned MACRO_AREA[MACROS] = '{2752, 1518, 3354, 344, 344};

  // Pick the smallest tiling, then the fewest tiles
  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    int unsigned best_area = '1;
    int unsigned best_tiles = '1;
    for (int unsigned m = 0; m < MACROS; m++) begin
      int unsigned tiles;
      int unsigned area;
      tiles = ((DEPTH + MACRO_DEPTH[m] - 1) / MACRO_DEPTH[m]) *
          ((WIDTH + MACRO_WIDTH[m] - 1) / MACRO_WIDTH[m]);
      area = tiles * MACRO_AREA[m];
      if (area < best_area || (area == best_area && tiles < best_tiles)) begin
        best = m;
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = pick_macro();
  localparam int unsigned TILE_DEPTH = MACRO_DEPTH[MACRO];
  localparam int unsigned TILE_WIDTH = MACRO_WIDTH[MACRO];
  localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
  localparam int unsigned BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;
  localparam int unsigned WIDE_AW = TILE_AW + BANK_W;
  localparam int unsigned WIDE_W = COLUMNS * TILE_WIDTH;

  localparam bit USE_MACROS = WIDTH * DEPTH > FLOP_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_model
    // Behavioural model, also the flop build of small arrays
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
  end

`ifdef ANF_ASAP7_MACROS
  if (USE_MACROS) begin : g_macros
    logic [WIDE_AW-1:0] wide_addr;
    logic [ BANK_W-1:0] bank;
    logic [ BANK_W-1:0] read_bank;
    logic [ WIDE_W-1:0] wide_write_data;
    logic [ WIDE_W-1:0] tile_data       [BANKS];

    assign wide_addr = WIDE_AW'(addr);
    assign bank = wide_addr[WIDE_AW-1:TILE_AW];
    assign wide_write_data = WIDE_W'(write_data);

    // Remember the bank being read
    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_bank <= bank;
      end
    end

    // Select the bank read last cycle. Note that the macro output also
    // changes after a write to that bank, unlike the behavioural model, so
    // read_data is valid only in the cycle after the read.
    assign read_data = tile_data[read_bank][WIDTH-1:0];

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic select;

      assign select = enable && bank == BANK_W'(b);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO == 0) begin : g_256x256
          fakeram7_256x256 u_tile (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (write),
              .addr_in(wide_addr[TILE_AW-1:0]),
              .wd_in  (wide_write_data[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_data[b][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 1) begin : g_64x256
          fakeram7_64x256 u_tile (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (write),
              .addr_in(wide_addr[TILE_AW-1:0]),
              .wd_in  (wide_write_data[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_data[b][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 2) begin : g_2048x39
          fakeram7_2048x39 u_tile (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (write),
              .addr_in(wide_addr[TILE_AW-1:0]),
              .wd_in  (wide_write_data[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_data[b][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 3) begin : g_256x32
          fakeram7_256x32 u_tile (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (write),
              .addr_in(wide_addr[TILE_AW-1:0]),
              .wd_in  (wide_write_data[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_data[b][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_128x64
          fakeram7_128x64 u_tile (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (write),
              .addr_in(wide_addr[TILE_AW-1:0]),
              .wd_in  (wide_write_data[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_data[b][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end
  end
`endif

endmodule
