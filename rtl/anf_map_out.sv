// Map results and epochs

module anf_map_out
  import anf_pkg::*;
#(
    parameter int unsigned OUT_DEPTH   = 8,
    parameter int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic p3_host,
    input logic p3_gc,
    input logic p3_vc,
    input anf_map_rsp_t p3_rsp,
    input anf_vc_update_t p3_vc_data,
    input logic advance,
    input logic [OWNER_W-1:0] advance_owner,
    input logic stamp,
    output logic [EPOCH_W-1:0] epoch,
    output logic advance_pending,
    output logic [OUT_COUNT_W-1:0] host_count,
    output logic [OUT_COUNT_W-1:0] gc_count,
    output logic [OUT_COUNT_W-1:0] vc_count,
    output logic host_rsp_valid,
    input logic host_rsp_ready,
    output anf_map_rsp_t host_rsp,
    output logic gc_rsp_valid,
    input logic gc_rsp_ready,
    output anf_map_rsp_t gc_rsp,
    output logic vc_valid,
    input logic vc_ready,
    output anf_vc_update_t vc
);

  localparam int unsigned HELD_W = OUT_COUNT_W + 2;

  logic         [OWNER_W-1:0]             advance_id;
  logic         [ EPOCHS-1:0][HELD_W-1:0] held;
  logic                                   advance_send;
  logic                                   gc_hold;
  logic                                   gc_hold_advance;
  logic                                   gc_pick_advance;
  logic                                   gc_fifo_valid;
  logic                                   gc_fifo_ready;
  anf_map_rsp_t                           gc_fifo_rsp;
  anf_map_rsp_t                           advance_rsp;

  // Queue the results
  anf_fifo #(
      .T(anf_map_rsp_t),
      .DEPTH(OUT_DEPTH)
  ) u_host_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p3_host),
      .in_ready(),
      .in_data(p3_rsp),
      .out_valid(host_rsp_valid),
      .out_ready(host_rsp_ready),
      .out_data(host_rsp),
      .count(host_count)
  );

  anf_fifo #(
      .T(anf_map_rsp_t),
      .DEPTH(OUT_DEPTH)
  ) u_gc_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p3_gc),
      .in_ready(),
      .in_data(p3_rsp),
      .out_valid(gc_fifo_valid),
      .out_ready(gc_fifo_ready),
      .out_data(gc_fifo_rsp),
      .count(gc_count)
  );

  anf_fifo #(
      .T(anf_vc_update_t),
      .DEPTH(OUT_DEPTH)
  ) u_vc_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p3_vc),
      .in_ready(),
      .in_data(p3_vc_data),
      .out_valid(vc_valid),
      .out_ready(vc_ready),
      .out_data(vc),
      .count(vc_count)
  );

  // Answer an advance only once every older lookup result has been taken, so
  // no PPA can sit between the map and its holder uncounted
  always_comb begin
    advance_send = advance_pending;
    for (int e = 0; e < EPOCHS; e++) begin
      if (EPOCH_W'(e) != epoch && held[e] != '0) begin
        advance_send = 1'b0;
      end
    end
  end

  assign advance_rsp.kind    = MAP_EPOCH;
  assign advance_rsp.id      = advance_id;
  assign advance_rsp.swapped = 1'b0;
  assign advance_rsp.ppa     = PPA_UNMAPPED;
  assign advance_rsp.epoch   = epoch;

  // Keep the GC output steady while it waits
  assign gc_pick_advance     = gc_hold ? gc_hold_advance : advance_send;
  assign gc_rsp_valid        = gc_pick_advance || gc_fifo_valid;
  assign gc_rsp              = gc_pick_advance ? advance_rsp : gc_fifo_rsp;
  assign gc_fifo_ready       = gc_rsp_ready && !gc_pick_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch           <= '0;
      advance_pending <= 1'b0;
      advance_id      <= '0;
      held            <= '0;
      gc_hold         <= 1'b0;
      gc_hold_advance <= 1'b0;
    end else begin
      gc_hold         <= gc_rsp_valid && !gc_rsp_ready;
      gc_hold_advance <= gc_pick_advance;
      if (advance) begin
        epoch           <= epoch + 1'b1;
        advance_pending <= 1'b1;
        advance_id      <= advance_owner;
      end else if (gc_pick_advance && gc_rsp_ready) begin
        advance_pending <= 1'b0;
      end

      // Count lookup results not yet taken, per epoch
      for (int e = 0; e < EPOCHS; e++) begin
        held[e] <= held[e]
            + HELD_W'(stamp && epoch == EPOCH_W'(e))
            - HELD_W'(host_rsp_valid && host_rsp_ready && host_rsp.kind == MAP_LOOKUP
                      && host_rsp.epoch == EPOCH_W'(e))
            - HELD_W'(gc_fifo_valid && gc_fifo_ready && gc_fifo_rsp.kind == MAP_LOOKUP
                      && gc_fifo_rsp.epoch == EPOCH_W'(e));
      end
    end
  end

`ifndef SYNTHESIS
  host_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) p3_host |-> host_count < OUT_COUNT_W'(OUT_DEPTH));
  gc_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) p3_gc |-> gc_count < OUT_COUNT_W'(OUT_DEPTH));
  vc_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) p3_vc |-> vc_count < OUT_COUNT_W'(OUT_DEPTH));
  host_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp_valid && !host_rsp_ready |=> host_rsp_valid
      && $stable(
      host_rsp
  ));
  gc_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n) gc_rsp_valid && !gc_rsp_ready |=> gc_rsp_valid
      && $stable(
      gc_rsp
  ));
  vc_held :
  assert property (@(posedge clk) disable iff (!rst_n) vc_valid && !vc_ready |=> vc_valid && $stable(
      vc
  ));
`endif

endmodule
