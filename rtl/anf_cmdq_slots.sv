// Command slot allocator

module anf_cmdq_slots #(
    parameter int unsigned SLOTS = 1024
) (
    input  logic                     clk,
    input  logic                     rst_n,
    output logic                     avail,
    output logic [$clog2(SLOTS)-1:0] slot,
    input  logic                     take,
    input  logic                     free_valid,
    input  logic [$clog2(SLOTS)-1:0] free_slot
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);

  logic [COUNT_W-1:0] fresh;
  logic               fresh_left;
  logic               free_ready;
  logic               recycled_valid;
  logic [ SLOT_W-1:0] recycled_slot;

  // Hand out never-used slots first, so reset needs no walk
  assign fresh_left = fresh != COUNT_W'(SLOTS);
  assign avail = fresh_left || recycled_valid;
  assign slot = fresh_left ? fresh[SLOT_W-1:0] : recycled_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= '0;
    end else if (take && fresh_left) begin
      fresh <= fresh + 1'b1;
    end
  end

  // Recycle freed slots
  anf_cmdq_ramq #(
      .T(logic [SLOT_W-1:0]),
      .DEPTH(SLOTS)
  ) u_recycle (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(free_valid),
      .in_ready(free_ready),
      .in_data(free_slot),
      .out_valid(recycled_valid),
      .out_ready(take && !fresh_left),
      .out_data(recycled_slot)
  );

`ifndef SYNTHESIS
  logic [SLOTS-1:0] in_use;

  // Track owned slots for the checks below
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use <= '0;
    end else begin
      if (take) begin
        in_use[slot] <= 1'b1;
      end
      if (free_valid) begin
        in_use[free_slot] <= 1'b0;
      end
    end
  end

  take_avail :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> avail);
  no_double_allocation :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !in_use[slot]);
  free_owned :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> in_use[free_slot]);
  free_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> free_ready);
  not_same_slot :
  assert property (@(posedge clk) disable iff (!rst_n) take && free_valid |-> slot != free_slot);
`endif

endmodule
