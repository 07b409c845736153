// Map miss status holding registers

module anf_map_mshr
  import anf_pkg::*;
#(
    parameter int unsigned MSHRS  = 32,
    parameter int unsigned WAITS  = 64,
    parameter int unsigned LINE_W = 30,
    parameter int unsigned SET_W  = 13,
    parameter int unsigned WAYS   = 4,
    parameter type         T      = logic
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Line match for the request in P2
    input  logic [         LINE_W-1:0] find_line,
    output logic                       find_hit,
    output logic [  $clog2(MSHRS)-1:0] find_mshr,
    // Ways held by replays in the set of P2
    input  logic [          SET_W-1:0] lock_set,
    output logic [           WAYS-1:0] lock_ways,
    // P2 actions, at most one per cycle
    input  logic                       join_valid,
    input  logic [  $clog2(MSHRS)-1:0] join_mshr,
    input  logic                       open_valid,
    input  logic [         LINE_W-1:0] open_line,
    input  logic                       open_ready,
    input  logic [     MAP_DATA_W-1:0] open_data,
    input  T                           wait_data,
    input  logic                       wait_gc,
    output logic [  $clog2(MSHRS)-1:0] open_mshr,
    input  logic                       filled_valid,
    input  logic [  $clog2(MSHRS)-1:0] filled_mshr,
    input  logic [   $clog2(WAYS)-1:0] filled_way,
    input  logic                       refill_valid,
    input  logic [  $clog2(MSHRS)-1:0] refill_mshr,
    // Lines returned from DRAM
    input  logic                       line_valid,
    input  logic [  $clog2(MSHRS)-1:0] line_mshr,
    input  logic [     MAP_DATA_W-1:0] line_data,
    // Replays and fills offered to P0
    input  logic                       host_room,
    input  logic                       gc_room,
    output logic                       replay_valid,
    output logic [  $clog2(MSHRS)-1:0] replay_mshr,
    output logic [         LINE_W-1:0] replay_line,
    output T                           replay_data,
    input  logic                       replay_take,
    output logic                       fill_valid,
    output logic [  $clog2(MSHRS)-1:0] fill_mshr,
    output logic [         LINE_W-1:0] fill_line,
    output logic [     MAP_DATA_W-1:0] fill_data,
    input  logic                       fill_take,
    // Replays that have not reached P2
    input  logic                       p1_replay,
    input  logic [  $clog2(MSHRS)-1:0] p1_mshr,
    // Room
    output logic [$clog2(MSHRS+1)-1:0] free_mshrs,
    output logic [$clog2(WAITS+1)-1:0] free_waits
);

  localparam int unsigned MSHR_W = $clog2(MSHRS);
  localparam int unsigned WAIT_W = $clog2(WAITS);
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned MCOUNT_W = $clog2(MSHRS + 1);
  localparam int unsigned WCOUNT_W = $clog2(WAITS + 1);

  typedef enum logic [2:0] {
    M_FREE    = 3'd0,
    M_PENDING = 3'd1,
    M_READY   = 3'd2,
    M_FILLING = 3'd3,
    M_REPLAY  = 3'd4
  } mshr_state_e;

  mshr_state_e [ MSHRS-1:0]                 state;
  logic        [ MSHRS-1:0][    LINE_W-1:0] line;
  logic        [ MSHRS-1:0][MAP_DATA_W-1:0] data;
  logic        [ MSHRS-1:0][     WAY_W-1:0] way;
  logic        [ MSHRS-1:0]                 listed;
  logic        [ MSHRS-1:0][    WAIT_W-1:0] head;
  logic        [ MSHRS-1:0][    WAIT_W-1:0] tail;
  T            [ WAITS-1:0]                 waiting;
  logic        [ WAITS-1:0]                 waiting_gc;
  logic        [ MSHRS-1:0]                 head_gc;
  logic                                     pop_next_gc;
  logic        [ MSHRS-1:0]                 eligible;
  logic        [ WAITS-1:0][    WAIT_W-1:0] next;
  logic        [ WAITS-1:0]                 wait_free;
  logic        [WAIT_W-1:0]                 new_wait;
  logic        [ MSHRS-1:0]                 popping;
  logic        [ MSHRS-1:0]                 pushing;
  logic        [ MSHRS-1:0]                 single;
  logic        [ MSHRS-1:0]                 empty_after;
  logic        [ MSHRS-1:0]                 freeing;
  logic                                     freed;
  logic                                     push;
  logic        [MSHR_W-1:0]                 push_mshr;

  // Match the line of P2
  always_comb begin
    find_hit  = 1'b0;
    find_mshr = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (state[m] != M_FREE && line[m] == find_line) begin
        find_hit  = 1'b1;
        find_mshr = MSHR_W'(m);
      end
    end
  end

  // Lock the ways that replays still need
  always_comb begin
    lock_ways = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (state[m] == M_REPLAY && line[m][SET_W-1:0] == lock_set) begin
        lock_ways[way[m]] = 1'b1;
      end
    end
  end

  // Pick a free MSHR and a free waiting entry
  always_comb begin
    open_mshr = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (state[m] == M_FREE) begin
        open_mshr = MSHR_W'(m);
      end
    end
    new_wait = '0;
    for (int w = WAITS - 1; w >= 0; w--) begin
      if (wait_free[w]) begin
        new_wait = WAIT_W'(w);
      end
    end
  end

  // Offer a replay only when its result has room. Each list keeps the class
  // of its head in a flop, so the choice reads no pool entry, and a head that
  // waits for room does not hold up other lines.
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      eligible[m] = state[m] == M_REPLAY && listed[m] && (head_gc[m] ? gc_room : host_room);
    end
  end

  // Offer the first eligible replay and the first ready fill
  always_comb begin
    replay_mshr = '0;
    fill_valid  = 1'b0;
    fill_mshr   = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (eligible[m]) begin
        replay_mshr = MSHR_W'(m);
      end
      if (state[m] == M_READY) begin
        fill_valid = 1'b1;
        fill_mshr  = MSHR_W'(m);
      end
    end
  end
  assign replay_valid = |eligible;
  assign replay_line  = line[replay_mshr];
  assign replay_data  = waiting[head[replay_mshr]];
  assign fill_line    = line[fill_mshr];
  assign fill_data    = data[fill_mshr];

  // Count free entries in registers, so the room check at P0 stays short
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      freeing[m] = state[m] == M_REPLAY && empty_after[m] && !popping[m]
          && !(p1_replay && p1_mshr == MSHR_W'(m));
    end
  end

  // A freed MSHR is counted one cycle late, which only delays admission
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed      <= 1'b0;
      free_mshrs <= MCOUNT_W'(MSHRS);
      free_waits <= WCOUNT_W'(WAITS);
    end else begin
      freed      <= |freeing;
      free_mshrs <= free_mshrs - MCOUNT_W'(open_valid) + MCOUNT_W'(freed);
      free_waits <= free_waits - WCOUNT_W'(push) + WCOUNT_W'(replay_take);
    end
  end

  assign push      = join_valid || open_valid;
  assign push_mshr = join_valid ? join_mshr : open_mshr;

  // List moves of this cycle
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      popping[m]     = replay_take && replay_mshr == MSHR_W'(m);
      pushing[m]     = push && push_mshr == MSHR_W'(m);
      single[m]      = head[m] == tail[m];
      empty_after[m] = (!listed[m] || (popping[m] && single[m])) && !pushing[m];
    end
  end

  // Class of the entry behind the head being popped
  assign pop_next_gc = waiting_gc[next[head[replay_mshr]]];

  // MSHR state and lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= '{default: M_FREE};
      listed    <= '0;
      head      <= '0;
      head_gc   <= '0;
      tail      <= '0;
      wait_free <= '1;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        // Pop the head, push at the tail
        if (popping[m] && single[m]) begin
          listed[m] <= 1'b0;
        end else if (popping[m]) begin
          head[m]    <= next[head[m]];
          head_gc[m] <= pop_next_gc;
        end
        if (pushing[m]) begin
          listed[m] <= 1'b1;
          tail[m]   <= new_wait;
          if (!listed[m] || (popping[m] && single[m])) begin
            head[m]    <= new_wait;
            head_gc[m] <= wait_gc;
          end
        end

        // Move through the miss
        if (open_valid && open_mshr == MSHR_W'(m)) begin
          state[m] <= open_ready ? M_READY : M_PENDING;
        end
        if (line_valid && line_mshr == MSHR_W'(m)) begin
          state[m] <= M_READY;
        end
        if (fill_take && fill_mshr == MSHR_W'(m)) begin
          state[m] <= M_FILLING;
        end
        if (refill_valid && refill_mshr == MSHR_W'(m)) begin
          state[m] <= M_READY;
        end
        if (filled_valid && filled_mshr == MSHR_W'(m)) begin
          state[m] <= M_REPLAY;
        end

        // Free once the list is empty and its last replay has passed P2, so a
        // newer request of the line that sits ahead of that replay still joins
        if (freeing[m]) begin
          state[m] <= M_FREE;
        end
      end

      // Waiting entries
      if (replay_take) begin
        wait_free[head[replay_mshr]] <= 1'b1;
      end
      if (push) begin
        wait_free[new_wait] <= 1'b0;
      end
    end
  end

  // Payloads
  always_ff @(posedge clk) begin
    if (push) begin
      waiting[new_wait]    <= wait_data;
      waiting_gc[new_wait] <= wait_gc;
      if (listed[push_mshr] && !(replay_take && replay_mshr == push_mshr
                                 && head[push_mshr] == tail[push_mshr])) begin
        next[tail[push_mshr]] <= new_wait;
      end
    end
    if (open_valid) begin
      line[open_mshr] <= open_line;
      if (open_ready) begin
        data[open_mshr] <= open_data;
      end
    end
    if (line_valid) begin
      data[line_mshr] <= line_data;
    end
    if (filled_valid) begin
      way[filled_mshr] <= filled_way;
    end
  end

`ifndef SYNTHESIS
  logic [MSHRS-1:0] state_free;
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      state_free[m] = state[m] == M_FREE;
    end
  end

  one_p2_action :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {join_valid, open_valid, filled_valid, refill_valid}
  ));
  open_needs_free :
  assert property (@(posedge clk) disable iff (!rst_n) open_valid |-> state[open_mshr] == M_FREE);
  push_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> wait_free[new_wait]);
  line_for_pending :
  assert property (@(posedge clk) disable iff (!rst_n) line_valid |-> state[line_mshr] == M_PENDING);
  filled_was_filling :
  assert property (@(posedge clk) disable iff (!rst_n) filled_valid |-> state[filled_mshr] == M_FILLING);
  mshr_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) free_mshrs + MCOUNT_W'(freed) == MCOUNT_W'(
      $countones(
      state_free
  )));
  one_free_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(freeing));
  wait_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) free_waits == WCOUNT_W'($countones(
      wait_free
  )));
  head_class_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid |-> head_gc[replay_mshr] == waiting_gc[head[replay_mshr]]);
  join_open_line :
  assert property (@(posedge clk) disable iff (!rst_n) join_valid |-> state[join_mshr] != M_FREE);
`endif

endmodule
