// Map clean walk

module anf_map_walk #(
    parameter int unsigned SETS  = 4,
    parameter int unsigned SET_W = $clog2(SETS)
) (
    input logic clk,
    input logic rst_n,
    input logic clean_start,
    input logic init_active,
    input logic wb_room,
    input logic step_in_flight,
    input logic step_done,
    input logic take_clean,
    output logic walk_active,
    output logic [SET_W-1:0] walk_set,
    output logic walk_ready,
    output logic walk_first
);

  localparam int unsigned WALK_PATIENCE = 4;
  localparam int unsigned WALK_WAIT_W = $clog2(WALK_PATIENCE + 1);

  logic                   clean_start_q;
  logic [WALK_WAIT_W-1:0] walk_wait;

  // A walk step that has waited WALK_PATIENCE cycles goes ahead of fills and
  // new requests, so traffic cannot hold the walk off
  assign walk_ready = walk_active && !step_in_flight && wb_room;
  assign walk_first = walk_ready && walk_wait == WALK_WAIT_W'(WALK_PATIENCE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_start_q <= 1'b0;
      walk_active   <= 1'b0;
      walk_set      <= '0;
      walk_wait     <= '0;
    end else begin
      clean_start_q <= clean_start;

      // Count the cycles a ready step was passed over
      if (!walk_active || take_clean) begin
        walk_wait <= '0;
      end else if (walk_ready && !walk_first) begin
        walk_wait <= walk_wait + 1'b1;
      end

      if (clean_start && !clean_start_q && !walk_active && !init_active) begin
        walk_active <= 1'b1;
        walk_set    <= '0;
      end else if (step_done) begin
        walk_set <= walk_set + 1'b1;
        if (walk_set == SET_W'(SETS - 1)) begin
          walk_active <= 1'b0;
        end
      end
    end
  end

endmodule
