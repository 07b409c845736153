// GC victim control and erase guard

module anf_gc_ctrl
  import anf_pkg::*;
#(
    parameter int unsigned BLOCKS = 4096
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic enable,
    input logic [BLOCK_W-1:0] start_free,
    input logic [BLOCK_W-1:0] stop_free,
    input logic [BLOCK_W:0] free_count,
    input logic tree_valid,
    input logic [$clog2(BLOCKS)-1:0] tree_block,
    input logic [$clog2(BLOCKS+1)-1:0] flag_count,
    output logic flag_pop,
    input logic [$clog2(BLOCKS)-1:0] flag_block,
    output logic flag_resolve_valid,
    input logic flag_resolve_ready,
    output logic flag_resolve_keep,
    output logic flag_resolve_taken,
    output logic op_valid,
    input logic op_ready,
    output anf_gc_op_e op,
    output logic [$clog2(BLOCKS)-1:0] op_block,
    input logic check_valid,
    input logic check_cand,
    input logic check_zero,
    input logic check_flagged,
    input logic check_parked,
    output logic [1:0] mark_valid,
    output logic [1:0][$clog2(BLOCKS)-1:0] mark_block,
    input logic vc_pending,
    output logic move_start_valid,
    input logic move_start_ready,
    output logic [BLOCK_W-1:0] move_start_block,
    input logic move_done_valid,
    output logic move_done_ready,
    input logic [EPOCH_W-1:0] move_done_epoch,
    input logic move_done_resolved,
    output logic advance_valid,
    input logic advance_ready,
    input logic advance_done,
    input logic [EPOCH_W-1:0] advance_epoch,
    input logic [EPOCHS-1:0] epoch_busy,
    input logic lookup_valid,
    input logic [EPOCH_W-1:0] lookup_epoch,
    output logic release_valid,
    input logic release_ready,
    output logic [BLOCK_W-1:0] release_block,
    input logic erased_valid,
    input logic [BLOCK_W-1:0] erased_block,
    output logic drop_valid,
    output logic [$clog2(BLOCKS)-1:0] drop_block,
    output anf_gc_status_t status
);

  localparam int unsigned ROW_W = $clog2(BLOCKS);
  localparam int unsigned COUNT_W = $clog2(BLOCKS + 1);
  localparam int unsigned FREE_W = BLOCK_W + 2;
  localparam int unsigned FRONT = 0;
  localparam int unsigned BACK = 1;

  // Selection and relocation of one victim
  typedef enum logic [3:0] {
    F_IDLE,
    F_PICK,
    F_FLAG_TAKE,
    F_PROBE,
    F_PROBE_WAIT,
    F_RESOLVE,
    F_MARK,
    F_MOVE,
    F_MOVE_WAIT,
    F_DRAIN,
    F_CHECK,
    F_CHECK_WAIT,
    F_PARK,
    F_HANDOFF
  } front_state_e;

  // Guard and erase of the victim before it
  typedef enum logic [2:0] {
    B_IDLE,
    B_ADVANCE,
    B_ADVANCE_WAIT,
    B_GUARD,
    B_RELEASE,
    B_ERASE_WAIT,
    B_ERASED
  } back_state_e;

  front_state_e               front_state;
  back_state_e                back_state;
  logic                       running;
  logic                       running_now;
  logic                       below_start;
  logic                       at_stop;
  logic         [ FREE_W-1:0] free_ahead;
  logic                       go;
  logic                       handoff;

  // Front
  logic         [COUNT_W-1:0] flag_left;
  logic         [  ROW_W-1:0] probe_block;
  logic                       probe_flagged;
  logic                       probe_accept;
  logic                       probe_keep;
  logic         [  ROW_W-1:0] victim;
  logic         [EPOCH_W-1:0] victim_epoch;
  logic                       victim_resolved;
  logic                       front_marked;
  logic                       front_op_valid;
  anf_gc_op_e                 front_op;
  logic         [  ROW_W-1:0] front_op_block;

  // Back
  logic         [  ROW_W-1:0] erasing;
  logic         [EPOCH_W-1:0] epoch;
  logic         [EPOCH_W-1:0] reference_epoch;
  logic         [ EPOCHS-1:0] guard_mask;
  logic         [ EPOCHS-1:0] guard_next;
  logic         [ EPOCHS-1:0] busy_q;
  logic                       lookup_old_q;
  logic                       guard_settled;
  logic                       guard_clear;
  logic                       erase_pending;
  logic                       back_marked;

  // Count-table port
  logic                       pick_back;
  logic                       op_locked;
  logic                       op_lock_back;
  logic         [       15:0] erased_total;
  logic         [       15:0] parked_total;

  // Compare the free count with the watermarks
  assign below_start = free_count <= (BLOCK_W + 1)'(start_free);
  assign at_stop     = free_count >= (BLOCK_W + 1)'(stop_free);
  assign running_now = below_start || (running && !at_stop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= running_now;
    end
  end

  // Count a victim that has passed its check as free already, so the next
  // selection does not overshoot the stop watermark while it is erased.
  // Take no victim while intake is off, because firmware may be restoring the
  // superblock table and the free count is not yet final.
  assign erase_pending = back_state != B_IDLE && back_state != B_ERASED;
  assign free_ahead = FREE_W'(free_count) + FREE_W'(erase_pending);
  assign go = enable && init_done
      && (free_ahead <= FREE_W'(start_free) || (running && free_ahead < FREE_W'(stop_free)));

  // Pop queued superblocks once per pass, then fall back to the tree
  assign flag_pop = front_state == F_PICK && go && flag_left != '0 && flag_count != '0;

  // Accept a probed superblock that is a candidate and, when it came from the
  // queue, still flagged
  assign probe_accept = check_cand && (!probe_flagged || check_flagged);
  assign probe_keep = check_flagged && !check_parked;

  // Hand the checked victim to the guard once the one before is erased
  assign handoff = front_state == F_HANDOFF && back_state == B_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_state        <= F_IDLE;
      flag_left          <= '0;
      probe_block        <= '0;
      probe_flagged      <= 1'b0;
      flag_resolve_keep  <= 1'b0;
      flag_resolve_taken <= 1'b0;
      victim             <= '0;
      victim_epoch       <= '0;
      victim_resolved    <= 1'b0;
      front_marked       <= 1'b0;
      parked_total       <= '0;
    end else begin
      case (front_state)
        F_IDLE: begin
          if (go) begin
            flag_left   <= flag_count;
            front_state <= F_PICK;
          end
        end

        F_PICK: begin
          if (!go) begin
            front_state <= F_IDLE;
          end else if (flag_pop) begin
            flag_left     <= flag_left - 1'b1;
            probe_flagged <= 1'b1;
            front_state   <= F_FLAG_TAKE;
          end else if (tree_valid) begin
            probe_block   <= tree_block;
            probe_flagged <= 1'b0;
            front_state   <= F_PROBE;
          end else begin
            flag_left <= flag_count;
          end
        end

        F_FLAG_TAKE: begin
          probe_block <= flag_block;
          front_state <= F_PROBE;
        end

        F_PROBE: begin
          if (op_ready && !pick_back) begin
            front_state <= F_PROBE_WAIT;
          end
        end

        // A queued superblock that is no candidate goes to the back of the
        // queue, unless it is parked or no longer flagged
        F_PROBE_WAIT: begin
          if (check_valid) begin
            if (probe_accept) begin
              victim       <= probe_block;
              front_marked <= 1'b1;
            end
            if (probe_flagged) begin
              flag_resolve_keep  <= !probe_accept && probe_keep;
              flag_resolve_taken <= probe_accept;
              front_state        <= F_RESOLVE;
            end else begin
              front_state <= probe_accept ? F_MARK : F_PICK;
            end
          end
        end

        F_RESOLVE: begin
          if (flag_resolve_ready) begin
            front_state <= flag_resolve_taken ? F_MARK : F_PICK;
          end
        end

        F_MARK: begin
          if (op_ready && !pick_back) begin
            front_state <= F_MOVE;
          end
        end

        F_MOVE: begin
          if (move_start_ready) begin
            front_state <= F_MOVE_WAIT;
          end
        end

        F_MOVE_WAIT: begin
          if (move_done_valid) begin
            victim_epoch    <= move_done_epoch;
            victim_resolved <= move_done_resolved;
            front_state     <= F_DRAIN;
          end
        end

        // Let the valid-count updates of the last commits reach the tables
        F_DRAIN: begin
          if (!vc_pending) begin
            front_state <= F_CHECK;
          end
        end

        F_CHECK: begin
          if (op_ready && !pick_back) begin
            front_state <= F_CHECK_WAIT;
          end
        end

        F_CHECK_WAIT: begin
          if (check_valid) begin
            front_state <= check_zero ? F_HANDOFF : F_PARK;
          end
        end

        F_PARK: begin
          if (op_ready && !pick_back) begin
            front_marked <= 1'b0;
            if (parked_total != '1) begin
              parked_total <= parked_total + 1'b1;
            end
            front_state <= F_IDLE;
          end
        end

        F_HANDOFF: begin
          if (handoff) begin
            front_marked <= 1'b0;
            front_state  <= F_IDLE;
          end
        end

        default: front_state <= F_IDLE;
      endcase
    end
  end

  // Wait on every epoch from the reference epoch back, and not on the epochs
  // the advance has moved past it
  always_comb begin
    for (int e = 0; e < EPOCHS; e++) begin
      logic [EPOCH_W-1:0] distance;
      logic [EPOCH_W-1:0] span;
      distance      = EPOCH_W'(e) - reference_epoch;
      span          = advance_epoch - reference_epoch;
      guard_next[e] = distance == '0 || distance > span;
    end
  end

  // Count a lookup result still on its way to the command queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= '0;
      lookup_old_q <= 1'b0;
    end else begin
      busy_q       <= epoch_busy;
      lookup_old_q <= lookup_valid && guard_mask[lookup_epoch];
    end
  end

  assign guard_clear = (busy_q & guard_mask) == '0 && !lookup_old_q;

  // Guard and erase one victim at a time, so only one epoch advance is ever
  // outstanding. A victim without a slot resolved by the map waits on every
  // epoch before its own advance. The epoch at its selection would miss the
  // reads of the advance made for the victim before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_state      <= B_IDLE;
      erasing         <= '0;
      epoch           <= '0;
      reference_epoch <= '0;
      guard_mask      <= '0;
      guard_settled   <= 1'b0;
      back_marked     <= 1'b0;
      erased_total    <= '0;
    end else begin
      if (advance_done) begin
        epoch <= advance_epoch;
      end

      case (back_state)
        B_IDLE: begin
          if (handoff) begin
            erasing         <= victim;
            reference_epoch <= victim_resolved ? victim_epoch : epoch;
            back_marked     <= 1'b1;
            back_state      <= B_ADVANCE;
          end
        end

        B_ADVANCE: begin
          if (advance_ready) begin
            back_state <= B_ADVANCE_WAIT;
          end
        end

        B_ADVANCE_WAIT: begin
          if (advance_done) begin
            guard_mask    <= guard_next;
            guard_settled <= 1'b0;
            back_state    <= B_GUARD;
          end
        end

        // Skip the first cycle, whose registered holder state was taken
        // with the previous mask
        B_GUARD: begin
          guard_settled <= 1'b1;
          if (guard_settled && guard_clear) begin
            back_state <= B_RELEASE;
          end
        end

        B_RELEASE: begin
          if (release_ready) begin
            back_state <= B_ERASE_WAIT;
          end
        end

        B_ERASE_WAIT: begin
          if (erased_valid) begin
            back_state <= B_ERASED;
          end
        end

        B_ERASED: begin
          if (op_ready && pick_back) begin
            back_marked <= 1'b0;
            if (erased_total != '1) begin
              erased_total <= erased_total + 1'b1;
            end
            back_state <= B_IDLE;
          end
        end

        default: back_state <= B_IDLE;
      endcase
    end
  end

  // Requests to the count tables. An offered request keeps the port until
  // it is taken.
  always_comb begin
    front_op_valid = 1'b0;
    front_op       = GC_OP_CHECK;
    front_op_block = victim;
    case (front_state)
      F_PROBE: begin
        front_op_valid = 1'b1;
        front_op_block = probe_block;
      end
      F_MARK: begin
        front_op_valid = 1'b1;
        front_op       = GC_OP_MARK;
      end
      F_CHECK: front_op_valid = 1'b1;
      F_PARK: begin
        front_op_valid = 1'b1;
        front_op       = GC_OP_PARK;
      end
      default: ;
    endcase
  end

  assign pick_back = op_locked ? op_lock_back : back_state == B_ERASED;
  assign op_valid  = pick_back || front_op_valid;
  assign op        = pick_back ? GC_OP_ERASED : front_op;
  assign op_block  = pick_back ? erasing : front_op_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_locked    <= 1'b0;
      op_lock_back <= 1'b0;
    end else begin
      op_locked    <= op_valid && !op_ready;
      op_lock_back <= pick_back;
    end
  end

  assign flag_resolve_valid = front_state == F_RESOLVE;
  assign mark_valid[FRONT]  = front_marked;
  assign mark_valid[BACK]   = back_marked;
  assign mark_block[FRONT]  = victim;
  assign mark_block[BACK]   = erasing;
  assign move_start_valid   = front_state == F_MOVE;
  assign move_start_block   = BLOCK_W'(victim);
  assign move_done_ready    = front_state == F_MOVE_WAIT;
  assign advance_valid      = back_state == B_ADVANCE;
  assign release_valid      = back_state == B_RELEASE;
  assign release_block      = BLOCK_W'(erasing);

  // Drop refresh flags still queued for the erased victim until its table
  // entries are cleared, so no flag is set on the erased superblock
  assign drop_valid         = back_state == B_ERASED;
  assign drop_block         = erasing;

  // Report relocation first, then the guard and erase of the victim before
  always_comb begin
    status.running = running;
    status.victim  = BLOCK_W'(victim);
    status.erased  = erased_total;
    status.parked  = parked_total;
    case (front_state)
      F_MARK, F_MOVE, F_MOVE_WAIT, F_DRAIN, F_CHECK, F_CHECK_WAIT, F_PARK: status.state = GC_MOVE;
      default: begin
        status.state = (front_state == F_IDLE) ? GC_IDLE : GC_SELECT;
        case (back_state)
          B_IDLE: ;
          B_ADVANCE, B_ADVANCE_WAIT, B_GUARD: begin
            status.state  = GC_GUARD;
            status.victim = BLOCK_W'(erasing);
          end
          default: begin
            status.state  = GC_ERASE;
            status.victim = BLOCK_W'(erasing);
          end
        endcase
      end
    endcase
  end

`ifndef SYNTHESIS
  op_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && !op_ready |=> op_valid && $stable(
      {op, op_block}
  ));
  move_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      move_start_valid && !move_start_ready |=> move_start_valid && $stable(
      move_start_block
  ));
  release_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && !release_ready |=> release_valid && $stable(
      release_block
  ));
  advance_hold :
  assert property (@(posedge clk) disable iff (!rst_n) advance_valid && !advance_ready |=> advance_valid);
  resolve_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      flag_resolve_valid && !flag_resolve_ready |=> flag_resolve_valid && $stable(
      {flag_resolve_keep, flag_resolve_taken}
  ));
  move_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) move_done_valid |-> front_state == F_MOVE_WAIT);
  advance_expected :
  assert property (@(posedge clk) disable iff (!rst_n) advance_done |-> back_state == B_ADVANCE_WAIT);
  erased_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      erased_valid |-> back_state == B_ERASE_WAIT && erased_block == BLOCK_W'(erasing));
  check_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid |-> front_state == F_PROBE_WAIT || front_state == F_CHECK_WAIT);
  two_victims_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_marked && back_marked |-> victim != erasing);
  flag_block_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_state == F_FLAG_TAKE |-> 32'(flag_block) < BLOCKS);
`endif

endmodule
