// One-read one-write RAM wrapper

module anf_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] write_addr,
    input  logic [        WIDTH-1:0] write_data,
    input  logic                     read,
    input  logic [$clog2(DEPTH)-1:0] read_addr,
    output logic [        WIDTH-1:0] read_data
);

`ifdef ANF_ASAP7_MACROS
  // Arrays up to the flow's memory limit stay in flops
  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned MACROS = 3;

  // ASAP7 fakeregfile shapes and areas in um2
  localparam int unsigned MACRO_DEPTH[MACROS] = '{128, 64, 32};
  localparam int unsigned MACRO_WIDTH[MACROS] = '{64, 64, 46};
  localparam int unsigned MACRO_AREA[MACROS] = '{276, 230, 83};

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
    // Behavioural model, also the flop build of small arrays. A read of the
    // address written in the same cycle returns the old content.
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (write) begin
        mem[write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read) begin
        read_data <= mem[read_addr];
      end
    end
  end

`ifdef ANF_ASAP7_MACROS
  if (USE_MACROS) begin : g_macros
    // The register file tiles are true two-port arrays, so a read and a write
    // in the same cycle need no arbitration or second copy. Their outputs hold
    // while the read enable is low, as in the behavioural model.
    logic [WIDE_AW-1:0] wide_write_addr;
    logic [WIDE_AW-1:0] wide_read_addr;
    logic [ BANK_W-1:0] write_bank;
    logic [ BANK_W-1:0] read_bank;
    logic [ BANK_W-1:0] last_read_bank;
    logic [ WIDE_W-1:0] wide_write_data;
    logic [ WIDE_W-1:0] tile_data       [BANKS];

    assign wide_write_addr = WIDE_AW'(write_addr);
    assign wide_read_addr = WIDE_AW'(read_addr);
    assign write_bank = wide_write_addr[WIDE_AW-1:TILE_AW];
    assign read_bank = wide_read_addr[WIDE_AW-1:TILE_AW];
    assign wide_write_data = WIDE_W'(write_data);

    // Remember the bank being read
    always_ff @(posedge clk) begin
      if (read) begin
        last_read_bank <= read_bank;
      end
    end

    assign read_data = tile_data[last_read_bank][WIDTH-1:0];

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic write_select;
      logic read_select;

      assign write_select = write && write_bank == BANK_W'(b);
      assign read_select  = read && read_bank == BANK_W'(b);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO == 0) begin : g_128x64
          fakeregfile_128x64 u_tile (
              .wclk     (clk),
              .wen_in   (write_select),
              .waddr_in (wide_write_addr[TILE_AW-1:0]),
              .wdata_in (wide_write_data[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1),
              .rclk     (clk),
              .ren_in   (read_select),
              .raddr_in (wide_read_addr[TILE_AW-1:0]),
              .rdata_out(tile_data[b][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 1) begin : g_64x64
          fakeregfile_64x64 u_tile (
              .wclk     (clk),
              .wen_in   (write_select),
              .waddr_in (wide_write_addr[TILE_AW-1:0]),
              .wdata_in (wide_write_data[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1),
              .rclk     (clk),
              .ren_in   (read_select),
              .raddr_in (wide_read_addr[TILE_AW-1:0]),
              .rdata_out(tile_data[b][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_tile (
              .wclk     (clk),
              .wen_in   (write_select),
              .waddr_in (wide_write_addr[TILE_AW-1:0]),
              .wdata_in (wide_write_data[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1),
              .rclk     (clk),
              .ren_in   (read_select),
              .raddr_in (wide_read_addr[TILE_AW-1:0]),
              .rdata_out(tile_data[b][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end
  end
`endif

endmodule
