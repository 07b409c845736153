// Map set compare and update

module anf_map_set
  import anf_pkg::*;
#(
    parameter int unsigned WAYS = 4,
    parameter int unsigned SET_W = 2,
    parameter int unsigned WAY_W = $clog2(WAYS),
    parameter int unsigned LINE_W = LPN_W - 2,
    parameter int unsigned TAG_W = LINE_W - SET_W,
    parameter int unsigned TAG_ROW_W = WAY_W + WAYS * (TAG_W + 2),
    parameter int unsigned DATA_ROW_W = WAYS * MAP_DATA_W
) (
    input logic [TAG_ROW_W-1:0] cur_tag_bits,
    input logic [DATA_ROW_W-1:0] cur_data_bits,
    input logic [LINE_W-1:0] line,
    input anf_map_req_t req,
    input logic [MAP_DATA_W-1:0] fill,
    input logic request_op,
    input logic replay_op,
    input logic fill_op,
    input logic clean_op,
    input logic mshr_hit,
    input logic [WAYS-1:0] lock_ways,
    output logic hit,
    output logic is_access,
    output logic is_epoch,
    output logic join_list,
    output logic apply,
    output logic miss,
    output logic [PPA_W-1:0] old_ppa,
    output logic swap,
    output logic stamp,
    output logic [WAY_W-1:0] victim_way,
    output logic clean_last,
    output logic write2,
    output logic [TAG_ROW_W-1:0] new_tag_bits,
    output logic [DATA_ROW_W-1:0] new_data_bits,
    output logic wb_push,
    output logic [LINE_W-1:0] wb_push_line,
    output logic [MAP_DATA_W-1:0] wb_push_data,
    output logic filled,
    output logic refill
);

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

  logic      [SET_W-1:0] set2;
  logic      [TAG_W-1:0] tag2;
  tag_row_t              cur_tags;
  data_row_t             cur_data;
  tag_row_t              new_tags;
  data_row_t             new_data;
  logic      [ WAYS-1:0] hit_ways;
  logic      [WAY_W-1:0] hit_way;
  logic                  victim_found;
  logic                  clean_found;
  logic      [WAY_W-1:0] clean_way;
  logic                  unused_request;

  // The line arrives on its own port
  assign unused_request = ^{req.id, req.lpn[LPN_W-1:2]};

  assign cur_tags      = tag_row_t'(cur_tag_bits);
  assign cur_data      = data_row_t'(cur_data_bits);
  assign new_tag_bits  = TAG_ROW_W'(new_tags);
  assign new_data_bits = DATA_ROW_W'(new_data);
  assign set2          = line[SET_W-1:0];
  assign tag2          = line[LINE_W-1:SET_W];

  // Compare the tags
  always_comb begin
    hit_ways = '0;
    hit_way  = '0;
    for (int w = 0; w < WAYS; w++) begin
      hit_ways[w] = cur_tags.ways[w].valid && cur_tags.ways[w].tag == tag2;
      if (hit_ways[w]) begin
        hit_way = WAY_W'(w);
      end
    end
  end
  assign hit = |hit_ways;

  // Classify the request
  assign is_epoch = (request_op || replay_op) && req.kind == MAP_EPOCH;
  assign is_access = (request_op || replay_op) && req.kind != MAP_EPOCH;
  assign join_list = is_access && request_op && mshr_hit;
  assign apply = is_access && !join_list && hit;
  assign miss = is_access && request_op && !mshr_hit && !hit;
  assign old_ppa = cur_data[hit_way][req.lpn[1:0]*PPA_W+:PPA_W];
  assign swap = apply && req.kind == MAP_UPDATE && (req.match_any || old_ppa == req.expect_ppa);
  assign stamp = apply && req.kind == MAP_LOOKUP;

  // Choose a victim for a fill: a free way, else the next unlocked way
  always_comb begin
    victim_found = 1'b0;
    victim_way   = '0;
    for (int k = WAYS - 1; k >= 0; k--) begin
      logic [WAY_W-1:0] w;
      w = cur_tags.victim + WAY_W'(k);
      if (!lock_ways[w]) begin
        victim_found = 1'b1;
        victim_way   = w;
      end
    end
    for (int k = WAYS - 1; k >= 0; k--) begin
      if (!cur_tags.ways[k].valid) begin
        victim_found = 1'b1;
        victim_way   = WAY_W'(k);
      end
    end
  end

  // Find the first dirty way for a clean-walk step
  always_comb begin
    int dirty;
    clean_found = 1'b0;
    clean_way   = '0;
    dirty       = 0;
    for (int k = WAYS - 1; k >= 0; k--) begin
      if (cur_tags.ways[k].valid && cur_tags.ways[k].dirty) begin
        clean_found = 1'b1;
        clean_way   = WAY_W'(k);
        dirty       = dirty + 1;
      end
    end
    clean_last = dirty <= 1;
  end

  // Build the new set and the write-back
  always_comb begin
    new_tags     = cur_tags;
    new_data     = cur_data;
    write2       = 1'b0;
    wb_push      = 1'b0;
    wb_push_line = {cur_tags.ways[victim_way].tag, set2};
    wb_push_data = cur_data[victim_way];
    filled       = 1'b0;
    refill       = 1'b0;
    if (swap) begin
      new_data[hit_way][req.lpn[1:0]*PPA_W+:PPA_W] = req.new_ppa;
      new_tags.ways[hit_way].dirty = 1'b1;
      write2 = 1'b1;
    end
    if (fill_op) begin
      if (victim_found) begin
        filled = 1'b1;
        write2 = 1'b1;
        wb_push = cur_tags.ways[victim_way].valid && cur_tags.ways[victim_way].dirty;
        new_tags.ways[victim_way].valid = 1'b1;
        new_tags.ways[victim_way].dirty = 1'b0;
        new_tags.ways[victim_way].tag = tag2;
        new_tags.victim = victim_way + 1'b1;
        new_data[victim_way] = fill;
      end else begin
        // Every way is held by a replay, so the fill goes round again
        refill = 1'b1;
      end
    end
    if (clean_op && clean_found) begin
      write2                         = 1'b1;
      wb_push                        = 1'b1;
      wb_push_line                   = {cur_tags.ways[clean_way].tag, set2};
      wb_push_data                   = cur_data[clean_way];
      new_tags.ways[clean_way].dirty = 1'b0;
    end
  end

endmodule
