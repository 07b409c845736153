// Stripe rebuild start and open-stripe accumulator reads

module anf_recov_rebuild_start
  import anf_pkg::*;
#(
    parameter  anf_cfg_t    CFG       = ANF_CFG_FULL,
    localparam int unsigned CONTEXTS  = CFG.recov_contexts,
    localparam int unsigned CONTEXT_W = (CONTEXTS <= 1) ? 1 : $clog2(CONTEXTS),
    localparam int unsigned DIES      = CFG.channels * CFG.ces,
    localparam int unsigned DIE_IDX_W = $clog2(DIES),
    localparam int unsigned ROW_W     = $clog2(STG_ROWS_PER_CW),
    localparam int unsigned HOLD_W    = 2 + CW_POS_W
) (
    input logic clk,
    input logic rst_n,

    // Longest wait for peer programs, in cycles
    input logic [TIMER_W-1:0] wait_limit,

    // Rebuild requests. Context numbers fill only the low bits.
    input  logic                       rebuild_valid,
    output logic                       rebuild_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [RECOV_W-1:0] rebuild_context,
    /* verilator lint_on UNUSEDSIGNAL */
    input  anf_cw_desc_t               rebuild_desc,
    output logic                       rebuild_attempt,

    // Contexts in rebuild
    input logic         [CONTEXTS-1:0] active,
    input anf_cw_desc_t [CONTEXTS-1:0] context_desc,

    // Stripe record
    output logic              stripe_query_valid,
    input  logic              stripe_query_ready,
    output anf_stripe_query_t stripe_query,
    input  logic              stripe_info_valid,
    input  anf_stripe_info_t  stripe_info,

    // Stream accumulators
    output logic                      acc_rd_valid,
    input  logic                      acc_rd_ready,
    output anf_acc_rd_t               acc_rd,
    input  logic                      acc_beat_valid,
    input  logic         [       4:0] acc_beat_index,
    input  logic         [DATA_W-1:0] acc_beat_data,
    input  logic                      acc_rsp_valid,
    input  anf_acc_rsp_t              acc_rsp,

    // Entries held for a copy, and the encoder waiting to start a new stripe on one
    output logic [CONTEXTS-1:0]             acc_hold_valid,
    output logic [CONTEXTS-1:0][HOLD_W-1:0] acc_hold_key,
    input  logic                            acc_hold_wait,

    // Start taken, and the decision for its context
    output logic                 start_take,
    output logic                 decide_valid,
    output logic [CONTEXT_W-1:0] decide_context,
    output logic                 decide_fail,
    output logic                 decide_open,
    output logic [     DIES-1:0] decide_peers,
    output logic [DIE_IDX_W-1:0] decide_parity_die,

    // Accumulator rows and tag sum of an open stripe, and the cycle in which
    // peer rows must wait
    output logic                     acc_row_valid,
    output logic     [CONTEXT_W-1:0] acc_row_context,
    output logic     [    ROW_W-1:0] acc_row,
    output logic     [STG_ROW_W-1:0] acc_row_data,
    output logic                     acc_tag_valid,
    output anf_tag_t                 acc_tag,
    output logic                     hold_peers
);

  localparam int unsigned BEATS_PER_ROW = STG_ROW_W / DATA_W;
  localparam int unsigned RETRY_W = 9;
  localparam int unsigned PERIOD_W = TIMER_W - RETRY_W + 1;

  // Multiplying an exact multiple of 3 by the inverse of 3 modulo 2^11 divides it by 3
  localparam logic [PAGE_W-1:0] INVERSE_OF_3 = PAGE_W'(683);

  typedef enum logic [3:0] {
    START_IDLE,
    START_LEVEL,
    START_DIVIDE,
    START_QUERY,
    START_WAIT,
    START_CHECK,
    START_RECORD,
    START_RECORD_WAIT,
    START_DATA,
    START_DATA_WAIT,
    START_PARK,
    START_DECIDE
  } start_state_e;

  logic                             running;
  start_state_e                     start_state;
  logic             [CONTEXT_W-1:0] start_context;
  // Descriptor and address copies are read a field at a time
  /* verilator lint_off UNUSEDSIGNAL */
  anf_cw_desc_t                     start_desc;
  anf_ppa_t                         start_ppa;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [   PAGE_W-1:0] start_page_base;
  logic             [     WL_W-1:0] start_wordline;
  anf_stripe_info_t                 start_info;
  logic             [     DIES-1:0] start_peers;
  logic                             start_fail;
  logic                             retry_take;
  logic             [CONTEXT_W-1:0] retry_context;
  logic             [     DIES-1:0] failed_bit;
  logic             [     DIES-1:0] closed_peers;
  logic                             closed_fail;
  logic                             open_fail;

  // Open stripes: the accumulator record, its peers, and the wait for their programs
  // The tag of the record read is not used
  /* verilator lint_off UNUSEDSIGNAL */
  anf_acc_rsp_t                     record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [     DIES-1:0] record_peers;
  logic                             record_bad;
  logic                             record_busy;
  logic                             record_same;
  logic             [ CONTEXTS-1:0] waiting;
  logic             [ CONTEXTS-1:0] retry_due;
  logic             [  RETRY_W-1:0] retry_timer;
  logic             [ PERIOD_W-1:0] limit_periods;
  logic [CONTEXTS-1:0][PERIOD_W-1:0] waited;
  logic             [ CONTEXTS-1:0] expired;
  logic             [ CONTEXTS-1:0] parked;
  logic                           hold_wait_q;
  logic             [   HOLD_W-1:0] hold_key;

  // Take nothing while in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Lowest parked context whose retry is due
  always_comb begin
    retry_context = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (retry_due[c]) begin
        retry_context = CONTEXT_W'(c);
      end
    end
  end

  assign rebuild_ready = running && start_state == START_IDLE;
  assign start_take = rebuild_valid && rebuild_ready;
  assign retry_take = running && start_state == START_IDLE && !rebuild_valid && retry_due != '0;
  assign start_ppa = anf_ppa_t'(start_desc.ppa);
  assign stripe_query_valid = start_state == START_QUERY;
  assign stripe_query.block = start_ppa.block;
  assign stripe_query.wordline = start_wordline;

  // Closed stripe: read every other member that still holds its data, parity die included
  assign failed_bit = DIES'(1) << start_ppa.die;
  assign closed_peers = start_info.members[DIES-1:0] & ~start_info.xored_out[DIES-1:0]
      & ~failed_bit;
  assign closed_fail = start_info.no_parity || !start_info.written
      || !start_info.members[start_ppa.die] || start_info.xored_out[start_ppa.die]
      || start_desc.parity || closed_peers == '0;

  // Open stripe: the failed die must still be a data member of a stripe with parity
  assign open_fail = start_info.no_parity || !start_info.members[start_ppa.die]
      || start_info.xored_out[start_ppa.die] || start_info.parity_die == start_ppa.die
      || start_desc.parity;

  // The accumulator entry must still hold this stripe and the failed die. Its
  // other dies are the peers, and each must have finished its program of the
  // wordline, because a page in program cannot be read. An entry that moved on
  // means that the stripe closed after the query, so the rebuild asks again.
  assign record_peers = acc_rsp.members[DIES-1:0] & ~failed_bit;
  assign record_bad = !acc_rsp.valid || acc_rsp.block != start_ppa.block
      || acc_rsp.page != start_page_base || !acc_rsp.members[start_ppa.die];
  assign record_busy = (record_peers & ~start_info.programmed[DIES-1:0]) != '0;
  assign record_same = acc_rsp.valid == record.valid && acc_rsp.block == record.block
      && acc_rsp.page == record.page && acc_rsp.members == record.members;

  assign acc_rd_valid = start_state == START_RECORD || start_state == START_DATA;
  assign acc_rd.stream = start_info.stream;
  assign acc_rd.acc = start_info.acc;
  assign acc_rd.position = {
    page_level(start_ppa.page), start_ppa.plane, start_ppa.slot, start_desc.cw_index
  };
  assign acc_rd.data = start_state == START_DATA;
  assign hold_key = {start_info.stream, start_info.acc, acc_rd.position};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_state     <= START_IDLE;
      rebuild_attempt <= 1'b0;
      start_fail      <= 1'b0;
      start_peers     <= '0;
    end else begin
      rebuild_attempt <= start_take;
      case (start_state)
        // A rebuild whose wait ran out fails without another look at the stripe
        START_IDLE: begin
          if (start_take) begin
            start_state <= START_LEVEL;
          end else if (retry_take && expired[retry_context]) begin
            start_fail  <= 1'b1;
            start_state <= START_DECIDE;
          end else if (retry_take) begin
            start_state <= START_LEVEL;
          end
        end
        START_LEVEL: start_state <= START_DIVIDE;
        START_DIVIDE: start_state <= START_QUERY;
        START_QUERY: begin
          if (stripe_query_ready) begin
            start_state <= START_WAIT;
          end
        end
        START_WAIT: begin
          if (stripe_info_valid) begin
            start_state <= START_CHECK;
          end
        end
        START_CHECK: begin
          start_peers <= closed_peers;
          if (!start_info.open) begin
            start_fail  <= closed_fail;
            start_state <= START_DECIDE;
          end else if (open_fail) begin
            start_fail  <= 1'b1;
            start_state <= START_DECIDE;
          end else begin
            start_state <= START_RECORD;
          end
        end
        START_RECORD: begin
          if (acc_rd_ready) begin
            start_state <= START_RECORD_WAIT;
          end
        end
        START_RECORD_WAIT: begin
          if (acc_rsp_valid) begin
            start_peers <= record_peers;
            if (record_bad || record_busy) begin
              start_state <= START_PARK;
            end else begin
              start_state <= START_DATA;
            end
          end
        end
        START_DATA: begin
          if (acc_rd_ready) begin
            start_state <= START_DATA_WAIT;
          end
        end
        // Wait again when a die joined or left the entry between the two reads
        START_DATA_WAIT: begin
          if (acc_rsp_valid) begin
            start_fail  <= 1'b0;
            start_state <= record_same ? START_DECIDE : START_PARK;
          end
        end
        START_PARK: start_state <= START_IDLE;
        START_DECIDE: start_state <= START_IDLE;
        default: start_state <= START_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start_take) begin
      start_context <= CONTEXT_W'(rebuild_context);
      start_desc    <= rebuild_desc;
    end else if (retry_take) begin
      start_context <= retry_context;
      start_desc    <= context_desc[retry_context];
    end
    if (start_state == START_LEVEL) begin
      start_page_base <= start_ppa.page - PAGE_W'(page_level(start_ppa.page));
    end
    if (start_state == START_DIVIDE) begin
      start_wordline <= WL_W'(PAGE_W'(start_page_base * INVERSE_OF_3));
    end
    if (stripe_info_valid) begin
      start_info <= stripe_info;
    end
    if (start_state == START_RECORD_WAIT && acc_rsp_valid) begin
      record <= acc_rsp;
    end
  end

  // Retry parked open-stripe rebuilds every 512 cycles, and at once when the
  // encoder waits to start a new stripe on a held entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting     <= '0;
      retry_due   <= '0;
      retry_timer <= '0;
      hold_wait_q <= 1'b0;
    end else begin
      retry_timer <= retry_timer + 1'b1;
      hold_wait_q <= acc_hold_wait;
      if (retry_timer == '1) begin
        retry_due <= retry_due | waiting;
      end
      if (acc_hold_wait && !hold_wait_q) begin
        retry_due <= retry_due | (waiting & acc_hold_valid);
      end
      if ((waiting & expired) != '0) begin
        retry_due <= retry_due | (waiting & expired);
      end
      if (start_state == START_PARK) begin
        waiting[start_context] <= 1'b1;
      end
      if (retry_take) begin
        waiting[retry_context]   <= 1'b0;
        retry_due[retry_context] <= 1'b0;
      end
    end
  end

  // Count the wait in retry periods. The limit is rounded up to whole periods,
  // so a rebuild fails between wait_limit and wait_limit + 1,024 cycles after
  // it first parked.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_periods <= '0;
      waited        <= '0;
      expired       <= '0;
      parked        <= '0;
    end else begin
      limit_periods <= PERIOD_W'((TIMER_W + 1)'(wait_limit) + (TIMER_W + 1)'((1 << RETRY_W) - 1) >> RETRY_W);
      for (int c = 0; c < CONTEXTS; c++) begin
        if (retry_timer == '1 && parked[c] && waited[c] != '1) begin
          waited[c] <= waited[c] + 1'b1;
        end
        if (retry_timer == '1 && parked[c] && waited[c] >= limit_periods) begin
          expired[c] <= 1'b1;
        end
        if (start_state == START_PARK && start_context == CONTEXT_W'(c)) begin
          parked[c] <= 1'b1;
        end
        if ((start_state == START_DECIDE && start_context == CONTEXT_W'(c))
            || (start_take && CONTEXT_W'(rebuild_context) == CONTEXT_W'(c))) begin
          waited[c]  <= '0;
          expired[c] <= 1'b0;
          parked[c]  <= 1'b0;
        end
      end
    end
  end

  // Hold the entry from the stripe query until the copy is taken or the
  // rebuild gives up on the open stripe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_hold_valid <= '0;
    end else begin
      if (start_state == START_CHECK) begin
        acc_hold_valid[start_context] <= start_info.open && !open_fail;
      end
      if (start_state == START_RECORD_WAIT && acc_rsp_valid && record_bad) begin
        acc_hold_valid[start_context] <= 1'b0;
      end
      if (start_state == START_DECIDE) begin
        acc_hold_valid[start_context] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_state == START_CHECK) begin
      acc_hold_key[start_context] <= hold_key;
    end
  end

  // Gather the accumulator beats into staging rows. Peer rows are held off
  // for the cycle in which a row is written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_row_valid <= 1'b0;
    end else begin
      acc_row_valid <= acc_beat_valid && acc_beat_index[1:0] == 2'(BEATS_PER_ROW - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (acc_beat_valid) begin
      acc_row_data[acc_beat_index[1:0]*DATA_W+:DATA_W] <= acc_beat_data;
      acc_row <= ROW_W'(acc_beat_index[4:2]);
    end
  end

  // Decision for the context
  assign decide_valid = start_state == START_DECIDE;
  assign decide_context = start_context;
  assign decide_fail = start_fail;
  assign decide_open = start_info.open;
  assign decide_peers = start_peers;
  assign decide_parity_die = DIE_IDX_W'(start_info.parity_die);
  assign acc_row_context = start_context;
  assign acc_tag_valid = start_state == START_DATA_WAIT && acc_rsp_valid;
  assign acc_tag = acc_rsp.tag;
  assign hold_peers = acc_beat_valid && acc_beat_index[1:0] == 2'(BEATS_PER_ROW - 1);

`ifndef SYNTHESIS
  hold_query :
  assert property (@(posedge clk) disable iff (!rst_n)
      stripe_query_valid && !stripe_query_ready |=> stripe_query_valid && $stable(
      stripe_query
  ));
  hold_acc_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_rd_valid && !acc_rd_ready |=> acc_rd_valid && $stable(
      acc_rd
  ));
  info_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      stripe_info_valid |-> start_state == START_WAIT);
  beats_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_beat_valid |-> start_state == START_DATA_WAIT);
  answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_rsp_valid |-> start_state == START_RECORD_WAIT || start_state == START_DATA_WAIT);
  start_free_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_take |-> !active[CONTEXT_W'(rebuild_context)]);
  parked_context_active :
  assert property (@(posedge clk) disable iff (!rst_n) (waiting & ~active) == '0);
  hold_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) (acc_hold_valid & ~active) == '0);
`endif

endmodule
