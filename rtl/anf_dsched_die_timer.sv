// Die context timers

module anf_dsched_die_timer
  import anf_pkg::*;
  import anf_dsched_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only the timers and the suspend fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_policy_t policy,
    /* verilator lint_on UNUSEDSIGNAL */
    input anf_dsched_state_e state,
    input anf_dsched_kind_e kind,
    input logic rb,
    input logic done_valid,
    input logic page_end,
    input logic prog_taken,
    input logic read_waiting,
    output logic busy_over,
    output logic busy_expired,
    output logic suspend_go,
    output logic die_timeout
);

  localparam int unsigned SETTLE_W = 8;

  logic [ TIMER_W-1:0] timer;
  logic [ TIMER_W-1:0] limit;
  logic [SETTLE_W-1:0] settle;
  logic [ TIMER_W-1:0] window_timer;
  logic [ TIMER_W-1:0] saved_timer;
  logic [         7:0] suspends_used;
  logic                busy_start;
  logic                busy_restore;
  logic                window_clear;
  logic                busy_wait;

  // R/B# may still read high for t_wb after the command, so it is ignored until then
  assign busy_over = rb && settle >= policy.onfi.t_wb;
  assign busy_expired = timer >= limit;

  // A suspend needs a waiting read, an open window and budget left
  assign suspend_go = policy.suspend_enable && read_waiting
      && window_timer >= policy.resume_window && suspends_used < policy.suspend_budget;

  // Busy periods start with the completion of their command
  assign busy_start = done_valid && (state inside {DIE_RESET_DONE, DIE_READ_DONE, DIE_CACHE_DONE,
      DIE_ERASE_DONE, DIE_SUSPEND_DONE} || (state == DIE_PROG_DONE && page_end));
  assign busy_restore = done_valid && state == DIE_RESUME_DONE;
  // A reset that times out raises the event when FFh is sent again
  assign busy_wait = state inside {DIE_READ_BUSY, DIE_CACHE_BUSY, DIE_PROG_BUSY, DIE_ERASE_BUSY,
      DIE_SUSPEND_BUSY};
  assign die_timeout = busy_wait && !busy_over && busy_expired;

  // Start the window of a program when the die takes it. Its first codeword
  // can wait thousands of cycles for the encoder, and a read that arrives
  // meanwhile must not wait for a window that only starts after that.
  assign window_clear = prog_taken || (done_valid && state inside {DIE_ERASE_DONE, DIE_RESUME_DONE});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer         <= '0;
      limit         <= '0;
      settle        <= '0;
      window_timer  <= '0;
      saved_timer   <= '0;
      suspends_used <= '0;
    end else begin
      // Time the busy period
      timer <= timer + 1'b1;
      if (settle != '1) begin
        settle <= settle + 1'b1;
      end
      if (busy_start || busy_restore) begin
        settle <= '0;
      end
      if (busy_start) begin
        timer <= '0;
        unique case (state)
          DIE_RESET_DONE: limit <= policy.timeout_reset;
          DIE_PROG_DONE: limit <= policy.timeout_prog;
          DIE_ERASE_DONE: limit <= policy.timeout_erase;
          default: limit <= policy.timeout_read;
        endcase
      end

      // Stop the operation's timer over a suspension
      if (state inside {DIE_PROG_BUSY, DIE_ERASE_BUSY}) begin
        saved_timer <= timer;
      end
      if (busy_restore) begin
        timer <= saved_timer;
        limit <= (kind == KIND_ERASE) ? policy.timeout_erase : policy.timeout_prog;
      end

      // Count the resume window and the suspends of the operation
      if (window_clear) begin
        window_timer <= '0;
      end else if (window_timer != '1) begin
        window_timer <= window_timer + 1'b1;
      end
      if (state == DIE_IDLE) begin
        suspends_used <= '0;
      end else if (state == DIE_SUSPEND_BUSY && busy_over) begin
        suspends_used <= suspends_used + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  budget_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == DIE_SUSPEND_CMD |-> suspends_used < policy.suspend_budget);
`endif

endmodule
