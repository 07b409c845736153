// Recovery contexts, request queue and ladder

module anf_recov
  import anf_pkg::*;
  import anf_recov_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL,
    parameter bit REBUILD = 1'b1
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each unit reads only its own policy fields
    input anf_policy_t policy,
    /* verilator lint_on UNUSEDSIGNAL */

    // Table window
    input  logic               tbl_wr_valid,
    input  anf_tbl_wr_t        tbl_wr,
    input  logic               tbl_rd_valid,
    input  anf_tbl_rd_t        tbl_rd,
    output logic               tbl_rsp_valid,
    output logic        [63:0] tbl_rsp_data,

    // Level-1 failures and recovery read rows
    input  logic         fail_valid,
    output logic         fail_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The level-1 status and counts are not needed here
    input  anf_l1_fail_t fail,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         fail_row_valid,
    output logic         fail_row_ready,
    input  anf_raw_row_t fail_row,

    // Reads failed by a die timeout
    input  logic         read_fail_valid,
    output logic         read_fail_ready,
    input  anf_cw_desc_t read_fail,

    // Recovery reads
    output logic            read_valid,
    input  logic            read_ready,
    output anf_recov_read_t read,

    // Staging
    output logic           stg_wr_valid,
    input  logic           stg_wr_ready,
    output anf_stg_wr_t    stg_wr,
    output logic           result_valid,
    input  logic           result_ready,
    output anf_cw_result_t result,

    // Stripe rebuild
    output logic                       rebuild_valid,
    input  logic                       rebuild_ready,
    output logic         [RECOV_W-1:0] rebuild_context,
    output anf_cw_desc_t               rebuild_desc,
    input  logic                       rebuild_end_valid,
    output logic                       rebuild_end_ready,
    input  logic         [RECOV_W-1:0] rebuild_end_context,
    output logic                       peer_fail_valid,
    input  logic                       peer_fail_ready,
    output anf_cw_desc_t               peer_fail,
    output logic                       peer_fail_timeout,

    // Counters and refresh
    output logic               level2_attempt,
    output logic               level2_success,
    output logic               sweep_attempt,
    output logic               sweep_success,
    output logic               soft_attempt,
    output logic               soft_success,
    output logic               refresh_flag_valid,
    output logic [BLOCK_W-1:0] refresh_flag,

    // Host-read slots of codewords taken into recovery
    output logic                  stage_move_valid,
    output logic [STG_SLOT_W-1:0] stage_move_slot
);

  localparam int unsigned CONTEXTS = CFG.recov_contexts;
  localparam int unsigned CONTEXT_W = (CONTEXTS <= 1) ? 1 : $clog2(CONTEXTS);
  localparam int unsigned QUEUE_DEPTH = CFG.stage_slots * CW_PER_SLOT;
  localparam int unsigned LLR_INDEX_W = $clog2(LLR_ENTRIES);
  localparam logic [STEP_W-1:0] TOP_STEP = '1;
  localparam int unsigned OUTSTANDING_W = STEP_W + 1;
  localparam int unsigned DECODERS = (CONTEXTS + CONTEXTS_PER_DECODER - 1) / CONTEXTS_PER_DECODER;
  localparam int unsigned DECODER_W = (DECODERS <= 1) ? 1 : $clog2(DECODERS);

  typedef enum logic [2:0] {
    CTX_FREE,
    CTX_READ,
    CTX_DECODE,
    CTX_VALLEY,
    CTX_REBUILD
  } context_state_e;

  typedef enum logic [1:0] {
    STEP_LEVEL2,
    STEP_SWEEP,
    STEP_SOFT
  } step_e;

  typedef enum logic [3:0] {
    ACT_PEER,
    ACT_LEVEL2,
    ACT_SWEEP_ROWS,
    ACT_VALLEY,
    ACT_SWEEP_DECODE,
    ACT_LOWER_READ,
    ACT_UPPER_READ,
    ACT_SOFT_DECODE,
    ACT_START_SWEEP,
    ACT_START_SOFT,
    ACT_REBUILD,
    ACT_DRAIN,
    ACT_FAIL
  } action_e;

  // Context records
  context_state_e  [   CONTEXTS-1:0]             context_state;
  step_e           [   CONTEXTS-1:0]             context_step;
  anf_cw_desc_t    [   CONTEXTS-1:0]             context_desc;
  anf_cw_desc_t    [   CONTEXTS-1:0]             peer_desc;
  logic            [   CONTEXTS-1:0]             read_want;
  anf_recov_rows_e [   CONTEXTS-1:0]             read_rows;
  logic            [   CONTEXTS-1:0]             read_offset_valid;
  logic            [   CONTEXTS-1:0][STEP_W-1:0] read_step;
  logic            [   CONTEXTS-1:0][STEP_W-1:0] arrive_step;
  logic            [   CONTEXTS-1:0][OUTSTANDING_W-1:0] outstanding;
  logic            [   CONTEXTS-1:0]             draining;
  logic            [   CONTEXTS-1:0][STEP_W-1:0] sweep_last;
  logic            [   CONTEXTS-1:0][STEP_W-1:0] calibrated;
  logic            [   CONTEXTS-1:0]             hard_ready;
  logic            [   CONTEXTS-1:0]             rebuild_want;
  logic            [   CONTEXTS-1:0]             free_mask;
  logic            [  CONTEXT_W-1:0]             lowest_free;

  // Intake
  logic                                          head_take;
  logic                                          row_take;
  logic                                          head_recov;
  logic                                          take_free;
  logic            [  CONTEXT_W-1:0]             head_context;
  logic                                          keep;
  logic                                          fill_peer;
  logic                                          fill_recov;
  anf_recov_rows_e                               fill_rows;
  logic            [  CONTEXT_W-1:0]             fill_context;
  logic            [            3:0]             fill_row;
  logic                                          fill_done;

  // Queue and reads
  logic                                          queue_pop;
  anf_cw_desc_t                                  queue_head;
  logic                                          dequeue_pending;
  logic            [  CONTEXT_W-1:0]             dequeue_context;
  logic                                          read_take;
  logic            [  CONTEXT_W-1:0]             read_pick;
  logic                                          rebuild_take;
  logic            [  CONTEXT_W-1:0]             rebuild_pick;

  // Read failures
  logic            [    OWNER_W-1:0]             timeout_owner;
  logic                                          timeout_own;
  logic                                          timeout_take;

  // Ladder events, one per cycle
  logic                                          event_valid;
  logic                                          event_failed;
  logic                                          event_arrival;
  logic                                          event_more;
  logic            [  CONTEXT_W-1:0]             event_context;
  logic                                          sweep_issue;
  logic                                          step_fail_valid;
  logic                                          step_fail_ready;
  logic            [    RECOV_W-1:0]             step_fail_context;
  logic                                          request_valid;
  anf_recov_job_t                                request;
  logic                                          request_room;
  logic                                          valley_valid;
  logic            [    RECOV_W-1:0]             valley_context;
  logic            [     STEP_W-1:0]             valley_step;
  logic            [     STEP_W-1:0]             sweep_reads;
  action_e                                       event_action;
  step_e                                         failed_step;
  logic                                          later_sweep;
  logic                                          later_soft;
  logic                                          later_rebuild;
  logic            [     STEP_W-1:0]             lower_step;
  logic            [     STEP_W-1:0]             upper_step;

  // Decoders
  logic                                          ms_in_valid;
  logic                                          ms_in_ready;
  anf_ms_in_t                                    ms_in;
  logic                                          level3;
  logic            [  DECODER_W-1:0]             feed_decoder;
  logic            [   DECODERS-1:0]             decoder_in_ready;
  logic            [   DECODERS-1:0]             decoder_out_valid;
  logic            [   DECODERS-1:0]             decoder_out_ready;
  anf_ms_out_t     [   DECODERS-1:0]             decoder_out;
  logic                                          start_valid;
  anf_recov_job_t                                start_job;
  logic            [  DECODER_W-1:0]             start_decoder;
  logic            [   DECODERS-1:0]             decoder_free;
  logic                                          fail_room;
  logic                                          ms_out_valid;
  logic                                          ms_out_ready;
  anf_ms_out_t                                   ms_out;
  logic                                          job_valid;
  logic                                          job_done;
  anf_recov_job_t                                job;
  anf_cw_desc_t                                  job_desc;
  logic                                          free_valid;
  logic            [  CONTEXT_W-1:0]             free_context;
  logic            [LLR_ENTRIES-1:0][ LLR_W-1:0] llr_table;
  logic                                          result_refresh_valid;
  logic            [    BLOCK_W-1:0]             result_refresh;

  // Find the free contexts
  always_comb begin
    for (int index = 0; index < CONTEXTS; index++) begin
      free_mask[index] = context_state[index] == CTX_FREE;
    end
  end

  anf_recov_intake #(
      .CONTEXTS   (CONTEXTS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_intake (
      .clk              (clk),
      .rst_n            (rst_n),
      .fail_valid       (fail_valid),
      .fail_ready       (fail_ready),
      .fail_desc        (fail.desc),
      .fail_row_valid   (fail_row_valid),
      .fail_row_ready   (fail_row_ready),
      .fail_row_last    (fail_row.last),
      .read_fail_valid  (read_fail_valid),
      .read_fail_ready  (read_fail_ready),
      .read_fail        (read_fail),
      .free_mask        (free_mask),
      .context_rows     (read_rows),
      .step_fail_valid  (step_fail_valid),
      .head_take        (head_take),
      .head_recov       (head_recov),
      .take_free        (take_free),
      .head_context     (head_context),
      .row_take         (row_take),
      .keep             (keep),
      .fill_peer        (fill_peer),
      .fill_recov       (fill_recov),
      .fill_rows        (fill_rows),
      .fill_context     (fill_context),
      .fill_row         (fill_row),
      .fill_done        (fill_done),
      .timeout_take     (timeout_take),
      .timeout_own      (timeout_own),
      .timeout_owner    (timeout_owner),
      .queue_pop        (queue_pop),
      .lowest_free      (lowest_free),
      .dequeue_pending  (dequeue_pending),
      .dequeue_context  (dequeue_context),
      .queue_head       (queue_head),
      .peer_fail_valid  (peer_fail_valid),
      .peer_fail_ready  (peer_fail_ready),
      .peer_fail        (peer_fail),
      .peer_fail_timeout(peer_fail_timeout),
      .stage_move_valid (stage_move_valid),
      .stage_move_slot  (stage_move_slot)
  );

  assign step_fail_ready = !fill_done;

  // Sweep reads go to the histogram, every other kept read to the raw rows
  anf_recov_sweep #(
      .CONTEXTS(CONTEXTS)
  ) u_sweep (
      .clk           (clk),
      .rst_n         (rst_n),
      .row_valid     (row_take && keep && fill_rows == ROWS_SWEEP && !draining[fill_context]),
      .row_context   (RECOV_W'(fill_context)),
      .row_index     (fill_row),
      .row_step      (arrive_step[fill_context]),
      .row_final     (arrive_step[fill_context] == sweep_last[fill_context]),
      .row_data      (fail_row.data),
      .valley_valid  (valley_valid),
      .valley_context(valley_context),
      .valley_step   (valley_step)
  );

  anf_recov_feed #(
      .CONTEXTS(CONTEXTS),
      .DECODERS(DECODERS)
  ) u_feed (
      .clk           (clk),
      .rst_n         (rst_n),
      .write         (row_take && keep && fill_rows != ROWS_SWEEP),
      .write_rows    (fill_rows),
      .write_context (RECOV_W'(fill_context)),
      .write_row     (fill_row),
      .write_data    (fail_row.data),
      .request_valid (request_valid),
      .request       (request),
      .request_room  (request_room),
      .ms_in_valid   (ms_in_valid),
      .ms_in_ready   (ms_in_ready),
      .ms_in         (ms_in),
      .level3        (level3),
      .feed_decoder  (feed_decoder),
      .start         (start_valid),
      .start_job     (start_job),
      .start_decoder (start_decoder),
      .decoder_free  (decoder_free),
      .fail_room     (fail_room),
      .level2_attempt(level2_attempt)
  );

  // Take one ladder event per cycle, stored rows before a failed decode before a failed read.
  // Rows that reach a draining context count as a failed read.
  always_comb begin
    event_valid   = 1'b0;
    event_failed  = 1'b0;
    event_arrival = 1'b0;
    event_context = fill_context;
    if (fill_done && keep) begin
      event_valid   = 1'b1;
      event_arrival = fill_recov && !fill_peer;
      event_failed  = fill_recov && !fill_peer && draining[fill_context];
    end else if (step_fail_valid && step_fail_ready) begin
      event_valid   = 1'b1;
      event_failed  = 1'b1;
      event_context = step_fail_context[CONTEXT_W-1:0];
    end else if (timeout_take && timeout_own) begin
      event_valid   = 1'b1;
      event_failed  = 1'b1;
      event_arrival = 1'b1;
      event_context = timeout_owner[CONTEXT_W-1:0];
    end
  end

  // Other reads of the context still to issue or on their way
  assign event_more = outstanding[event_context] > OUTSTANDING_W'(1) || read_want[event_context];

  // Keep issuing the offset reads of a sweep until the last step is out
  assign sweep_issue = context_step[read_pick] == STEP_SWEEP && read_rows[read_pick] == ROWS_SWEEP
      && read_step[read_pick] != sweep_last[read_pick];

  assign sweep_reads = (policy.sweep_offsets == '0 || policy.sweep_offsets > 5'd16)
      ? TOP_STEP : STEP_W'(policy.sweep_offsets - 1'b1);

  // Choose what the event leads to
  assign later_sweep = policy.recov_step_enable[1];
  assign later_soft = policy.recov_step_enable[2];
  assign later_rebuild = REBUILD && policy.recov_step_enable[3];
  assign lower_step = (calibrated[event_context] == '0) ? '0 : calibrated[event_context] - 1'b1;
  assign upper_step = (calibrated[event_context] == TOP_STEP)
      ? TOP_STEP : calibrated[event_context] + 1'b1;

  always_comb begin
    failed_step = event_failed ? context_step[event_context] : STEP_SOFT;
    if (event_failed && event_arrival && event_more) begin
      event_action = ACT_DRAIN;
    end else if (!event_failed && fill_peer) begin
      event_action = ACT_PEER;
    end else if (!event_failed && context_step[event_context] == STEP_LEVEL2
        && policy.recov_step_enable[0]) begin
      event_action = ACT_LEVEL2;
    end else if (!event_failed && context_step[event_context] == STEP_SWEEP) begin
      if (read_rows[event_context] != ROWS_SWEEP) begin
        event_action = ACT_SWEEP_DECODE;
      end else if (arrive_step[event_context] != sweep_last[event_context]) begin
        event_action = ACT_SWEEP_ROWS;
      end else begin
        event_action = ACT_VALLEY;
      end
    end else if (!event_failed && context_step[event_context] == STEP_SOFT) begin
      if (read_rows[event_context] == ROWS_HARD) begin
        event_action = ACT_LOWER_READ;
      end else if (read_rows[event_context] == ROWS_LOWER) begin
        event_action = ACT_UPPER_READ;
      end else begin
        event_action = ACT_SOFT_DECODE;
      end
    end else begin
      // Take the next enabled step after a failed or skipped one
      if (!event_failed) begin
        failed_step = STEP_LEVEL2;
      end
      if (failed_step == STEP_LEVEL2 && later_sweep) begin
        event_action = ACT_START_SWEEP;
      end else if (failed_step != STEP_SOFT && later_soft) begin
        event_action = ACT_START_SOFT;
      end else if (later_rebuild) begin
        event_action = ACT_REBUILD;
      end else begin
        event_action = ACT_FAIL;
      end
    end
  end

  // Advance the ladder of the event's context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_state     <= {CONTEXTS{CTX_FREE}};
      context_step      <= {CONTEXTS{STEP_LEVEL2}};
      read_want         <= '0;
      read_rows         <= {CONTEXTS{ROWS_HARD}};
      read_offset_valid <= '0;
      read_step         <= '0;
      arrive_step       <= '0;
      outstanding       <= '0;
      draining          <= '0;
      sweep_last        <= '0;
      calibrated        <= '0;
      hard_ready        <= '0;
      rebuild_want      <= '0;
      request_valid     <= 1'b0;
      request           <= '0;
      sweep_attempt     <= 1'b0;
      soft_attempt      <= 1'b0;
    end else begin
      request_valid <= 1'b0;
      sweep_attempt <= 1'b0;
      soft_attempt  <= 1'b0;

      // Reserve a context for a new failure or a queued request
      if (head_take && take_free) begin
        context_state[head_context] <= CTX_READ;
      end
      if (queue_pop) begin
        context_state[lowest_free] <= CTX_READ;
      end
      if (dequeue_pending) begin
        read_want[dequeue_context]         <= 1'b1;
        read_offset_valid[dequeue_context] <= 1'b0;
      end
      if (head_take && take_free) begin
        context_step[head_context] <= STEP_LEVEL2;
        read_rows[head_context]    <= ROWS_HARD;
        calibrated[head_context]   <= '0;
        hard_ready[head_context]   <= 1'b0;
        read_step[head_context]    <= '0;
      end
      if (dequeue_pending) begin
        context_step[dequeue_context] <= STEP_LEVEL2;
        read_rows[dequeue_context]    <= ROWS_HARD;
        calibrated[dequeue_context]   <= '0;
        hard_ready[dequeue_context]   <= 1'b0;
        read_step[dequeue_context]    <= '0;
      end

      // Count the reads on their way, and take the rows or failure of each
      for (int index = 0; index < CONTEXTS; index++) begin
        outstanding[index] <= outstanding[index]
            + OUTSTANDING_W'(read_take && read_pick == CONTEXT_W'(index))
            - OUTSTANDING_W'(event_valid && event_arrival && event_context == CONTEXT_W'(index));
      end
      if (event_valid && event_failed && !event_more) begin
        draining[event_context] <= 1'b0;
      end

      // Issue the read, all the offset reads of a sweep back to back
      if (read_take) begin
        if (sweep_issue) begin
          read_step[read_pick] <= read_step[read_pick] + 1'b1;
        end else begin
          read_want[read_pick] <= 1'b0;
        end
      end
      if (event_valid) begin
        case (event_action)
          ACT_PEER: begin
            request_valid <= 1'b1;
            request       <= '{context_id: RECOV_W'(event_context), kind: JOB_PEER, last: 1'b1};
          end
          ACT_LEVEL2: begin
            context_state[event_context] <= CTX_DECODE;
            request_valid <= 1'b1;
            request <= '{
                context_id: RECOV_W'(event_context),
                kind: JOB_LEVEL2,
                last: !(later_sweep || later_soft || later_rebuild)
            };
          end
          ACT_SWEEP_ROWS: arrive_step[event_context] <= arrive_step[event_context] + 1'b1;
          ACT_VALLEY: context_state[event_context] <= CTX_VALLEY;
          ACT_SWEEP_DECODE: begin
            hard_ready[event_context] <= 1'b1;
            context_state[event_context] <= CTX_DECODE;
            request_valid <= 1'b1;
            request <= '{
                context_id: RECOV_W'(event_context),
                kind: JOB_SWEEP,
                last: !(later_soft || later_rebuild)
            };
          end
          ACT_LOWER_READ: begin
            read_want[event_context] <= 1'b1;
            read_rows[event_context] <= ROWS_LOWER;
            read_step[event_context] <= lower_step;
          end
          ACT_UPPER_READ: begin
            read_want[event_context] <= 1'b1;
            read_rows[event_context] <= ROWS_UPPER;
            read_step[event_context] <= upper_step;
          end
          ACT_SOFT_DECODE: begin
            context_state[event_context] <= CTX_DECODE;
            request_valid <= 1'b1;
            request <= '{
                context_id: RECOV_W'(event_context),
                kind: JOB_SOFT,
                last: !later_rebuild
            };
          end
          ACT_START_SWEEP: begin
            sweep_attempt                    <= 1'b1;
            context_step[event_context]      <= STEP_SWEEP;
            context_state[event_context]     <= CTX_READ;
            read_want[event_context]         <= 1'b1;
            read_rows[event_context]         <= ROWS_SWEEP;
            read_offset_valid[event_context] <= 1'b1;
            read_step[event_context]         <= '0;
            arrive_step[event_context]       <= '0;
            sweep_last[event_context]        <= sweep_reads;
          end
          ACT_START_SOFT: begin
            soft_attempt <= 1'b1;
            context_step[event_context] <= STEP_SOFT;
            context_state[event_context] <= CTX_READ;
            read_want[event_context] <= 1'b1;
            read_offset_valid[event_context] <= 1'b1;
            read_rows[event_context] <= hard_ready[event_context] ? ROWS_LOWER : ROWS_HARD;
            read_step[event_context]         <= hard_ready[event_context]
                ? lower_step : calibrated[event_context];
          end
          ACT_REBUILD: begin
            context_state[event_context] <= CTX_REBUILD;
            rebuild_want[event_context]  <= 1'b1;
          end
          // Fail the sweep once its other reads are back. They still go out,
          // so the reads of a sweep do not depend on when a timeout arrives.
          ACT_DRAIN: draining[event_context] <= 1'b1;
          default: begin
            context_state[event_context] <= CTX_DECODE;
            request_valid <= 1'b1;
            request <= '{context_id: RECOV_W'(event_context), kind: JOB_FAIL, last: 1'b1};
          end
        endcase
      end

      // Re-read at the valley of a finished sweep
      if (valley_valid) begin
        context_state[valley_context[CONTEXT_W-1:0]] <= CTX_READ;
        read_want[valley_context[CONTEXT_W-1:0]]     <= 1'b1;
        read_rows[valley_context[CONTEXT_W-1:0]]     <= ROWS_HARD;
        read_step[valley_context[CONTEXT_W-1:0]]     <= valley_step;
        calibrated[valley_context[CONTEXT_W-1:0]]    <= valley_step;
      end

      // Hand over to the rebuild, and free a context when its request is done
      if (rebuild_take) begin
        rebuild_want[rebuild_pick] <= 1'b0;
      end
      if (free_valid) begin
        context_state[free_context] <= CTX_FREE;
      end
      if (rebuild_end_valid) begin
        context_state[rebuild_end_context[CONTEXT_W-1:0]] <= CTX_FREE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_take && take_free) begin
      context_desc[head_context] <= fail.desc;
    end
    if (dequeue_pending) begin
      context_desc[dequeue_context] <= queue_head;
    end
    if (head_take && head_recov && fail.desc.peer && fail.desc.raw_only) begin
      peer_desc[head_context] <= fail.desc;
    end
  end

  // Issue reads and rebuild offers
  anf_recov_issue #(
      .CONTEXTS(CONTEXTS)
  ) u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .read_want           (read_want),
      .read_offset_valid   (read_offset_valid),
      .read_step           (read_step),
      .rebuild_want        (rebuild_want),
      .context_desc        (context_desc),
      .read_take           (read_take),
      .read_pick           (read_pick),
      .rebuild_take        (rebuild_take),
      .rebuild_pick        (rebuild_pick),
      .read_valid          (read_valid),
      .read_ready          (read_ready),
      .read                (read),
      .rebuild_valid       (rebuild_valid),
      .rebuild_ready       (rebuild_ready),
      .rebuild_context     (rebuild_context),
      .rebuild_desc        (rebuild_desc),
      .result_refresh_valid(result_refresh_valid),
      .result_refresh      (result_refresh),
      .refresh_flag_valid  (refresh_flag_valid),
      .refresh_flag        (refresh_flag)
  );

  assign rebuild_end_ready = 1'b1;

  // Decode levels 2 and 3 on one decoder for every three contexts
  for (genvar decoder = 0; decoder < DECODERS; decoder++) begin : g_ms
    anf_ms u_ms (
        .clk      (clk),
        .rst_n    (rst_n),
        .llr_table(llr_table),
        .offset   (policy.ms_offset),
        .max_iter (level3 ? policy.ms_soft_max_iter : policy.ms_hard_max_iter),
        .in_valid (ms_in_valid && feed_decoder == DECODER_W'(decoder)),
        .in_ready (decoder_in_ready[decoder]),
        .in_data  (ms_in),
        .out_valid(decoder_out_valid[decoder]),
        .out_ready(decoder_out_ready[decoder]),
        .out_data (decoder_out[decoder])
    );
  end

  assign ms_in_ready = decoder_in_ready[feed_decoder];

  // Pass results on in the order the decoders finish
  anf_recov_merge #(
      .DECODERS(DECODERS)
  ) u_merge (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_valid  (start_valid),
      .start_job    (start_job),
      .start_decoder(start_decoder),
      .decoder_free (decoder_free),
      .fail_room    (fail_room),
      .ms_valid     (decoder_out_valid),
      .ms_ready     (decoder_out_ready),
      .ms           (decoder_out),
      .job_valid    (job_valid),
      .job          (job),
      .job_done     (job_done),
      .out_valid    (ms_out_valid),
      .out_ready    (ms_out_ready),
      .out_data     (ms_out)
  );

  assign job_desc = (job.kind == JOB_PEER) ? peer_desc[job.context_id[CONTEXT_W-1:0]]
      : context_desc[job.context_id[CONTEXT_W-1:0]];

  anf_recov_out #(
      .CONTEXT_W(CONTEXT_W)
  ) u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_valid         (job_valid),
      .job               (job),
      .job_desc          (job_desc),
      .job_done          (job_done),
      .ms_valid          (ms_out_valid),
      .ms_ready          (ms_out_ready),
      .ms                (ms_out),
      .stg_wr_valid      (stg_wr_valid),
      .stg_wr_ready      (stg_wr_ready),
      .stg_wr            (stg_wr),
      .result_valid      (result_valid),
      .result_ready      (result_ready),
      .result            (result),
      .step_fail_valid   (step_fail_valid),
      .step_fail_ready   (step_fail_ready),
      .step_fail_context (step_fail_context),
      .free_valid        (free_valid),
      .free_context      (free_context),
      .level2_success    (level2_success),
      .sweep_success     (sweep_success),
      .soft_success      (soft_success),
      .refresh_flag_valid(result_refresh_valid),
      .refresh_flag      (result_refresh)
  );

  // LLR table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_table     <= LLR_RESET;
      tbl_rsp_valid <= 1'b0;
      tbl_rsp_data  <= '0;
    end else begin
      if (tbl_wr_valid && tbl_wr.table_id == TBL_LLR && tbl_wr.index < 16'(LLR_ENTRIES)) begin
        llr_table[tbl_wr.index[LLR_INDEX_W-1:0]] <= tbl_wr.data[LLR_W-1:0];
      end
      tbl_rsp_valid <= tbl_rd_valid && tbl_rd.table_id == TBL_LLR;
      tbl_rsp_data  <= (tbl_rd.index < 16'(LLR_ENTRIES))
          ? 64'(llr_table[tbl_rd.index[LLR_INDEX_W-1:0]]) : '0;
    end
  end

`ifndef SYNTHESIS
  recovery_rows_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_take && head_recov && !fail.desc.peer |-> fail.desc.owner < OWNER_W'(CONTEXTS)
      && context_state[CONTEXT_W'(fail.desc.owner)] == CTX_READ
      && outstanding[CONTEXT_W'(fail.desc.owner)] != '0);
  peer_rows_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_take && head_recov && fail.desc.peer && fail.desc.raw_only
      |-> fail.desc.owner < OWNER_W'(CONTEXTS)
      && context_state[CONTEXT_W'(fail.desc.owner)] == CTX_REBUILD);
  timeout_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      timeout_take && timeout_own |-> timeout_owner < OWNER_W'(CONTEXTS)
      && context_state[CONTEXT_W'(timeout_owner)] == CTX_READ
      && outstanding[CONTEXT_W'(timeout_owner)] != '0);
  freed_context_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> context_state[free_context] == CTX_DECODE);
  rebuild_end_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_end_valid |-> context_state[rebuild_end_context[CONTEXT_W-1:0]] == CTX_REBUILD
      && !rebuild_want[rebuild_end_context[CONTEXT_W-1:0]]);
  valley_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      valley_valid |-> context_state[valley_context[CONTEXT_W-1:0]] == CTX_VALLEY);
  contexts_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!rebuild_end_valid || 32'(rebuild_end_context) < CONTEXTS)
      && (!step_fail_valid || 32'(step_fail_context) < CONTEXTS)
      && (!valley_valid || 32'(valley_context) < CONTEXTS));
  sweep_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_take |-> outstanding[read_pick] < OUTSTANDING_W'(SWEEP_BINS + 1));
  outstanding_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_arrival |-> outstanding[event_context] != '0);
  no_reads_left_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_take && take_free) || dequeue_pending |-> outstanding[head_take && take_free
      ? head_context : dequeue_context] == '0);
  drain_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_action == ACT_DRAIN |-> context_step[event_context] == STEP_SWEEP);
  request_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n) request_valid |-> request_room);
`endif

endmodule
