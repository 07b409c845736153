// Map compare-and-swap proof

module anf_formal_cas
  import anf_pkg::*;
#(
    parameter int unsigned WAYS = 2,
    parameter int unsigned SET_W = 1,
    parameter int unsigned LINES = 8,
    parameter int unsigned LINE_BITS = $clog2(LINES)
) (
    input logic                  clk,
    input logic                  request_op,
    input logic                  fill_op,
    input logic                  clean_op,
    input anf_map_req_t          req,
    input logic [LINE_BITS-1:0]  line_pick,
    input logic [     WAYS-1:0]  lock_ways
);

  localparam int unsigned SETS = 1 << SET_W;
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned LINE_W = LPN_W - 2;
  localparam int unsigned TAG_W = LINE_W - SET_W;
  localparam int unsigned TAG_ROW_W = WAY_W + WAYS * (TAG_W + 2);
  localparam int unsigned DATA_ROW_W = WAYS * MAP_DATA_W;
  localparam int unsigned LPNS = LINES * 4;

  typedef struct packed {
    logic             valid;
    logic             dirty;
    logic [TAG_W-1:0] tag;
  } way_tag_t;

  typedef struct packed {
    logic [WAY_W-1:0]    victim;
    way_tag_t [WAYS-1:0] ways;
  } tag_row_t;

  typedef logic [WAYS-1:0][MAP_DATA_W-1:0] data_row_t;

  logic                  rst_n = 1'b0;
  logic [    LINE_W-1:0] line;
  logic [     SET_W-1:0] set;
  tag_row_t              tags_q      [SETS];
  data_row_t             data_q      [SETS];
  logic [MAP_DATA_W-1:0] backing     [LINES];
  logic [     PPA_W-1:0] next_ppa;
  logic [     LPN_W-1:0] watched_lpn;
  logic [     LPN_W-1:0] other_lpn;
  logic [     PPA_W-1:0] watched_view;
  logic [     PPA_W-1:0] other_view;
  logic [     PPA_W-1:0] request_view;
  logic                  gc_read_valid;
  logic [     PPA_W-1:0] gc_read_ppa;
  logic                  host_since;
  logic                  line_cached;

  // Set outputs
  logic                  hit;
  logic                  is_access;
  logic                  is_epoch;
  logic                  join_list;
  logic                  apply;
  logic                  miss;
  logic [     PPA_W-1:0] old_ppa;
  logic                  swap;
  logic                  stamp;
  logic [     WAY_W-1:0] victim_way;
  logic                  clean_last;
  logic                  write2;
  logic [ TAG_ROW_W-1:0] new_tag_bits;
  logic [DATA_ROW_W-1:0] new_data_bits;
  logic                  wb_push;
  logic [    LINE_W-1:0] wb_push_line;
  logic [MAP_DATA_W-1:0] wb_push_data;
  logic                  filled;
  logic                  refill;

  // Hold reset for the first cycle, and pick the watched LPN once
  always_ff @(posedge clk) begin
    rst_n       <= 1'b1;
    watched_lpn <= watched_lpn;
    other_lpn   <= other_lpn;
  end

  // Requests carry their own line, fills and clean steps name one
  assign line = request_op ? req.lpn[LPN_W-1:2] : LINE_W'(line_pick);
  assign set  = line[SET_W-1:0];

  anf_map_set #(
      .WAYS  (WAYS),
      .SET_W (SET_W),
      .LINE_W(LINE_W)
  ) dut (
      .cur_tag_bits(tags_q[set]),
      .cur_data_bits(data_q[set]),
      .line(line),
      .req(req),
      .fill(backing[line[LINE_BITS-1:0]]),
      .request_op(request_op),
      .replay_op(1'b0),
      .fill_op(fill_op),
      .clean_op(clean_op),
      .mshr_hit(1'b0),
      .lock_ways(lock_ways),
      .hit(hit),
      .is_access(is_access),
      .is_epoch(is_epoch),
      .join_list(join_list),
      .apply(apply),
      .miss(miss),
      .old_ppa(old_ppa),
      .swap(swap),
      .stamp(stamp),
      .victim_way(victim_way),
      .clean_last(clean_last),
      .write2(write2),
      .new_tag_bits(new_tag_bits),
      .new_data_bits(new_data_bits),
      .wb_push(wb_push),
      .wb_push_line(wb_push_line),
      .wb_push_data(wb_push_data),
      .filled(filled),
      .refill(refill)
  );

  // Read an LPN as the map holds it, cache before DRAM
  function automatic logic [PPA_W-1:0] view(logic [LPN_W-1:0] lpn);
    logic [LINE_W-1:0] lpn_line;
    logic [PPA_W-1:0]  result;
    lpn_line = lpn[LPN_W-1:2];
    result   = backing[lpn_line[LINE_BITS-1:0]][lpn[1:0]*PPA_W+:PPA_W];
    for (int way = 0; way < WAYS; way++) begin
      if (tags_q[lpn_line[SET_W-1:0]].ways[way].valid
          && tags_q[lpn_line[SET_W-1:0]].ways[way].tag == lpn_line[LINE_W-1:SET_W]) begin
        result = data_q[lpn_line[SET_W-1:0]][way][lpn[1:0]*PPA_W+:PPA_W];
      end
    end
    return result;
  endfunction

  assign watched_view = view(watched_lpn);
  assign other_view   = view(other_lpn);
  assign request_view = view(req.lpn);

  always_comb begin
    line_cached = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      if (tags_q[set].ways[way].valid && tags_q[set].ways[way].tag == line[LINE_W-1:SET_W]) begin
        line_cached = 1'b1;
      end
    end
  end

  // One operation a cycle in the small LPN space, every new PPA fresh, and
  // GC moves of mapped pages only
  always_comb begin
    if (rst_n) begin
      assume (32'(request_op) + 32'(fill_op) + 32'(clean_op) <= 1);
      assume (req.lpn < LPN_W'(LPNS));
      assume (watched_lpn < LPN_W'(LPNS));
      assume (other_lpn < LPN_W'(LPNS) && other_lpn != watched_lpn);
      assume (req.kind != MAP_EPOCH);
      assume (!(req.kind == MAP_UPDATE) || req.new_ppa == next_ppa
          || (req.match_any && req.new_ppa == PPA_UNMAPPED));
      assume (!fill_op || !line_cached);
      assume (!(req.kind == MAP_UPDATE && !req.match_any) || req.expect_ppa != PPA_UNMAPPED);
    end
  end

  // Apply the new set and the write-back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < SETS; index++) begin
        tags_q[index] <= '0;
      end
      for (int index = 0; index < LINES; index++) begin
        backing[index] <= '1;
      end
      next_ppa      <= '0;
      gc_read_valid <= 1'b0;
      host_since    <= 1'b0;
    end else begin
      if (write2) begin
        tags_q[set] <= tag_row_t'(new_tag_bits);
        data_q[set] <= data_row_t'(new_data_bits);
      end
      if (wb_push) begin
        backing[wb_push_line[LINE_BITS-1:0]] <= wb_push_data;
      end
      if (request_op && req.kind == MAP_UPDATE) begin
        next_ppa <= next_ppa + 1'b1;
      end

      // Follow one GC read of the watched LPN and the host writes after it
      if (stamp && req.lpn == watched_lpn) begin
        gc_read_valid <= 1'b1;
        gc_read_ppa   <= old_ppa;
        host_since    <= 1'b0;
      end else if (swap && req.match_any && req.lpn == watched_lpn) begin
        host_since <= 1'b1;
      end
    end
  end

  // Swap exactly when the entry still holds the expected PPA
  always_comb begin
    if (rst_n && request_op && req.kind == MAP_UPDATE && hit) begin
      swap_on_match :
      assert (swap == (req.match_any || request_view == req.expect_ppa));
    end
  end

  // Drop a GC move that lost to a host write
  always_comb begin
    if (rst_n && request_op && req.kind == MAP_UPDATE && !req.match_any && req.lpn == watched_lpn
        && gc_read_valid && host_since && req.expect_ppa == gc_read_ppa) begin
      gc_move_dropped :
      assert (!swap);
    end
  end

  // Map no two LPNs to one physical page
  always_comb begin
    if (rst_n) begin
      one_owner :
      assert (watched_view == PPA_UNMAPPED || watched_view != other_view);
    end
  end

endmodule
