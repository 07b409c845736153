// Encoder intake: slots, sequence numbers, tag and CRC

module anf_enc_src
  import anf_pkg::*;
  import anf_ldpc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL,
    parameter int unsigned ACC_ADDR_W = 14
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
    output logic [CFG.channels-1:0] claim,

    // Core
    output logic                  core_start,
    output logic [          63:0] core_seed,
    output logic                  core_send,
    output logic                  core_accumulate,
    output logic                  core_overwrite,
    output logic [ACC_ADDR_W-1:0] core_acc_base,
    output logic [      CH_W-1:0] core_channel,
    output logic                  beat_valid,
    output logic [           5:0] beat_index,
    output logic [    DATA_W-1:0] beat_data,
    output logic                  source_read,
    output logic [ACC_ADDR_W-1:0] source_addr,
    input  logic [    DATA_W-1:0] source_data,
    input  logic                  core_busy
);

  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned CH_SEL_W = (CHANNELS <= 1) ? 1 : $clog2(CHANNELS);
  localparam int unsigned JOBS = CFG.prog_jobs;
  localparam int unsigned JOB_ADDR_W = (JOBS <= 1) ? 1 : $clog2(JOBS);
  localparam int unsigned INFO_BEATS = (LDPC_INFO_BITS + DATA_W - 1) / DATA_W;
  localparam int unsigned USER_BEATS = DATA_BEATS_PER_CW;
  localparam int unsigned CRC_LATENCY = 3;
  localparam logic [SEQ_W-1:0] SEQ_PER_JOB = SEQ_W'(SLOTS_PER_DIE_WL);
  localparam int unsigned ACC_ENTRIES = 4 * CW_PER_DIE_WL;
  localparam int unsigned ENTRY_W = $clog2(ACC_ENTRIES);
  localparam int unsigned KEY_W = BLOCK_W + PAGE_W;

  function automatic logic [ENTRY_W-1:0] acc_entry(anf_stream_e stream, logic acc,
                                                   logic [4:0] index, logic [1:0] codeword);
    return ENTRY_W'({stream, acc}) * ENTRY_W'(CW_PER_DIE_WL) + ENTRY_W'(index) * ENTRY_W'(CW_PER_SLOT)
        + ENTRY_W'(codeword);
  endfunction

  typedef enum logic [3:0] {
    SRC_IDLE,
    SRC_SETUP,
    SRC_REQUEST,
    SRC_STAGED,
    SRC_ZEROS,
    SRC_TAG,
    SRC_ACCUM,
    SRC_FINISH
  } src_state_e;

  src_state_e                                 state;
  logic          [   CH_SEL_W-1:0]            pointer;
  logic          [   CH_SEL_W-1:0]            pick;
  logic                                       pick_valid;
  logic          [   CHANNELS-1:0]            eligible;
  logic          [   CHANNELS-1:0][      1:0] next_cw;
  logic          [   CHANNELS-1:0][SEQ_W-1:0] job_base;
  logic          [      SEQ_W-1:0]            seq_counter;

  // Current codeword
  logic          [   CH_SEL_W-1:0]            channel;
  anf_enc_slot_t                              current;
  logic          [            1:0]            cw;
  logic                                       from_table;
  logic          [            5:0]            count;
  logic          [            1:0]            wait_count;
  logic                                       staged;
  logic                                       zeros;
  logic                                       parity_source;
  anf_tag_t                                   tag;
  anf_ppa_t                                   ppa;
  logic          [      SEQ_W-1:0]            base;
  logic          [ ACC_ADDR_W-1:0]            acc_base;

  // Job sequence table for the XOR-out pass
  logic                                       table_write;
  logic                                       table_read;
  logic          [      SEQ_W-1:0]            table_data;

  // Stripe key of every accumulator entry, so that the first write of a
  // stripe overwrites the entry whatever order its members arrive in
  logic          [ACC_ENTRIES-1:0]            entry_valid;
  logic                                       key_read;
  logic          [    ENTRY_W-1:0]            key_read_addr;
  logic          [      KEY_W-1:0]            key_read_data;
  logic          [    ENTRY_W-1:0]            entry_index;
  logic          [      KEY_W-1:0]            stripe_key;
  logic                                       overwrite;

  // CRC
  logic                                       crc_valid;
  logic                                       crc_first;
  logic                                       crc_short;
  logic          [     DATA_W-1:0]            crc_data;
  logic          [           31:0]            crc;

  // Accumulator reads
  logic                                       source_pending;
  logic          [            5:0]            source_index;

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

  assign staged = (current.fetch.owner == OWN_HOST || current.fetch.owner == OWN_GC)
      && !current.fetch_error;
  assign parity_source = current.fetch.owner == OWN_PARITY;
  assign zeros = !staged && !parity_source;
  assign ppa = anf_ppa_t'(current.fetch.ppa);
  assign base = from_table ? table_data : job_base[channel];

  // Accumulator entry: (stream, acc) then codeword position in the die-wordline
  assign entry_index = acc_entry(current.fetch.stream, current.fetch.acc, current.fetch.index, cw);
  assign acc_base = ACC_ADDR_W'(entry_index) * ACC_ADDR_W'(INFO_BEATS);

  always_comb begin
    tag          = '0;
    tag.lpn      = zeros ? LPN_PAD : current.fetch.lpn;
    tag.cw_index = cw;
    tag.seq      = base + SEQ_W'(current.fetch.index);
    tag.crc      = crc;
  end

  // Start a codeword
  always_comb begin
    slot_ready = '0;
    claim = '0;
    if (state == SRC_IDLE && pick_valid && !core_busy) begin
      slot_ready[pick] = next_cw[pick] == 2'(CW_PER_SLOT - 1);
      claim[pick] = !slot[pick].fetch.xor_out;
    end
  end

  assign table_write = state == SRC_IDLE && pick_valid && !core_busy && next_cw[pick] == '0
      && slot[pick].fetch.index == '0 && !slot[pick].fetch.xor_out
      && slot[pick].fetch.owner != OWN_PARITY;
  assign table_read = state == SRC_IDLE && pick_valid && !core_busy && slot[pick].fetch.xor_out;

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

  // Sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= SRC_IDLE;
      pointer     <= '0;
      next_cw     <= '0;
      job_base    <= '0;
      seq_counter <= '0;
      channel     <= '0;
      cw          <= '0;
      from_table  <= 1'b0;
      count       <= '0;
      wait_count  <= '0;
    end else begin
      if (seq_write) begin
        seq_counter <= seq_write_value;
      end
      case (state)
        SRC_IDLE: begin
          if (pick_valid && !core_busy) begin
            state         <= SRC_SETUP;
            pointer       <= pick;
            channel       <= pick;
            cw            <= next_cw[pick];
            next_cw[pick] <= next_cw[pick] + 2'd1;
            from_table    <= slot[pick].fetch.xor_out;
            if (table_write) begin
              job_base[pick] <= seq_counter;
              if (!seq_write) begin
                seq_counter <= seq_counter + SEQ_PER_JOB;
              end
            end
          end
        end
        SRC_SETUP: begin
          count <= '0;
          if (staged) begin
            state <= SRC_REQUEST;
          end else if (parity_source) begin
            state <= SRC_ACCUM;
          end else begin
            state <= SRC_ZEROS;
          end
        end
        SRC_REQUEST: begin
          if (stg_rd_ready) begin
            state <= SRC_STAGED;
          end
        end
        SRC_STAGED: begin
          if (stg_data_valid) begin
            count <= count + 6'd1;
            if (count == 6'(USER_BEATS - 1)) begin
              state      <= SRC_TAG;
              wait_count <= '0;
            end
          end
        end
        SRC_ZEROS: begin
          count <= count + 6'd1;
          if (count == 6'(USER_BEATS - 1)) begin
            state      <= SRC_TAG;
            wait_count <= '0;
          end
        end
        SRC_TAG: begin
          wait_count <= wait_count + 2'd1;
          if (wait_count == 2'(CRC_LATENCY)) begin
            state <= SRC_FINISH;
          end
        end
        SRC_ACCUM: begin
          if (count != 6'(INFO_BEATS)) begin
            count <= count + 6'd1;
          end
          if (source_pending && source_index == 6'(INFO_BEATS - 1)) begin
            state <= SRC_FINISH;
          end
        end
        SRC_FINISH: begin
          if (!core_busy && !beat_valid) begin
            state <= SRC_IDLE;
          end
        end
        default: state <= SRC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == SRC_IDLE && pick_valid && !core_busy) begin
      current <= slot[pick];
    end
  end

  // Stripe key: block and the first page of the wordline
  assign stripe_key = {ppa.block, ppa.page - PAGE_W'(page_level(ppa.page))};
  assign key_read = state == SRC_IDLE && pick_valid && !core_busy;
  assign key_read_addr = acc_entry(
      slot[pick].fetch.stream, slot[pick].fetch.acc, slot[pick].fetch.index, next_cw[pick]
  );

  anf_ram_1r1w #(
      .WIDTH(KEY_W),
      .DEPTH(ACC_ENTRIES)
  ) stripe_keys (
      .clk       (clk),
      .write     (state == SRC_SETUP && !parity_source),
      .write_addr(entry_index),
      .write_data(stripe_key),
      .read      (key_read),
      .read_addr (key_read_addr),
      .read_data (key_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
      overwrite   <= 1'b0;
    end else if (state == SRC_SETUP) begin
      overwrite                <= !entry_valid[entry_index] || key_read_data != stripe_key;
      entry_valid[entry_index] <= !parity_source;
    end
  end

  // Staging request
  assign stg_rd_valid        = state == SRC_REQUEST;
  assign stg_rd.stg_slot     = current.stg_slot;
  assign stg_rd.cw_index     = cw;
  assign stg_rd.release_slot = cw == 2'(CW_PER_SLOT - 1);
  assign stg_data_ready      = state == SRC_STAGED;

  // Accumulator source, one cycle read latency
  assign source_read         = state == SRC_ACCUM && count != 6'(INFO_BEATS);
  assign source_addr         = acc_base + ACC_ADDR_W'(count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_pending <= 1'b0;
      source_index   <= '0;
    end else begin
      source_pending <= source_read;
      source_index   <= count;
    end
  end

  // CRC over user data then tag bytes 0 to 11
  always_comb begin
    crc_valid = 1'b0;
    crc_first = count == '0;
    crc_short = 1'b0;
    crc_data  = '0;
    if (state == SRC_STAGED && stg_data_valid) begin
      crc_valid = 1'b1;
      crc_data  = stg_data.data;
    end else if (state == SRC_ZEROS) begin
      crc_valid = 1'b1;
    end else if (state == SRC_TAG && wait_count == '0) begin
      crc_valid = 1'b1;
      crc_first = 1'b0;
      crc_short = 1'b1;
      crc_data  = DATA_W'(tag[95:0]);
    end
  end

  anf_ldpc_crc crc_unit (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid     (crc_valid),
      .first     (crc_first),
      .short_beat(crc_short),
      .data      (crc_data),
      .crc       (crc)
  );

  // Information beats into the core
  always_comb begin
    beat_valid = 1'b0;
    beat_index = count;
    beat_data  = '0;
    if (state == SRC_STAGED && stg_data_valid) begin
      beat_valid = 1'b1;
      beat_data  = stg_data.data;
    end else if (state == SRC_ZEROS) begin
      beat_valid = 1'b1;
    end else if (state == SRC_TAG && wait_count == 2'(CRC_LATENCY)) begin
      beat_valid = 1'b1;
      beat_index = 6'(INFO_BEATS - 1);
      beat_data  = DATA_W'(tag);
    end else if (source_pending) begin
      beat_valid = 1'b1;
      beat_index = source_index;
      beat_data  = source_data;
    end
  end

  // Core set-up for the codeword
  assign core_start      = state == SRC_SETUP;
  assign core_seed       = {1'b1, 29'd0, ppa.slot, cw, ppa.plane, ppa.page, ppa.block, ppa.die};
  assign core_send       = !current.fetch.xor_out;
  assign core_accumulate = !parity_source;
  assign core_overwrite  = overwrite;
  assign core_acc_base   = acc_base;
  assign core_channel    = CH_W'(channel);
  assign seq_value       = seq_counter;

`ifndef SYNTHESIS
  hold_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_rd_valid && !stg_rd_ready |=> stg_rd_valid && $stable(
      stg_rd
  ));
  last_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_data_valid && stg_data_ready |-> stg_data.last == (count == 6'(USER_BEATS - 1)));
  one_claim :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(claim));
`endif

endmodule
