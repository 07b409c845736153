// Command queue map port

module anf_cmdq_map
  import anf_pkg::*;
#(
    parameter int unsigned SLOTS = 16,
    parameter int unsigned SLOT_INDEX_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,
    input logic running,
    input logic lookup_in_valid,
    output logic lookup_in_ready,
    input logic [SLOT_INDEX_W-1:0] lookup_in_slot,
    input logic [LPN_W-1:0] lookup_in_lpn,
    input logic commit_req_valid,
    output logic commit_req_ready,
    input anf_map_req_t commit_req,
    output logic updated_valid,
    input logic updated_ready,
    input logic lpn_write,
    input logic [SLOT_INDEX_W-1:0] lpn_write_slot,
    input logic [LPN_W-1:0] lpn_write_data,
    output logic result_go,
    output logic result_unmapped,
    output logic map_req_valid,
    input logic map_req_ready,
    output anf_map_req_t map_req,
    input logic map_rsp_valid,
    output logic map_rsp_ready,
    input anf_map_rsp_t map_rsp,
    output logic zero_valid,
    input logic zero_ready,
    output anf_zero_req_t zero,
    output logic read_req_valid,
    input logic read_req_ready,
    output anf_read_req_t read_req
);

  localparam int unsigned READ_DEPTH = 4;
  localparam int unsigned READ_COUNT_W = $clog2(READ_DEPTH + 1);

  typedef struct packed {
    logic [SLOT_INDEX_W-1:0] slot;
    logic [LPN_W-1:0]        lpn;
  } lookup_t;

  logic                             lookup_valid;
  logic                             lookup_ready;
  lookup_t                          lookup_head;
  logic                             grant_lookup;
  logic                             hold_valid;
  logic                             hold_lookup;
  logic                             turn_lookup;
  logic                             result_lookup;
  logic                             result_ready;
  logic                             read_pending;
  logic          [SLOT_INDEX_W-1:0] read_slot_q;
  logic          [       PPA_W-1:0] read_ppa_q;
  logic          [       LPN_W-1:0] read_lpn;
  logic          [READ_COUNT_W-1:0] read_count;
  logic                             read_room;
  logic                             read_in_ready;
  logic                             read_through;
  logic                             read_head_valid;
  anf_read_req_t                    read_head;
  logic                             zero_in_ready;
  anf_read_req_t                    read_entry;
  logic                             unused_result;

  // The response side reads the flag and the epoch
  assign unused_result = ^{map_rsp.swapped, map_rsp.epoch};

  // Queue map lookups of reads with no hazard. The queue has an entry for
  // every slot, so a map that stalls on its misses never holds up intake.
  anf_cmdq_ramq #(
      .T(lookup_t),
      .DEPTH(SLOTS)
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(lookup_in_valid),
      .in_ready(lookup_in_ready),
      .in_data({lookup_in_slot, lookup_in_lpn}),
      .out_valid(lookup_valid),
      .out_ready(lookup_ready),
      .out_data(lookup_head)
  );

  // Alternate lookups and commits, holding a choice the map has not taken
  always_comb begin
    if (hold_valid) begin
      grant_lookup = hold_lookup;
    end else if (lookup_valid && commit_req_valid) begin
      grant_lookup = turn_lookup;
    end else begin
      grant_lookup = lookup_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid  <= 1'b0;
      hold_lookup <= 1'b0;
      turn_lookup <= 1'b0;
    end else begin
      hold_valid  <= map_req_valid && !map_req_ready;
      hold_lookup <= grant_lookup;
      if (map_req_valid && map_req_ready) begin
        turn_lookup <= !grant_lookup;
      end
    end
  end

  assign map_req_valid = lookup_valid || commit_req_valid;
  assign lookup_ready = map_req_ready && grant_lookup;
  assign commit_req_ready = map_req_ready && !grant_lookup;

  always_comb begin
    if (grant_lookup) begin
      map_req = '0;
      map_req.kind = MAP_LOOKUP;
      map_req.id = OWNER_W'(lookup_head.slot);
      map_req.lpn = lookup_head.lpn;
      map_req.expect_ppa = PPA_UNMAPPED;
      map_req.new_ppa = PPA_UNMAPPED;
    end else begin
      map_req = commit_req;
    end
  end

  // Split map results
  assign result_lookup = map_rsp.kind == MAP_LOOKUP;
  assign result_unmapped = map_rsp.ppa == PPA_UNMAPPED;
  assign read_room = read_count + READ_COUNT_W'(read_pending) < READ_COUNT_W'(READ_DEPTH);
  assign result_ready = result_unmapped ? zero_in_ready : read_room;
  assign map_rsp_ready = running && (result_lookup ? result_ready : updated_ready);
  assign updated_valid = running && map_rsp_valid && !result_lookup;
  assign result_go = running && map_rsp_valid && result_lookup && result_ready;

  // Unmapped reads become zero fills
  anf_fifo #(
      .T(anf_zero_req_t),
      .DEPTH(2)
  ) u_zero (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(result_go && result_unmapped),
      .in_ready(zero_in_ready),
      .in_data(CMD_SLOT_W'(map_rsp.id[SLOT_INDEX_W-1:0])),
      .out_valid(zero_valid),
      .out_ready(zero_ready),
      .out_data(zero),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Mapped reads fetch their LPN and go to the die scheduler
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      read_slot_q  <= '0;
      read_ppa_q   <= '0;
    end else begin
      read_pending <= result_go && !result_unmapped;
      read_slot_q  <= map_rsp.id[SLOT_INDEX_W-1:0];
      read_ppa_q   <= map_rsp.ppa;
    end
  end

  anf_ram_1r1w #(
      .WIDTH(LPN_W),
      .DEPTH(SLOTS)
  ) u_read_lpn (
      .clk(clk),
      .write(lpn_write),
      .write_addr(lpn_write_slot),
      .write_data(lpn_write_data),
      .read(result_go),
      .read_addr(map_rsp.id[SLOT_INDEX_W-1:0]),
      .read_data(read_lpn)
  );

  always_comb begin
    read_entry = '0;
    read_entry.rclass = RC_HOST;
    read_entry.owner = OWNER_W'(read_slot_q);
    read_entry.lpn = read_lpn;
    read_entry.ppa = read_ppa_q;
  end

  anf_fifo #(
      .T(anf_read_req_t),
      .DEPTH(READ_DEPTH)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_pending && !(read_through && read_req_ready)),
      .in_ready(read_in_ready),
      .in_data(read_entry),
      .out_valid(read_head_valid),
      .out_ready(read_req_ready),
      .out_data(read_head),
      .count(read_count)
  );

  // Pass a read straight from the LPN table while nothing is queued
  assign read_through = read_pending && !read_head_valid;
  assign read_req_valid = read_head_valid || read_pending;
  assign read_req = read_head_valid ? read_head : read_entry;

`ifndef SYNTHESIS
  read_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pending && !(read_through && read_req_ready) |-> read_in_ready);
`endif

endmodule
