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
  localparam int unsigned SETTLE_W = 8;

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
  anf_read_class_e                     next_class;
  logic               [  OFFSET_W-1:0] offset;
  logic               [   COUNT_W-1:0] remaining;
  logic                                held_empty;
  logic                                held_room;
  logic                                out_room;
  logic                                out_busy;
  logic                                held_push;
  logic                                held_skip;
  logic               [      OP_W-1:0] op;
  anf_dsched_read_t                    read;
  logic               [     PPA_W-1:0] sent_read;
  // Only the staging slot of a popped read is taken here
  /* verilator lint_off UNUSEDSIGNAL */
  anf_dsched_read_t                    rsp_read;
  /* verilator lint_on UNUSEDSIGNAL */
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
  anf_dsched_issue_e                   issue_queue;
  logic                                rush_reads;

  // Staging grant of a host data out, which may arrive after a displacement
  logic                                grant_owed;
  logic                                spare_valid;
  logic               [STG_SLOT_W-1:0] spare_slot;

  // Read failure descriptors, one per codeword of the op
  logic               [           1:0] fail_cw;
  logic                                fail_last;

  // Host op displaced by a recovery read, with its group
  logic                                displace;
  logic                                parked;
  logic                                parked_failed;
  logic               [      OP_W-1:0] parked_op;
  logic                                resume_op;
  logic                                resume_push;
  logic                                suspend_reads;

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

  assign gc_aged = waiting.gc && waiting.aged_gc;
  assign erase_aged = waiting.erase && waiting.aged_erase;
  assign rush_reads = waiting.read || waiting.recov || parked;
  assign data_in_want = state == DIE_IDLE && waiting.prog && !gc_aged
      && (waiting.aged_prog || (!erase_aged && !rush_reads && !waiting.gc));
  assign take_prog = data_in_want && data_in_grant;

  // An aged program goes ahead of reads and erases, so the die waits for its
  // data-in turn instead of starting them
  assign prog_waits = waiting.prog && waiting.aged_prog && !gc_aged;
  assign data_in_hold = holding;
  // Rush the data in while a read waits on this die, or an aged program on
  // another die of the channel waits for the data-in turn
  assign rush = holding && (rush_reads || data_in_waiting);

  // The next data out of the group is the next slot of the page register that
  // the last one read, so it can follow that one on the bus without a column change
  assign sent_ppa = anf_ppa_t'(sent_read);
  assign next_ppa = anf_ppa_t'(read.req.ppa);
  assign continues = next_ppa.block == sent_ppa.block && next_ppa.page == sent_ppa.page
      && next_ppa.plane == sent_ppa.plane && next_ppa.slot == sent_ppa.slot + 1'b1
      && sent_ppa.slot != '1;
  assign out_more = !failed && out_busy && rclass != RC_RECOV
      && ((state inside {DIE_OUT_POP, DIE_OUT_POP_WAIT} && sent_ppa.slot != '1)
      || (state inside {DIE_OUT_STAGE, DIE_OUT_GRANT, DIE_OUT_CMD} && continues));

  // Cache reads chain host groups only while no other work waits on
  // the die, so a chain never stretches the age bound by more than one read
  assign can_peek = !suspended && waiting.read && rclass == RC_HOST && !waiting.gc
      && !waiting.prog && !waiting.erase && !waiting.recov && !parked;
  assign consecutive = rsp.rclass == RC_HOST && rsp.planes == planes && rsp.block == group_block
      && rsp.page == group_page + 1'b1;

  // A suspend needs a waiting read, an open window and budget left
  assign suspend_go = policy.suspend_enable && (waiting.read || waiting.recov)
      && window_timer >= policy.resume_window && suspends_used < policy.suspend_budget;

  // A recovery read takes the die from a host op that waits for its staging
  // slot, because that slot may only come free through the recovery read. A
  // cache chain in flight is not displaced.
  assign displace = rclass == RC_HOST && waiting.recov && !parked && !next_valid && !current_pending
      && ((state == DIE_OUT_STAGE && !stg_ready) || (state == DIE_OUT_GRANT && !spare_valid));
  assign fail_last = rclass == RC_RECOV || fail_cw == 2'd3;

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
      reserve_sent    <= '0;
      reserve_got     <= '0;
      reserve_taken   <= '0;
      cw              <= '0;
      job             <= '0;
      block           <= '0;
      wordline        <= '0;
      page_base       <= '0;
      stg_slot        <= '0;
      issue_queue     <= ISSUE_READ;
      events          <= '0;
      fail_cw         <= '0;
      parked          <= 1'b0;
      parked_failed   <= 1'b0;
      resume_op       <= 1'b0;
      suspend_reads   <= 1'b0;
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
            if (reading && resume_op) begin
              state     <= (grant_owed || spare_valid) ? DIE_OUT_GRANT : DIE_OUT_STAGE;
              resume_op <= 1'b0;
            end else if (reading) begin
              state <= DIE_OUT_POP;
            end else if (kind == KIND_PROG && cw != CW_LAST) begin
              state <= DIE_DROP_CMD;
              cw    <= cw + 1'b1;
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
          suspends_used <= '0;
          if (gc_aged || !(waiting.recov || waiting.read)) begin
            issue_queue <= ISSUE_GC;
          end else if (waiting.recov) begin
            issue_queue <= ISSUE_RECOV;
          end else begin
            issue_queue <= ISSUE_READ;
          end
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
          end else if (waiting.recov) begin
            state   <= DIE_READ_ISSUE;
            kind    <= KIND_READ;
            reading <= 1'b1;
          end else if (parked) begin
            state <= DIE_PARK_RESUME;
            kind  <= KIND_READ;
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
            state <= (rsp.rclass == RC_GC) ? DIE_READ_RESERVE : DIE_READ_CMD;
            if (rsp.rclass == RC_HOST && rsp.group == suspend_tail) begin
              suspend_reads <= 1'b0;
            end
          end
        end
        DIE_READ_RESERVE: begin
          if (stg_valid && stg_ready) begin
            reserve_sent <= reserve_sent + 1'b1;
          end
          if (grant_valid && !grant_owed) begin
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
          if (resume_op) begin
            state     <= (grant_owed || spare_valid) ? DIE_OUT_GRANT : DIE_OUT_STAGE;
            resume_op <= 1'b0;
          end else if (can_peek) begin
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
            if (rclass == RC_HOST) begin
              state <= DIE_OUT_STAGE;
            end else if (rclass == RC_RECOV) begin
              // A recovery read brings the staging slot of its host read
              stg_slot <= rsp_read.stg_slot;
              state    <= failed ? DIE_FAIL_SEND : DIE_OUT_CMD;
            end else begin
              stg_slot      <= reserved[reserve_taken[RESERVE_W-2:0]];
              reserve_taken <= reserve_taken + 1'b1;
              state         <= failed ? DIE_FAIL_SEND : DIE_OUT_CMD;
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
            stg_slot <= spare_slot;
            state    <= failed ? DIE_FAIL_SEND : DIE_OUT_CMD;
          end else if (displace) begin
            state <= DIE_OUT_WAIT;
          end
        end

        // A read that failed sends its codewords to recovery
        DIE_FAIL_SEND: begin
          if (fail_ready) begin
            fail_cw <= fail_cw + 1'b1;
            if (fail_last) begin
              fail_cw <= '0;
              state   <= (remaining != '0) ? DIE_OUT_POP : DIE_OUT_WAIT;
            end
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
            reading       <= 1'b0;
            reserve_sent  <= '0;
            reserve_got   <= '0;
            reserve_taken <= '0;
            if (next_valid) begin
              // A next group taken before a reset is read again from the array
              failed          <= 1'b0;
              reading         <= 1'b1;
              next_valid      <= 1'b0;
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
            end else if (waiting.recov) begin
              state       <= DIE_READ_ISSUE;
              reading     <= 1'b1;
              issue_queue <= ISSUE_RECOV;
            end else if (parked) begin
              state <= DIE_PARK_RESUME;
            end else if (suspend_reads && waiting.read) begin
              state       <= DIE_READ_ISSUE;
              reading     <= 1'b1;
              issue_queue <= ISSUE_READ;
            end else begin
              state <= DIE_RESUME_CMD;
            end
          end
        end

        // Read the page of a displaced host op again, or send its failure
        DIE_PARK_RESUME: begin
          parked  <= 1'b0;
          reading <= 1'b1;
          failed  <= parked_failed;
          if (parked_failed) begin
            state <= (grant_owed || spare_valid) ? DIE_OUT_GRANT : DIE_OUT_STAGE;
          end else begin
            state     <= DIE_READ_CMD;
            resume_op <= 1'b1;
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
            state  <= DIE_RESET;
            failed <= 1'b1;
          end else if (cw == CW_LAST && suspend_go) begin
            state       <= DIE_SUSPEND_CMD;
            saved_timer <= timer;
          end
        end

        // Take the codewords that the encoder still sends for a job that timed
        // out in data in, keeping the data-in turn until the last one
        DIE_DROP_CMD: begin
          if (cmd_ready) begin
            state <= DIE_DROP_DONE;
          end
        end
        DIE_DROP_DONE: begin
          if (done_valid) begin
            if (cw == CW_LAST) begin
              state   <= DIE_REPORT;
              holding <= 1'b0;
            end else begin
              cw    <= cw + 1'b1;
              state <= DIE_DROP_CMD;
            end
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
            state         <= DIE_SUSPEND_DONE;
            suspend_tail  <= waiting.read_tail;
            suspend_reads <= waiting.read;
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
            issue_queue   <= waiting.recov ? ISSUE_RECOV : ISSUE_READ;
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

      // Park the displaced op and its group
      if (displace) begin
        parked        <= 1'b1;
        parked_failed <= failed;
      end
    end
  end

  // Collect reservations as they are granted, and the ops of the group
  always_ff @(posedge clk) begin
    if (state == DIE_OUT_CMD && cmd_valid && cmd_ready) begin
      sent_read <= read.req.ppa;
    end
    if (state == DIE_READ_RESERVE && grant_valid && !grant_owed) begin
      reserved[reserve_got[RESERVE_W-2:0]] <= grant_slot;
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
  assign resume_push = state == DIE_PARK_RESUME && !parked_failed;
  assign held_push = resume_push || (rsp_valid && (state == DIE_OUT_POP_WAIT
      || state == DIE_PROG_POP_WAIT || state == DIE_ERASE_POP_WAIT));
  assign held_skip = held_push && !resume_push && (failed || state != DIE_OUT_POP_WAIT);

  anf_dsched_die_group u_group (
      .clk(clk),
      .rst_n(rst_n),
      .load_issue(state == DIE_READ_ISSUE_WAIT && rsp_valid),
      .load_peek(state == DIE_PEEK_WAIT && rsp_valid),
      .load_pop(state == DIE_OUT_POP_WAIT && rsp_valid),
      .load_next(state == DIE_OUT_WAIT && held_empty && next_valid),
      .park(displace),
      .unpark(state == DIE_PARK_RESUME),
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
      .parked_op(parked_op)
  );

  anf_dsched_die_held u_held (
      .clk(clk),
      .rst_n(rst_n),
      .push(held_push),
      .skip(held_skip),
      .push_op(resume_push ? parked_op : rsp.op),
      .unpush(displace && !failed),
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
      .grant_valid(grant_valid),
      .grant_slot(grant_slot),
      .spare_take(state == DIE_OUT_GRANT && spare_valid),
      .grant_owed(grant_owed),
      .spare_valid(spare_valid),
      .spare_slot(spare_slot)
  );

  always_comb begin
    stg_valid   = 1'b0;
    stg_req     = '0;
    stg_req.die = die_id;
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

  assign fail_valid = state == DIE_FAIL_SEND;

  assign start_valid = state == DIE_PROG_START;
  assign start.job = job;

  assign job_done_valid = state == DIE_REPORT && kind == KIND_PROG;
  assign job_done.job = job;
  assign job_done.pass = !failed && !status_fail;
  assign job_done.timeout = failed;
  assign erase_done_valid = state == DIE_REPORT && kind == KIND_ERASE;
  assign erase_done.die = die_id;
  assign erase_done.block = block;
  assign erase_done.pass = !failed && !status_fail;

  // ---------------------------------------------------------------------------
  // Channel command and service request
  // ---------------------------------------------------------------------------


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
      .svc_valid(svc_valid),
      .svc_req(svc_req),
      .cmd_valid(cmd_valid),
      .cmd(cmd),
      .cmd_long(cmd_long),
      .fail(fail)
  );

`ifndef SYNTHESIS
  done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && done.op != CH_DATA_OUT |-> state inside {DIE_RESET_DONE, DIE_READ_DONE,
      DIE_PROG_DONE, DIE_DROP_DONE, DIE_ERASE_DONE, DIE_CACHE_DONE, DIE_SUSPEND_DONE,
      DIE_RESUME_DONE, DIE_STATUS_DONE});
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
      grant_valid |-> grant_owed || state == DIE_READ_RESERVE);
  park_once :
  assert property (@(posedge clk) disable iff (!rst_n) displace |-> !parked);
  fail_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_valid && !fail_ready |=> fail_valid && $stable(
      fail
  ));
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
