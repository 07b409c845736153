// Staging bit flip

module anf_tb_inject #(
    parameter int unsigned ROWS = 2048,
    localparam int unsigned ROW_AW = $clog2(ROWS)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              dec_write,
    input logic [ROW_AW-1:0] dec_row
);

  logic              armed;
  logic              flip;
  logic [ROW_AW-1:0] flip_row;

  // Arm once per simulation from the plusarg
  initial begin
    armed = $test$plusargs("anf_flip_staging");
    flip  = 1'b0;
  end

  // Take the first row that a decoder writes after reset
  always_ff @(posedge clk) begin
    flip <= 1'b0;
    if (rst_n && armed && dec_write) begin
      armed    <= 1'b0;
      flip     <= 1'b1;
      flip_row <= dec_row;
    end
  end

  // Flip bit 0 of that row in the cycle after its write, so the exit check sees it
  always_ff @(posedge clk) begin
    if (flip) begin
      anf_stage_sram.u_array.g_model.mem[flip_row][0] <= !anf_stage_sram.u_array.g_model.mem[flip_row][0];
      $display("anf_tb_inject: staging row %0d bit 0 flipped at %0t", flip_row, $time);
    end
  end

endmodule

bind anf_stage_sram anf_tb_inject #(
    .ROWS(ROWS)
) u_inject (
    .clk(clk),
    .rst_n(rst_n),
    .dec_write(dec_valid && dec_ready),
    .dec_row(dec_row)
);
