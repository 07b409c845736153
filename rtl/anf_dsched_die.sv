// Die context

module anf_dsched_die
  import anf_pkg::*;
  import anf_dsched_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL,
    parameter int unsigned DIE = 0
) (
    input logic clk,
    input logic rst_n,
    // Only the timers are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_policy_t policy,
    /* verilator lint_on UNUSEDSIGNAL */
    input anf_dsched_queue_t queue,
    input logic rb,
    output logic started,
    output logic data_in_want,
    input logic data_in_grant,
    output logic data_in_hold,
    input logic data_in_waiting,
    output logic rush,
    output logic out_more,
    output logic svc_valid,
    input logic svc_ready,
    output anf_dsched_svc_req_t svc_req,
    input logic rsp_valid,
    // Kind and die were used for the routing
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_dsched_svc_rsp_t rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic free_valid,
    input logic free_ready,
    output logic [OP_W-1:0] free_op,
    output logic stg_valid,
    input logic stg_ready,
    output anf_dsched_stg_req_t stg_req,
    input logic grant_valid,
    input logic [STG_SLOT_W-1:0] grant_slot,
    output logic start_valid,
    input logic start_ready,
    output anf_job_ref_t start,
    output logic job_done_valid,
    input logic job_done_ready,
    output anf_job_done_t job_done,
    output logic erase_done_valid,
    input logic erase_done_ready,
    output anf_erase_done_t erase_done,
    output logic cmd_valid,
    input logic cmd_ready,
    output anf_chan_cmd_t cmd,
    output logic cmd_long,
    input logic done_valid,
    // Only the status byte is needed from a completion
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_chan_done_t done,
    /* verilator lint_on UNUSEDSIGNAL */
    output anf_dsched_events_t events
);

  localparam int unsigned CW_W = 7;
  localparam logic [CW_W-1:0] CW_LAST = CW_W'(CW_PER_DIE_WL - 1);
  localparam int unsigned SETTLE_W = 8;

  // Ops taken from a group and not yet freed, and data outs sent and not done
  localparam int unsigned HELD_OPS = 4;
  localparam int unsigned HELD_W = 2;
  localparam int unsigned OUT_IN_FLIGHT = 2;

  anf_dsched_state_e                   state;
  anf_dsched_kind_e                    kind;
  logic                                failed;
  logic                                holding;
  logic               [   TIMER_W-1:0] timer;
  logic               [   TIMER_W-1:0] limit;
  logic               [  SETTLE_W-1:0] settle;
  logic                                busy_over;
  logic                                busy_expired;
  logic                                status_fail;

  // Read group and current op
  logic               [GROUP_ID_W-1:0] group;
  anf_read_class_e                     rclass;
  logic               [   OWNER_W-1:0] owner;
  logic               [   BLOCK_W-1:0] group_block;
  logic               [    PAGE_W-1:0] group_page;
  logic               [           1:0] planes;
  logic                                reading;

  // Next read group, taken early to chain cache reads
  logic                                next_valid;
  logic                                next_pending;
  logic                                current_pending;
  logic                                cache_last;
  logic                                can_peek;
  logic                                consecutive;
  logic               [GROUP_ID_W-1:0] next_group;
  anf_read_class_e                     next_class;
  logic               [  OFFSET_W-1:0] next_offset;
  logic               [  OFFSET_W-1:0] offset;
  logic               [   OWNER_W-1:0] next_owner;
  logic               [   BLOCK_W-1:0] next_block;
  logic               [    PAGE_W-1:0] next_page;
  logic               [           1:0] next_planes;
  logic               [   COUNT_W-1:0] next_count;
  logic               [   COUNT_W-1:0] remaining;
  logic               [      OP_W-1:0] held_op         [   HELD_OPS];
  logic               [      HELD_W:0] held_count;
  logic               [    HELD_W-1:0] held_head;
  logic               [    HELD_W-1:0] held_tail;
  logic               [      HELD_W:0] held_freeable;
  logic               [           1:0] out_in_flight;
  logic                                out_done;
  logic                                out_free;
  logic                                held_room;
  logic                                out_room;
  logic                                held_push;
  logic                                held_skip;
  logic               [      OP_W-1:0] op;
  anf_dsched_read_t                    read;
  anf_dsched_read_t                    rsp_read;
  logic               [     PPA_W-1:0] sent_read;
  // Die bits are implied by the context
  /* verilator lint_off UNUSEDSIGNAL */
  anf_ppa_t                            sent_ppa;
  anf_ppa_t                            next_ppa;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                continues;
  logic               [STG_SLOT_W-1:0] stg_slot;
  logic               [ RESERVE_W-1:0] reserve_sent;
  logic               [ RESERVE_W-1:0] reserve_got;
  logic               [ RESERVE_W-1:0] reserve_taken;
  logic               [STG_SLOT_W-1:0] reserved        [RESERVE_MAX];

  // Program and erase
  // Kind, stream, die and ready stay with the pool
  /* verilator lint_off UNUSEDSIGNAL */
  anf_prog_job_t                       prog_rsp;
  anf_erase_job_t                      erase_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               [     JOB_W-1:0] job;
  logic               [   BLOCK_W-1:0] block;
  logic               [      WL_W-1:0] wordline;
  logic               [    PAGE_W-1:0] page_base;
  logic               [      CW_W-1:0] cw;

  // Suspend and resume
  logic                                suspended;
  logic                                suspend_go;
  logic               [           7:0] suspends_used;
  logic               [   TIMER_W-1:0] window_timer;
  logic               [   TIMER_W-1:0] saved_timer;
  logic               [GROUP_ID_W-1:0] suspend_tail;

  // Choice in idle
  logic                                gc_aged;
  logic                                erase_aged;
  logic                                take_prog;
  logic                                prog_waits;
  logic                                issue_gc;

  anf_dsched_events_t                  events_next;

  // Payload views
  assign rsp_read = anf_dsched_read_t'(rsp.payload);
  assign prog_rsp = anf_prog_job_t'(rsp.payload[$bits(anf_prog_job_t)-1:0]);
  assign erase_rsp = anf_erase_job_t'(rsp.payload[$bits(anf_erase_job_t)-1:0]);

  // R/B# may still read high for t_wb after the command, so it is ignored until then
  assign busy_over = rb && settle >= policy.onfi.t_wb;
  assign busy_expired = timer >= limit;

  // ---------------------------------------------------------------------------
  // Choice of the next operation
  // ---------------------------------------------------------------------------

  assign gc_aged = queue.gc && queue.aged_gc;
  assign erase_aged = queue.erase && queue.aged_erase;
  assign data_in_want = state == DIE_IDLE && queue.prog && !gc_aged
      && (queue.aged_prog || (!erase_aged && !queue.read && !queue.gc));
  assign take_prog = data_in_want && data_in_grant;

  // An aged program goes ahead of reads and erases, so the die waits for its
  // data-in turn instead of starting them
  assign prog_waits = queue.prog && queue.aged_prog && !gc_aged;
  assign data_in_hold = holding;
  // Rush the data in while a read waits on this die, or an aged program on
  // another die of the channel waits for the data-in turn
  assign rush = holding && (queue.read || data_in_waiting);

  // The next data out of the group is the next slot of the page register that
  // the last one read, so it can follow that one on the bus without a column change
  assign sent_ppa = anf_ppa_t'(sent_read);
  assign next_ppa = anf_ppa_t'(read.req.ppa);
  assign continues = next_ppa.block == sent_ppa.block && next_ppa.page == sent_ppa.page
      && next_ppa.plane == sent_ppa.plane && next_ppa.slot == sent_ppa.slot + 1'b1
      && sent_ppa.slot != '1;
  assign out_more = !failed && out_in_flight != '0 && rclass != RC_RECOV
      && ((state inside {DIE_OUT_POP, DIE_OUT_POP_WAIT} && sent_ppa.slot != '1)
      || (state inside {DIE_OUT_STAGE, DIE_OUT_GRANT, DIE_OUT_CMD} && continues));

  // Cache reads chain host groups only while no other work waits on
  // the die, so a chain never stretches the age bound by more than one read
  assign can_peek = !suspended && queue.read && rclass == RC_HOST && !queue.gc
      && !queue.prog && !queue.erase;
  assign consecutive = rsp.rclass == RC_HOST && rsp.planes == planes && rsp.block == group_block
      && rsp.page == group_page + 1'b1;

  // A suspend needs a waiting read, an open window and budget left
  assign suspend_go = policy.suspend_enable && queue.read && window_timer >= policy.resume_window
      && suspends_used < policy.suspend_budget;

  // ---------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= DIE_RESET;
      kind            <= KIND_NONE;
      failed          <= 1'b0;
      holding         <= 1'b0;
      started         <= 1'b0;
      timer           <= '0;
      limit           <= '0;
      settle          <= '0;
      reading         <= 1'b0;
      suspended       <= 1'b0;
      suspends_used   <= '0;
      window_timer    <= '0;
      saved_timer     <= '0;
      suspend_tail    <= '0;
      next_valid      <= 1'b0;
      next_pending    <= 1'b0;
      current_pending <= 1'b0;
      cache_last      <= 1'b0;
      remaining       <= '0;
      held_count      <= '0;
      held_head       <= '0;
      held_tail       <= '0;
      held_freeable   <= '0;
      out_in_flight   <= '0;
      reserve_sent    <= '0;
      reserve_got     <= '0;
      reserve_taken   <= '0;
      cw              <= '0;
      issue_gc        <= 1'b0;
      events          <= '0;
    end else begin
      events <= events_next;
      timer  <= timer + 1'b1;
      if (settle != '1) begin
        settle <= settle + 1'b1;
      end
      if (window_timer != '1) begin
        window_timer <= window_timer + 1'b1;
      end

      unique case (state)
        DIE_RESET: begin
          if (cmd_ready) begin
            state <= DIE_RESET_DONE;
          end
        end
        DIE_RESET_DONE: begin
          if (done_valid) begin
            state  <= DIE_RESET_BUSY;
            timer  <= '0;
            settle <= '0;
            limit  <= policy.timeout_reset;
          end
        end
        DIE_RESET_BUSY: begin
          if (busy_over || busy_expired) begin
            started <= 1'b1;
            if (reading) begin
              state <= DIE_OUT_POP;
            end else if (kind == KIND_PROG || kind == KIND_ERASE) begin
              state     <= DIE_REPORT;
              suspended <= 1'b0;
            end else begin
              state <= DIE_IDLE;
            end
          end
        end

        DIE_IDLE: begin
          failed        <= 1'b0;
          reserve_sent  <= '0;
          reserve_got   <= '0;
          reserve_taken <= '0;
          issue_gc      <= gc_aged || !queue.read;
          suspends_used <= '0;
          if (gc_aged) begin
            state   <= DIE_READ_ISSUE;
            kind    <= KIND_READ;
            reading <= 1'b1;
          end else if (take_prog) begin
            state   <= DIE_PROG_POP;
            kind    <= KIND_PROG;
            holding <= 1'b1;
          end else if (prog_waits) begin
            kind <= KIND_NONE;
          end else if (erase_aged) begin
            state <= DIE_ERASE_POP;
            kind  <= KIND_ERASE;
          end else if (queue.read || queue.gc) begin
            state   <= DIE_READ_ISSUE;
            kind    <= KIND_READ;
            reading <= 1'b1;
          end else if (queue.erase) begin
            state <= DIE_ERASE_POP;
            kind  <= KIND_ERASE;
          end else begin
            kind <= KIND_NONE;
          end
        end

        // Reads
        DIE_READ_ISSUE: begin
          if (svc_ready) begin
            state <= DIE_READ_ISSUE_WAIT;
          end
        end
        DIE_READ_ISSUE_WAIT: begin
          if (rsp_valid) begin
            group       <= rsp.group;
            rclass      <= rsp.rclass;
            owner       <= rsp.owner;
            group_block <= rsp.block;
            group_page  <= rsp.page;
            planes      <= rsp.planes;
            remaining   <= rsp.count;
            offset      <= rsp.offset;
            state       <= (rsp.rclass == RC_GC) ? DIE_READ_RESERVE : DIE_READ_CMD;
          end
        end
        DIE_READ_RESERVE: begin
          if (stg_valid && stg_ready) begin
            reserve_sent <= reserve_sent + 1'b1;
          end
          if (grant_valid) begin
            reserve_got <= reserve_got + 1'b1;
          end
          if (COUNT_W'(reserve_got) == remaining) begin
            state <= DIE_READ_CMD;
          end
        end
        DIE_READ_CMD: begin
          if (cmd_ready) begin
            state <= DIE_READ_DONE;
          end
        end
        DIE_READ_DONE: begin
          if (done_valid) begin
            state  <= DIE_READ_BUSY;
            timer  <= '0;
            settle <= '0;
            limit  <= policy.timeout_read;
          end
        end
        DIE_READ_BUSY: begin
          if (busy_over) begin
            state <= DIE_CACHE_DECIDE;
          end else if (busy_expired) begin
            state  <= DIE_RESET;
            failed <= 1'b1;
          end
        end

        // Cache reads: 31h moves the page to the cache register and starts the
        // next page, 3Fh moves a page without starting another
        DIE_CACHE_DECIDE: begin
          if (can_peek) begin
            state <= DIE_PEEK;
          end else if (current_pending) begin
            state      <= DIE_CACHE_CMD;
            cache_last <= 1'b1;
          end else begin
            state <= DIE_OUT_POP;
          end
        end
        DIE_PEEK: begin
          if (svc_ready) begin
            state <= DIE_PEEK_WAIT;
          end
        end
        DIE_PEEK_WAIT: begin
          if (rsp_valid) begin
            next_valid   <= 1'b1;
            next_pending <= consecutive;
            next_group   <= rsp.group;
            next_class   <= rsp.rclass;
            next_offset  <= rsp.offset;
            next_owner   <= rsp.owner;
            next_block   <= rsp.block;
            next_page    <= rsp.page;
            next_planes  <= rsp.planes;
            next_count   <= rsp.count;
            if (consecutive || current_pending) begin
              state      <= DIE_CACHE_CMD;
              cache_last <= !consecutive;
            end else begin
              state <= DIE_OUT_POP;
            end
          end
        end
        DIE_CACHE_CMD: begin
          if (cmd_ready) begin
            state <= DIE_CACHE_DONE;
          end
        end
        DIE_CACHE_DONE: begin
          if (done_valid) begin
            state  <= DIE_CACHE_BUSY;
            timer  <= '0;
            settle <= '0;
            limit  <= policy.timeout_read;
          end
        end
        DIE_CACHE_BUSY: begin
          if (busy_over) begin
            state           <= DIE_OUT_POP;
            current_pending <= 1'b0;
          end else if (busy_expired) begin
            state  <= DIE_RESET;
            failed <= 1'b1;
          end
        end

        // Data out, one slot at a time
        DIE_OUT_POP: begin
          if (svc_valid && svc_ready) begin
            state <= DIE_OUT_POP_WAIT;
          end
        end
        DIE_OUT_POP_WAIT: begin
          // The count after the pop includes host reads that joined the issued group
          if (rsp_valid) begin
            op        <= rsp.op;
            read      <= rsp_read;
            remaining <= rsp.count;
            if (failed) begin
              state <= (rsp.count == '0) ? DIE_OUT_WAIT : DIE_OUT_POP;
            end else if (rclass == RC_HOST) begin
              state <= DIE_OUT_STAGE;
            end else if (rclass == RC_RECOV) begin
              // A recovery read brings the staging slot of its host read
              stg_slot <= rsp_read.stg_slot;
              state    <= DIE_OUT_CMD;
            end else begin
              stg_slot      <= reserved[reserve_taken[RESERVE_W-2:0]];
              reserve_taken <= reserve_taken + 1'b1;
              state         <= DIE_OUT_CMD;
            end
          end
        end
        DIE_OUT_STAGE: begin
          if (stg_ready) begin
            state <= DIE_OUT_GRANT;
          end
        end
        DIE_OUT_GRANT: begin
          if (grant_valid) begin
            stg_slot <= grant_slot;
            state    <= DIE_OUT_CMD;
          end
        end
        // Take the next op while this data out runs, so chan finds it queued
        DIE_OUT_CMD: begin
          if (cmd_valid && cmd_ready) begin
            state <= (remaining != '0) ? DIE_OUT_POP : DIE_OUT_WAIT;
          end
        end
        DIE_OUT_WAIT: begin
          if (held_count == '0 && !held_push) begin
            reading       <= 1'b0;
            reserve_sent  <= '0;
            reserve_got   <= '0;
            reserve_taken <= '0;
            if (next_valid) begin
              // A next group taken before a reset is read again from the array
              failed          <= 1'b0;
              reading         <= 1'b1;
              next_valid      <= 1'b0;
              group           <= next_group;
              rclass          <= next_class;
              offset          <= next_offset;
              owner           <= next_owner;
              group_block     <= next_block;
              group_page      <= next_page;
              planes          <= next_planes;
              remaining       <= next_count;
              current_pending <= next_pending && !failed;
              if (next_pending && !failed) begin
                state <= DIE_CACHE_DECIDE;
              end else if (next_class == RC_GC) begin
                state <= DIE_READ_RESERVE;
              end else begin
                state <= DIE_READ_CMD;
              end
            end else if (!suspended) begin
              state <= DIE_IDLE;
            end else if (failed) begin
              state     <= DIE_REPORT;
              suspended <= 1'b0;
            end else if (group != suspend_tail) begin
              state   <= DIE_READ_ISSUE;
              reading <= 1'b1;
            end else begin
              state <= DIE_RESUME_CMD;
            end
          end
        end

        // Program, one codeword per command
        DIE_PROG_POP: begin
          if (svc_ready) begin
            state <= DIE_PROG_POP_WAIT;
          end
        end
        DIE_PROG_POP_WAIT: begin
          if (rsp_valid) begin
            job      <= prog_rsp.job;
            block    <= prog_rsp.block;
            wordline <= prog_rsp.wordline;
            cw       <= '0;
            state    <= DIE_PROG_START;
          end
        end
        DIE_PROG_START: begin
          page_base <= {wordline, 1'b0} + PAGE_W'(wordline);
          if (start_ready) begin
            state <= DIE_PROG_CMD;
          end
        end
        DIE_PROG_CMD: begin
          if (cmd_ready) begin
            state <= DIE_PROG_DONE;
          end
        end
        DIE_PROG_DONE: begin
          if (done_valid) begin
            if (cw == CW_LAST) begin
              holding <= 1'b0;
            end
            if (cw == '0) begin
              window_timer <= '0;
            end
            if (cw[3:0] == 4'hF) begin
              state  <= DIE_PROG_BUSY;
              timer  <= '0;
              settle <= '0;
              limit  <= policy.timeout_prog;
            end else begin
              cw    <= cw + 1'b1;
              state <= DIE_PROG_CMD;
            end
          end
        end
        DIE_PROG_BUSY: begin
          if (busy_over) begin
            cw    <= cw + 1'b1;
            state <= (cw == CW_LAST) ? DIE_STATUS_CMD : DIE_PROG_CMD;
          end else if (busy_expired) begin
            state   <= DIE_RESET;
            failed  <= 1'b1;
            holding <= 1'b0;
          end else if (cw == CW_LAST && suspend_go) begin
            state       <= DIE_SUSPEND_CMD;
            saved_timer <= timer;
          end
        end

        // Erase of both planes
        DIE_ERASE_POP: begin
          if (svc_ready) begin
            state <= DIE_ERASE_POP_WAIT;
          end
        end
        DIE_ERASE_POP_WAIT: begin
          if (rsp_valid) begin
            block <= erase_rsp.block;
            state <= DIE_ERASE_CMD;
          end
        end
        DIE_ERASE_CMD: begin
          if (cmd_ready) begin
            state <= DIE_ERASE_DONE;
          end
        end
        DIE_ERASE_DONE: begin
          if (done_valid) begin
            window_timer <= '0;
            state <= DIE_ERASE_BUSY;
            timer <= '0;
            settle <= '0;
            limit <= policy.timeout_erase;
          end
        end
        DIE_ERASE_BUSY: begin
          if (busy_over) begin
            state <= DIE_STATUS_CMD;
          end else if (busy_expired) begin
            state  <= DIE_RESET;
            failed <= 1'b1;
          end else if (suspend_go) begin
            state       <= DIE_SUSPEND_CMD;
            saved_timer <= timer;
          end
        end

        // Suspend, serve reads, resume with the operation's own timer
        DIE_SUSPEND_CMD: begin
          if (cmd_ready) begin
            state        <= DIE_SUSPEND_DONE;
            suspend_tail <= queue.read_tail;
          end
        end
        DIE_SUSPEND_DONE: begin
          if (done_valid) begin
            state  <= DIE_SUSPEND_BUSY;
            timer  <= '0;
            settle <= '0;
            limit  <= policy.timeout_read;
          end
        end
        DIE_SUSPEND_BUSY: begin
          if (busy_over) begin
            state         <= DIE_READ_ISSUE;
            suspended     <= 1'b1;
            reading       <= 1'b1;
            issue_gc      <= 1'b0;
            suspends_used <= suspends_used + 1'b1;
          end else if (busy_expired) begin
            state  <= DIE_RESET;
            failed <= 1'b1;
          end
        end
        DIE_RESUME_CMD: begin
          if (cmd_ready) begin
            state <= DIE_RESUME_DONE;
          end
        end
        DIE_RESUME_DONE: begin
          if (done_valid) begin
            state        <= (kind == KIND_ERASE) ? DIE_ERASE_BUSY : DIE_PROG_BUSY;
            suspended    <= 1'b0;
            timer        <= saved_timer;
            settle       <= '0;
            limit        <= (kind == KIND_ERASE) ? policy.timeout_erase : policy.timeout_prog;
            window_timer <= '0;
          end
        end

        // Status and report
        DIE_STATUS_CMD: begin
          if (cmd_ready) begin
            state <= DIE_STATUS_DONE;
          end
        end
        DIE_STATUS_DONE: begin
          if (done_valid) begin
            state <= DIE_REPORT;
          end
        end
        DIE_REPORT: begin
          if ((kind == KIND_PROG && job_done_ready) || (kind != KIND_PROG && erase_done_ready)) begin
            state <= DIE_IDLE;
          end
        end
        default: state <= DIE_IDLE;
      endcase

      // Track the ops of the group from their pop to their free
      if (held_push) begin
        held_tail <= held_tail + 1'b1;
      end
      held_freeable <= held_freeable + (HELD_W + 1)'(held_skip || out_done)
          - (HELD_W + 1)'(out_free);
      if (out_free) begin
        held_head <= held_head + 1'b1;
      end
      held_count <= held_count + (HELD_W + 1)'(held_push) - (HELD_W + 1)'(out_free);
      out_in_flight <= out_in_flight + 2'(state == DIE_OUT_CMD && cmd_valid && cmd_ready)
          - 2'(out_done);


    end
  end

  // Collect reservations as they are granted, and the ops of the group
  always_ff @(posedge clk) begin
    if (state == DIE_OUT_CMD && cmd_valid && cmd_ready) begin
      sent_read <= read.req.ppa;
    end
    if (state == DIE_READ_RESERVE && grant_valid) begin
      reserved[reserve_got[RESERVE_W-2:0]] <= grant_slot;
    end
    if (held_push) begin
      held_op[held_tail] <= rsp.op;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_fail <= 1'b0;
    end else if (state == DIE_STATUS_DONE && done_valid) begin
      status_fail <= done.status[0];
    end else if (state == DIE_IDLE) begin
      status_fail <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  always_comb begin
    events_next = '0;
    if ((state == DIE_READ_BUSY || state == DIE_PROG_BUSY || state == DIE_ERASE_BUSY
        || state == DIE_RESET_BUSY || state == DIE_SUSPEND_BUSY) && !busy_over && busy_expired) begin
      events_next.die_timeout = 1'b1;
    end
    if (state == DIE_STATUS_DONE && done_valid && done.status[0]) begin
      events_next.prog_fail  = kind == KIND_PROG;
      events_next.erase_fail = kind == KIND_ERASE;
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  // Data out completions free their ops in order
  // Program and erase ops are freed as soon as their payload is in the context
  assign held_push = rsp_valid && (state == DIE_OUT_POP_WAIT || state == DIE_PROG_POP_WAIT
      || state == DIE_ERASE_POP_WAIT);
  assign held_skip = held_push && (failed || state != DIE_OUT_POP_WAIT);
  assign out_done = done_valid && done.op == CH_DATA_OUT;
  assign free_valid = held_freeable != '0;
  assign out_free = free_valid && free_ready;
  assign free_op = held_op[held_head];

  always_comb begin
    stg_valid   = 1'b0;
    stg_req     = '0;
    stg_req.die = DIE_W'(DIE);
    if (state == DIE_OUT_STAGE) begin
      stg_valid          = 1'b1;
      stg_req.req.sclass = SC_HOST_READ;
      stg_req.req.owner  = read.req.owner;
    end else if (state == DIE_READ_RESERVE && COUNT_W'(reserve_sent) != remaining) begin
      stg_valid          = 1'b1;
      stg_req.req.sclass = SC_GC;
      stg_req.req.owner  = owner;
    end
  end

  assign start_valid = state == DIE_PROG_START;
  assign start.job = job;

  assign job_done_valid = state == DIE_REPORT && kind == KIND_PROG;
  assign job_done.job = job;
  assign job_done.pass = !failed && !status_fail;
  assign erase_done_valid = state == DIE_REPORT && kind == KIND_ERASE;
  assign erase_done.die = DIE_W'(DIE);
  assign erase_done.block = block;
  assign erase_done.pass = !failed && !status_fail;

  // ---------------------------------------------------------------------------
  // Channel command and service request
  // ---------------------------------------------------------------------------

  assign held_room = held_count < (HELD_W + 1)'(HELD_OPS - 1);
  assign out_room = out_in_flight != 2'(OUT_IN_FLIGHT);

  anf_dsched_die_cmd #(
      .CFG(CFG),
      .DIE(DIE)
  ) u_cmd (
      .state(state),
      .kind(kind),
      .issue_gc(issue_gc),
      .group(group),
      .held_room(held_room),
      .out_room(out_room),
      .group_block(group_block),
      .group_page(group_page),
      .planes(planes),
      .offset(offset),
      .cache_last(cache_last),
      .read(read),
      .op(op),
      .stg_slot(stg_slot),
      .cw(cw),
      .block(block),
      .page_base(page_base),
      .svc_valid(svc_valid),
      .svc_req(svc_req),
      .cmd_valid(cmd_valid),
      .cmd(cmd),
      .cmd_long(cmd_long)
  );

`ifndef SYNTHESIS
  done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && done.op != CH_DATA_OUT |-> state inside {DIE_RESET_DONE, DIE_READ_DONE,
      DIE_PROG_DONE, DIE_ERASE_DONE, DIE_CACHE_DONE, DIE_SUSPEND_DONE, DIE_RESUME_DONE,
      DIE_STATUS_DONE});
  out_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) out_done |-> out_in_flight != '0);
  held_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) held_count <= (HELD_W + 1)'(HELD_OPS));
  suspend_only_array :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == DIE_SUSPEND_CMD |-> !holding && (kind == KIND_PROG || kind == KIND_ERASE));
  budget_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == DIE_SUSPEND_CMD |-> suspends_used < policy.suspend_budget);
  rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)      rsp_valid |-> state inside {DIE_READ_ISSUE_WAIT, DIE_PEEK_WAIT, DIE_OUT_POP_WAIT, DIE_PROG_POP_WAIT,
      DIE_ERASE_POP_WAIT});
  grant_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> state inside {DIE_READ_RESERVE, DIE_OUT_GRANT});
  reserve_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == DIE_READ_RESERVE |-> remaining <= COUNT_W'(RESERVE_MAX));
  hold_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
`endif

endmodule
