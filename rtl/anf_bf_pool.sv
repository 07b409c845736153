// Raw codeword pool, decoder loads and level-1 failure handoff

module anf_bf_pool
  import anf_pkg::*;
  import anf_ldpc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL,
    parameter int unsigned DECODERS = 2,
    localparam int unsigned ENTRY_W = (CFG.raw_pool_cw <= 1) ? 1 : $clog2(CFG.raw_pool_cw)
) (
    input logic clk,
    input logic rst_n,

    // Channel side
    input logic [CFG.channels-1:0] raw_desc_valid,
    output logic [CFG.channels-1:0] raw_desc_ready,
    input anf_cw_desc_t [CFG.channels-1:0] raw_desc,
    input logic [CFG.channels-1:0] raw_valid,
    output logic [CFG.channels-1:0] raw_ready,
    input anf_raw_beat_t [CFG.channels-1:0] raw,

    // Decoder side
    input logic [DECODERS-1:0] dec_load_ready,
    input logic [DECODERS-1:0] dec_decoding,
    input logic [DECODERS-1:0] dec_waiting,
    input logic [DECODERS-1:0][4:0] dec_iteration,
    input logic [DECODERS-1:0][ENTRY_W-1:0] dec_active_entry,
    output logic [DECODERS-1:0] load_valid,
    output logic [3:0] load_group,
    output logic [LDPC_GROUP_BITS-1:0] load_data,
    output logic [ENTRY_W-1:0] load_entry,
    output logic [DECODERS-1:0] syndrome_valid,
    output logic [LDPC_ROWS-1:0][LDPC_Z-1:0] load_syndrome,
    output logic [DECODERS-1:0] preempt,

    // Descriptor look-up and codeword completion from the output stage
    input logic [ENTRY_W-1:0] desc_entry,
    output anf_cw_desc_t desc,
    input logic done_valid,
    output logic done_ready,
    input logic [ENTRY_W-1:0] done_entry,
    input logic done_fail,
    input anf_dec_status_e done_status,
    input logic [4:0] done_iterations,
    input logic [ERRCNT_W-1:0] done_errors,

    // Level-1 failures to recovery
    output logic fail_valid,
    input logic fail_ready,
    output anf_l1_fail_t fail,
    output logic fail_row_valid,
    input logic fail_row_ready,
    output anf_raw_row_t fail_row
);

  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned ENTRIES = CFG.raw_pool_cw;
  localparam int unsigned GROUPS = LDPC_GROUPS;
  localparam int unsigned WORD_BEATS = LDPC_GROUP_BITS / PHY_W;
  localparam int unsigned WORD_BEAT_W = $clog2(WORD_BEATS);
  localparam int unsigned POOL_ADDR_W = $clog2(ENTRIES * GROUPS);
  localparam int unsigned DEC_W = (DECODERS <= 1) ? 1 : $clog2(DECODERS);
  localparam logic [4:0] PREEMPT_AFTER = 5'd8;

  typedef logic [ENTRY_W-1:0] entry_t;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_LOAD,
    RD_FAIL_HEAD,
    RD_FAIL_ROWS
  } reader_state_e;

  typedef struct packed {
    entry_t              entry;
    anf_dec_status_e     status;
    logic [4:0]          iterations;
    logic [ERRCNT_W-1:0] errors;
  } fail_item_t;

  // Free list, ready queue and failure queue
  logic                                                     init_done;
  entry_t                                                   init_entry;
  logic                                                     free_push;
  entry_t                                                   free_push_entry;
  logic                                                     free_out_valid;
  logic                                                     free_pop;
  entry_t                                                   free_head;
  logic                                                     free_in_ready;
  logic                                                     ready_push;
  entry_t                                                   ready_push_entry;
  logic                                                     ready_out_valid;
  logic                                                     ready_pop;
  entry_t                                                   ready_head;
  logic                                                     ready_in_ready;
  logic                                                     fail_push;
  fail_item_t                                               fail_push_item;
  logic                                                     fail_out_valid;
  logic                                                     fail_pop;
  fail_item_t                                               fail_head;
  logic                                                     fail_in_ready;

  // Per-channel assembly
  logic          [       CHANNELS-1:0]                      busy;
  entry_t        [       CHANNELS-1:0]                      fill_entry;
  logic          [       CHANNELS-1:0][    WORD_BEAT_W-1:0] fill_beat;
  logic          [       CHANNELS-1:0][                3:0] fill_group;
  logic          [       CHANNELS-1:0][LDPC_GROUP_BITS-1:0] assembly;
  logic          [       CHANNELS-1:0]                      pending;
  logic          [       CHANNELS-1:0][LDPC_GROUP_BITS-1:0] pending_data;
  logic          [       CHANNELS-1:0][                3:0] pending_group;
  entry_t        [       CHANNELS-1:0]                      pending_entry;
  logic          [       CHANNELS-1:0]                      word_done;
  logic          [       CHANNELS-1:0]                      raw_take;

  // Descriptor table and preemption marks
  anf_cw_desc_t                                             desc_table          [ENTRIES];
  logic          [        ENTRIES-1:0]                      preempted;

  // Pool memory write arbitration
  logic          [       CHANNELS-1:0]                      write_grant;
  logic                                                     pool_write;
  logic          [    POOL_ADDR_W-1:0]                      pool_write_addr;
  logic          [LDPC_GROUP_BITS-1:0]                      pool_write_data;
  logic                                                     fill_complete;
  entry_t                                                   fill_complete_entry;
  logic                                                     fill_raw_only;

  // Allocation arbitration
  logic          [       CHANNELS-1:0]                      alloc_grant;

  // Reader of the pool memory
  reader_state_e                                            reader;
  logic                                                     prefer_fail;
  logic          [                3:0]                      read_count;
  entry_t                                                   read_entry;
  logic          [          DEC_W-1:0]                      load_decoder;
  logic                                                     pool_read;
  logic          [    POOL_ADDR_W-1:0]                      pool_read_addr;
  logic          [LDPC_GROUP_BITS-1:0]                      pool_read_data;
  logic                                                     load_read_valid;
  logic          [                3:0]                      load_read_group;
  logic                                                     load_data_valid;
  logic          [          DEC_W-1:0]                      data_decoder;
  logic          [      LDPC_ROWS-1:0][         LDPC_Z-1:0] fold_update;
  logic                                                     syndrome_pending;
  logic          [          DEC_W-1:0]                      syndrome_decoder;
  logic                                                     start_load;
  logic                                                     start_fail;
  logic          [          DEC_W-1:0]                      start_decoder;
  logic                                                     any_load_ready;
  logic                                                     row_read;
  logic                                                     row_last;
  logic                                                     fail_free;

  // Preemption
  logic                                                     do_preempt;
  logic          [          DEC_W-1:0]                      preempt_decoder;

  function automatic logic [POOL_ADDR_W-1:0] pool_addr(entry_t entry, logic [3:0] group);
    return POOL_ADDR_W'(entry) * POOL_ADDR_W'(GROUPS) + POOL_ADDR_W'(group);
  endfunction

  // Fill the free list once after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done  <= 1'b0;
      init_entry <= '0;
    end else if (!init_done) begin
      init_entry <= init_entry + 1'b1;
      if (init_entry == entry_t'(ENTRIES - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  // Free an entry after its failure rows or after its result
  assign fail_free = fail_row_valid && fail_row_ready && row_last;
  assign done_ready = init_done && (done_fail ? !(fill_complete && fill_raw_only) : !fail_free);
  assign free_push = !init_done || fail_free || (done_valid && done_ready && !done_fail);
  assign free_push_entry = !init_done ? init_entry : (fail_free ? fail_head.entry : done_entry);

  /* verilator lint_off PINCONNECTEMPTY */
  anf_fifo #(
      .T    (entry_t),
      .DEPTH(ENTRIES)
  ) free_list (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_push),
      .in_ready (free_in_ready),
      .in_data  (free_push_entry),
      .out_valid(free_out_valid),
      .out_ready(free_pop),
      .out_data (free_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Grant one descriptor a cycle, lowest channel first
  always_comb begin
    alloc_grant = '0;
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (raw_desc_valid[c] && !busy[c]) begin
        alloc_grant = '0;
        alloc_grant[c] = 1'b1;
      end
    end
  end

  assign raw_desc_ready = (init_done && free_out_valid) ? (alloc_grant & ~busy) : '0;
  assign free_pop       = |(raw_desc_valid & raw_desc_ready);

  // Stall a channel only when its finished word still waits for the memory
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      word_done[c] = fill_beat[c] == WORD_BEAT_W'(WORD_BEATS - 1);
      raw_ready[c] = busy[c] && !(word_done[c] && pending[c] && !write_grant[c]);
      raw_take[c]  = raw_valid[c] && raw_ready[c];
    end
  end

  // Pick one finished word for the memory, lowest channel first
  always_comb begin
    write_grant = '0;
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (pending[c]) begin
        write_grant = '0;
        write_grant[c] = 1'b1;
      end
    end
  end

  always_comb begin
    pool_write          = 1'b0;
    pool_write_addr     = '0;
    pool_write_data     = '0;
    fill_complete       = 1'b0;
    fill_complete_entry = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (write_grant[c]) begin
        pool_write          = 1'b1;
        pool_write_addr     = pool_addr(pending_entry[c], pending_group[c]);
        pool_write_data     = pending_data[c];
        fill_complete       = pending_group[c] == 4'(GROUPS - 1);
        fill_complete_entry = pending_entry[c];
      end
    end
  end

  assign fill_raw_only = desc_table[fill_complete_entry].raw_only;

  // Channel fill state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy       <= '0;
      fill_beat  <= '0;
      fill_group <= '0;
      pending    <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (write_grant[c]) begin
          pending[c] <= 1'b0;
        end
        if (raw_desc_valid[c] && raw_desc_ready[c]) begin
          busy[c]       <= 1'b1;
          fill_beat[c]  <= '0;
          fill_group[c] <= '0;
        end
        if (raw_take[c]) begin
          fill_beat[c] <= fill_beat[c] + 1'b1;
          if (word_done[c]) begin
            pending[c]    <= 1'b1;
            fill_group[c] <= fill_group[c] + 4'd1;
            if (fill_group[c] == 4'(GROUPS - 1)) begin
              busy[c] <= 1'b0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (raw_desc_valid[c] && raw_desc_ready[c]) begin
        fill_entry[c] <= free_head;
      end
      if (raw_take[c]) begin
        assembly[c][fill_beat[c]*PHY_W+:PHY_W] <= raw[c].data;
        if (word_done[c]) begin
          pending_data[c]  <= {raw[c].data, assembly[c][LDPC_GROUP_BITS-PHY_W-1:0]};
          pending_group[c] <= fill_group[c];
          pending_entry[c] <= fill_entry[c];
        end
      end
    end
  end

  // Descriptor table
  always_ff @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (raw_desc_valid[c] && raw_desc_ready[c]) begin
        desc_table[free_head] <= raw_desc[c];
      end
    end
  end

  assign desc = desc_table[desc_entry];

  // Pool memory
  anf_ram_1r1w #(
      .WIDTH(LDPC_GROUP_BITS),
      .DEPTH(ENTRIES * GROUPS)
  ) memory (
      .clk       (clk),
      .write     (pool_write),
      .write_addr(pool_write_addr),
      .write_data(pool_write_data),
      .read      (pool_read),
      .read_addr (pool_read_addr),
      .read_data (pool_read_data)
  );

  // Load an idle decoder first, else the one with the shorter decode so far
  always_comb begin
    any_load_ready = |dec_load_ready;
    start_decoder  = '0;
    for (int d = DECODERS - 1; d >= 0; d--) begin
      if (dec_load_ready[d]) begin
        start_decoder = DEC_W'(d);
      end
    end
    for (int d = DECODERS - 1; d >= 0; d--) begin
      if (dec_load_ready[d] && (!dec_decoding[d] || (dec_decoding[start_decoder]
          && dec_iteration[d] < dec_iteration[start_decoder]))) begin
        start_decoder = DEC_W'(d);
      end
    end
  end

  // Loads and failure streams share the read port, taking turns when both wait
  assign start_load = reader == RD_IDLE && ready_out_valid && any_load_ready
      && !(fail_out_valid && prefer_fail);
  assign start_fail = reader == RD_IDLE && fail_out_valid && !start_load;
  assign ready_pop = start_load;

  // Preempt a long decode once when a codeword waits in its spare bank
  always_comb begin
    do_preempt      = 1'b0;
    preempt_decoder = '0;
    for (int d = DECODERS - 1; d >= 0; d--) begin
      if (dec_decoding[d] && dec_waiting[d] && dec_iteration[d] >= PREEMPT_AFTER
          && !preempted[dec_active_entry[d]]) begin
        do_preempt      = 1'b1;
        preempt_decoder = DEC_W'(d);
      end
    end
    do_preempt = do_preempt && !(fill_complete && !fill_raw_only);
  end

  always_comb begin
    preempt = '0;
    preempt[preempt_decoder] = do_preempt;
  end

  assign ready_push = (fill_complete && !fill_raw_only) || do_preempt;
  assign ready_push_entry = (fill_complete && !fill_raw_only) ? fill_complete_entry
      : dec_active_entry[preempt_decoder];

  /* verilator lint_off PINCONNECTEMPTY */
  anf_fifo #(
      .T    (entry_t),
      .DEPTH(ENTRIES)
  ) ready_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ready_push),
      .in_ready (ready_in_ready),
      .in_data  (ready_push_entry),
      .out_valid(ready_out_valid),
      .out_ready(ready_pop),
      .out_data (ready_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Queue failures for their rows, raw-only reads straight from the fill
  always_comb begin
    fail_push = 1'b0;
    fail_push_item = '0;
    if (fill_complete && fill_raw_only) begin
      fail_push                 = 1'b1;
      fail_push_item.entry      = fill_complete_entry;
      fail_push_item.status     = DEC_FAIL;
      fail_push_item.iterations = '0;
      fail_push_item.errors     = '0;
    end else if (done_valid && done_ready && done_fail) begin
      fail_push                 = 1'b1;
      fail_push_item.entry      = done_entry;
      fail_push_item.status     = done_status;
      fail_push_item.iterations = done_iterations;
      fail_push_item.errors     = done_errors;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  anf_fifo #(
      .T    (fail_item_t),
      .DEPTH(ENTRIES)
  ) fail_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fail_push),
      .in_ready (fail_in_ready),
      .in_data  (fail_push_item),
      .out_valid(fail_out_valid),
      .out_ready(fail_pop),
      .out_data (fail_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign fail_pop = fail_free;

  // Preemption marks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preempted <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (raw_desc_valid[c] && raw_desc_ready[c]) begin
          preempted[free_head] <= 1'b0;
        end
      end
      if (do_preempt) begin
        preempted[dec_active_entry[preempt_decoder]] <= 1'b1;
      end
    end
  end

  // Read nine groups into a decoder, or a failure header and its nine rows
  assign row_read = reader == RD_FAIL_ROWS && read_count != 4'(GROUPS)
      && (!fail_row_valid || fail_row_ready);
  assign pool_read = (reader == RD_LOAD) || row_read;
  assign pool_read_addr = pool_addr(reader == RD_LOAD ? read_entry : fail_head.entry, read_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader          <= RD_IDLE;
      prefer_fail     <= 1'b0;
      read_count      <= '0;
      read_entry      <= '0;
      load_decoder    <= '0;
      load_read_valid <= 1'b0;
      fail_row_valid  <= 1'b0;
      row_last        <= 1'b0;
    end else begin
      load_read_valid <= reader == RD_LOAD;
      case (reader)
        RD_IDLE: begin
          read_count <= '0;
          if (start_load) begin
            reader       <= RD_LOAD;
            prefer_fail  <= 1'b1;
            read_entry   <= ready_head;
            load_decoder <= start_decoder;
          end else if (start_fail) begin
            reader      <= RD_FAIL_HEAD;
            prefer_fail <= 1'b0;
          end
        end
        RD_LOAD: begin
          read_count <= read_count + 4'd1;
          if (read_count == 4'(GROUPS - 1)) begin
            reader <= RD_IDLE;
          end
        end
        RD_FAIL_HEAD: begin
          if (fail_ready) begin
            reader <= RD_FAIL_ROWS;
          end
        end
        RD_FAIL_ROWS: begin
          if (fail_free) begin
            reader <= RD_IDLE;
          end
        end
        default: reader <= RD_IDLE;
      endcase

      // Rows come straight from the memory output, which holds between reads
      if (row_read) begin
        read_count     <= read_count + 4'd1;
        fail_row_valid <= 1'b1;
        row_last       <= read_count == 4'(GROUPS - 1);
      end else if (fail_row_valid && fail_row_ready) begin
        fail_row_valid <= 1'b0;
      end
    end
  end

  assign fail_valid      = reader == RD_FAIL_HEAD;
  assign fail.desc       = desc_table[fail_head.entry];
  assign fail.status     = fail_head.status;
  assign fail.iterations = fail_head.iterations;
  assign fail.errors     = fail_head.errors;
  assign fail_row.data   = pool_read_data;
  assign fail_row.last   = row_last;

  // Register the loaded group, then fold it into the load syndrome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_data_valid  <= 1'b0;
      syndrome_pending <= 1'b0;
    end else begin
      load_data_valid  <= load_read_valid;
      syndrome_pending <= load_data_valid && load_group == 4'(GROUPS - 1);
    end
  end

  always_ff @(posedge clk) begin
    load_read_group <= read_count;
    data_decoder    <= load_decoder;
    if (reader == RD_IDLE && start_load) begin
      load_entry <= ready_head;
    end
    if (load_read_valid) begin
      load_group <= load_read_group;
      load_data  <= pool_read_data;
    end
    if (load_data_valid) begin
      load_syndrome <= (load_group == '0) ? fold_update : load_syndrome ^ fold_update;
    end
    syndrome_decoder <= data_decoder;
  end

  anf_bf_fold fold (
      .group   (load_group),
      .bits    (load_data),
      .syndrome(fold_update)
  );

  always_comb begin
    load_valid = '0;
    load_valid[data_decoder] = load_data_valid;
    syndrome_valid = '0;
    syndrome_valid[syndrome_decoder] = syndrome_pending;
  end

`ifndef SYNTHESIS
  free_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> free_in_ready);
  ready_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) ready_push |-> ready_in_ready);
  fail_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) fail_push |-> fail_in_ready);
  one_allocation :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(raw_desc_valid & raw_desc_ready));
  load_to_ready :
  assert property (@(posedge clk) disable iff (!rst_n) start_load |-> dec_load_ready[start_decoder]);
  hold_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_valid && !fail_ready |=> fail_valid && $stable(
      fail
  ));
  hold_fail_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_row_valid && !fail_row_ready |=> fail_row_valid && $stable(
      fail_row
  ));
  rows_after_header :
  assert property (@(posedge clk) disable iff (!rst_n) fail_row_valid |-> reader == RD_FAIL_ROWS);

  for (genvar c = 0; c < CHANNELS; c++) begin : g_check
    hold_desc :
    assert property (@(posedge clk) disable iff (!rst_n)
        raw_desc_valid[c] && !raw_desc_ready[c] |=> raw_desc_valid[c]);
    last_on_final_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        raw_take[c] |-> raw[c].last == (word_done[c] && fill_group[c] == 4'(GROUPS - 1)));
  end
`endif

endmodule
