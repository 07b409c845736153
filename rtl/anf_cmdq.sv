// Command queue

module anf_cmdq
  import anf_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL,
    parameter type req_t = anf_req_t,
    parameter type rsp_t = anf_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input anf_policy_t policy,
    input logic block_ready,
    input logic fatal,
    input logic req_valid,
    output logic req_ready,
    input req_t req,
    output logic rsp_valid,
    input logic rsp_ready,
    output rsp_t rsp,
    output logic map_req_valid,
    input logic map_req_ready,
    output anf_map_req_t map_req,
    input logic map_rsp_valid,
    output logic map_rsp_ready,
    input anf_map_rsp_t map_rsp,
    output logic alloc_req_valid,
    input logic alloc_req_ready,
    output anf_alloc_req_t alloc_req,
    output logic flush_valid,
    input logic flush_ready,
    output anf_flush_t flush,
    input logic slot_done_valid,
    output logic slot_done_ready,
    input anf_slot_done_t slot_done,
    output logic read_req_valid,
    input logic read_req_ready,
    output anf_read_req_t read_req,
    output logic addr_bind_valid,
    input logic addr_bind_ready,
    output anf_stg_bind_t addr_bind,
    output logic zero_valid,
    input logic zero_ready,
    output anf_zero_req_t zero,
    input logic read_done_valid,
    output logic read_done_ready,
    input anf_read_done_t read_done,
    input logic fetch_err_valid,
    output logic fetch_err_ready,
    input anf_fetch_err_t fetch_err,
    output logic [EPOCHS-1:0] epoch_busy
);

  localparam int unsigned SLOTS = CFG.cmd_slots;
  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned AHEAD = 3;
  localparam int unsigned AHEAD_COUNT_W = $clog2(AHEAD + 1);
  localparam int unsigned BIND_DEPTH = AHEAD + 1;
  localparam int unsigned BIND_COUNT_W = $clog2(BIND_DEPTH + 1);
  localparam int unsigned PAGE_SHIFT = 12;

  if (CFG.cam_entries != CFG.cmd_slots) begin : g_cam_check
    $error("The hazard CAM is indexed by command slot, so it needs one entry per slot");
  end

  typedef enum logic [2:0] {
    CMD_READ    = 3'd0,
    CMD_WRITE   = 3'd1,
    CMD_TRIM    = 3'd2,
    CMD_FLUSH   = 3'd3,
    CMD_INVALID = 3'd4
  } cmd_kind_e;

  typedef struct packed {
    logic                    valid;
    cmd_kind_e               kind;
    logic [SLOT_INDEX_W-1:0] slot;
    logic [LPN_W-1:0]        lpn;
    logic [FE_TAG_W-1:0]     tag;
    logic [AHEAD-1:0]        ahead_match;
  } stage_t;

  typedef struct packed {
    logic                    alive;
    logic [SLOT_INDEX_W-1:0] slot;
  } applied_t;

  typedef struct packed {
    logic                    flush;
    logic [SLOT_INDEX_W-1:0] slot;
    logic [LPN_W-1:0]        lpn;
  } alloc_entry_t;

  // Intake
  logic          [              2:0] req_op;
  logic          [        LPN_W-1:0] req_lpn;
  logic          [       ADDR_W-1:0] req_addr;
  logic          [     FE_TAG_W-1:0] req_tag;
  logic                              req_lpn_ok;
  cmd_kind_e                         req_kind;
  logic                              req_slotted;
  logic                              req_bound;
  logic                              accept;
  logic                              slot_avail;
  logic          [ SLOT_INDEX_W-1:0] slot_next;
  logic          [      COUNT_W-1:0] outstanding;
  logic          [      COUNT_W-1:0] accepted_count;
  logic          [      COUNT_W-1:0] answered_count;
  logic                              flush_space;
  logic          [        AHEAD-1:0] ahead_match;
  logic                              intake_q;

  // Pipeline and apply
  stage_t                            stage            [AHEAD];
  applied_t                          applied          [AHEAD];
  logic          [        AHEAD-1:0] applied_live;
  logic                              advance;
  stage_t                            apply;
  logic                              cam_hit;
  logic          [ SLOT_INDEX_W-1:0] cam_hit_slot;
  logic                              linked;
  logic          [ SLOT_INDEX_W-1:0] link_slot;
  logic                              apply_read;
  logic                              apply_write;
  logic                              apply_trim;
  logic                              apply_flush;
  logic                              apply_invalid;
  logic                              apply_bound;
  logic                              apply_insert;
  logic                              apply_lookup;
  logic                              apply_alloc;
  logic                              apply_ok;
  logic                              apply_go;
  logic                              bind_sent;
  logic          [AHEAD_COUNT_W-1:0] pipeline_binds;
  logic          [ BIND_COUNT_W-1:0] bind_count;
  logic                              bind_in_ready;

  // Order engine
  logic                              insert_ready;
  logic                              retire_valid;
  logic          [ SLOT_INDEX_W-1:0] retire_slot;
  logic                              finish_valid;
  anf_status_e                       finish_status;
  logic                              commit_req_valid;
  logic                              commit_req_ready;
  anf_map_req_t                      commit_req;
  logic                              updated_valid;
  logic                              updated_ready;

  // Map port
  logic                              lookup_in_ready;
  logic                              result_go;
  logic                              result_unmapped;

  // Allocation and completion
  logic                              alloc_in_ready;
  logic                              alloc_head_valid;
  logic                              alloc_head_ready;
  alloc_entry_t                      alloc_head;
  logic                              invalid_ready;
  logic                              free_valid;
  logic          [ SLOT_INDEX_W-1:0] free_slot;
  logic                              slot_done_accept;
  logic                              fetch_err_accept;
  logic                              read_done_accept;

  // Responses
  logic                              resp_valid;
  logic                              resp_ready;
  logic                              rsp_offered;

  // Mark the end of reset
  logic                              running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Each unit reads only its own policy fields and message fields
  logic unused_inputs;
  assign unused_inputs = ^{policy, map_rsp.swapped, map_rsp.id, read_done.slot, fetch_err.slot,
                           slot_done.id, req_addr[PAGE_SHIFT-1:0]};

  // Decode the request
  assign req_op = 3'(req.op);
  assign req_lpn = LPN_W'(req.lpn);
  assign req_addr = ADDR_W'(req.addr);
  assign req_tag = FE_TAG_W'(req.tag);
  assign req_lpn_ok = req_lpn < policy.lpn_capacity;

  always_comb begin
    case (req_op)
      OP_READ:  req_kind = req_lpn_ok ? CMD_READ : CMD_INVALID;
      OP_WRITE: req_kind = req_lpn_ok ? CMD_WRITE : CMD_INVALID;
      OP_TRIM:  req_kind = req_lpn_ok ? CMD_TRIM : CMD_INVALID;
      OP_FLUSH: req_kind = CMD_FLUSH;
      default:  req_kind = CMD_INVALID;
    endcase
  end

  assign req_slotted = req_kind == CMD_READ || req_kind == CMD_WRITE || req_kind == CMD_TRIM;
  assign req_bound = req_kind == CMD_READ || req_kind == CMD_WRITE;

  // Take a command only when its slot, response and messages have room. Only a
  // FLUSH waits for the flush queue, so ready depends on the opcode here.
  assign req_ready = running && block_ready && !fatal && policy.intake_enable && advance && slot_avail
      && outstanding != COUNT_W'(SLOTS) && bind_in_ready && (req_kind != CMD_FLUSH || flush_space);
  assign accept = req_valid && req_ready;

  // Count commands owed a response from two running counters, which keeps the
  // late accept out of an adder
  assign outstanding = accepted_count - answered_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_count <= '0;
      answered_count <= '0;
    end else begin
      if (accept) begin
        accepted_count <= accepted_count + 1'b1;
      end
      if (rsp_valid && rsp_ready) begin
        answered_count <= answered_count + 1'b1;
      end
    end
  end

  anf_cmdq_slots #(
      .SLOTS(SLOTS)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .avail(slot_avail),
      .slot(slot_next),
      .take(accept && req_slotted),
      .free_valid(free_valid),
      .free_slot(free_slot)
  );

  // Send the buffer address ahead of every other message of the slot
  anf_fifo #(
      .T(anf_stg_bind_t),
      .DEPTH(BIND_DEPTH)
  ) u_bind (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept && req_bound),
      .in_ready(bind_in_ready),
      .in_data({CMD_SLOT_W'(slot_next), req_addr[ADDR_W-1:PAGE_SHIFT]}),
      .out_valid(addr_bind_valid),
      .out_ready(addr_bind_ready),
      .out_data(addr_bind),
      .count(bind_count)
  );

  // Match against commands that will insert before this one applies
  always_comb begin
    for (int k = 0; k < AHEAD; k++) begin
      ahead_match[k] = stage[k].valid && stage[k].lpn == req_lpn
          && (stage[k].kind == CMD_READ || stage[k].kind == CMD_WRITE
              || stage[k].kind == CMD_TRIM);
    end
  end

  // Step the pipeline as one
  assign apply   = stage[AHEAD-1];
  assign advance = !apply.valid || apply_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < AHEAD; k++) begin
        stage[k] <= '0;
      end
    end else if (advance) begin
      stage[0].valid       <= accept;
      stage[0].kind        <= req_kind;
      stage[0].slot        <= slot_next;
      stage[0].lpn         <= req_lpn;
      stage[0].tag         <= req_tag;
      stage[0].ahead_match <= ahead_match;
      for (int k = 1; k < AHEAD; k++) begin
        stage[k] <= stage[k-1];
      end
    end
  end

  // Book a command with the response side one cycle after acceptance, which
  // keeps the LPN range check out of the flush counters.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_q <= 1'b0;
    end else begin
      intake_q <= accept;
    end
  end

  // Keep the last applied inserts, aligned with ahead_match
  always_comb begin
    for (int k = 0; k < AHEAD; k++) begin
      applied_live[k] = applied[k].alive && !(retire_valid && retire_slot == applied[k].slot);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < AHEAD; k++) begin
        applied[k] <= '0;
      end
    end else if (advance) begin
      applied[0].alive <= apply_go && apply_insert;
      applied[0].slot  <= apply.slot;
      for (int k = 1; k < AHEAD; k++) begin
        applied[k].alive <= applied_live[k-1];
        applied[k].slot  <= applied[k-1].slot;
      end
    end else begin
      for (int k = 0; k < AHEAD; k++) begin
        applied[k].alive <= applied_live[k];
      end
    end
  end

  anf_cmdq_cam #(
      .ENTRIES(SLOTS)
  ) u_cam (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .search_lpn(req_lpn),
      .retire_valid(retire_valid),
      .retire_index(retire_slot),
      .insert_valid(apply_go && apply_insert),
      .insert_index(apply.slot),
      .insert_lpn(apply.lpn),
      .insert_linked(linked),
      .insert_link(link_slot),
      .hit(cam_hit),
      .hit_index(cam_hit_slot)
  );

  // Link to the youngest older entry of the LPN, nearest in flight first
  always_comb begin
    linked = cam_hit;
    link_slot = cam_hit_slot;
    for (int k = AHEAD - 1; k >= 0; k--) begin
      if (apply.ahead_match[k] && applied_live[k]) begin
        linked = 1'b1;
        link_slot = applied[k].slot;
      end
    end
  end

  // Apply. A read that hits becomes an entry too, so that later commands of
  // the LPN queue behind it.
  assign apply_read = apply.kind == CMD_READ;
  assign apply_write = apply.kind == CMD_WRITE;
  assign apply_trim = apply.kind == CMD_TRIM;
  assign apply_flush = apply.kind == CMD_FLUSH;
  assign apply_invalid = apply.kind == CMD_INVALID;
  assign apply_bound = apply_read || apply_write;
  assign apply_insert = apply_write || apply_trim || (apply_read && linked);
  assign apply_lookup = apply_read && !linked;
  assign apply_alloc = apply_write || apply_flush;

  // The bind FIFO holds the binds of the youngest commands in the pipeline
  always_comb begin
    pipeline_binds = '0;
    for (int k = 0; k < AHEAD; k++) begin
      pipeline_binds = pipeline_binds
          + AHEAD_COUNT_W'(stage[k].valid && (stage[k].kind == CMD_READ || stage[k].kind == CMD_WRITE));
    end
  end

  assign bind_sent = !apply_bound || BIND_COUNT_W'(pipeline_binds) > bind_count;

  assign apply_ok = bind_sent && (!apply_lookup || lookup_in_ready)
      && (!apply_alloc || alloc_in_ready) && (!apply_insert || insert_ready)
      && (!apply_invalid || invalid_ready);
  assign apply_go = apply.valid && apply_ok;

  anf_cmdq_commit #(
      .SLOTS(SLOTS)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .table_write(accept && req_slotted),
      .table_slot(slot_next),
      .table_lpn(req_lpn),
      .insert_valid(apply_go && apply_insert),
      .insert_ready(insert_ready),
      .insert_slot(apply.slot),
      .insert_lpn(apply.lpn),
      .insert_read(apply_read),
      .insert_trim(apply_trim),
      .insert_linked(linked),
      .insert_link(link_slot),
      .slot_done_valid(slot_done_valid && running),
      .slot_done_ready(slot_done_accept),
      .slot_done(slot_done),
      .fetch_err_valid(fetch_err_valid && running),
      .fetch_err_ready(fetch_err_accept),
      .fetch_err(fetch_err),
      .updated_valid(updated_valid),
      .updated_ready(updated_ready),
      .updated_slot(map_rsp.id[SLOT_INDEX_W-1:0]),
      .commit_req_valid(commit_req_valid),
      .commit_req_ready(commit_req_ready),
      .commit_req(commit_req),
      .retire_valid(retire_valid),
      .retire_slot(retire_slot),
      .finish_valid(finish_valid),
      .finish_status(finish_status)
  );

  // Look up hazard-free reads and send commits
  anf_cmdq_map #(
      .SLOTS(SLOTS)
  ) u_map (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .lookup_in_valid(apply_go && apply_lookup),
      .lookup_in_ready(lookup_in_ready),
      .lookup_in_slot(apply.slot),
      .lookup_in_lpn(apply.lpn),
      .commit_req_valid(commit_req_valid),
      .commit_req_ready(commit_req_ready),
      .commit_req(commit_req),
      .updated_valid(updated_valid),
      .updated_ready(updated_ready),
      .lpn_write(accept && req_slotted),
      .lpn_write_slot(slot_next),
      .lpn_write_data(req_lpn),
      .result_go(result_go),
      .result_unmapped(result_unmapped),
      .map_req_valid(map_req_valid),
      .map_req_ready(map_req_ready),
      .map_req(map_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp_ready(map_rsp_ready),
      .map_rsp(map_rsp),
      .zero_valid(zero_valid),
      .zero_ready(zero_ready),
      .zero(zero),
      .read_req_valid(read_req_valid),
      .read_req_ready(read_req_ready),
      .read_req(read_req)
  );

  // Hold input readies low until reset has ended
  assign slot_done_ready = running && slot_done_accept;
  assign fetch_err_ready = running && fetch_err_accept;
  assign read_done_ready = running && read_done_accept;

  // Keep writes and flushes in acceptance order toward the allocator. Every
  // command in flight fits, so writes that wait for a superblock never hold
  // up the reads and trims behind them.
  anf_cmdq_ramq #(
      .T(alloc_entry_t),
      .DEPTH(SLOTS)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(apply_go && apply_alloc),
      .in_ready(alloc_in_ready),
      .in_data({apply_flush, apply.slot, apply.lpn}),
      .out_valid(alloc_head_valid),
      .out_ready(alloc_head_ready),
      .out_data(alloc_head)
  );

  assign alloc_req_valid = alloc_head_valid && !alloc_head.flush;
  assign flush_valid = alloc_head_valid && alloc_head.flush;
  assign alloc_head_ready = alloc_head.flush ? flush_ready : alloc_req_ready;

  always_comb begin
    alloc_req = '0;
    alloc_req.owner = OWN_HOST;
    alloc_req.id = OWNER_W'(alloc_head.slot);
    alloc_req.lpn = alloc_head.lpn;
    flush = '0;
    flush.stream = STREAM_HOST;
  end

  anf_cmdq_resp #(
      .SLOTS(SLOTS),
      .rsp_t(rsp_t)
  ) u_resp (
      .clk(clk),
      .rst_n(rst_n),
      .intake_valid(intake_q),
      .intake_slotted(stage[0].kind == CMD_READ || stage[0].kind == CMD_WRITE
                      || stage[0].kind == CMD_TRIM),
      .intake_counted(stage[0].kind == CMD_WRITE || stage[0].kind == CMD_TRIM),
      .intake_flush(stage[0].kind == CMD_FLUSH),
      .intake_slot(stage[0].slot),
      .intake_tag(stage[0].tag),
      .flush_space(flush_space),
      .lookup_valid(result_go),
      .lookup_slot(map_rsp.id[SLOT_INDEX_W-1:0]),
      .lookup_held(!result_unmapped),
      .lookup_epoch(map_rsp.epoch),
      .finish_valid(finish_valid),
      .finish_slot(retire_slot),
      .finish_status(finish_status),
      .read_done_valid(read_done_valid && running),
      .read_done_ready(read_done_accept),
      .read_done(read_done),
      .invalid_valid(apply.valid && apply_invalid),
      .invalid_ready(invalid_ready),
      .invalid_tag(apply.tag),
      .flush_sent(flush_valid && flush_ready),
      .free_valid(free_valid),
      .free_slot(free_slot),
      .rsp_valid(resp_valid),
      .rsp_ready(resp_ready),
      .rsp(rsp),
      .epoch_busy(epoch_busy)
  );

  // Offer no new response after a map bus error. One already offered stays
  // valid until taken, as the handshake requires.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_offered <= 1'b0;
    end else begin
      rsp_offered <= rsp_valid && !rsp_ready;
    end
  end

  assign rsp_valid  = resp_valid && (!fatal || rsp_offered);
  assign resp_ready = rsp_ready && (!fatal || rsp_offered);

`ifndef SYNTHESIS
  // Outputs hold until taken
  rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ));
  map_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_req_valid && !map_req_ready |=> map_req_valid && $stable(
      map_req
  ));
  alloc_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_req_valid && !alloc_req_ready |=> alloc_req_valid && $stable(
      alloc_req
  ));
  flush_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid && !flush_ready |=> flush_valid && $stable(
      flush
  ));
  read_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req_valid && !read_req_ready |=> read_req_valid && $stable(
      read_req
  ));
  addr_bind_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      addr_bind_valid && !addr_bind_ready |=> addr_bind_valid && $stable(
      addr_bind
  ));
  zero_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      zero_valid && !zero_ready |=> zero_valid && $stable(
      zero
  ));

  // Inputs hold until taken
  req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ));
  map_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_rsp_valid && !map_rsp_ready |=> map_rsp_valid && $stable(
      map_rsp
  ));
  slot_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_done_valid && !slot_done_ready |=> slot_done_valid && $stable(
      slot_done
  ));
  read_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_done_valid && !read_done_ready |=> read_done_valid && $stable(
      read_done
  ));
  fetch_err_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_err_valid && !fetch_err_ready |=> fetch_err_valid && $stable(
      fetch_err
  ));

  // Internal invariants
  outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= COUNT_W'(SLOTS));
  binds_in_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) BIND_COUNT_W'(pipeline_binds) >= bind_count);
  no_link_to_self :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_go && apply_insert && linked |-> link_slot != apply.slot);
  no_intake_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !fatal && block_ready);
  no_new_response_when_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && fatal |-> $past(
      rsp_valid && !rsp_ready
  ));
`endif

endmodule
