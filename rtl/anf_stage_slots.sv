// Staging slot allocator

module anf_stage_slots
  import anf_pkg::*;
#(
    parameter int unsigned SLOTS  = 64,
    parameter int unsigned FREERS = 3
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Each unit reads only its own policy fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  anf_policy_t                                         policy,
    /* verilator lint_on UNUSEDSIGNAL */
    // scheduler requests, answered in order
    input  logic                                                ext_valid,
    output logic                                                ext_ready,
    input  anf_stg_alloc_req_t                                  ext_req,
    output logic                                                grant_valid,
    input  logic                                                grant_ready,
    output anf_stg_alloc_rsp_t                                  grant,
    // fetch requests, answered at once
    input  logic                                                fetch_valid,
    output logic                                                fetch_ready,
    input  logic               [   OWNER_W-1:0]                 fetch_owner,
    output logic               [STG_SLOT_W-1:0]                 fetch_slot,
    // releases
    input  logic               [    FREERS-1:0]                 free_valid,
    input  logic               [    FREERS-1:0][STG_SLOT_W-1:0] free_slot,
    // GC releases, always of SC_GC slots
    input  logic                                                gc_free_valid,
    input  logic               [STG_SLOT_W-1:0]                 gc_free_slot,
    // slot owners for the completion path
    output logic               [     SLOTS-1:0][   OWNER_W-1:0] slot_owner,
    output logic               [     SLOTS-1:0]                 slot_gc
);

  localparam int unsigned CLASSES = 4;
  localparam int unsigned COUNT_W = STG_SLOT_W + 1;

  logic           [     SLOTS-1:0]              free_mask;
  anf_stg_class_e [     SLOTS-1:0]              slot_class;
  logic           [   CLASSES-1:0][COUNT_W-1:0] used;
  logic           [   CLASSES-1:0][COUNT_W-1:0] minimum;
  logic           [   CLASSES-1:0][COUNT_W-1:0] shortfall;
  logic           [   CLASSES-1:0]              allowed;
  logic           [   CLASSES-1:0]              allowed_next;
  logic                                         settling;
  logic           [   COUNT_W-1:0]              free_count;
  logic           [   COUNT_W-1:0]              released_count;
  logic           [STG_SLOT_W-1:0]              lowest_free;
  logic                                         ext_can;
  logic                                         fetch_can;
  logic                                         prefer_fetch;
  logic                                         take_ext;
  logic                                         take_fetch;
  logic           [   CLASSES-1:0][        2:0] released;

  assign minimum[SC_HOST_READ]  = policy.stg_min_host_read;
  assign minimum[SC_HOST_WRITE] = policy.stg_min_host_write;
  assign minimum[SC_GC]         = policy.stg_min_gc;
  assign minimum[SC_RECOV]      = policy.stg_min_recov;

  // Find the lowest free slot
  always_comb begin
    lowest_free = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (free_mask[slot]) begin
        lowest_free = STG_SLOT_W'(slot);
      end
    end
  end

  // Keep each other class's unmet minimum in reserve. The check is registered,
  // so no grant is given in the cycle after a grant while it catches up. A
  // release can only make the registered answer more cautious than the new one.
  always_comb begin
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      shortfall[class_index] = (used[class_index] < minimum[class_index]) ?
          minimum[class_index] - used[class_index] : '0;
    end
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      logic [COUNT_W+1:0] reserve;
      reserve = '0;
      for (int other = 0; other < CLASSES; other++) begin
        if (other != class_index) begin
          reserve = reserve + (COUNT_W + 2)'(shortfall[other]);
        end
      end
      allowed_next[class_index] = free_count != '0 &&
          (used[class_index] < minimum[class_index] || (COUNT_W + 2)'(free_count) > reserve);
    end
  end

  assign ext_can = allowed[ext_req.sclass] && !settling && (!grant_valid || grant_ready);
  assign fetch_can = allowed[SC_HOST_WRITE] && !settling;

  // Alternate between the two requesters
  assign take_fetch = fetch_valid && fetch_can && (prefer_fetch || !ext_valid || !ext_can);
  assign take_ext = ext_valid && ext_can && !take_fetch;
  assign ext_ready = take_ext;
  assign fetch_ready = take_fetch;
  assign fetch_slot = lowest_free;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_gc_slot
    assign slot_gc[slot] = slot_class[slot] == SC_GC;
  end

  // Sum releases per class. A GC release needs no class lookup, which keeps
  // it off the path through slot_class.
  always_comb begin
    released = '0;
    released_count = COUNT_W'(gc_free_valid);
    released[SC_GC] = 3'(gc_free_valid);
    for (int source = 0; source < FREERS; source++) begin
      if (free_valid[source]) begin
        released[slot_class[free_slot[source]]] = released[slot_class[free_slot[source]]] + 3'd1;
        released_count = released_count + COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_mask    <= '1;
      free_count   <= COUNT_W'(SLOTS);
      allowed      <= '0;
      settling     <= 1'b0;
      used         <= '0;
      prefer_fetch <= 1'b0;
      grant_valid  <= 1'b0;
      grant        <= '0;
      slot_class   <= '0;
      slot_owner   <= '0;
    end else begin
      if (grant_valid && grant_ready) begin
        grant_valid <= 1'b0;
      end

      allowed    <= allowed_next;
      settling   <= take_fetch || take_ext;
      free_count <= free_count + released_count - COUNT_W'(take_fetch || take_ext);

      for (int source = 0; source < FREERS; source++) begin
        if (free_valid[source]) begin
          free_mask[free_slot[source]] <= 1'b1;
        end
      end
      if (gc_free_valid) begin
        free_mask[gc_free_slot] <= 1'b1;
      end

      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        used[class_index] <= used[class_index] - COUNT_W'(released[class_index])
            + COUNT_W'(take_fetch && class_index == 32'(SC_HOST_WRITE))
            + COUNT_W'(take_ext && class_index == 32'(ext_req.sclass));
      end

      if (take_fetch || take_ext) begin
        free_mask[lowest_free] <= 1'b0;
        prefer_fetch           <= take_ext;
      end

      if (take_fetch) begin
        slot_class[lowest_free] <= SC_HOST_WRITE;
        slot_owner[lowest_free] <= fetch_owner;
      end

      if (take_ext) begin
        slot_class[lowest_free] <= ext_req.sclass;
        slot_owner[lowest_free] <= ext_req.owner;
        grant_valid             <= 1'b1;
        grant.stg_slot          <= lowest_free;
      end
    end
  end

`ifndef SYNTHESIS
  free_only_used :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid[0] |-> !free_mask[free_slot[0]]);
  gc_free_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_free_valid |-> !free_mask[gc_free_slot] && slot_class[gc_free_slot] == SC_GC);
  grant_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_ready |=> grant_valid && $stable(
      grant
  ));
  one_taker :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_ext && take_fetch));
  take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_ext || take_fetch |-> free_mask[lowest_free]);
  count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == COUNT_W'($countones(
      free_mask
  )));
`endif

endmodule
