// Recovery: contexts, request queue and level 2

module anf_recov
  import anf_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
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

    // Level-1 failures
    input  logic         fail_valid,
    output logic         fail_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The level-1 status and counts are not needed here
    input  anf_l1_fail_t fail,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         fail_row_valid,
    output logic         fail_row_ready,
    input  anf_raw_row_t fail_row,

    // Fresh reads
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

    // Counters and refresh
    output logic               level2_attempt,
    output logic               level2_success,
    output logic               refresh_flag_valid,
    output logic [BLOCK_W-1:0] refresh_flag
);

  localparam int unsigned CONTEXTS = CFG.recov_contexts;
  localparam int unsigned CONTEXT_W = (CONTEXTS <= 1) ? 1 : $clog2(CONTEXTS);
  localparam int unsigned QUEUE_DEPTH = CFG.stage_slots * CW_PER_SLOT;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned ROW_INDEX_W = 5;
  localparam int unsigned RAM_DEPTH = CONTEXTS << ROW_INDEX_W;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned RAW_ROW_INDEX_W = $clog2(RAW_ROWS);
  localparam int unsigned PARTS = RAW_ROW_W / MS_BEAT_W;
  localparam int unsigned PART_W = $clog2(PARTS);
  localparam int unsigned LLR_INDEX_W = $clog2(LLR_ENTRIES);
  localparam int unsigned JOBS = 2;

  typedef enum logic [1:0] {
    CTX_FREE,
    CTX_READ,
    CTX_FILL,
    CTX_BUSY
  } context_state_e;

  typedef enum logic {
    IN_HEAD,
    IN_ROWS
  } intake_state_e;

  typedef struct packed {
    logic                 skip;
    logic [CONTEXT_W-1:0] context_id;
  } job_t;

  logic                                            running;
  context_state_e [       CONTEXTS-1:0]            context_state;
  anf_cw_desc_t   [       CONTEXTS-1:0]            context_desc;
  logic           [       CONTEXTS-1:0]            free_mask;
  logic                                            any_free;
  logic           [      CONTEXT_W-1:0]            lowest_free;

  // Intake
  intake_state_e                                   intake_state;
  logic                                            head_take;
  logic                                            row_take;
  logic                                            recov_hit;
  logic                                            take_free;
  logic           [      CONTEXT_W-1:0]            head_context;
  logic                                            keep;
  logic           [      CONTEXT_W-1:0]            fill_context;
  logic           [RAW_ROW_INDEX_W-1:0]            fill_row;
  logic                                            fill_done;

  // Queue and fresh reads
  logic                                            queue_push;
  logic                                            queue_pop;
  anf_cw_desc_t                                    queue_head;
  logic           [  QUEUE_COUNT_W-1:0]            queue_count;
  logic                                            dequeue_pending;
  logic           [      CONTEXT_W-1:0]            dequeue_context;

  // Level-2 feed
  logic                                            ready_valid;
  logic                                            ready_pop;
  logic           [      CONTEXT_W-1:0]            ready_context;
  logic                                            job_push_ready;
  job_t                                            job_new;
  logic                                            job_valid;
  job_t                                            job_head;
  logic                                            job_done;
  logic                                            feed_start;
  logic                                            feeding;
  logic           [      CONTEXT_W-1:0]            feed_context;
  logic           [RAW_ROW_INDEX_W-1:0]            feed_row;
  logic           [         PART_W-1:0]            feed_part;
  logic                                            raw_read;
  logic           [     RAM_ADDR_W-1:0]            raw_read_addr;
  logic           [      RAW_ROW_W-1:0]            raw_read_data;
  logic                                            ms_in_valid;
  logic                                            ms_in_ready;
  anf_ms_in_t                                      ms_in;
  logic                                            ms_out_valid;
  logic                                            ms_out_ready;
  anf_ms_out_t                                     ms_out;

  // Outcome
  logic                                            free_valid;
  logic           [      CONTEXT_W-1:0]            free_context;
  logic           [    LLR_ENTRIES-1:0][LLR_W-1:0] llr_table;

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
      free_mask[index] = context_state[index] == CTX_FREE;
      if (free_mask[index]) begin
        lowest_free = CONTEXT_W'(index);
      end
    end
    any_free = |free_mask;
  end

  // Take a header, then its nine rows
  assign fail_ready = running && intake_state == IN_HEAD;
  assign fail_row_ready = running && intake_state == IN_ROWS;
  assign head_take = fail_valid && fail_ready;
  assign row_take = fail_row_valid && fail_row_ready;
  assign recov_hit = fail.desc.rclass == RC_RECOV;
  assign take_free = !recov_hit && queue_count == '0 && any_free;
  assign head_context = recov_hit ? CONTEXT_W'(fail.desc.owner) : lowest_free;
  assign queue_push = head_take && !recov_hit && !take_free;
  assign fill_done = row_take && fill_row == RAW_ROW_INDEX_W'(RAW_ROWS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_state <= IN_HEAD;
      keep         <= 1'b0;
      fill_context <= '0;
      fill_row     <= '0;
    end else begin
      if (head_take) begin
        intake_state <= IN_ROWS;
        keep         <= recov_hit || take_free;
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

  // Raw bits: the hard read and room for two strobe reads per context
  assign raw_read_addr = feed_start ? {ready_context, ROW_INDEX_W'(0)}
      : {feed_context, ROW_INDEX_W'(feed_row + 1'b1)};

  anf_ram_1r1w #(
      .WIDTH(RAW_ROW_W),
      .DEPTH(RAM_DEPTH)
  ) raw_rows (
      .clk       (clk),
      .write     (row_take && keep),
      .write_addr({fill_context, ROW_INDEX_W'(fill_row)}),
      .write_data(fail_row.data),
      .read      (raw_read),
      .read_addr (raw_read_addr),
      .read_data (raw_read_data)
  );

  // Queue requests that find no context
  anf_recov_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(fail.desc),
      .pop      (queue_pop),
      .pop_data (queue_head),
      .count    (queue_count)
  );

  // Give a freed context to the oldest queued request
  assign queue_pop = running && queue_count != '0 && any_free && !dequeue_pending && !read_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dequeue_pending <= 1'b0;
      dequeue_context <= '0;
      read_valid      <= 1'b0;
    end else begin
      dequeue_pending <= queue_pop;
      if (queue_pop) begin
        dequeue_context <= lowest_free;
      end
      if (read_valid && read_ready) begin
        read_valid <= 1'b0;
      end
      if (dequeue_pending) begin
        read_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dequeue_pending) begin
      read.desc          <= queue_head;
      read.desc.rclass   <= RC_RECOV;
      read.desc.owner    <= OWNER_W'(dequeue_context);
      read.desc.raw_only <= 1'b1;
      read.offset_valid  <= 1'b0;
      read.offset        <= '0;
    end
  end

  // Track every context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_state <= {CONTEXTS{CTX_FREE}};
    end else begin
      for (int index = 0; index < CONTEXTS; index++) begin
        if (head_take && (recov_hit || take_free) && head_context == CONTEXT_W'(index)) begin
          context_state[index] <= CTX_FILL;
        end
        if (fill_done && keep && fill_context == CONTEXT_W'(index)) begin
          context_state[index] <= CTX_BUSY;
        end
        if (queue_pop && lowest_free == CONTEXT_W'(index)) begin
          context_state[index] <= CTX_READ;
        end
        if (free_valid && free_context == CONTEXT_W'(index)) begin
          context_state[index] <= CTX_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < CONTEXTS; index++) begin
      if (head_take && take_free && lowest_free == CONTEXT_W'(index)) begin
        context_desc[index] <= fail.desc;
      end
      if (dequeue_pending && dequeue_context == CONTEXT_W'(index)) begin
        context_desc[index] <= queue_head;
      end
    end
  end

  // Serve stored contexts in arrival order
  anf_fifo #(
      .T(logic [CONTEXT_W-1:0]),
      .DEPTH(CONTEXTS)
  ) u_ready (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fill_done && keep),
      .in_ready(),
      .in_data(fill_context),
      .out_valid(ready_valid),
      .out_ready(ready_pop),
      .out_data(ready_context),
      .count()
  );

  assign feed_start = ready_valid && job_push_ready && !feeding;
  assign ready_pop = feed_start;
  assign job_new = '{skip: !policy.recov_step_enable[0], context_id: ready_context};

  anf_fifo #(
      .T(job_t),
      .DEPTH(JOBS)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(feed_start),
      .in_ready(job_push_ready),
      .in_data(job_new),
      .out_valid(job_valid),
      .out_ready(job_done),
      .out_data(job_head),
      .count()
  );

  // Feed the hard bits, four beats per stored row
  assign ms_in_valid = feeding;
  assign ms_in = '{
          level3: 1'b0,
          hard: raw_read_data[feed_part*MS_BEAT_W+:MS_BEAT_W],
          strobe_low: '0,
          strobe_high: '0,
          last: feed_row == RAW_ROW_INDEX_W'(RAW_ROWS - 1) && feed_part == PART_W'(PARTS - 1)
      };
  assign raw_read = (feed_start && policy.recov_step_enable[0])
      || (ms_in_valid && ms_in_ready && feed_part == PART_W'(PARTS - 1)
          && feed_row != RAW_ROW_INDEX_W'(RAW_ROWS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feeding        <= 1'b0;
      feed_context   <= '0;
      feed_row       <= '0;
      feed_part      <= '0;
      level2_attempt <= 1'b0;
    end else begin
      level2_attempt <= feed_start && policy.recov_step_enable[0];
      if (feed_start && policy.recov_step_enable[0]) begin
        feeding      <= 1'b1;
        feed_context <= ready_context;
        feed_row     <= '0;
        feed_part    <= '0;
      end else if (ms_in_valid && ms_in_ready) begin
        feed_part <= feed_part + 1'b1;
        if (feed_part == PART_W'(PARTS - 1)) begin
          feed_row <= feed_row + 1'b1;
          if (ms_in.last) begin
            feeding <= 1'b0;
          end
        end
      end
    end
  end

  // Level-2 decoder, shared by every context
  anf_ms u_ms (
      .clk      (clk),
      .rst_n    (rst_n),
      .llr_table(llr_table),
      .offset   (policy.ms_offset),
      .max_iter (policy.ms_hard_max_iter),
      .in_valid (ms_in_valid),
      .in_ready (ms_in_ready),
      .in_data  (ms_in),
      .out_valid(ms_out_valid),
      .out_ready(ms_out_ready),
      .out_data (ms_out)
  );

  anf_recov_out #(
      .CONTEXT_W(CONTEXT_W)
  ) u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_valid         (job_valid),
      .job_skip          (job_head.skip),
      .job_context       (job_head.context_id),
      .job_desc          (context_desc[job_head.context_id]),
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
      .free_valid        (free_valid),
      .free_context      (free_context),
      .success           (level2_success),
      .refresh_flag_valid(refresh_flag_valid),
      .refresh_flag      (refresh_flag)
  );

  // LLR table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_table     <= '0;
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
  hold_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !read_ready |=> read_valid && $stable(
      read
  ));
  hold_ms_in :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_in_valid && !ms_in_ready |=> ms_in_valid && $stable(
      ms_in
  ));
  recovery_read_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_take && recov_hit |-> fail.desc.owner < OWNER_W'(CONTEXTS)
      && context_state[CONTEXT_W'(fail.desc.owner)] == CTX_READ);
  rows_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_take |-> fail_row.last == (fill_row == RAW_ROW_INDEX_W'(RAW_ROWS - 1)));
  freed_context_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> context_state[free_context] == CTX_BUSY);
  one_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) !(queue_pop && head_take && take_free));
`endif

endmodule
