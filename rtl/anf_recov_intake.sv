// Recovery intake, read failures and request queue

module anf_recov_intake
  import anf_pkg::*;
  import anf_recov_pkg::*;
#(
    parameter  int unsigned CONTEXTS    = 8,
    parameter  int unsigned QUEUE_DEPTH = 256,
    localparam int unsigned CONTEXT_W   = (CONTEXTS <= 1) ? 1 : $clog2(CONTEXTS)
) (
    input logic clk,
    input logic rst_n,

    // Level-1 failures and recovery read rows
    input  logic         fail_valid,
    output logic         fail_ready,
    input  anf_cw_desc_t fail_desc,
    input  logic         fail_row_valid,
    output logic         fail_row_ready,
    input  logic         fail_row_last,

    // Reads failed by a die timeout
    input  logic         read_fail_valid,
    output logic         read_fail_ready,
    input  anf_cw_desc_t read_fail,

    // Context state
    input logic            [CONTEXTS-1:0] free_mask,
    input anf_recov_rows_e [CONTEXTS-1:0] context_rows,
    input logic                           step_fail_valid,

    // Header and rows taken
    output logic                            head_take,
    output logic                            head_recov,
    output logic                            take_free,
    output logic            [CONTEXT_W-1:0] head_context,
    output logic                            row_take,
    output logic                            keep,
    output logic                            fill_peer,
    output logic                            fill_recov,
    output anf_recov_rows_e                 fill_rows,
    output logic            [CONTEXT_W-1:0] fill_context,
    output logic            [          3:0] fill_row,
    output logic                            fill_done,

    // Timeouts of this unit's own reads
    output logic               timeout_take,
    output logic               timeout_own,
    output logic [OWNER_W-1:0] timeout_owner,

    // Queued requests given a context
    output logic                         queue_pop,
    output logic         [CONTEXT_W-1:0] lowest_free,
    output logic                         dequeue_pending,
    output logic         [CONTEXT_W-1:0] dequeue_context,
    output anf_cw_desc_t                 queue_head,

    // Peers for the rebuild
    output logic         peer_fail_valid,
    input  logic         peer_fail_ready,
    output anf_cw_desc_t peer_fail,
    output logic         peer_fail_timeout,

    // Host-read slots of codewords taken into recovery
    output logic                  stage_move_valid,
    output logic [STG_SLOT_W-1:0] stage_move_slot
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef enum logic {
    IN_HEAD,
    IN_ROWS
  } intake_state_e;

  logic                              running;
  logic                              any_free;
  intake_state_e                     intake_state;
  logic                              head_peer_fail;
  logic                              timeout_valid;
  logic                              timeout_ready;
  logic                              timeout_peer;
  anf_cw_desc_t                      timeout;
  logic                              queue_push;
  anf_cw_desc_t                      queue_push_desc;
  logic          [QUEUE_COUNT_W-1:0] queue_count;

  // Take nothing while in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Find the lowest free context
  always_comb begin
    lowest_free = '0;
    for (int index = CONTEXTS - 1; index >= 0; index--) begin
      if (free_mask[index]) begin
        lowest_free = CONTEXT_W'(index);
      end
    end
    any_free = |free_mask;
  end

  // Take a header, then its nine rows
  assign fail_ready = running && intake_state == IN_HEAD && !peer_fail_valid;
  assign fail_row_ready = running && intake_state == IN_ROWS;
  assign head_take = fail_valid && fail_ready;
  assign row_take = fail_row_valid && fail_row_ready;
  assign head_recov = fail_desc.rclass == RC_RECOV;
  assign head_peer_fail = fail_desc.peer && !fail_desc.raw_only;
  assign take_free = !head_recov && !head_peer_fail && queue_count == '0 && any_free;
  assign head_context = head_recov ? CONTEXT_W'(fail_desc.owner) : lowest_free;
  assign fill_done = row_take && fill_row == 4'(RAW_ROWS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_state <= IN_HEAD;
      keep         <= 1'b0;
      fill_peer    <= 1'b0;
      fill_recov   <= 1'b0;
      fill_rows    <= ROWS_HARD;
      fill_context <= '0;
      fill_row     <= '0;
    end else begin
      if (head_take) begin
        intake_state <= IN_ROWS;
        keep         <= !head_peer_fail && (head_recov || take_free);
        fill_peer    <= fail_desc.peer;
        fill_recov   <= head_recov;
        fill_rows    <= (head_recov && !fail_desc.peer) ? context_rows[head_context] : ROWS_HARD;
        fill_context <= head_context;
        fill_row     <= '0;
      end
      if (row_take) begin
        fill_row <= fill_row + 1'b1;
        if (fill_done) begin
          intake_state <= IN_HEAD;
        end
      end
    end
  end

  // Keep the peer headers and peer timeouts for the rebuild
  assign timeout_take = timeout_valid && timeout_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_fail_valid <= 1'b0;
    end else if (peer_fail_valid && peer_fail_ready) begin
      peer_fail_valid <= 1'b0;
    end else if ((head_take && head_peer_fail) || (timeout_take && timeout_peer)) begin
      peer_fail_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (head_take && head_peer_fail) begin
      peer_fail         <= fail_desc;
      peer_fail_timeout <= 1'b0;
    end else if (timeout_take && timeout_peer) begin
      peer_fail         <= timeout;
      peer_fail_timeout <= 1'b1;
    end
  end

  // Read failures from the die scheduler
  anf_slice #(
      .T(anf_cw_desc_t)
  ) u_timeout_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_fail_valid),
      .in_ready (read_fail_ready),
      .in_data  (read_fail),
      .out_valid(timeout_valid),
      .out_ready(timeout_ready),
      .out_data (timeout)
  );

  // A host or GC read waits for a context like a level-1 failure without one.
  // A recovery read ends its step, a peer read goes back to the rebuild.
  assign timeout_own   = timeout.rclass == RC_RECOV && !timeout.peer;
  assign timeout_owner = timeout.owner;
  assign timeout_peer  = timeout.rclass == RC_RECOV && timeout.peer;

  always_comb begin
    if (timeout_peer) begin
      timeout_ready = !peer_fail_valid && !(head_take && head_peer_fail);
    end else if (timeout_own) begin
      timeout_ready = !fill_done && !step_fail_valid;
    end else begin
      timeout_ready = !(head_take && !head_recov && !head_peer_fail);
    end
  end

  // Queue requests that find no context
  assign queue_push = (head_take && !head_recov && !head_peer_fail && !take_free)
      || (timeout_take && !timeout_own && !timeout_peer);
  assign queue_push_desc = (head_take && !head_recov && !head_peer_fail) ? fail_desc : timeout;

  anf_recov_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(queue_push_desc),
      .pop      (queue_pop),
      .pop_data (queue_head),
      .count    (queue_count)
  );

  // Give a free context to the oldest queued request
  assign queue_pop = running && queue_count != '0 && any_free && !dequeue_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dequeue_pending <= 1'b0;
      dequeue_context <= '0;
    end else begin
      dequeue_pending <= queue_pop;
      if (queue_pop) begin
        dequeue_context <= lowest_free;
      end
    end
  end

  // Tell staging about every host codeword taken in, failed or timed out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_move_valid <= 1'b0;
      stage_move_slot  <= '0;
    end else begin
      stage_move_valid <= (head_take && fail_desc.rclass == RC_HOST && !fail_desc.peer)
          || (timeout_take && timeout.rclass == RC_HOST);
      stage_move_slot <= (head_take && fail_desc.rclass == RC_HOST) ? fail_desc.stg_slot
          : timeout.stg_slot;
    end
  end

`ifndef SYNTHESIS
  one_host_notice :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(head_take && fail_desc.rclass == RC_HOST && timeout_take && timeout.rclass == RC_HOST));
  hold_peer_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      peer_fail_valid && !peer_fail_ready |=> peer_fail_valid && $stable(
      peer_fail
  ) && $stable(
      peer_fail_timeout
  ));
  rows_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_take |-> fail_row_last == (fill_row == 4'(RAW_ROWS - 1)));
  one_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) !(queue_pop && head_take && take_free));
`endif

endmodule
