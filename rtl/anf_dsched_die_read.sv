// Die context read side

module anf_dsched_die_read
  import anf_pkg::*;
  import anf_dsched_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [DIE_W-1:0] die_id,
    input anf_dsched_state_e state,
    // Ages are judged by the state machine
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_dsched_queue_t waiting,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic svc_ready,
    input logic done_valid,
    input logic failed,
    input logic suspended,
    input logic busy_over,
    input logic busy_expired,
    input logic rsp_valid,
    // Kind and die were used for the routing
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_dsched_svc_rsp_t rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input anf_read_class_e rclass,
    input logic [OWNER_W-1:0] owner,
    input logic [BLOCK_W-1:0] group_block,
    input logic [PAGE_W-1:0] group_page,
    input logic [1:0] planes,
    input logic [COUNT_W-1:0] remaining,
    // Only the address and owner of the op are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_dsched_read_t read,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic held_empty,
    input logic out_busy,
    input logic out_room,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic stg_ready,
    input logic grant_valid,
    input logic grant_gc,
    input logic [STG_SLOT_W-1:0] grant_slot,
    input logic spare_valid,
    input logic [STG_SLOT_W-1:0] spare_slot,
    input logic fail_ready,
    output logic next_valid,
    output logic next_pending,
    output logic cache_last,
    output logic reserved_all,
    output logic displace,
    output logic giving_way,
    output logic yield_gc,
    output logic suspend_reads,
    output logic [STG_SLOT_W-1:0] stg_slot,
    output logic [1:0] fail_cw,
    output logic fail_last,
    output logic out_more,
    output logic out_rest,
    output logic stg_valid,
    output anf_dsched_stg_req_t stg_req,
    output anf_dsched_state_e cache_next
);

  localparam int unsigned STAGE_WAIT_MAX = 127;
  localparam int unsigned STAGE_WAIT_W = 7;

  logic                                current_pending;
  logic                                can_peek;
  logic                                consecutive;
  logic             [       PPA_W-1:0] sent_read;
  // Die bits are implied by the context
  /* verilator lint_off UNUSEDSIGNAL */
  anf_ppa_t                            sent_ppa;
  anf_ppa_t                            next_ppa;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                continues;
  logic             [STAGE_WAIT_W-1:0] stage_wait;
  logic                                stage_long;
  logic                                stage_held;
  logic                                stage_waiting;
  logic                                grant_waiting;
  logic                                group_started;
  logic             [   RESERVE_W-1:0] reserve_sent;
  logic             [   RESERVE_W-1:0] reserve_got;
  logic             [   RESERVE_W-1:0] reserve_taken;
  logic             [  STG_SLOT_W-1:0] reserved        [RESERVE_MAX];
  logic             [  GROUP_ID_W-1:0] suspend_tail;
  // Only the staging slot of a popped read is taken here
  /* verilator lint_off UNUSEDSIGNAL */
  anf_dsched_read_t                    rsp_read;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_read = anf_dsched_read_t'(rsp.payload);
  assign reserved_all = COUNT_W'(reserve_got) == remaining;
  assign fail_last = rclass == RC_RECOV || fail_cw == 2'd3;

  // The next data out of the group is the next slot of the page register that
  // the last one read, so it can follow that one on the bus without a column change
  assign sent_ppa = anf_ppa_t'(sent_read);
  assign next_ppa = anf_ppa_t'(read.req.ppa);
  // A multi-plane group keeps the channel from its plane 0 into its plane 1
  assign continues = next_ppa.block == sent_ppa.block && next_ppa.page == sent_ppa.page
      && ((next_ppa.plane == sent_ppa.plane && next_ppa.slot == sent_ppa.slot + 1'b1
      && sent_ppa.slot != '1) || (!sent_ppa.plane && next_ppa.plane && sent_ppa.slot == '1
      && next_ppa.slot == '0));
  assign out_more = !failed && out_busy && rclass != RC_RECOV
      && ((state inside {DIE_OUT_POP, DIE_OUT_POP_WAIT}
      && (sent_ppa.slot != '1 || (!sent_ppa.plane && planes == 2'b11 && remaining != '0)))
      || (state inside {DIE_OUT_STAGE, DIE_OUT_GRANT, DIE_OUT_CMD} && continues));

  // A group whose first data out has gone may finish while another die rushes
  // its data in, because a read behind it on this die waits for the page register
  assign out_rest = group_started && !failed && rclass != RC_RECOV
      && (state inside {DIE_OUT_STAGE, DIE_OUT_GRANT, DIE_OUT_CMD}
      || (state inside {DIE_OUT_POP, DIE_OUT_POP_WAIT} && remaining != '0));

  // Cache reads chain host groups only while no other work waits on
  // the die, so a chain never stretches the age bound by more than one read
  assign can_peek = !suspended && waiting.read && rclass == RC_HOST && !waiting.gc
      && !waiting.prog && !waiting.erase && !waiting.recov && !giving_way;
  assign consecutive = rsp.rclass == RC_HOST && rsp.planes == planes && rsp.block == group_block
      && rsp.page == group_page + 1'b1;

  // A host data out that waits for its staging slot gives way to a queued
  // recovery read at once, because host slots may only come free through that
  // read. A GC read takes the die after STAGE_WAIT_MAX cycles, taken request or
  // not, so an ordinary grant latency never costs a page read. A suspended die
  // serves no GC read. A page read that timed out has no page left to hand back.
  assign stage_held = state == DIE_OUT_STAGE && out_room && !stg_ready;
  assign grant_waiting = state == DIE_OUT_GRANT && !spare_valid;
  assign stage_waiting = (state == DIE_OUT_STAGE && out_room) || grant_waiting;
  assign stage_long = stage_wait == STAGE_WAIT_W'(STAGE_WAIT_MAX);
  assign displace = rclass == RC_HOST && !failed && !giving_way && !current_pending
      && (stage_held || grant_waiting) && (waiting.recov || (waiting.gc && !suspended && stage_long));

  // Count the cycles a data out waits for its slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_wait <= '0;
    end else if (!stage_waiting) begin
      stage_wait <= '0;
    end else if (!stage_long) begin
      stage_wait <= stage_wait + 1'b1;
    end
  end

  // Note the first data out of each group. A cache read starts the next group.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_started <= 1'b0;
    end else if (state == DIE_OUT_CMD && cmd_valid && cmd_ready) begin
      group_started <= 1'b1;
    end else if (!(state inside {DIE_OUT_POP, DIE_OUT_POP_WAIT, DIE_OUT_STAGE, DIE_OUT_GRANT,
        DIE_OUT_CMD, DIE_FAIL_SEND})) begin
      group_started <= 1'b0;
    end
  end

  // Step through the cache-read states. A cache read moves the page to the
  // cache register and may start the next page.
  always_comb begin
    cache_next = state;
    unique case (state)
      DIE_CACHE_DECIDE: begin
        if (can_peek) begin
          cache_next = DIE_PEEK;
        end else if (current_pending) begin
          cache_next = DIE_CACHE_CMD;
        end else begin
          cache_next = DIE_OUT_POP;
        end
      end
      DIE_PEEK: if (svc_ready) cache_next = DIE_PEEK_WAIT;
      DIE_PEEK_WAIT: begin
        if (rsp_valid) begin
          cache_next = (consecutive || current_pending) ? DIE_CACHE_CMD : DIE_OUT_POP;
        end
      end
      DIE_CACHE_CMD: if (cmd_ready) cache_next = DIE_CACHE_DONE;
      DIE_CACHE_DONE: if (done_valid) cache_next = DIE_CACHE_BUSY;
      DIE_CACHE_BUSY: if (busy_over) cache_next = giving_way ? DIE_OUT_WAIT : DIE_OUT_POP;
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid      <= 1'b0;
      next_pending    <= 1'b0;
      current_pending <= 1'b0;
      cache_last      <= 1'b0;
      reserve_sent    <= '0;
      reserve_got     <= '0;
      reserve_taken   <= '0;
      stg_slot        <= '0;
      fail_cw         <= '0;
      giving_way      <= 1'b0;
      yield_gc        <= 1'b0;
      suspend_tail    <= '0;
      suspend_reads   <= 1'b0;
    end else begin
      unique case (state)
        DIE_IDLE: begin
          reserve_sent  <= '0;
          reserve_got   <= '0;
          reserve_taken <= '0;
        end
        DIE_READ_ISSUE: begin
          yield_gc <= 1'b0;
        end
        DIE_READ_ISSUE_WAIT: begin
          if (rsp_valid && rsp.rclass == RC_HOST && rsp.group == suspend_tail) begin
            suspend_reads <= 1'b0;
          end
        end

        // Count reservations as they are requested and granted
        DIE_READ_RESERVE: begin
          if (stg_valid && stg_ready) begin
            reserve_sent <= reserve_sent + 1'b1;
          end
          if (grant_valid && grant_gc) begin
            reserve_got <= reserve_got + 1'b1;
          end
        end

        // Decide on a cache read
        DIE_CACHE_DECIDE: begin
          if (!can_peek && current_pending) begin
            cache_last <= 1'b1;
          end
        end
        DIE_PEEK_WAIT: begin
          if (rsp_valid) begin
            next_valid   <= 1'b1;
            next_pending <= consecutive;
            if (consecutive || current_pending) begin
              cache_last <= !consecutive;
            end
          end
        end
        DIE_CACHE_BUSY: begin
          if (busy_over) begin
            current_pending <= 1'b0;
          end
          if (giving_way && (busy_over || busy_expired)) begin
            next_pending <= 1'b0;
          end
        end

        // Take the staging slot of the op
        DIE_OUT_POP_WAIT: begin
          if (rsp_valid && rclass == RC_RECOV) begin
            // A recovery read brings the staging slot of its host read
            stg_slot <= rsp_read.stg_slot;
          end else if (rsp_valid && rclass != RC_HOST) begin
            stg_slot      <= reserved[reserve_taken[RESERVE_W-2:0]];
            reserve_taken <= reserve_taken + 1'b1;
          end
        end
        DIE_OUT_GRANT: begin
          if (spare_valid) begin
            stg_slot <= spare_slot;
          end
        end
        DIE_FAIL_SEND: begin
          if (fail_ready) begin
            fail_cw <= fail_last ? '0 : fail_cw + 1'b1;
          end
        end

        // Close the group, taking the next one of a chain
        DIE_OUT_WAIT: begin
          if (held_empty) begin
            reserve_sent  <= '0;
            reserve_got   <= '0;
            reserve_taken <= '0;
            if (next_valid && !giving_way) begin
              next_valid      <= 1'b0;
              current_pending <= next_pending && !failed;
            end else if (next_valid && next_pending && !failed) begin
              cache_last <= 1'b1;
            end
          end
        end

        // Hand back the next group of a chain first, then the current one
        DIE_REQUEUE_WAIT: begin
          if (rsp_valid && next_valid) begin
            next_valid   <= 1'b0;
            next_pending <= 1'b0;
          end else if (rsp_valid) begin
            giving_way <= 1'b0;
          end
        end

        // Note the host reads queued when the suspend is sent
        DIE_SUSPEND_CMD: begin
          if (cmd_ready) begin
            suspend_tail  <= waiting.read_tail;
            suspend_reads <= waiting.read;
          end
        end
        default: ;
      endcase

      // Note the give-way, and whether a GC read takes the die
      if (displace) begin
        giving_way <= 1'b1;
        yield_gc   <= !waiting.recov;
      end
    end
  end

  // Collect reservations as they are granted
  always_ff @(posedge clk) begin
    if (state == DIE_OUT_CMD && cmd_valid && cmd_ready) begin
      sent_read <= read.req.ppa;
    end
    if (state == DIE_READ_RESERVE && grant_valid && grant_gc) begin
      reserved[reserve_got[RESERVE_W-2:0]] <= grant_slot;
    end
  end

  // Staging requests: one per host data out, made only when anf_chan can take
  // that data out, and the GC group's slots up front
  always_comb begin
    stg_valid   = 1'b0;
    stg_req     = '0;
    stg_req.die = die_id;
    if (state == DIE_OUT_STAGE) begin
      stg_valid          = out_room;
      stg_req.req.sclass = SC_HOST_READ;
      stg_req.req.owner  = read.req.owner;
    end else if (state == DIE_READ_RESERVE && COUNT_W'(reserve_sent) != remaining) begin
      stg_valid          = 1'b1;
      stg_req.req.sclass = SC_GC;
      stg_req.req.owner  = owner;
    end
  end

`ifndef SYNTHESIS
  give_way_once :
  assert property (@(posedge clk) disable iff (!rst_n) displace |-> !giving_way);
  peek_free :
  assert property (@(posedge clk) disable iff (!rst_n) state == DIE_PEEK |-> !next_valid);
  drain_last :
  assert property (@(posedge clk) disable iff (!rst_n) state == DIE_CACHE_CMD && giving_way |-> cache_last);
  reserve_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == DIE_READ_RESERVE |-> remaining <= COUNT_W'(RESERVE_MAX));
`endif

endmodule
