// Encoder intake: slots, sequence numbers, tag and CRC

module anf_enc_src
  import anf_pkg::*;
  import anf_ldpc_pkg::*;
#(
    parameter  anf_cfg_t    CFG     = ANF_CFG_FULL,
    parameter  int unsigned ENTRIES = 4 * CW_PER_DIE_WL,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // Sequence number restore and read-back
    input  logic        seq_write,
    input  logic [61:0] seq_write_value,
    output logic [61:0] seq_value,

    // Slots from staging
    input  logic          [CFG.channels-1:0] slot_valid,
    output logic          [CFG.channels-1:0] slot_ready,
    input  anf_enc_slot_t [CFG.channels-1:0] slot,

    // Staging reads
    output logic             stg_rd_valid,
    input  logic             stg_rd_ready,
    output anf_stg_rd_req_t  stg_rd,
    input  logic             stg_data_valid,
    output logic             stg_data_ready,
    input  anf_stg_rd_beat_t stg_data,

    // Channel buffers
    input  logic [CFG.channels-1:0] claim_ready,
    input  logic [CFG.channels-1:0] claim_buffer,
    output logic [CFG.channels-1:0] claim,

    // Information beats to the core
    output logic               beat_valid,
    output logic [        4:0] beat_index,
    output logic [ DATA_W-1:0] beat_data,
    output logic [       63:0] beat_seed,
    output logic               beat_send,
    output logic               beat_accumulate,
    output logic               beat_overwrite,
    output logic               beat_source,
    output logic               beat_pass_end,
    output logic [ENTRY_W-1:0] beat_entry,
    output logic [   CH_W-1:0] beat_channel,
    output logic               beat_buffer,

    // Tag of the codeword whose information has passed
    output logic              tag_valid,
    output logic [LDPC_Z-1:0] tag_data,

    // Accumulator record of every codeword whose information has passed
    output logic                            commit_valid,
    output logic [             ENTRY_W-1:0] commit_entry,
    output logic [      BLOCK_W+PAGE_W-1:0] commit_key,
    output logic [CFG.channels*CFG.ces-1:0] commit_members,

    // Hold the next codeword at its first beat, and report when none is streaming
    input  logic hold,
    output logic between,

    // Entries that a rebuild must copy before a new stripe may start on them
    input  logic [CFG.recov_contexts-1:0]               keep_valid,
    input  logic [CFG.recov_contexts-1:0][1+CW_POS_W:0] keep_key,
    output logic                                        keep_wait
);

  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned CH_SEL_W = (CHANNELS <= 1) ? 1 : $clog2(CHANNELS);
  localparam int unsigned JOBS = CFG.prog_jobs;
  localparam int unsigned JOB_ADDR_W = (JOBS <= 1) ? 1 : $clog2(JOBS);
  localparam int unsigned USER_BEATS = DATA_BEATS_PER_CW;
  localparam int unsigned HEAD_W = 96;
  localparam int unsigned CRC_LATENCY = 3;
  localparam logic [SEQ_W-1:0] SEQ_PER_JOB = SEQ_W'(SLOTS_PER_DIE_WL);
  localparam int unsigned KEY_W = BLOCK_W + PAGE_W;
  localparam int unsigned DIES = CFG.channels * CFG.ces;
  localparam int unsigned DIE_IDX_W = $clog2(DIES);
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam logic [4:0] LAST_BEAT = 5'(USER_BEATS - 1);

  function automatic logic [ENTRY_W-1:0] acc_entry(anf_stream_e stream, logic acc,
                                                   logic [4:0] index, logic [1:0] codeword);
    return ENTRY_W'({stream, acc}) * ENTRY_W'(CW_PER_DIE_WL) + ENTRY_W'(index) * ENTRY_W'(CW_PER_SLOT)
        + ENTRY_W'(codeword);
  endfunction

  typedef enum logic [1:0] {
    DISPATCH_PICK,
    DISPATCH_SETUP,
    DISPATCH_PUSH
  } dispatch_state_e;

  // One dispatched codeword
  typedef struct packed {
    logic               staged;
    logic               source;
    logic               send;
    logic               overwrite;
    logic               pass_end;
    logic [ENTRY_W-1:0] entry;
    logic [63:0]        seed;
    logic [CH_W-1:0]    channel;
    logic               buffer;
    logic [HEAD_W-1:0]  head;
    logic [KEY_W-1:0]   key;
    logic [DIES-1:0]    members;
  } context_t;

  dispatch_state_e                              dispatch_state;
  logic            [   CH_SEL_W-1:0]            pointer;
  logic            [   CH_SEL_W-1:0]            pick;
  logic                                         pick_valid;
  logic                                         take;
  logic            [   CHANNELS-1:0]            eligible;
  logic            [   CHANNELS-1:0][      1:0] next_cw;
  logic            [   CHANNELS-1:0][SEQ_W-1:0] job_base;
  logic            [      SEQ_W-1:0]            seq_counter;

  // Codeword being dispatched
  logic            [   CH_SEL_W-1:0]            channel;
  anf_enc_slot_t                                current;
  logic            [            1:0]            cw;
  logic                                         buffer;
  logic                                         from_table;
  logic                                         staged;
  logic                                         zeros;
  logic                                         parity_source;
  logic                                         pass_end;
  logic            [     HEAD_W-1:0]            tag_first;
  anf_ppa_t                                     ppa;
  logic            [      SEQ_W-1:0]            base;
  context_t                                     setup;
  logic                                         push;

  // Job sequence table for the XOR-out pass
  logic                                         table_write;
  logic                                         table_read;
  logic            [      SEQ_W-1:0]            table_data;

  // Stripe key of every accumulator entry, so that the first write of a
  // stripe overwrites the entry whatever order its members arrive in
  logic            [    ENTRIES-1:0]            entry_valid;
  logic            [    ENTRY_W-1:0]            key_read_addr;
  logic            [      KEY_W-1:0]            key_read_data;
  logic            [       DIES-1:0]            members_read_data;
  logic            [       DIES-1:0]            members_kept;
  logic                                         entry_new;
  logic            [    ENTRY_W-1:0]            entry_index;
  logic            [      KEY_W-1:0]            stripe_key;
  logic                                         entry_kept;
  logic                                         setup_go;

  // Dispatched codewords waiting for their information beats
  context_t        [QUEUE_DEPTH-1:0]            queue;
  logic                                         queue_write;
  logic                                         queue_read;
  logic            [            1:0]            queue_count;
  context_t                                     head;
  logic                                         head_valid;
  logic            [            4:0]            beat;
  logic                                         pop;

  // CRC and tag
  logic            [           31:0]            crc;
  logic            [CRC_LATENCY-1:0]            tag_delay;
  logic            [     HEAD_W-1:0]            tag_head;
  logic            [           31:0]            tag_crc;

  // Pick the next channel after the last one served
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      eligible[c] = slot_valid[c] && (slot[c].fetch.xor_out || claim_ready[c]);
    end
    pick_valid = 1'b0;
    pick = '0;
    for (int step = CHANNELS; step >= 1; step--) begin
      int c;
      c = int'(pointer) + step;
      if (c >= CHANNELS) begin
        c = c - CHANNELS;
      end
      if (eligible[c]) begin
        pick_valid = 1'b1;
        pick = CH_SEL_W'(c);
      end
    end
  end

  assign take = dispatch_state == DISPATCH_PICK && pick_valid && queue_count != 2'(QUEUE_DEPTH);

  always_comb begin
    slot_ready = '0;
    claim = '0;
    if (take) begin
      slot_ready[pick] = next_cw[pick] == 2'(CW_PER_SLOT - 1);
      claim[pick] = !slot[pick].fetch.xor_out;
    end
  end

  assign staged = (current.fetch.owner == OWN_HOST || current.fetch.owner == OWN_GC)
      && !current.fetch_error;
  assign parity_source = current.fetch.owner == OWN_PARITY;
  assign zeros = !staged && !parity_source;

  // Last codeword of a channel's XOR-out pass, as the slots of a channel arrive in order
  assign pass_end = current.fetch.xor_out && current.fetch.index == 5'(SLOTS_PER_DIE_WL - 1)
      && cw == 2'(CW_PER_SLOT - 1);

  assign ppa = anf_ppa_t'(current.fetch.ppa);
  assign base = from_table ? table_data : job_base[channel];

  // Accumulator entry: (stream, acc) then codeword position in the die-wordline
  assign entry_index = acc_entry(current.fetch.stream, current.fetch.acc, current.fetch.index, cw);

  // Tag bytes 0 to 11
  assign tag_first = {base + SEQ_W'(current.fetch.index), cw, zeros ? LPN_PAD : current.fetch.lpn};

  assign table_write = take && next_cw[pick] == '0 && slot[pick].fetch.index == '0
      && !slot[pick].fetch.xor_out && slot[pick].fetch.owner != OWN_PARITY;
  assign table_read = take && slot[pick].fetch.xor_out;

  anf_ram_1r1w #(
      .WIDTH(SEQ_W),
      .DEPTH(JOBS)
  ) job_table (
      .clk       (clk),
      .write     (table_write),
      .write_addr(JOB_ADDR_W'(slot[pick].fetch.job)),
      .write_data(seq_counter),
      .read      (table_read),
      .read_addr (JOB_ADDR_W'(slot[pick].fetch.job)),
      .read_data (table_data)
  );

  // Dispatch one codeword every three cycles at most
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_state <= DISPATCH_PICK;
      pointer        <= '0;
      next_cw        <= '0;
      job_base       <= '0;
      seq_counter    <= '0;
      channel        <= '0;
      cw             <= '0;
      buffer         <= 1'b0;
      from_table     <= 1'b0;
    end else begin
      if (seq_write) begin
        seq_counter <= seq_write_value;
      end
      case (dispatch_state)
        DISPATCH_PICK: begin
          if (take) begin
            dispatch_state <= DISPATCH_SETUP;
            pointer        <= pick;
            channel        <= pick;
            cw             <= next_cw[pick];
            next_cw[pick]  <= next_cw[pick] + 2'd1;
            buffer         <= claim_buffer[pick];
            from_table     <= slot[pick].fetch.xor_out;
            if (table_write) begin
              job_base[pick] <= seq_counter;
              if (!seq_write) begin
                seq_counter <= seq_counter + SEQ_PER_JOB;
              end
            end
          end
        end
        DISPATCH_SETUP: begin
          if (setup_go) begin
            dispatch_state <= DISPATCH_PUSH;
          end
        end
        DISPATCH_PUSH: begin
          if (push) begin
            dispatch_state <= DISPATCH_PICK;
          end
        end
        default: dispatch_state <= DISPATCH_PICK;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      current <= slot[pick];
    end
  end

  // Stripe key: block and the first page of the wordline
  assign stripe_key = {ppa.block, ppa.page - PAGE_W'(page_level(ppa.page))};
  assign key_read_addr = acc_entry(
      slot[pick].fetch.stream, slot[pick].fetch.acc, slot[pick].fetch.index, next_cw[pick]
  );

  // Each data codeword flips its die in the entry's members, so the XOR-out
  // pass of a die removes it again
  assign entry_new = !entry_valid[entry_index] || key_read_data != stripe_key;
  assign members_kept = (entry_new ? '0 : members_read_data) ^ (DIES'(1) << DIE_IDX_W'(ppa.die));

  // Wait before the first codeword of a new stripe replaces an entry that a
  // rebuild has not copied yet
  always_comb begin
    entry_kept = 1'b0;
    for (int c = 0; c < CFG.recov_contexts; c++) begin
      if (keep_valid[c] && keep_key[c] == {current.fetch.stream, current.fetch.acc, current.fetch.index, cw}) begin
        entry_kept = 1'b1;
      end
    end
  end

  assign setup_go = !(entry_kept && entry_new && !parity_source);
  assign keep_wait = dispatch_state == DISPATCH_SETUP && !setup_go;

  anf_ram_1r1w #(
      .WIDTH(KEY_W + DIES),
      .DEPTH(ENTRIES)
  ) stripe_keys (
      .clk       (clk),
      .write     (dispatch_state == DISPATCH_SETUP && setup_go && !parity_source),
      .write_addr(entry_index),
      .write_data({stripe_key, members_kept}),
      .read      (take),
      .read_addr (key_read_addr),
      .read_data ({key_read_data, members_read_data})
  );

  // Build the codeword's set-up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else if (dispatch_state == DISPATCH_SETUP && setup_go) begin
      entry_valid[entry_index] <= !parity_source;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_state == DISPATCH_SETUP) begin
      setup.staged    <= staged;
      setup.source    <= parity_source;
      setup.send      <= !current.fetch.xor_out;
      setup.overwrite <= entry_new;
      setup.pass_end  <= pass_end;
      setup.entry     <= entry_index;
      setup.seed      <= {1'b1, 29'd0, ppa.slot, cw, ppa.plane, ppa.page, ppa.block, ppa.die};
      setup.channel   <= CH_W'(channel);
      setup.buffer    <= buffer;
      setup.head      <= tag_first;
      setup.key       <= stripe_key;
      setup.members   <= members_kept;
    end
  end

  // Staging request, then queue the codeword
  assign stg_rd_valid        = dispatch_state == DISPATCH_PUSH && setup.staged;
  assign stg_rd.stg_slot     = current.stg_slot;
  assign stg_rd.cw_index     = cw;
  assign stg_rd.release_slot = cw == 2'(CW_PER_SLOT - 1);
  assign push                = dispatch_state == DISPATCH_PUSH && (!setup.staged || stg_rd_ready);

  assign queue_write         = push;
  assign queue_read          = pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else begin
      queue_count <= queue_count + 2'(queue_write) - 2'(queue_read);
    end
  end

  // Two entries, the head being streamed and the next one
  always_ff @(posedge clk) begin
    if (queue_read) begin
      queue[0] <= queue[1];
    end
    if (queue_write) begin
      if (queue_count == 2'(queue_read)) begin
        queue[0] <= setup;
      end else begin
        queue[1] <= setup;
      end
    end
  end

  assign head            = queue[0];
  assign head_valid      = queue_count != '0;

  // Information beats: staged data, zeros, or the accumulator for parity
  assign between         = beat == '0;
  assign stg_data_ready  = head_valid && head.staged && !(hold && between);
  assign beat_valid      = head_valid && (!head.staged || stg_data_valid) && !(hold && between);
  assign beat_index      = beat;
  assign beat_data       = head.staged ? stg_data.data : '0;
  assign beat_seed       = head.seed;
  assign beat_send       = head.send;
  assign beat_accumulate = !head.source;
  assign beat_overwrite  = head.overwrite;
  assign beat_source     = head.source;
  assign beat_pass_end   = head.pass_end;
  assign beat_entry      = head.entry;
  assign beat_channel    = head.channel;
  assign beat_buffer     = head.buffer;
  assign pop             = beat_valid && beat == LAST_BEAT;

  // Record the entry once the codeword's last beat has passed
  assign commit_valid    = pop && !head.source;
  assign commit_entry    = head.entry;
  assign commit_key      = head.key;
  assign commit_members  = head.members;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= '0;
    end else if (beat_valid) begin
      beat <= beat + 5'd1;
    end
  end

  // CRC over the user data
  anf_crc #(
      .DATA_W(256),
      .INPUT_REG(1'b1)
  ) crc_unit (
      .clk(clk),
      .rst_n(rst_n),
      .valid(beat_valid && !head.source),
      .first(beat == '0),
      .short_word(1'b0),
      .data(beat_data),
      .crc(crc)
  );

  // Extend the CRC over tag bytes 0 to 11 when the last data beat is in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_delay <= '0;
      tag_valid <= 1'b0;
    end else begin
      tag_delay <= {tag_delay[CRC_LATENCY-2:0], pop};
      tag_valid <= tag_delay[CRC_LATENCY-1];
    end
  end

  always_comb begin
    for (int i = 0; i < 32; i++) begin
      tag_crc[i] = !(^(CRC_STATE_96[i] & ~crc) ^ ^(CRC_DATA_1024[i][1023-:HEAD_W] & tag_head));
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      tag_head <= head.head;
    end
    if (tag_delay[CRC_LATENCY-1]) begin
      tag_data <= {tag_crc, tag_head};
    end
  end

  assign seq_value = seq_counter;

`ifndef SYNTHESIS
  hold_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_rd_valid && !stg_rd_ready |=> stg_rd_valid && $stable(
      stg_rd
  ));
  last_matches_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_data_valid && stg_data_ready |-> stg_data.last == (beat == LAST_BEAT));
  one_claim :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(claim));
  queue_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 2'(QUEUE_DEPTH));
  push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_write |-> queue_count - 2'(queue_read) < 2'(QUEUE_DEPTH));
  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) queue_read |-> head_valid);
  beat_starts_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) !head_valid |-> beat == '0);
`endif

endmodule
