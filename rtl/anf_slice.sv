// Register slice

module anf_slice #(
    parameter type T = logic
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  logic running;
  logic main_valid;
  logic skid_valid;
  T     main_data;
  T     skid_data;

  // Take nothing while in reset
  assign in_ready  = running && !skid_valid;
  assign out_valid = main_valid;
  assign out_data  = main_data;

  // Hold valid state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running    <= 1'b0;
      main_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      running <= 1'b1;
      if (!main_valid || out_ready) begin
        main_valid <= skid_valid || (in_valid && in_ready);
        skid_valid <= 1'b0;
      end else if (in_valid && in_ready) begin
        skid_valid <= 1'b1;
      end
    end
  end

  // Move data
  always_ff @(posedge clk) begin
    if (!main_valid || out_ready) begin
      main_data <= skid_valid ? skid_data : in_data;
    end
    if (in_valid && in_ready && main_valid && !out_ready) begin
      skid_data <= in_data;
    end
  end

`ifndef SYNTHESIS
  hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);
  hold_data :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_data
  ));
`endif

endmodule
