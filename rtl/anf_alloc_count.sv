// Uncommitted slot counts

module anf_alloc_count
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic walking,
    input logic [$clog2(CFG.blocks)-1:0] walk_index,
    input logic count_valid,
    output logic count_ready,
    input anf_alloc_count_t count,
    output logic idle_valid,
    output logic [BLOCK_W-1:0] idle_block,
    output logic idle
);

  localparam int unsigned DIES = CFG.channels * CFG.ces;
  localparam int unsigned BLOCKS = CFG.blocks;
  localparam int unsigned ROW_W = $clog2(BLOCKS);
  localparam int unsigned UNCOMMITTED_W = $clog2(CFG.wordlines * DIES * SLOTS_PER_DIE_WL + 1);

  typedef enum logic {
    COUNT_READ,
    COUNT_WRITE
  } count_state_e;

  count_state_e                         count_state;
  anf_alloc_count_t                     count_q;
  logic             [UNCOMMITTED_W-1:0] count_value;
  logic                                 count_read;
  logic             [UNCOMMITTED_W-1:0] count_read_data;
  logic                                 count_write;
  logic             [        ROW_W-1:0] count_write_addr;
  logic             [UNCOMMITTED_W-1:0] count_write_data;

  // Read the count, then write it back changed
  assign count_ready = count_state == COUNT_READ && !walking;
  assign count_value = count_q.decrement ? count_read_data - UNCOMMITTED_W'(count_q.amount)
      : count_read_data + UNCOMMITTED_W'(count_q.amount);
  assign count_read = count_valid && count_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_state <= COUNT_READ;
      count_q     <= '0;
    end else begin
      case (count_state)
        COUNT_READ: begin
          if (count_read) begin
            count_q     <= count;
            count_state <= COUNT_WRITE;
          end
        end
        default: count_state <= COUNT_READ;
      endcase
    end
  end

  assign count_write = walking || count_state == COUNT_WRITE;
  assign count_write_addr = walking ? walk_index : ROW_W'(count_q.block);
  assign count_write_data = walking ? '0 : count_value;

  anf_ram_1r1w #(
      .WIDTH(UNCOMMITTED_W),
      .DEPTH(BLOCKS)
  ) u_uncommitted (
      .clk(clk),
      .write(count_write),
      .write_addr(count_write_addr),
      .write_data(count_write_data),
      .read(count_read),
      .read_addr(ROW_W'(count.block)),
      .read_data(count_read_data)
  );

  // Report counts reaching or leaving zero
  assign idle_valid = count_write && !walking && ((count_read_data == '0) != (count_value == '0));
  assign idle_block = count_q.block;
  assign idle = count_value == '0;

`ifndef SYNTHESIS
  count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_state == COUNT_WRITE && count_q.decrement |-> count_read_data >= UNCOMMITTED_W'(count_q.amount));
`endif

endmodule
