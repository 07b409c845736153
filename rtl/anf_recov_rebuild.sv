// Stripe rebuild

module anf_recov_rebuild
  import anf_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,

    // Longest wait of an open-stripe rebuild for peer programs
    input logic [TIMER_W-1:0] wait_limit,

    // Rebuild requests and their end. Context numbers fill only the low bits.
    input  logic                       rebuild_valid,
    output logic                       rebuild_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [RECOV_W-1:0] rebuild_context,
    /* verilator lint_on UNUSEDSIGNAL */
    input  anf_cw_desc_t               rebuild_desc,
    output logic                       rebuild_end_valid,
    input  logic                       rebuild_end_ready,
    output logic         [RECOV_W-1:0] rebuild_end_context,

    // Peers that failed level 1, known by context and die
    input  logic         peer_fail_valid,
    output logic         peer_fail_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  anf_cw_desc_t peer_fail,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         peer_fail_timeout,

    // Stripe record
    output logic              stripe_query_valid,
    input  logic              stripe_query_ready,
    output anf_stripe_query_t stripe_query,
    input  logic              stripe_info_valid,
    input  anf_stripe_info_t  stripe_info,

    // Stream accumulators, the parity term of an open stripe
    output logic acc_rd_valid,
    input logic acc_rd_ready,
    output anf_acc_rd_t acc_rd,
    input logic acc_beat_valid,
    input logic [4:0] acc_beat_index,
    input logic [DATA_W-1:0] acc_beat_data,
    input logic acc_rsp_valid,
    input anf_acc_rsp_t acc_rsp,
    output logic [CFG.recov_contexts-1:0] acc_hold_valid,
    output logic [CFG.recov_contexts-1:0][1+CW_POS_W:0] acc_hold_key,
    input logic acc_hold_wait,

    // Recovery reads, merged with those of anf_recov
    input  logic            other_read_valid,
    output logic            other_read_ready,
    input  anf_recov_read_t other_read,
    output logic            read_valid,
    input  logic            read_ready,
    output anf_recov_read_t read,

    // Codewords of the contexts in rebuild, for steering their peer rows
    output logic [CFG.recov_contexts-1:0]                 claim_valid,
    output logic [CFG.recov_contexts-1:0][STG_SLOT_W+1:0] claim_key,

    // Decoded peers. Only the row, data, owner, status and tag are needed.
    input  logic                         peer_wr_valid,
    output logic                         peer_wr_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  anf_stg_wr_t                  peer_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [RECOV_W-1:0] peer_wr_context,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         peer_result_valid,
    output logic                         peer_result_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  anf_cw_result_t               peer_result,
    /* verilator lint_on UNUSEDSIGNAL */

    // Rebuilt codewords to staging
    output logic           stg_wr_valid,
    input  logic           stg_wr_ready,
    output anf_stg_wr_t    stg_wr,
    output logic           result_valid,
    input  logic           result_ready,
    output anf_cw_result_t result,

    // Counters
    output logic rebuild_attempt,
    output logic rebuild_success
);

  localparam int unsigned CONTEXTS = CFG.recov_contexts;
  localparam int unsigned CONTEXT_W = (CONTEXTS <= 1) ? 1 : $clog2(CONTEXTS);
  localparam int unsigned DIES = CFG.channels * CFG.ces;
  localparam int unsigned DIE_IDX_W = $clog2(DIES);
  localparam int unsigned COUNT_W = $clog2(DIES + 1);
  localparam int unsigned ROWS = STG_ROWS_PER_CW;
  localparam int unsigned ROW_W = $clog2(ROWS);


  // Contexts
  logic            [       CONTEXTS-1:0]                active;
  logic            [       CONTEXTS-1:0]                decided;
  logic            [       CONTEXTS-1:0]                failed;
  anf_cw_desc_t    [       CONTEXTS-1:0]                context_desc;
  logic            [       CONTEXTS-1:0][DIE_IDX_W-1:0] parity_die;
  logic            [       CONTEXTS-1:0][     DIES-1:0] to_read;
  logic            [       CONTEXTS-1:0][     DIES-1:0] to_retry;
  logic            [       CONTEXTS-1:0]                retry_busy;
  logic            [       CONTEXTS-1:0][  COUNT_W-1:0] outstanding;
  logic            [       CONTEXTS-1:0][     ROWS-1:0] row_seen;
  anf_tag_t        [       CONTEXTS-1:0]                tag_sum;
  logic            [       CONTEXTS-1:0]                finished;

  // Start and accumulator rows
  logic                                                 start_take;
  logic                                                 decide_valid;
  logic            [      CONTEXT_W-1:0]                decide_context;
  logic                                                 decide_fail;
  logic                                                 decide_open;
  logic            [           DIES-1:0]                decide_peers;
  logic            [      DIE_IDX_W-1:0]                decide_parity_die;
  logic                                                 acc_row_valid;
  logic            [      CONTEXT_W-1:0]                acc_row_context;
  logic            [          ROW_W-1:0]                acc_row;
  logic            [      STG_ROW_W-1:0]                acc_row_data;
  logic                                                 acc_tag_valid;
  anf_tag_t                                             acc_tag;
  logic                                                 hold_peers;
  logic                                                 peer_take;
  // Descriptor and address copies are read a field at a time
  /* verilator lint_off UNUSEDSIGNAL */
  anf_ppa_t                                             issue_ppa;
  anf_ppa_t                                             fail_ppa;
  /* verilator lint_on UNUSEDSIGNAL */

  // Peer reads
  logic            [       CONTEXTS-1:0]                issue_request;
  logic            [      CONTEXT_W-1:0]                issue_choice;
  logic            [      CONTEXT_W-1:0]                issue_last;
  logic                                                 pick_take;
  logic                                                 pick_valid;
  logic            [      CONTEXT_W-1:0]                issue_context;
  logic                                                 issue_retry;
  logic            [           DIES-1:0]                issue_mask;
  logic            [      DIE_IDX_W-1:0]                issue_die;
  logic                                                 issue_load;
  logic                                                 peer_read_valid;
  anf_recov_read_t                                      peer_read;
  logic                                                 merge_load;
  logic                                                 merge_pick_other;
  logic                                                 merge_last_other;

  // Peer intake
  logic            [      CONTEXT_W-1:0]                row_context;
  logic            [      CONTEXT_W-1:0]                result_context;
  logic            [      CONTEXT_W-1:0]                fail_context;
  logic                                                 fold_valid;
  logic            [      CONTEXT_W-1:0]                fold_context;
  logic            [          ROW_W-1:0]                fold_row;
  logic                                                 fold_first;
  logic            [      STG_ROW_W-1:0]                fold_data;

  // Accumulator
  logic                                                 sum_write;
  logic            [CONTEXT_W+ROW_W-1:0]                sum_write_addr;
  logic            [      STG_ROW_W-1:0]                sum_write_data;
  logic                                                 sum_read;
  logic            [CONTEXT_W+ROW_W-1:0]                sum_read_addr;
  logic            [      STG_ROW_W-1:0]                sum_read_data;

  // Finish
  logic                                                 finish_read;
  logic            [CONTEXT_W+ROW_W-1:0]                finish_read_addr;

  function automatic logic [DIE_IDX_W-1:0] lowest(logic [DIES-1:0] mask);
    logic [DIE_IDX_W-1:0] found;
    found = '0;
    for (int i = DIES - 1; i >= 0; i--) begin
      if (mask[i]) begin
        found = DIE_IDX_W'(i);
      end
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Start: find the stripe, its peers and for an open stripe its accumulator entry
  // ---------------------------------------------------------------------------

  anf_recov_rebuild_start #(
      .CFG(CFG)
  ) u_start (
      .clk               (clk),
      .rst_n             (rst_n),
      .wait_limit        (wait_limit),
      .rebuild_valid     (rebuild_valid),
      .rebuild_ready     (rebuild_ready),
      .rebuild_context   (rebuild_context),
      .rebuild_desc      (rebuild_desc),
      .rebuild_attempt   (rebuild_attempt),
      .active            (active),
      .context_desc      (context_desc),
      .stripe_query_valid(stripe_query_valid),
      .stripe_query_ready(stripe_query_ready),
      .stripe_query      (stripe_query),
      .stripe_info_valid (stripe_info_valid),
      .stripe_info       (stripe_info),
      .acc_rd_valid      (acc_rd_valid),
      .acc_rd_ready      (acc_rd_ready),
      .acc_rd            (acc_rd),
      .acc_beat_valid    (acc_beat_valid),
      .acc_beat_index    (acc_beat_index),
      .acc_beat_data     (acc_beat_data),
      .acc_rsp_valid     (acc_rsp_valid),
      .acc_rsp           (acc_rsp),
      .acc_hold_valid    (acc_hold_valid),
      .acc_hold_key      (acc_hold_key),
      .acc_hold_wait     (acc_hold_wait),
      .start_take        (start_take),
      .decide_valid      (decide_valid),
      .decide_context    (decide_context),
      .decide_fail       (decide_fail),
      .decide_open       (decide_open),
      .decide_peers      (decide_peers),
      .decide_parity_die (decide_parity_die),
      .acc_row_valid     (acc_row_valid),
      .acc_row_context   (acc_row_context),
      .acc_row           (acc_row),
      .acc_row_data      (acc_row_data),
      .acc_tag_valid     (acc_tag_valid),
      .acc_tag           (acc_tag),
      .hold_peers        (hold_peers)
  );

  // ---------------------------------------------------------------------------
  // Peer reads: level 1 in ascending die order, then level-2 re-reads one at a time
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      issue_request[c] = active[c] && decided[c] && !failed[c]
          && (to_read[c] != '0 || (to_retry[c] != '0 && !retry_busy[c]));
    end
  end

  // Pick a context in turn, then its die a cycle later. A pick whose context
  // has failed meanwhile finds an empty mask and is dropped.
  always_comb begin
    issue_choice = issue_last;
    for (int step = CONTEXTS; step >= 1; step--) begin
      int unsigned candidate;
      candidate = int'(issue_last) + step;
      if (candidate >= CONTEXTS) begin
        candidate = candidate - CONTEXTS;
      end
      if (issue_request[candidate]) begin
        issue_choice = CONTEXT_W'(candidate);
      end
    end
    pick_take = !pick_valid && |issue_request;
    issue_mask = issue_retry ? to_retry[issue_context] : to_read[issue_context];
    issue_die = lowest(issue_mask);
    issue_load = pick_valid && issue_mask != '0 && !failed[issue_context]
        && (!peer_read_valid || (merge_load && !merge_pick_other));
  end

  assign issue_ppa = anf_ppa_t'(context_desc[issue_context].ppa);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_last      <= CONTEXT_W'(CONTEXTS - 1);
      pick_valid      <= 1'b0;
      issue_context   <= '0;
      issue_retry     <= 1'b0;
      peer_read_valid <= 1'b0;
    end else begin
      if (pick_take) begin
        issue_last    <= issue_choice;
        pick_valid    <= 1'b1;
        issue_context <= issue_choice;
        issue_retry   <= to_retry[issue_choice] != '0 && !retry_busy[issue_choice];
      end
      if (pick_valid && (issue_load || issue_mask == '0 || failed[issue_context])) begin
        pick_valid <= 1'b0;
      end
      if (merge_load && !merge_pick_other) begin
        peer_read_valid <= 1'b0;
      end
      if (issue_load) begin
        peer_read_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_load) begin
      peer_read.desc <= context_desc[issue_context];
      peer_read.desc.rclass <= RC_RECOV;
      peer_read.desc.owner <= OWNER_W'(issue_context);
      peer_read.desc.ppa <= PPA_W'({
        issue_ppa.block, issue_ppa.page, issue_ppa.plane, issue_ppa.slot, DIE_W'(issue_die)
      });
      peer_read.desc.parity <= issue_die == parity_die[issue_context];
      peer_read.desc.raw_only <= issue_retry;
      peer_read.desc.peer <= 1'b1;
      peer_read.offset_valid <= 1'b0;
      peer_read.offset <= '0;
    end
  end

  // Merge with the reads of anf_recov in turn
  always_comb begin
    merge_pick_other = other_read_valid && (!peer_read_valid || !merge_last_other);
    merge_load = (peer_read_valid || other_read_valid) && (!read_valid || read_ready);
    other_read_ready = merge_load && merge_pick_other;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid       <= 1'b0;
      merge_last_other <= 1'b0;
    end else begin
      if (read_valid && read_ready) begin
        read_valid <= 1'b0;
      end
      if (merge_load) begin
        read_valid       <= 1'b1;
        merge_last_other <= merge_pick_other;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (merge_load) begin
      read <= merge_pick_other ? other_read : peer_read;
    end
  end

  // ---------------------------------------------------------------------------
  // Peer intake: fold rows into the accumulator, count results
  // ---------------------------------------------------------------------------

  assign peer_wr_ready = !hold_peers;
  assign peer_take = peer_wr_valid && peer_wr_ready;
  assign peer_result_ready = 1'b1;
  assign peer_fail_ready = 1'b1;
  assign row_context = CONTEXT_W'(peer_wr_context);
  assign result_context = CONTEXT_W'(peer_result.desc.owner);
  assign fail_context = CONTEXT_W'(peer_fail.owner);
  assign fail_ppa = anf_ppa_t'(peer_fail.ppa);

  // The first row a peer brings to an empty position is stored as it is, so no
  // context has to be cleared before its rebuild
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_valid <= 1'b0;
    end else begin
      fold_valid <= peer_take;
    end
  end

  always_ff @(posedge clk) begin
    if (peer_take) begin
      fold_context <= row_context;
      fold_row     <= peer_wr.row;
      fold_first   <= !row_seen[row_context][peer_wr.row];
      fold_data    <= peer_wr.data;
    end
  end

  // An accumulator row is the first row of its position
  assign sum_write = fold_valid || acc_row_valid;
  assign sum_write_addr = acc_row_valid ? {acc_row_context, acc_row} : {fold_context, fold_row};
  assign sum_write_data = acc_row_valid ? acc_row_data
      : fold_first ? fold_data : fold_data ^ sum_read_data;

  // Peer rows take the read port first, the finish waits for a free cycle
  assign sum_read = peer_take || finish_read;
  assign sum_read_addr = peer_take ? {row_context, peer_wr.row} : finish_read_addr;

  anf_ram_1r1w #(
      .WIDTH(STG_ROW_W),
      .DEPTH(CONTEXTS * ROWS)
  ) sums (
      .clk       (clk),
      .write     (sum_write),
      .write_addr(sum_write_addr),
      .write_data(sum_write_data),
      .read      (sum_read),
      .read_addr (sum_read_addr),
      .read_data (sum_read_data)
  );

  // ---------------------------------------------------------------------------
  // Context state
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      finished[c] = active[c] && decided[c] && outstanding[c] == '0
          && (failed[c] || (to_read[c] == '0 && to_retry[c] == '0))
          && !(fold_valid && fold_context == CONTEXT_W'(c));
      claim_valid[c] = active[c];
      claim_key[c] = {context_desc[c].stg_slot, context_desc[c].cw_index};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active      <= '0;
      decided     <= '0;
      failed      <= '0;
      to_read     <= '0;
      to_retry    <= '0;
      retry_busy  <= '0;
      outstanding <= '0;
      row_seen    <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        logic up;
        logic down_result;
        logic down_fail;
        up = issue_load && issue_context == CONTEXT_W'(c);
        down_result = peer_result_valid && result_context == CONTEXT_W'(c);
        down_fail = peer_fail_valid && fail_context == CONTEXT_W'(c);
        outstanding[c] <= outstanding[c] + COUNT_W'(up) - COUNT_W'(down_result)
            - COUNT_W'(down_fail);

        if (up) begin
          if (issue_retry) begin
            to_retry[c][issue_die] <= 1'b0;
            retry_busy[c]          <= 1'b1;
          end else begin
            to_read[c][issue_die] <= 1'b0;
          end
        end
        if (down_fail && !failed[c] && !peer_fail_timeout) begin
          to_retry[c][DIE_IDX_W'(fail_ppa.die)] <= 1'b1;
        end
        if ((down_result && peer_result.desc.raw_only)
            || (down_fail && peer_fail_timeout && peer_fail.raw_only)) begin
          retry_busy[c] <= 1'b0;
        end
        if (peer_take && row_context == CONTEXT_W'(c)) begin
          row_seen[c][peer_wr.row] <= 1'b1;
        end
        if (acc_row_valid && acc_row_context == CONTEXT_W'(c)) begin
          row_seen[c][acc_row] <= 1'b1;
        end

        // Stop reading once a peer has failed both levels or timed out, which is not retried
        if ((down_result && peer_result.status != DEC_OK) || (down_fail && peer_fail_timeout)) begin
          failed[c]   <= 1'b1;
          to_read[c]  <= '0;
          to_retry[c] <= '0;
        end

        if (start_take && CONTEXT_W'(rebuild_context) == CONTEXT_W'(c)) begin
          active[c]     <= 1'b1;
          decided[c]    <= 1'b0;
          failed[c]     <= 1'b0;
          to_read[c]    <= '0;
          to_retry[c]   <= '0;
          retry_busy[c] <= 1'b0;
          row_seen[c]   <= '0;
        end
        if (decide_valid && decide_context == CONTEXT_W'(c)) begin
          decided[c]  <= 1'b1;
          failed[c]   <= decide_fail;
          to_read[c]  <= decide_fail ? '0 : decide_peers;
          row_seen[c] <= decide_open ? row_seen[c] : '0;
        end
        if (rebuild_end_valid && rebuild_end_ready && CONTEXT_W'(rebuild_end_context) == CONTEXT_W'(c)) begin
          active[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (peer_result_valid && result_context == CONTEXT_W'(c) && peer_result.status == DEC_OK) begin
        tag_sum[c] <= tag_sum[c] ^ peer_result.tag;
      end
      if (start_take && CONTEXT_W'(rebuild_context) == CONTEXT_W'(c)) begin
        context_desc[c] <= rebuild_desc;
        tag_sum[c]      <= '0;
      end
      if (acc_tag_valid && acc_row_context == CONTEXT_W'(c)) begin
        tag_sum[c] <= acc_tag;
      end
      if (decide_valid && !decide_open && decide_context == CONTEXT_W'(c)) begin
        tag_sum[c] <= '0;
      end
      if (decide_valid && decide_context == CONTEXT_W'(c)) begin
        parity_die[c] <= decide_parity_die;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Finish: check the rebuilt codeword, then pass it to staging
  // ---------------------------------------------------------------------------

  anf_recov_rebuild_finish #(
      .CFG(CFG)
  ) u_finish (
      .clk                (clk),
      .rst_n              (rst_n),
      .finished           (finished),
      .failed             (failed),
      .context_desc       (context_desc),
      .tag_sum            (tag_sum),
      .peer_wr_valid      (peer_wr_valid),
      .sum_read           (finish_read),
      .sum_read_addr      (finish_read_addr),
      .sum_read_data      (sum_read_data),
      .stg_wr_valid       (stg_wr_valid),
      .stg_wr_ready       (stg_wr_ready),
      .stg_wr             (stg_wr),
      .result_valid       (result_valid),
      .result_ready       (result_ready),
      .result             (result),
      .rebuild_end_valid  (rebuild_end_valid),
      .rebuild_end_ready  (rebuild_end_ready),
      .rebuild_end_context(rebuild_end_context),
      .rebuild_success    (rebuild_success)
  );

`ifndef SYNTHESIS
  hold_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !read_ready |=> read_valid && $stable(
      read
  ));
  acc_row_alone :
  assert property (@(posedge clk) disable iff (!rst_n) acc_row_valid |-> !fold_valid);
  peer_row_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      peer_wr_valid |-> active[row_context] && outstanding[row_context] != '0);
  peer_result_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      peer_result_valid |-> active[result_context] && outstanding[result_context] != '0);
  peer_fail_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      peer_fail_valid |-> active[fail_context] && outstanding[fail_context] != '0);
`endif

endmodule
