// Hazard CAM

module anf_cmdq_cam
  import anf_pkg::*;
#(
    parameter int unsigned ENTRIES = 1024
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       advance,
    input  logic [          LPN_W-1:0] search_lpn,
    input  logic                       retire_valid,
    input  logic [$clog2(ENTRIES)-1:0] retire_index,
    input  logic                       insert_valid,
    input  logic [$clog2(ENTRIES)-1:0] insert_index,
    input  logic [          LPN_W-1:0] insert_lpn,
    input  logic                       insert_linked,
    input  logic [$clog2(ENTRIES)-1:0] insert_link,
    output logic                       hit,
    output logic [$clog2(ENTRIES)-1:0] hit_index
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned GROUP_SIZE = 32;
  localparam int unsigned GROUP_W = $clog2(GROUP_SIZE);
  localparam int unsigned GROUPS = ENTRIES / GROUP_SIZE;
  localparam int unsigned GROUP_INDEX_W = INDEX_W - GROUP_W;

  if (ENTRIES % GROUP_SIZE != 0) begin : g_size_check
    $error("CAM entries must be a multiple of the group size");
  end

  // Entries
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0] entry_youngest;
  logic [  LPN_W-1:0] entry_lpn       [ENTRIES];

  // Pipeline
  logic [ENTRIES-1:0] retire_mask;
  logic [ENTRIES-1:0] match_next;
  logic [ENTRIES-1:0] match_q;
  logic [ENTRIES-1:0] match_live;
  logic [ GROUPS-1:0] group_any_next;
  logic [GROUP_W-1:0] group_index_next[ GROUPS];
  logic [ GROUPS-1:0] group_any;
  logic [GROUP_W-1:0] group_index     [ GROUPS];
  logic [ GROUPS-1:0] group_live;
  logic               hit_next;
  logic [INDEX_W-1:0] hit_index_next;
  logic               hit_q;

  // Retirements clear every stage in the cycle they happen, so a stalled or
  // moving search never reports an entry that has left.
  assign retire_mask = retire_valid ? (ENTRIES'(1) << retire_index) : '0;

  // Compare the youngest entry of every LPN
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      match_next[i] = entry_valid[i] && entry_youngest[i] && entry_lpn[i] == search_lpn;
    end
    match_next = match_next & ~retire_mask;
  end

  // Reduce each group of 32
  assign match_live = match_q & ~retire_mask;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any_next[g]   = |match_live[g*GROUP_SIZE+:GROUP_SIZE];
      group_index_next[g] = '0;
      for (int i = 0; i < GROUP_SIZE; i++) begin
        if (match_live[g*GROUP_SIZE+i]) begin
          group_index_next[g] = group_index_next[g] | GROUP_W'(i);
        end
      end
    end
  end

  // Reduce the groups
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_live[g] = group_any[g] && !(retire_valid && retire_index == {GROUP_INDEX_W'(g), group_index[g]});
    end
    hit_next = |group_live;
    hit_index_next = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_live[g]) begin
        hit_index_next = hit_index_next | {GROUP_INDEX_W'(g), group_index[g]};
      end
    end
  end

  // Step the search stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q   <= '0;
      group_any <= '0;
      hit_q     <= 1'b0;
    end else if (advance) begin
      match_q   <= match_next;
      group_any <= group_any_next;
      hit_q     <= hit_next;
    end else begin
      match_q   <= match_live;
      group_any <= group_live;
      hit_q     <= hit;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      group_index <= group_index_next;
      hit_index   <= hit_index_next;
    end
  end

  assign hit = hit_q && !(retire_valid && retire_index == hit_index);

  // Update entry flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid    <= '0;
      entry_youngest <= '0;
    end else begin
      if (retire_valid) begin
        entry_valid[retire_index] <= 1'b0;
      end
      if (insert_valid && insert_linked) begin
        entry_youngest[insert_link] <= 1'b0;
      end
      if (insert_valid) begin
        entry_valid[insert_index]    <= 1'b1;
        entry_youngest[insert_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert_valid) begin
      entry_lpn[insert_index] <= insert_lpn;
    end
  end

`ifndef SYNTHESIS
  // The youngest flag is unique per LPN, so a search matches at most once
  one_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match_q));
  insert_free :
  assert property (@(posedge clk) disable iff (!rst_n) insert_valid |-> !entry_valid[insert_index]);
  link_youngest :
  assert property (@(posedge clk) disable iff (!rst_n)
      insert_valid && insert_linked |-> entry_valid[insert_link] && entry_youngest[insert_link]
      && entry_lpn[insert_link] == insert_lpn);
  retire_present :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> entry_valid[retire_index]);
  retire_not_linked :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid && insert_valid && insert_linked |-> retire_index != insert_link);
`endif

endmodule
