// Map line address adder

module anf_map_addr
  import anf_pkg::*;
#(
    parameter int unsigned LINE_W = 30,
    parameter int unsigned INFO_W = 5
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [ADDR_W-1:0] base,
    input  logic              in_valid,
    output logic              in_ready,
    input  logic [LINE_W-1:0] in_line,
    input  logic [INFO_W-1:0] in_info,
    output logic              out_valid,
    input  logic              out_ready,
    output logic [ADDR_W-1:0] out_addr,
    output logic [INFO_W-1:0] out_info
);

  localparam int unsigned LINE_BYTES_W = 4;
  localparam int unsigned OFFSET_W = LINE_W + LINE_BYTES_W;
  localparam int unsigned LOW_W = 32;
  localparam int unsigned HIGH_W = ADDR_W - LOW_W;

  logic                low_valid;
  logic [   LOW_W-1:0] low_sum;
  logic                low_carry;
  logic [  HIGH_W-1:0] low_offset_high;
  logic [  INFO_W-1:0] low_info;
  logic                high_valid;
  logic                advance_low;
  logic                advance_high;
  logic [OFFSET_W-1:0] offset;
  logic [  ADDR_W-1:0] offset_wide;

  // The 64-bit add is split over two stages for the clock
  assign offset       = {in_line, {LINE_BYTES_W{1'b0}}};
  assign offset_wide  = ADDR_W'(offset);
  assign advance_high = !high_valid || out_ready;
  assign advance_low  = !low_valid || advance_high;
  assign in_ready     = advance_low && rst_n;
  assign out_valid    = high_valid;

  // Hold stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_valid  <= 1'b0;
      high_valid <= 1'b0;
    end else begin
      if (advance_low) begin
        low_valid <= in_valid;
      end
      if (advance_high) begin
        high_valid <= low_valid;
      end
    end
  end

  // Add low half, then high half with the carry
  always_ff @(posedge clk) begin
    if (advance_low && in_valid) begin
      {low_carry, low_sum} <= {1'b0, base[LOW_W-1:0]} + {1'b0, offset_wide[LOW_W-1:0]};
      low_offset_high      <= offset_wide[ADDR_W-1:LOW_W];
      low_info             <= in_info;
    end
    if (advance_high && low_valid) begin
      out_addr[LOW_W-1:0]      <= low_sum;
      out_addr[ADDR_W-1:LOW_W] <= base[ADDR_W-1:LOW_W] + low_offset_high + HIGH_W'(low_carry);
      out_info                 <= low_info;
    end
  end

`ifndef SYNTHESIS
  out_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_addr
  ));
`endif

endmodule
