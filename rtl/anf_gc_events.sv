// GC rescoring events

module anf_gc_events
  import anf_pkg::*;
#(
    parameter int unsigned BLOCKS = 4096
) (
    input logic clk,
    input logic rst_n,
    input logic walking,
    input logic [7:0] wear_weight,
    // Block numbers keep the full-size width in every build
    /* verilator lint_off UNUSEDSIGNAL */
    input logic closed_valid,
    input logic [BLOCK_W-1:0] closed_block,
    input logic closed,
    input logic idle_valid,
    input logic [BLOCK_W-1:0] idle_block,
    input logic idle,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic vc_taken,
    input logic [$clog2(BLOCKS)-1:0] vc_new_block,
    output logic closed_event,
    output logic [$clog2(BLOCKS)-1:0] closed_event_block,
    output logic closed_event_state,
    output logic idle_event,
    output logic [$clog2(BLOCKS)-1:0] idle_event_block,
    output logic idle_event_state,
    output logic closed_q_valid,
    input logic closed_q_pop,
    output logic [$clog2(BLOCKS)-1:0] closed_q_block,
    output logic idle_q_valid,
    input logic idle_q_pop,
    output logic [$clog2(BLOCKS)-1:0] idle_q_block,
    output logic new_q_valid,
    output logic new_q_full,
    input logic new_q_pop,
    output logic [$clog2(BLOCKS)-1:0] new_q_block,
    output logic rescan_valid,
    input logic rescan_take,
    output logic [$clog2(BLOCKS)-1:0] rescan_index,
    output logic [7:0] weight
);

  localparam int unsigned ROW_W = $clog2(BLOCKS);
  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned NEW_DEPTH = 4;

  logic                            closed_q_ready;
  logic                            idle_q_ready;
  logic                            new_q_push;
  logic [NEW_DEPTH-1:0]            new_used;
  logic [NEW_DEPTH-1:0][ROW_W-1:0] new_entry;
  logic [NEW_DEPTH-1:0]            new_match;
  logic [NEW_DEPTH-1:0]            new_first_used;
  logic [NEW_DEPTH-1:0]            new_first_free;
  logic                            rescan;
  logic                            rescan_turn;

  // Register allocator events, which leave its RAM outputs late in the cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_event       <= 1'b0;
      closed_event_block <= '0;
      closed_event_state <= 1'b0;
      idle_event         <= 1'b0;
      idle_event_block   <= '0;
      idle_event_state   <= 1'b0;
    end else begin
      closed_event       <= closed_valid;
      closed_event_block <= ROW_W'(closed_block);
      closed_event_state <= closed;
      idle_event         <= idle_valid;
      idle_event_block   <= ROW_W'(idle_block);
      idle_event_state   <= idle;
    end
  end

  // Queue superblock state and commit changes from the allocator
  anf_fifo #(
      .T(logic [ROW_W-1:0]),
      .DEPTH(EVENT_DEPTH)
  ) u_closed_q (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(closed_event && !walking),
      .in_ready(closed_q_ready),
      .in_data(closed_event_block),
      .out_valid(closed_q_valid),
      .out_ready(closed_q_pop),
      .out_data(closed_q_block),
      .count()
  );

  anf_fifo #(
      .T(logic [ROW_W-1:0]),
      .DEPTH(EVENT_DEPTH)
  ) u_idle_q (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(idle_event && !walking),
      .in_ready(idle_q_ready),
      .in_data(idle_event_block),
      .out_valid(idle_q_valid),
      .out_ready(idle_q_pop),
      .out_data(idle_q_block),
      .count()
  );

  // Keep the set of new superblocks still to rescore. Updates into a
  // superblock already in the set add nothing, and the set drains when
  // updates pause, so the open superblocks of both streams cost no update
  // slot. Their scores matter only once they are closed, which queues them
  // again.
  always_comb begin
    new_first_used = '0;
    new_first_free = '0;
    for (int i = NEW_DEPTH - 1; i >= 0; i--) begin
      new_match[i] = new_used[i] && new_entry[i] == vc_new_block;
      if (new_used[i]) begin
        new_first_used = NEW_DEPTH'(1) << i;
      end else begin
        new_first_free = NEW_DEPTH'(1) << i;
      end
    end
    new_q_block = '0;
    for (int i = 0; i < NEW_DEPTH; i++) begin
      if (new_first_used[i]) begin
        new_q_block = new_entry[i];
      end
    end
  end

  assign new_q_valid = |new_used;
  assign new_q_full  = &new_used;
  assign new_q_push  = vc_taken && !(|new_match);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_used  <= '0;
      new_entry <= '0;
    end else begin
      for (int i = 0; i < NEW_DEPTH; i++) begin
        if (new_q_push && new_first_free[i]) begin
          new_used[i]  <= 1'b1;
          new_entry[i] <= vc_new_block;
        end
        if (new_q_pop && new_first_used[i]) begin
          new_used[i] <= 1'b0;
        end
      end
    end
  end

  // Rescore every superblock after a change of the wear weight, every other
  // cycle so that updates keep flowing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight       <= '0;
      rescan       <= 1'b0;
      rescan_index <= '0;
      rescan_turn  <= 1'b0;
    end else begin
      rescan_turn <= !rescan_turn;
      if (walking) begin
        weight <= wear_weight;
      end else if (wear_weight != weight) begin
        weight       <= wear_weight;
        rescan       <= 1'b1;
        rescan_index <= '0;
      end else if (rescan_take) begin
        rescan_index <= rescan_index + 1'b1;
        if (rescan_index == ROW_W'(BLOCKS - 1)) begin
          rescan <= 1'b0;
        end
      end
    end
  end

  assign rescan_valid = rescan && rescan_turn;

`ifndef SYNTHESIS
  no_lost_closed :
  assert property (@(posedge clk) disable iff (!rst_n) closed_event && !walking |-> closed_q_ready);
  no_lost_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle_event && !walking |-> idle_q_ready);
  no_event_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) walking |-> !closed_event && !idle_event);
  no_lost_new :
  assert property (@(posedge clk) disable iff (!rst_n) new_q_push |-> !new_q_full && !new_q_pop);
  rescan_taken_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n) rescan_take |-> rescan_valid);
`endif

endmodule
