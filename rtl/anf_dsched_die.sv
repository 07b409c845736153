// Die context

// Keep every die context a module of its own in synthesis, so ABC maps 64
// small netlists instead of one flat scheduler
(* keep_hierarchy *)
module anf_dsched_die
  import anf_pkg::*;
  import anf_dsched_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic [DIE_W-1:0] die_id,
    // Only the timers are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_policy_t policy,
    /* verilator lint_on UNUSEDSIGNAL */
    input anf_dsched_queue_t waiting,
    input logic rb,
    output logic started,
    output logic data_in_want,
    input logic data_in_grant,
    output logic data_in_hold,
    input logic data_in_waiting,
    output logic rush,
    output logic out_more,
    output logic out_rest,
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
    output logic requeue_valid,
    input logic requeue_ready,
    output anf_dsched_requeue_t requeue,
    output logic stg_valid,
    input logic stg_ready,
    output anf_dsched_stg_req_t stg_req,
    output logic stage_parked,
    input logic grant_valid,
    input logic grant_gc,
    input logic [STG_SLOT_W-1:0] grant_slot,
    output logic fail_valid,
    input logic fail_ready,
    output anf_cw_desc_t fail,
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

  anf_dsched_state_e                  state;
  anf_dsched_kind_e                   kind;
  logic                               failed;
  logic                               holding;
  logic                               busy_over;
  logic                               busy_expired;
  logic                               suspend_go;
  logic                               suspend_rush;
  logic                               die_timeout;
  logic                               dead;
  logic                               lapsed;
  logic                               reset_again;
  anf_dsched_state_e                  read_next;
  logic                               prog_fail;
  logic                               erase_fail;
  anf_dsched_state_e                  op_next;
  anf_dsched_state_e                  cache_next;

  // Read group and current op
  logic              [GROUP_ID_W-1:0] group;
  anf_read_class_e                    rclass;
  logic              [   OWNER_W-1:0] owner;
  logic              [   BLOCK_W-1:0] group_block;
  logic              [    PAGE_W-1:0] group_page;
  logic              [           1:0] planes;
  logic              [  OFFSET_W-1:0] offset;
  logic              [   COUNT_W-1:0] remaining;
  logic              [      OP_W-1:0] op;
  anf_dsched_read_t                   read;
  logic                               reading;

  // Next read group, taken early to chain cache reads
  logic                               next_valid;
  logic                               next_pending;
  logic                               cache_last;
  anf_read_class_e                    next_class;
  logic              [GROUP_ID_W-1:0] next_group;

  // Ops held by the context and their data outs
  logic                               held_empty;
  logic                               held_room;
  logic                               out_room;
  logic                               out_busy;
  logic                               held_push;
  logic                               held_skip;
  logic              [STG_SLOT_W-1:0] stg_slot;
  logic                               reserved_all;

  // Program and erase
  logic              [   BLOCK_W-1:0] block;
  logic              [    PAGE_W-1:0] page_base;
  logic              [      CW_W-1:0] cw;
  logic                               drop_start;
  logic                               suspended;
  logic                               suspend_reads;

  // Choice in idle
  logic                               gc_aged;
  logic                               erase_aged;
  logic                               take_prog;
  logic                               prog_waits;
  anf_dsched_issue_e                  issue_queue;
  logic                               rush_reads;

  // Staging grant of a host data out, which may arrive after a displacement
  logic                               grant_owed;
  logic                               spare_valid;
  logic              [STG_SLOT_W-1:0] spare_slot;

  // Read failure descriptors, one per codeword of the op
  logic              [           1:0] fail_cw;
  logic                               fail_last;

  // Host data out that gives way to another read
  logic                               displace;
  logic                               giving_way;
  logic                               yield_gc;
  logic                               gc_first;

  // ---------------------------------------------------------------------------
  // Choice of the next operation
  // ---------------------------------------------------------------------------

  assign gc_aged = waiting.gc && waiting.aged_gc;
  assign erase_aged = waiting.erase && waiting.aged_erase;
  assign rush_reads = waiting.read || waiting.recov;
  assign data_in_want = state == DIE_IDLE && !reset_again && waiting.prog && !gc_aged
      && (waiting.aged_prog || (!erase_aged && !rush_reads && !waiting.gc));
  assign take_prog = data_in_want && data_in_grant;

  // A die that gave way to a GC read serves it before the host group it handed back
  assign gc_first = gc_aged || (yield_gc && waiting.gc && !waiting.recov);

  // An aged program goes ahead of reads and erases, so the die waits for its
  // data-in turn instead of starting them
  assign prog_waits = waiting.prog && waiting.aged_prog && !gc_aged;
  assign data_in_hold = holding;
  // Rush the data in while a read waits on this die, or an aged program on
  // another die of the channel waits for the data-in turn
  assign rush = (holding && (rush_reads || data_in_waiting)) || suspend_rush;

  // Keep other dies' transfers from starting while a suspend is on its way and
  // until each page read of the suspension is sent
  assign suspend_rush = state inside {DIE_SUSPEND_CMD, DIE_SUSPEND_DONE, DIE_SUSPEND_BUSY}
      || (suspended && state inside {DIE_READ_ISSUE, DIE_READ_ISSUE_WAIT, DIE_READ_CMD});

  // Park a host grant that a give-way keeps, until the first host op after it
  // pops. The channel share leaves it out meanwhile, because the die may serve
  // recovery reads for hundreds of thousands of cycles before it moves the slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_parked <= 1'b0;
    end else if (displace && state == DIE_OUT_GRANT) begin
      stage_parked <= 1'b1;
    end else if (state == DIE_OUT_POP_WAIT && rsp_valid && rclass == RC_HOST) begin
      stage_parked <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------

  // A die whose reset times out is dead until a reset completes. It is sent
  // nothing but FFh, once per TIMEOUT_RESET, and fails every operation it takes
  // at the point where that operation's first command would go out.
  assign reset_again = state == DIE_IDLE && dead && lapsed;

  // Turn a dead die away before its command states, so that the channel's
  // grant never waits on the dead flag
  assign read_next = dead ? DIE_OUT_POP : DIE_READ_CMD;

  // Ignore the count in the cycle the FFh completes, because the timer only
  // restarts in the next one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lapsed <= 1'b0;
    end else begin
      lapsed <= busy_expired && !busy_over && state != DIE_RESET_DONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= DIE_RESET;
      kind        <= KIND_NONE;
      failed      <= 1'b0;
      dead        <= 1'b0;
      started     <= 1'b0;
      reading     <= 1'b0;
      suspended   <= 1'b0;
      issue_queue <= ISSUE_READ;
    end else begin
      unique case (state)
        DIE_RESET: begin
          if (cmd_ready) begin
            state <= DIE_RESET_DONE;
          end
        end
        DIE_RESET_DONE: begin
          if (done_valid) begin
            state <= dead ? DIE_IDLE : DIE_RESET_BUSY;
          end
        end

        // The operation in hand fails whether or not the reset completes
        DIE_RESET_BUSY: begin
          if (busy_over || busy_expired) begin
            started <= 1'b1;
            dead    <= !busy_over;
            if (giving_way) begin
              state <= DIE_OUT_WAIT;
            end else if (reading) begin
              state <= DIE_OUT_POP;
            end else if (drop_start) begin
              state <= DIE_DROP_CMD;
            end else if (kind == KIND_PROG || kind == KIND_ERASE) begin
              state     <= DIE_REPORT;
              suspended <= 1'b0;
            end else begin
              state <= DIE_IDLE;
            end
          end
        end

        DIE_IDLE: begin
          failed <= 1'b0;
          if (busy_over) begin
            dead <= 1'b0;
          end
          if (gc_first || !(waiting.recov || waiting.read)) begin
            issue_queue <= ISSUE_GC;
          end else if (waiting.recov) begin
            issue_queue <= ISSUE_RECOV;
          end else begin
            issue_queue <= ISSUE_READ;
          end
          if (reset_again) begin
            state <= DIE_RESET;
            kind  <= KIND_NONE;
          end else if (gc_aged) begin
            state   <= DIE_READ_ISSUE;
            kind    <= KIND_READ;
            reading <= 1'b1;
          end else if (take_prog) begin
            state <= DIE_PROG_POP;
            kind  <= KIND_PROG;
          end else if (prog_waits) begin
            kind <= KIND_NONE;
          end else if (erase_aged) begin
            state <= DIE_ERASE_POP;
            kind  <= KIND_ERASE;
          end else if (waiting.recov) begin
            state   <= DIE_READ_ISSUE;
            kind    <= KIND_READ;
            reading <= 1'b1;
          end else if (waiting.read || waiting.gc) begin
            state   <= DIE_READ_ISSUE;
            kind    <= KIND_READ;
            reading <= 1'b1;
          end else if (waiting.erase) begin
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
            if (rsp.rclass == RC_GC) begin
              state <= DIE_READ_RESERVE;
            end else begin
              state <= read_next;
              if (dead) begin
                failed <= 1'b1;
              end
            end
          end
        end
        DIE_READ_RESERVE: begin
          if (reserved_all) begin
            state <= read_next;
            if (dead) begin
              failed <= 1'b1;
            end
          end
        end
        DIE_READ_CMD: begin
          if (cmd_ready) begin
            state <= DIE_READ_DONE;
          end
        end
        DIE_READ_DONE: begin
          if (done_valid) begin
            state <= DIE_READ_BUSY;
          end
        end
        DIE_READ_BUSY: begin
          if (busy_over) begin
            state <= DIE_CACHE_DECIDE;
          end
        end

        // Cache reads: 31h moves the page to the cache register and starts the
        // next page, 3Fh moves a page without starting another
        DIE_CACHE_DECIDE, DIE_PEEK, DIE_PEEK_WAIT, DIE_CACHE_CMD, DIE_CACHE_DONE, DIE_CACHE_BUSY: begin
          state <= cache_next;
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
            // A grant kept through a give-way belongs to the first op popped after it
            if (rclass == RC_HOST) begin
              state <= (grant_owed || spare_valid) ? DIE_OUT_GRANT : DIE_OUT_STAGE;
            end else begin
              state <= failed ? DIE_FAIL_SEND : DIE_OUT_CMD;
            end
          end
        end
        DIE_OUT_STAGE: begin
          if (stg_ready) begin
            state <= DIE_OUT_GRANT;
          end else if (displace) begin
            state <= DIE_OUT_WAIT;
          end
        end
        DIE_OUT_GRANT: begin
          if (spare_valid) begin
            state <= failed ? DIE_FAIL_SEND : DIE_OUT_CMD;
          end else if (displace) begin
            state <= DIE_OUT_WAIT;
          end
        end

        // A read that failed sends its codewords to recovery
        DIE_FAIL_SEND: begin
          if (fail_ready && fail_last) begin
            state <= (remaining != '0) ? DIE_OUT_POP : DIE_OUT_WAIT;
          end
        end
        // Take the next op while this data out runs, so chan finds it queued
        DIE_OUT_CMD: begin
          if (cmd_valid && cmd_ready) begin
            state <= (remaining != '0) ? DIE_OUT_POP : DIE_OUT_WAIT;
          end
        end
        DIE_OUT_WAIT: begin
          if (held_empty) begin
            reading <= 1'b0;
            if (giving_way && next_valid && next_pending && !failed) begin
              // End the chain with 3Fh before handing the groups back,
              // because the array may still be reading the next page
              state <= DIE_CACHE_CMD;
            end else if (giving_way) begin
              state <= DIE_REQUEUE;
            end else if (next_valid) begin
              // A next group taken before a reset is read again from the array
              failed  <= 1'b0;
              reading <= 1'b1;
              if (next_pending && !failed) begin
                state <= DIE_CACHE_DECIDE;
              end else if (next_class == RC_GC) begin
                state <= DIE_READ_RESERVE;
              end else begin
                state <= read_next;
                if (dead) begin
                  failed <= 1'b1;
                end
              end
            end else if (!suspended) begin
              state <= DIE_IDLE;
            end else if (failed) begin
              state     <= DIE_REPORT;
              suspended <= 1'b0;
            end else if (waiting.recov) begin
              state       <= DIE_READ_ISSUE;
              reading     <= 1'b1;
              issue_queue <= ISSUE_RECOV;
            end else if (suspend_reads && waiting.read) begin
              state       <= DIE_READ_ISSUE;
              reading     <= 1'b1;
              issue_queue <= ISSUE_READ;
            end else begin
              state <= DIE_RESUME_CMD;
            end
          end
        end

        // Hand the unsent ops back to the pool, one group at a time
        DIE_REQUEUE: begin
          if (requeue_ready) begin
            state <= DIE_REQUEUE_WAIT;
          end
        end
        DIE_REQUEUE_WAIT: begin
          if (rsp_valid) begin
            state <= DIE_OUT_WAIT;
          end
        end

        // Suspend, serve reads, resume with the operation's own timer
        DIE_SUSPEND_CMD: begin
          if (cmd_ready) begin
            state <= DIE_SUSPEND_DONE;
          end
        end
        DIE_SUSPEND_DONE: begin
          if (done_valid) begin
            state <= DIE_SUSPEND_BUSY;
          end
        end
        DIE_SUSPEND_BUSY: begin
          if (busy_over) begin
            state       <= DIE_READ_ISSUE;
            suspended   <= 1'b1;
            reading     <= 1'b1;
            issue_queue <= waiting.recov ? ISSUE_RECOV : ISSUE_READ;
          end
        end
        DIE_RESUME_CMD: begin
          if (cmd_ready) begin
            state <= DIE_RESUME_DONE;
          end
        end
        DIE_RESUME_DONE: begin
          if (done_valid) begin
            state     <= (kind == KIND_ERASE) ? DIE_ERASE_BUSY : DIE_PROG_BUSY;
            suspended <= 1'b0;
          end
        end

        // A dead die drops the codewords of a program and fails an erase
        DIE_PROG_START, DIE_ERASE_POP_WAIT: begin
          state <= op_next;
          if (dead) begin
            failed <= 1'b1;
          end
        end
        default: state <= op_next;
      endcase

      // A die that stays busy past its timeout is reset and its operation fails
      if (state inside {DIE_READ_BUSY, DIE_CACHE_BUSY, DIE_PROG_BUSY, DIE_ERASE_BUSY, DIE_SUSPEND_BUSY}
          && !busy_over && busy_expired) begin
        state  <= DIE_RESET;
        failed <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.die_timeout <= die_timeout || reset_again;
      events.prog_fail   <= prog_fail;
      events.erase_fail  <= erase_fail;
    end
  end

  // ---------------------------------------------------------------------------
  // Timers, programs, read side and held ops
  // ---------------------------------------------------------------------------

  anf_dsched_die_timer u_timer (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .state(state),
      .kind(kind),
      .rb(rb),
      .done_valid(done_valid),
      .page_end(cw[3:0] == 4'hF),
      .prog_taken(take_prog),
      .read_waiting(waiting.read || waiting.recov),
      .busy_over(busy_over),
      .busy_expired(busy_expired),
      .suspend_go(suspend_go),
      .die_timeout(die_timeout)
  );

  assign drop_start = state == DIE_RESET_BUSY && (busy_over || busy_expired) && !reading
      && kind == KIND_PROG && cw != CW_LAST;

  anf_dsched_die_prog u_prog (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .state(state),
      .kind(kind),
      .failed(failed),
      .dead(dead),
      .take_prog(take_prog),
      .drop_start(drop_start),
      .busy_over(busy_over),
      .suspend_go(suspend_go),
      .svc_ready(svc_ready),
      .rsp_valid(rsp_valid),
      .rsp(rsp),
      .cmd_ready(cmd_ready),
      .done_valid(done_valid),
      .done_status(done.status[0]),
      .next_state(op_next),
      .holding(holding),
      .cw(cw),
      .block(block),
      .page_base(page_base),
      .prog_fail(prog_fail),
      .erase_fail(erase_fail),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start(start),
      .job_done_valid(job_done_valid),
      .job_done_ready(job_done_ready),
      .job_done(job_done),
      .erase_done_valid(erase_done_valid),
      .erase_done_ready(erase_done_ready),
      .erase_done(erase_done)
  );

  anf_dsched_die_read u_read (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .state(state),
      .waiting(waiting),
      .svc_ready(svc_ready),
      .done_valid(done_valid),
      .failed(failed),
      .suspended(suspended),
      .busy_over(busy_over),
      .busy_expired(busy_expired),
      .rsp_valid(rsp_valid),
      .rsp(rsp),
      .rclass(rclass),
      .owner(owner),
      .group_block(group_block),
      .group_page(group_page),
      .planes(planes),
      .remaining(remaining),
      .read(read),
      .held_empty(held_empty),
      .out_busy(out_busy),
      .out_room(out_room),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .stg_ready(stg_ready),
      .grant_valid(grant_valid),
      .grant_gc(grant_gc),
      .grant_slot(grant_slot),
      .spare_valid(spare_valid),
      .spare_slot(spare_slot),
      .fail_ready(fail_ready),
      .next_valid(next_valid),
      .next_pending(next_pending),
      .cache_last(cache_last),
      .reserved_all(reserved_all),
      .displace(displace),
      .giving_way(giving_way),
      .yield_gc(yield_gc),
      .suspend_reads(suspend_reads),
      .stg_slot(stg_slot),
      .fail_cw(fail_cw),
      .fail_last(fail_last),
      .out_more(out_more),
      .out_rest(out_rest),
      .stg_valid(stg_valid),
      .stg_req(stg_req),
      .cache_next(cache_next)
  );

  // Data out completions free their ops in order
  // Program and erase ops are freed as soon as their payload is in the context
  assign held_push = rsp_valid && (state == DIE_OUT_POP_WAIT || state == DIE_PROG_POP_WAIT
      || state == DIE_ERASE_POP_WAIT);
  assign held_skip = held_push && (failed || state != DIE_OUT_POP_WAIT);

  anf_dsched_die_group u_group (
      .clk(clk),
      .rst_n(rst_n),
      .load_issue(state == DIE_READ_ISSUE_WAIT && rsp_valid),
      .load_peek(state == DIE_PEEK_WAIT && rsp_valid),
      .load_pop(state == DIE_OUT_POP_WAIT && rsp_valid),
      .load_next(state == DIE_OUT_WAIT && held_empty && next_valid && !giving_way),
      .rsp(rsp),
      .group(group),
      .rclass(rclass),
      .owner(owner),
      .block(group_block),
      .page(group_page),
      .planes(planes),
      .offset(offset),
      .remaining(remaining),
      .op(op),
      .read(read),
      .next_class(next_class),
      .next_group(next_group)
  );

  anf_dsched_die_held u_held (
      .clk(clk),
      .rst_n(rst_n),
      .push(held_push),
      .skip(held_skip),
      .push_op(rsp.op),
      .unpush(displace),
      .out_sent(state == DIE_OUT_CMD && cmd_valid && cmd_ready),
      .out_done(done_valid && done.op == CH_DATA_OUT),
      .free_valid(free_valid),
      .free_ready(free_ready),
      .free_op(free_op),
      .empty(held_empty),
      .room(held_room),
      .out_room(out_room),
      .out_busy(out_busy),
      .request_taken(state == DIE_OUT_STAGE && stg_valid && stg_ready),
      .grant_valid(grant_valid && !grant_gc),
      .grant_slot(grant_slot),
      .spare_take(state == DIE_OUT_GRANT && spare_valid),
      .grant_owed(grant_owed),
      .spare_valid(spare_valid),
      .spare_slot(spare_slot)
  );

  // ---------------------------------------------------------------------------
  // Channel command, service request and reports
  // ---------------------------------------------------------------------------

  assign fail_valid = state == DIE_FAIL_SEND;

  anf_dsched_die_cmd #(
      .CFG(CFG)
  ) u_cmd (
      .die_id(die_id),
      .state(state),
      .kind(kind),
      .issue_queue(issue_queue),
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
      .fail_cw(fail_cw),
      .cw(cw),
      .block(block),
      .page_base(page_base),
      .next_valid(next_valid),
      .next_group(next_group),
      .remaining(remaining),
      .svc_valid(svc_valid),
      .svc_req(svc_req),
      .cmd_valid(cmd_valid),
      .cmd(cmd),
      .cmd_long(cmd_long),
      .requeue_valid(requeue_valid),
      .requeue(requeue),
      .fail(fail)
  );

`ifndef SYNTHESIS
  logic [OP_W-1:0] kept_op;

  // Note the op whose grant a give-way keeps
  always_ff @(posedge clk) begin
    if (displace) begin
      kept_op <= op;
    end
  end

  kept_grant_own_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == DIE_OUT_POP_WAIT && rsp_valid && rclass == RC_HOST && (grant_owed || spare_valid)
      |-> rsp.op == kept_op);
  requeue_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      requeue_valid && !requeue_ready |=> requeue_valid && $stable(
      requeue
  ));
  done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && done.op != CH_DATA_OUT |-> state inside {DIE_RESET_DONE, DIE_READ_DONE,
      DIE_PROG_DONE, DIE_DROP_DONE, DIE_ERASE_DONE, DIE_CACHE_DONE, DIE_SUSPEND_DONE,
      DIE_RESUME_DONE, DIE_STATUS_DONE});
  suspend_only_array :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == DIE_SUSPEND_CMD |-> !holding && (kind == KIND_PROG || kind == KIND_ERASE));
  rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> state inside {DIE_READ_ISSUE_WAIT, DIE_PEEK_WAIT, DIE_OUT_POP_WAIT,
      DIE_PROG_POP_WAIT, DIE_ERASE_POP_WAIT, DIE_REQUEUE_WAIT});
  parked_grant_kept :
  assert property (@(posedge clk) disable iff (!rst_n) stage_parked |-> grant_owed || spare_valid);
  host_grant_expected :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid && !grant_gc |-> grant_owed);
  gc_grant_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && grant_gc |-> state == DIE_READ_RESERVE);
  fail_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_valid && !fail_ready |=> fail_valid && $stable(
      fail
  ));
  hold_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
  dead_die_no_command_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      dead |-> !(state inside {DIE_READ_CMD, DIE_PROG_CMD, DIE_ERASE_CMD}));
  dead_die_reset_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      dead && cmd_valid |-> cmd.op == CH_RESET || cmd.op == CH_PROG_DROP);
`endif

endmodule
