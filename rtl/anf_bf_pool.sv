// Raw codeword pool and decoder dispatch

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
    input logic [DECODERS-1:0] dec_idle,
    input logic [DECODERS-1:0] dec_decoding,
    input logic [DECODERS-1:0][4:0] dec_iteration,
    output logic [DECODERS-1:0] load_valid,
    output logic [3:0] load_group,
    output logic [LDPC_GROUP_BITS-1:0] load_data,
    output logic [DECODERS-1:0] preempt,
    output logic [DECODERS-1:0][ENTRY_W-1:0] dec_entry,

    // Descriptor look-up and release from the output stage
    input logic [ENTRY_W-1:0] desc_entry,
    output anf_cw_desc_t desc,
    input logic free_valid,
    input logic [ENTRY_W-1:0] free_entry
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

  // Free list and ready queue
  logic                                                    init_done;
  entry_t                                                  init_entry;
  logic                                                    free_push;
  entry_t                                                  free_push_entry;
  logic                                                    free_out_valid;
  logic                                                    free_pop;
  entry_t                                                  free_head;
  logic                                                    ready_push;
  entry_t                                                  ready_push_entry;
  logic                                                    ready_out_valid;
  logic                                                    ready_pop;
  entry_t                                                  ready_head;
  logic                                                    ready_in_ready;
  logic                                                    free_in_ready;

  // Per-channel assembly
  logic         [       CHANNELS-1:0]                      busy;
  entry_t       [       CHANNELS-1:0]                      fill_entry;
  logic         [       CHANNELS-1:0][    WORD_BEAT_W-1:0] fill_beat;
  logic         [       CHANNELS-1:0][                3:0] fill_group;
  logic         [       CHANNELS-1:0][LDPC_GROUP_BITS-1:0] assembly;
  logic         [       CHANNELS-1:0]                      pending;
  logic         [       CHANNELS-1:0][LDPC_GROUP_BITS-1:0] pending_data;
  logic         [       CHANNELS-1:0][                3:0] pending_group;
  entry_t       [       CHANNELS-1:0]                      pending_entry;
  logic         [       CHANNELS-1:0]                      word_done;
  logic         [       CHANNELS-1:0]                      raw_take;

  // Descriptor table and preemption marks
  anf_cw_desc_t                                            desc_table          [ENTRIES];
  logic         [        ENTRIES-1:0]                      preempted;

  // Pool memory write arbitration
  logic         [       CHANNELS-1:0]                      write_grant;
  logic                                                    pool_write;
  logic         [    POOL_ADDR_W-1:0]                      pool_write_addr;
  logic         [LDPC_GROUP_BITS-1:0]                      pool_write_data;
  logic                                                    fill_complete;
  entry_t                                                  fill_complete_entry;

  // Allocation arbitration
  logic         [       CHANNELS-1:0]                      alloc_grant;

  // Load sequencing
  logic                                                    loading;
  logic         [                3:0]                      load_count;
  entry_t                                                  load_entry;
  logic         [          DEC_W-1:0]                      load_decoder;
  logic                                                    read_valid;
  logic         [                3:0]                      read_group;
  logic         [          DEC_W-1:0]                      read_decoder;
  logic                                                    start_load;
  logic         [          DEC_W-1:0]                      start_decoder;
  logic                                                    any_idle;
  logic                                                    do_preempt;
  logic         [          DEC_W-1:0]                      preempt_decoder;
  logic         [    POOL_ADDR_W-1:0]                      pool_read_addr;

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

  assign free_push       = !init_done || free_valid;
  assign free_push_entry = init_done ? free_entry : init_entry;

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
  assign pool_read_addr = pool_addr(load_entry, load_count);

  anf_ram_1r1w #(
      .WIDTH(LDPC_GROUP_BITS),
      .DEPTH(ENTRIES * GROUPS)
  ) memory (
      .clk       (clk),
      .write     (pool_write),
      .write_addr(pool_write_addr),
      .write_data(pool_write_data),
      .read      (loading),
      .read_addr (pool_read_addr),
      .read_data (load_data)
  );

  // Pick a decoder for the head of the ready queue
  always_comb begin
    any_idle      = |dec_idle;
    start_decoder = '0;
    for (int d = DECODERS - 1; d >= 0; d--) begin
      if (dec_idle[d]) begin
        start_decoder = DEC_W'(d);
      end
    end
    start_load = ready_out_valid && !loading && any_idle;
  end

  // Preempt a long decode once when a codeword waits and no decoder is free
  always_comb begin
    do_preempt      = 1'b0;
    preempt_decoder = '0;
    for (int d = DECODERS - 1; d >= 0; d--) begin
      if (dec_decoding[d] && dec_iteration[d] >= PREEMPT_AFTER && !preempted[dec_entry[d]]) begin
        do_preempt      = 1'b1;
        preempt_decoder = DEC_W'(d);
      end
    end
    do_preempt = do_preempt && ready_out_valid && !loading && !any_idle && !fill_complete;
  end

  always_comb begin
    preempt = '0;
    preempt[preempt_decoder] = do_preempt;
  end

  assign ready_pop        = start_load;
  assign ready_push       = fill_complete || do_preempt;
  assign ready_push_entry = fill_complete ? fill_complete_entry : dec_entry[preempt_decoder];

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
        preempted[dec_entry[preempt_decoder]] <= 1'b1;
      end
    end
  end

  // Stream nine groups into the chosen decoder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loading      <= 1'b0;
      load_count   <= '0;
      load_entry   <= '0;
      load_decoder <= '0;
      read_valid   <= 1'b0;
      read_group   <= '0;
      read_decoder <= '0;
      dec_entry    <= '0;
    end else begin
      read_valid   <= loading;
      read_group   <= load_count;
      read_decoder <= load_decoder;
      if (start_load) begin
        loading                  <= 1'b1;
        load_count               <= '0;
        load_entry               <= ready_head;
        load_decoder             <= start_decoder;
        dec_entry[start_decoder] <= ready_head;
      end else if (loading) begin
        load_count <= load_count + 4'd1;
        if (load_count == 4'(GROUPS - 1)) begin
          loading <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    load_valid = '0;
    load_valid[read_decoder] = read_valid;
  end

  assign load_group = read_group;

`ifndef SYNTHESIS
  free_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> free_in_ready);
  ready_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) ready_push |-> ready_in_ready);
  one_allocation :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(raw_desc_valid & raw_desc_ready));
  load_to_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_load |-> dec_idle[start_decoder]);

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
