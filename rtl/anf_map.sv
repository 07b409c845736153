// Map cache

module anf_map
  import anf_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input anf_policy_t policy,
    output logic init_done,
    output logic fatal,
    output logic clean_busy,
    input logic host_req_valid,
    output logic host_req_ready,
    input anf_map_req_t host_req,
    output logic host_rsp_valid,
    input logic host_rsp_ready,
    output anf_map_rsp_t host_rsp,
    input logic gc_req_valid,
    output logic gc_req_ready,
    input anf_map_req_t gc_req,
    output logic gc_rsp_valid,
    input logic gc_rsp_ready,
    output anf_map_rsp_t gc_rsp,
    output logic vc_valid,
    input logic vc_ready,
    output anf_vc_update_t vc,
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [MAP_DATA_W-1:0] m_axi_wdata,
    output logic [MAP_DATA_W/8-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic [MAP_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready
);

  localparam int unsigned SETS = CFG.map_sets;
  localparam int unsigned WAYS = CFG.map_ways;
  localparam int unsigned MSHRS = CFG.mshrs;
  localparam int unsigned WAITS = 2 * MSHRS;
  localparam int unsigned WB_ENTRIES = 4;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned MSHR_W = $clog2(MSHRS);
  localparam int unsigned LINE_W = LPN_W - 2;
  localparam int unsigned TAG_W = LINE_W - SET_W;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned FLIGHT_W = 3;
  localparam int unsigned WB_COUNT_W = $clog2(WB_ENTRIES + 1);
  localparam int unsigned MCOUNT_W = $clog2(MSHRS + 1);
  localparam int unsigned WCOUNT_W = $clog2(WAITS + 1);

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

  typedef enum logic [2:0] {
    OP_NONE    = 3'd0,
    OP_REQUEST = 3'd1,
    OP_REPLAY  = 3'd2,
    OP_FILL    = 3'd3,
    OP_CLEAN   = 3'd4
  } op_e;

  typedef struct packed {
    logic         gc;
    anf_map_req_t req;
  } wait_t;

  typedef struct packed {
    logic                  gc;
    anf_map_req_t          req;
    logic [MSHR_W-1:0]     mshr;
    logic [LINE_W-1:0]     line;
    logic [MAP_DATA_W-1:0] fill;
  } stage_t;

  // Start-up and errors
  logic                                         init_active;
  logic           [      SET_W-1:0]             init_set;
  logic                                         fatal_q;
  logic                                         read_error;
  logic                                         write_error;
  logic                                         accepting;

  // Pipeline
  op_e                                          p0_op;
  stage_t                                       p0;
  op_e                                          st1_op;
  stage_t                                       st1;
  op_e                                          st2_op;
  stage_t                                       st2;
  tag_row_t                                     st2_tags;
  data_row_t                                    st2_data;
  tag_row_t                                     p1_tags;
  data_row_t                                    p1_data;
  logic                                         p3_write;
  logic           [      SET_W-1:0]             p3_set;
  tag_row_t                                     p3_tags;
  data_row_t                                    p3_data;
  logic                                         p3_host;
  logic                                         p3_gc;
  anf_map_rsp_t                                 p3_rsp;
  logic                                         p3_vc;
  anf_vc_update_t                               p3_vc_data;

  // P2 decisions
  logic           [      SET_W-1:0]             set2;
  tag_row_t                                     cur_tags;
  data_row_t                                    cur_data;
  tag_row_t                                     new_tags;
  data_row_t                                    new_data;
  logic                                         hit;
  logic                                         is_access;
  logic                                         is_epoch;
  logic                                         join_list;
  logic                                         apply;
  logic                                         miss;
  logic           [      PPA_W-1:0]             old_ppa;
  logic                                         swap;
  logic                                         stamp;
  logic                                         write2;
  logic           [       WAYS-1:0]             lock_ways;
  logic           [      WAY_W-1:0]             victim_way;
  logic                                         clean_last;
  logic                                         wb_push;
  logic           [     LINE_W-1:0]             wb_push_line;
  logic           [ MAP_DATA_W-1:0]             wb_push_data;
  logic                                         filled;
  logic                                         refill;

  // Tables
  logic                                         mshr_hit;
  logic           [     MSHR_W-1:0]             mshr_found;
  logic           [     MSHR_W-1:0]             open_mshr;
  logic                                         replay_valid;
  logic           [     MSHR_W-1:0]             replay_mshr;
  logic           [     LINE_W-1:0]             replay_line;
  wait_t                                        replay_data;
  logic                                         fill_valid;
  logic           [     MSHR_W-1:0]             fill_mshr;
  logic           [     LINE_W-1:0]             fill_line;
  logic           [ MAP_DATA_W-1:0]             fill_data;
  logic           [   MCOUNT_W-1:0]             free_mshrs;
  logic           [   WCOUNT_W-1:0]             free_waits;
  logic                                         wb_hit;
  logic           [ MAP_DATA_W-1:0]             wb_data;
  logic           [ WB_COUNT_W-1:0]             wb_free;
  logic                                         wb_busy;
  logic                                         line_valid;
  logic           [     MSHR_W-1:0]             line_mshr;
  logic           [ MAP_DATA_W-1:0]             line_data;
  wait_t                                        wait_in;

  // Admission
  logic           [   FLIGHT_W-1:0]             new_in_flight;
  logic           [   FLIGHT_W-1:0]             wb_in_flight;
  logic           [   FLIGHT_W-1:0]             host_in_flight;
  logic           [   FLIGHT_W-1:0]             gc_in_flight;
  logic           [   FLIGHT_W-1:0]             vc_in_flight;
  logic           [OUT_COUNT_W-1:0]             host_count;
  logic           [OUT_COUNT_W-1:0]             gc_count;
  logic           [OUT_COUNT_W-1:0]             vc_count;
  logic                                         host_room;
  logic                                         gc_room;
  logic                                         vc_room;
  logic                                         miss_room;
  logic                                         wb_room;
  logic                                         epoch_room;
  logic                                         take_replay;
  logic                                         take_fill;
  logic                                         slot_free;
  logic                                         host_ok;
  logic                                         gc_ok;
  logic                                         grant_host;
  logic                                         grant_gc;
  logic                                         prefer_gc;
  logic                                         take_clean;

  // Epochs
  logic           [    EPOCH_W-1:0]             epoch;
  logic                                         advance_pending;

  // Clean walk
  logic                                         walk_active;
  logic           [      SET_W-1:0]             walk_set;
  logic                                         walk_ready;
  logic                                         walk_first;

  // Unused inputs
  logic                                         unused_inputs;
  assign unused_inputs = ^policy;

  function automatic logic [FLIGHT_W-1:0] flight(logic bit_value);
    return FLIGHT_W'(bit_value);
  endfunction

  function automatic logic gives_result(op_e op, logic gc, anf_map_kind_e kind, logic gc_port);
    return (op == OP_REQUEST || op == OP_REPLAY) && gc == gc_port && kind != MAP_EPOCH;
  endfunction

  function automatic logic gives_update(op_e op, anf_map_kind_e kind);
    return (op == OP_REQUEST || op == OP_REPLAY) && kind == MAP_UPDATE;
  endfunction

  // ---------------------------------------------------------------------------
  // Start-up, fatal errors
  // ---------------------------------------------------------------------------

  // Clear the tag RAM after reset with intake held off
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active <= 1'b1;
      init_set    <= '0;
      fatal_q     <= 1'b0;
    end else begin
      if (init_active) begin
        init_set <= init_set + 1'b1;
        if (init_set == SET_W'(SETS - 1)) begin
          init_active <= 1'b0;
        end
      end
      if (read_error || write_error) begin
        fatal_q <= 1'b1;
      end
    end
  end

  assign init_done = !init_active;
  assign fatal     = fatal_q;
  assign accepting = !init_active && !fatal_q;

  // ---------------------------------------------------------------------------
  // P0: pick the request and read its set
  // ---------------------------------------------------------------------------

  // Count what is in flight for the room checks
  always_comb begin
    new_in_flight = flight(st1_op == OP_REQUEST && st1.req.kind != MAP_EPOCH) +
        flight(st2_op == OP_REQUEST && st2.req.kind != MAP_EPOCH);
    wb_in_flight = flight(st1_op == OP_FILL || st1_op == OP_CLEAN) +
        flight(st2_op == OP_FILL || st2_op == OP_CLEAN);
    host_in_flight = flight(gives_result(st1_op, st1.gc, st1.req.kind, 1'b0)) +
        flight(gives_result(st2_op, st2.gc, st2.req.kind, 1'b0)) + flight(p3_host);
    gc_in_flight = flight(gives_result(st1_op, st1.gc, st1.req.kind, 1'b1)) +
        flight(gives_result(st2_op, st2.gc, st2.req.kind, 1'b1)) + flight(p3_gc);
    vc_in_flight = flight(gives_update(st1_op, st1.req.kind)) +
        flight(gives_update(st2_op, st2.req.kind)) + flight(p3_vc);
  end

  // Keep room for every result in flight, so the pipeline never stalls. The
  // checks are registered with one entry to spare, because the results in
  // flight and queued grow by at most one a cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_room <= 1'b1;
      gc_room   <= 1'b1;
      vc_room   <= 1'b1;
    end else begin
      host_room <= 32'(host_count) + 32'(host_in_flight) + 1 < OUT_DEPTH;
      gc_room   <= 32'(gc_count) + 32'(gc_in_flight) + 1 < OUT_DEPTH;
      vc_room   <= 32'(vc_count) + 32'(vc_in_flight) + 1 < OUT_DEPTH;
    end
  end

  assign miss_room = 32'(free_mshrs) > 32'(new_in_flight) && 32'(free_waits) > 32'(new_in_flight);
  assign wb_room = 32'(wb_free) > 32'(wb_in_flight);
  assign epoch_room = !advance_pending
      && !((st1_op == OP_REQUEST && st1.req.kind == MAP_EPOCH)
           || (st2_op == OP_REQUEST && st2.req.kind == MAP_EPOCH));

  // Replays first, then fills, then new requests, then the clean walk. A
  // patient walk step goes ahead of fills and new requests. A bus error
  // stops them all, so no request in flight gets a result after it.
  assign take_replay = !fatal_q && replay_valid && vc_room;
  assign take_fill = !fatal_q && !take_replay && !walk_first && fill_valid && wb_room;
  assign slot_free = accepting && !take_replay && !take_fill && !walk_first;
  assign host_ok     = host_req_valid && host_req.kind != MAP_EPOCH
                     && host_room && vc_room && miss_room;
  assign gc_ok       = gc_req_valid
                     && (gc_req.kind == MAP_EPOCH ? epoch_room : gc_room && vc_room && miss_room);
  assign grant_gc = slot_free && gc_ok && (!host_ok || prefer_gc);
  assign grant_host = slot_free && host_ok && !grant_gc;
  assign take_clean = accepting && !take_replay && walk_ready
      && (walk_first || (!take_fill && !grant_host && !grant_gc));

  assign host_req_ready = grant_host;
  assign gc_req_ready = grant_gc;

  always_comb begin
    p0_op   = OP_NONE;
    p0      = '0;
    p0.mshr = replay_mshr;
    if (take_replay) begin
      p0_op   = OP_REPLAY;
      p0.gc   = replay_data.gc;
      p0.req  = replay_data.req;
      p0.line = replay_line;
    end else if (take_fill) begin
      p0_op   = OP_FILL;
      p0.mshr = fill_mshr;
      p0.line = fill_line;
      p0.fill = fill_data;
    end else if (grant_gc) begin
      p0_op  = OP_REQUEST;
      p0.gc  = 1'b1;
      p0.req = gc_req;
    end else if (grant_host) begin
      p0_op  = OP_REQUEST;
      p0.req = host_req;
    end else if (take_clean) begin
      p0_op   = OP_CLEAN;
      p0.line = LINE_W'(walk_set);
    end
    if (p0_op == OP_REQUEST) begin
      p0.line = p0.req.lpn[LPN_W-1:2];
    end
  end

  // ---------------------------------------------------------------------------
  // P1: take the RAM rows, forwarding the two writes the read missed
  // ---------------------------------------------------------------------------

  anf_map_rows #(
      .SETS(SETS),
      .TAG_ROW_W($bits(tag_row_t)),
      .DATA_ROW_W($bits(data_row_t))
  ) u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .init_active(init_active),
      .init_set(init_set),
      .read(p0_op != OP_NONE),
      .read_set(p0.line[SET_W-1:0]),
      .p1_set(st1.line[SET_W-1:0]),
      .p3_write(p3_write),
      .p3_set(p3_set),
      .p3_tags(p3_tags),
      .p3_data(p3_data),
      .p1_tags(p1_tags),
      .p1_data(p1_data)
  );

  // ---------------------------------------------------------------------------
  // P2: compare, compare-and-swap, table updates
  // ---------------------------------------------------------------------------

  assign set2     = st2.line[SET_W-1:0];
  assign cur_tags = (p3_write && p3_set == set2) ? p3_tags : st2_tags;
  assign cur_data = (p3_write && p3_set == set2) ? p3_data : st2_data;

  anf_map_set #(
      .WAYS  (WAYS),
      .SET_W (SET_W),
      .LINE_W(LINE_W)
  ) u_set (
      .cur_tag_bits(cur_tags),
      .cur_data_bits(cur_data),
      .line(st2.line),
      .req(st2.req),
      .fill(st2.fill),
      .request_op(st2_op == OP_REQUEST),
      .replay_op(st2_op == OP_REPLAY),
      .fill_op(st2_op == OP_FILL),
      .clean_op(st2_op == OP_CLEAN),
      .mshr_hit(mshr_hit),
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
      .new_tag_bits(new_tags),
      .new_data_bits(new_data),
      .wb_push(wb_push),
      .wb_push_line(wb_push_line),
      .wb_push_data(wb_push_data),
      .filled(filled),
      .refill(refill)
  );

  assign wait_in.gc  = st2.gc;
  assign wait_in.req = st2.req;

  anf_map_mshr #(
      .MSHRS(MSHRS),
      .WAITS(WAITS),
      .LINE_W(LINE_W),
      .SET_W(SET_W),
      .WAYS(WAYS),
      .T(wait_t)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .find_line(st2.line),
      .find_hit(mshr_hit),
      .find_mshr(mshr_found),
      .lock_set(set2),
      .lock_ways(lock_ways),
      .join_valid(join_list),
      .join_mshr(mshr_found),
      .open_valid(miss),
      .open_line(st2.line),
      .open_ready(wb_hit),
      .open_data(wb_data),
      .wait_data(wait_in),
      .wait_gc(st2.gc),
      .open_mshr(open_mshr),
      .filled_valid(filled),
      .filled_mshr(st2.mshr),
      .filled_way(victim_way),
      .refill_valid(refill),
      .refill_mshr(st2.mshr),
      .line_valid(line_valid),
      .line_mshr(line_mshr),
      .line_data(line_data),
      .host_room(host_room),
      .gc_room(gc_room),
      .replay_valid(replay_valid),
      .replay_mshr(replay_mshr),
      .replay_line(replay_line),
      .replay_data(replay_data),
      .replay_take(take_replay),
      .fill_valid(fill_valid),
      .fill_mshr(fill_mshr),
      .fill_line(fill_line),
      .fill_data(fill_data),
      .fill_take(take_fill),
      .p1_replay(st1_op == OP_REPLAY),
      .p1_mshr(st1.mshr),
      .free_mshrs(free_mshrs),
      .free_waits(free_waits)
  );

  // A miss to a line in the write-back buffer is filled from it, never from DRAM
  anf_map_wb #(
      .ENTRIES(WB_ENTRIES),
      .LINE_W (LINE_W)
  ) u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .base(policy.map_base),
      .push_valid(wb_push),
      .push_line(wb_push_line),
      .push_data(wb_push_data),
      .find_line(st2.line),
      .find_hit(wb_hit),
      .find_data(wb_data),
      .free_count(wb_free),
      .busy(wb_busy),
      .error(write_error),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready)
  );

  anf_map_rd #(
      .MSHRS (MSHRS),
      .LINE_W(LINE_W)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .base(policy.map_base),
      .miss_valid(miss && !wb_hit),
      .miss_mshr(open_mshr),
      .miss_line(st2.line),
      .line_valid(line_valid),
      .line_mshr(line_mshr),
      .line_data(line_data),
      .error(read_error),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st1_op    <= OP_NONE;
      st2_op    <= OP_NONE;
      p3_write  <= 1'b0;
      p3_host   <= 1'b0;
      p3_gc     <= 1'b0;
      p3_vc     <= 1'b0;
      prefer_gc <= 1'b0;
    end else begin
      st1_op   <= p0_op;
      st2_op   <= st1_op;
      p3_write <= write2;
      p3_host  <= is_access && !join_list && apply && !st2.gc;
      p3_gc    <= is_access && !join_list && apply && st2.gc;
      p3_vc    <= swap;
      if (grant_host || grant_gc) begin
        prefer_gc <= grant_host;
      end
    end
  end

  always_ff @(posedge clk) begin
    st1                <= p0;
    st2                <= st1;
    st2_tags           <= p1_tags;
    st2_data           <= p1_data;
    p3_set             <= set2;
    p3_tags            <= new_tags;
    p3_data            <= new_data;
    p3_rsp.kind        <= st2.req.kind;
    p3_rsp.id          <= st2.req.id;
    p3_rsp.swapped     <= swap;
    p3_rsp.ppa         <= old_ppa;
    p3_rsp.epoch       <= epoch;
    p3_vc_data.old_ppa <= old_ppa;
    p3_vc_data.new_ppa <= st2.req.new_ppa;
  end

  // ---------------------------------------------------------------------------
  // Results and epochs
  // ---------------------------------------------------------------------------

  anf_map_out #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .p3_host(p3_host),
      .p3_gc(p3_gc),
      .p3_vc(p3_vc),
      .p3_rsp(p3_rsp),
      .p3_vc_data(p3_vc_data),
      .advance(is_epoch),
      .advance_owner(st2.req.id),
      .stamp(stamp),
      .epoch(epoch),
      .advance_pending(advance_pending),
      .host_count(host_count),
      .gc_count(gc_count),
      .vc_count(vc_count),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_ready(host_rsp_ready),
      .host_rsp(host_rsp),
      .gc_rsp_valid(gc_rsp_valid),
      .gc_rsp_ready(gc_rsp_ready),
      .gc_rsp(gc_rsp),
      .vc_valid(vc_valid),
      .vc_ready(vc_ready),
      .vc(vc)
  );

  // ---------------------------------------------------------------------------
  // Clean walk
  // ---------------------------------------------------------------------------

  assign clean_busy = walk_active || wb_busy;

  // Stay on a set until its last dirty way is copied
  anf_map_walk #(
      .SETS(SETS)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .clean_start(policy.map_clean_start),
      .init_active(init_active),
      .wb_room(wb_room),
      .step_in_flight(st1_op == OP_CLEAN || st2_op == OP_CLEAN),
      .step_done(st2_op == OP_CLEAN && clean_last),
      .take_clean(take_clean),
      .walk_active(walk_active),
      .walk_set(walk_set),
      .walk_ready(walk_ready),
      .walk_first(walk_first)
  );

`ifndef SYNTHESIS
  replay_line_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_replay |-> replay_line == replay_data.req.lpn[LPN_W-1:2]);
  replay_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_replay |-> (replay_data.gc ? gc_room : host_room));
  replay_hits :
  assert property (@(posedge clk) disable iff (!rst_n) st2_op == OP_REPLAY && is_access |-> hit);
  fill_not_cached :
  assert property (@(posedge clk) disable iff (!rst_n) st2_op == OP_FILL |-> !hit);
  host_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_room |-> 32'(host_count) + 32'(host_in_flight) < OUT_DEPTH);
  gc_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_room |-> 32'(gc_count) + 32'(gc_in_flight) < OUT_DEPTH);
  vc_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      vc_room |-> 32'(vc_count) + 32'(vc_in_flight) < OUT_DEPTH);
  host_no_advance :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_valid |-> host_req.kind != MAP_EPOCH);
  miss_has_mshr :
  assert property (@(posedge clk) disable iff (!rst_n) miss |-> free_mshrs != '0 && free_waits != '0);
  no_intake_when_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) fatal |-> !host_req_ready && !gc_req_ready);
  no_replay_when_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) fatal |-> !take_replay && !take_fill);
  walk_turn_taken :
  assert property (@(posedge clk) disable iff (!rst_n) walk_first && accepting && !take_replay |-> take_clean);
  one_p0_choice :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {take_replay, take_fill, grant_host, grant_gc, take_clean}
  ));
`endif

endmodule
