// Host and GC read merge

module anf_read_arb
  import anf_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          host_valid,
    output logic          host_ready,
    input  anf_read_req_t host_req,
    input  logic          gc_valid,
    output logic          gc_ready,
    input  anf_read_req_t gc_req,
    output logic          out_valid,
    input  logic          out_ready,
    output anf_read_req_t out_req
);

  logic          slice_ready;
  logic          take_gc;
  logic          prefer_gc;
  anf_read_req_t picked;

  // Alternate when both wait
  assign take_gc    = gc_valid && (prefer_gc || !host_valid);
  assign picked     = take_gc ? gc_req : host_req;
  assign host_ready = slice_ready && !take_gc;
  assign gc_ready   = slice_ready && take_gc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_gc <= 1'b0;
    end else if (slice_ready && (host_valid || gc_valid)) begin
      prefer_gc <= !take_gc;
    end
  end

  anf_slice #(
      .T(anf_read_req_t)
  ) u_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(host_valid || gc_valid),
      .in_ready(slice_ready),
      .in_data(picked),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_req)
  );

`ifndef SYNTHESIS
  host_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_valid && !host_ready |=> host_valid && $stable(
      host_req
  ));
  gc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_valid && !gc_ready |=> gc_valid && $stable(
      gc_req
  ));
  gc_class_only :
  assert property (@(posedge clk) disable iff (!rst_n) gc_valid |-> gc_req.rclass == RC_GC);
`endif

endmodule
