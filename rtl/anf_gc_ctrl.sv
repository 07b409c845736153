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
    input logic flagged_valid,
    input logic [$clog2(BLOCKS)-1:0] flagged_block,
    output logic op_valid,
    input logic op_ready,
    output anf_gc_op_e op,
    output logic [$clog2(BLOCKS)-1:0] op_block,
    input logic check_valid,
    input logic check_cand,
    input logic check_zero,
    input logic check_flagged,
    input logic check_parked,
    output logic mark_valid,
    output logic [$clog2(BLOCKS)-1:0] mark_block,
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
    output anf_gc_status_t status
);

  localparam int unsigned ROW_W = $clog2(BLOCKS);
  localparam int unsigned COUNT_W = $clog2(BLOCKS + 1);

  typedef enum logic [4:0] {
    S_IDLE,
    S_PICK,
    S_FLAG_TAKE,
    S_PROBE,
    S_PROBE_WAIT,
    S_REQUEUE,
    S_MARK,
    S_MOVE,
    S_MOVE_WAIT,
    S_DRAIN,
    S_CHECK,
    S_CHECK_WAIT,
    S_PARK,
    S_ADVANCE,
    S_ADVANCE_WAIT,
    S_GUARD,
    S_RELEASE,
    S_ERASE_WAIT,
    S_ERASED
  } state_e;

  state_e               state;
  logic                 running;
  logic                 running_now;
  logic                 go;
  logic                 below_start;
  logic                 at_stop;

  // Refresh queue
  logic   [  ROW_W-1:0] flag_head;
  logic   [  ROW_W-1:0] flag_tail;
  logic   [COUNT_W-1:0] flag_count;
  logic   [COUNT_W-1:0] flag_left;
  logic                 flag_push;
  logic   [  ROW_W-1:0] flag_push_block;
  logic                 flag_pop;
  logic   [  ROW_W-1:0] flag_read_data;
  logic                 requeue_push;

  // Victim
  logic   [  ROW_W-1:0] probe_block;
  logic                 probe_flagged;
  logic   [  ROW_W-1:0] victim;
  logic   [EPOCH_W-1:0] epoch;
  logic   [EPOCH_W-1:0] select_epoch;
  logic   [EPOCH_W-1:0] reference_epoch;
  logic   [ EPOCHS-1:0] guard_mask;
  logic   [ EPOCHS-1:0] guard_next;
  logic   [ EPOCHS-1:0] busy_q;
  logic                 lookup_old_q;
  logic                 guard_settled;
  logic                 guard_clear;
  logic                 accept;
  logic   [       15:0] erased_total;
  logic   [       15:0] parked_total;

  // Compare the free count with the watermarks
  assign below_start = free_count <= (BLOCK_W + 1)'(start_free);
  assign at_stop     = free_count >= (BLOCK_W + 1)'(stop_free);
  assign running_now = below_start || (running && !at_stop);

  // Take no victim while intake is off, because firmware may be restoring the
  // superblock table and the free count is not yet final
  assign go          = running_now && enable && init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= running_now;
    end
  end

  // Keep flagged superblocks in arrival order. A block is queued once per
  // erase, so only flags cleared and set again through the table window can
  // fill the ring. A flag that finds it full is dropped, and its block is
  // still found by its score.
  assign requeue_push    = state == S_REQUEUE && !flagged_valid;
  assign flag_push       = flagged_valid || requeue_push;
  assign flag_push_block = flagged_valid ? flagged_block : probe_block;
  assign flag_pop        = state == S_PICK && go && flag_left != '0 && flag_count != '0;

  anf_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(BLOCKS)
  ) u_flags (
      .clk(clk),
      .write(flag_push && flag_count != COUNT_W'(BLOCKS)),
      .write_addr(flag_tail),
      .write_data(flag_push_block),
      .read(flag_pop),
      .read_addr(flag_head),
      .read_data(flag_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_head  <= '0;
      flag_tail  <= '0;
      flag_count <= '0;
    end else begin
      if (flag_push && flag_count != COUNT_W'(BLOCKS)) begin
        flag_tail <= (32'(flag_tail) == BLOCKS - 1) ? '0 : flag_tail + 1'b1;
      end
      if (flag_pop) begin
        flag_head <= (32'(flag_head) == BLOCKS - 1) ? '0 : flag_head + 1'b1;
      end
      flag_count <= flag_count + COUNT_W'(flag_push && flag_count != COUNT_W'(BLOCKS))
          - COUNT_W'(flag_pop);
    end
  end

  // Accept a probed superblock that is a candidate and, when it came from
  // the queue, still flagged
  assign accept = check_cand && (!probe_flagged || check_flagged);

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

  // Step through one victim at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= S_IDLE;
      flag_left       <= '0;
      probe_block     <= '0;
      probe_flagged   <= 1'b0;
      victim          <= '0;
      mark_valid      <= 1'b0;
      epoch           <= '0;
      select_epoch    <= '0;
      reference_epoch <= '0;
      guard_mask      <= '0;
      guard_settled   <= 1'b0;
      erased_total    <= '0;
      parked_total    <= '0;
    end else begin
      if (advance_done) begin
        epoch <= advance_epoch;
      end

      case (state)
        S_IDLE: begin
          if (go) begin
            flag_left <= flag_count;
            state     <= S_PICK;
          end
        end

        S_PICK: begin
          if (!go) begin
            state <= S_IDLE;
          end else if (flag_pop) begin
            flag_left     <= flag_left - 1'b1;
            probe_flagged <= 1'b1;
            state         <= S_FLAG_TAKE;
          end else if (tree_valid) begin
            probe_block   <= tree_block;
            probe_flagged <= 1'b0;
            state         <= S_PROBE;
          end else begin
            flag_left <= flag_count;
          end
        end

        S_FLAG_TAKE: begin
          probe_block <= flag_read_data;
          state       <= S_PROBE;
        end

        S_PROBE: begin
          if (op_ready) begin
            state <= S_PROBE_WAIT;
          end
        end

        S_PROBE_WAIT: begin
          if (check_valid) begin
            if (accept) begin
              victim       <= probe_block;
              mark_valid   <= 1'b1;
              select_epoch <= epoch;
              state        <= S_MARK;
            end else if (probe_flagged && check_flagged && !check_parked) begin
              state <= S_REQUEUE;
            end else begin
              state <= S_PICK;
            end
          end
        end

        S_REQUEUE: begin
          if (requeue_push) begin
            state <= S_PICK;
          end
        end

        S_MARK: begin
          if (op_ready) begin
            state <= S_MOVE;
          end
        end

        S_MOVE: begin
          if (move_start_ready) begin
            state <= S_MOVE_WAIT;
          end
        end

        S_MOVE_WAIT: begin
          if (move_done_valid) begin
            reference_epoch <= move_done_resolved ? move_done_epoch : select_epoch;
            state           <= S_DRAIN;
          end
        end

        // Let the valid-count updates of the last commits reach the tables
        S_DRAIN: begin
          if (!vc_pending) begin
            state <= S_CHECK;
          end
        end

        S_CHECK: begin
          if (op_ready) begin
            state <= S_CHECK_WAIT;
          end
        end

        S_CHECK_WAIT: begin
          if (check_valid) begin
            state <= check_zero ? S_ADVANCE : S_PARK;
          end
        end

        S_PARK: begin
          if (op_ready) begin
            mark_valid <= 1'b0;
            if (parked_total != '1) begin
              parked_total <= parked_total + 1'b1;
            end
            state <= S_IDLE;
          end
        end

        S_ADVANCE: begin
          if (advance_ready) begin
            state <= S_ADVANCE_WAIT;
          end
        end

        S_ADVANCE_WAIT: begin
          if (advance_done) begin
            guard_mask    <= guard_next;
            guard_settled <= 1'b0;
            state         <= S_GUARD;
          end
        end

        // Skip the first cycle, whose registered holder state was taken
        // with the previous mask
        S_GUARD: begin
          guard_settled <= 1'b1;
          if (guard_settled && guard_clear) begin
            state <= S_RELEASE;
          end
        end

        S_RELEASE: begin
          if (release_ready) begin
            state <= S_ERASE_WAIT;
          end
        end

        S_ERASE_WAIT: begin
          if (erased_valid) begin
            state <= S_ERASED;
          end
        end

        S_ERASED: begin
          if (op_ready) begin
            mark_valid <= 1'b0;
            if (erased_total != '1) begin
              erased_total <= erased_total + 1'b1;
            end
            state <= S_IDLE;
          end
        end

        default: state <= S_IDLE;
      endcase
    end
  end

  // Requests to the count tables
  always_comb begin
    op_valid = 1'b0;
    op       = GC_OP_CHECK;
    op_block = victim;
    case (state)
      S_PROBE: begin
        op_valid = 1'b1;
        op_block = probe_block;
      end
      S_MARK: begin
        op_valid = 1'b1;
        op       = GC_OP_MARK;
      end
      S_CHECK: op_valid = 1'b1;
      S_PARK: begin
        op_valid = 1'b1;
        op       = GC_OP_PARK;
      end
      S_ERASED: begin
        op_valid = 1'b1;
        op       = GC_OP_ERASED;
      end
      default: ;
    endcase
  end

  assign mark_block       = victim;
  assign move_start_valid = state == S_MOVE;
  assign move_start_block = BLOCK_W'(victim);
  assign move_done_ready  = state == S_MOVE_WAIT;
  assign advance_valid    = state == S_ADVANCE;
  assign release_valid    = state == S_RELEASE;
  assign release_block    = BLOCK_W'(victim);

  // Report the state
  always_comb begin
    status.running = running;
    status.victim  = BLOCK_W'(victim);
    status.erased  = erased_total;
    status.parked  = parked_total;
    case (state)
      S_IDLE: status.state = GC_IDLE;
      S_PICK, S_FLAG_TAKE, S_PROBE, S_PROBE_WAIT, S_REQUEUE: status.state = GC_SELECT;
      S_ADVANCE, S_ADVANCE_WAIT, S_GUARD: status.state = GC_GUARD;
      S_RELEASE, S_ERASE_WAIT, S_ERASED: status.state = GC_ERASE;
      default: status.state = GC_MOVE;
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
  move_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) move_done_valid |-> state == S_MOVE_WAIT);
  advance_expected :
  assert property (@(posedge clk) disable iff (!rst_n) advance_done |-> state == S_ADVANCE_WAIT);
  erased_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      erased_valid |-> state == S_ERASE_WAIT && erased_block == BLOCK_W'(victim));
  check_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid |-> state == S_PROBE_WAIT || state == S_CHECK_WAIT);
  flagged_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) flagged_valid |-> 32'(flagged_block) < BLOCKS);
`endif

endmodule
