// Staging write-data fetch

module anf_stage_fetch
  import anf_pkg::*;
#(
    parameter int unsigned CHANNELS = 8,
    parameter int unsigned ROW_AW   = 11,
    parameter int unsigned ROW_W    = 1024
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // program slots from the allocator
    input  logic           [  CHANNELS-1:0] fetch_valid,
    output logic           [  CHANNELS-1:0] fetch_ready,
    input  anf_fetch_req_t [  CHANNELS-1:0] fetch,
    // staged slots to the encoder
    output logic           [  CHANNELS-1:0] enc_slot_valid,
    input  logic           [  CHANNELS-1:0] enc_slot_ready,
    output anf_enc_slot_t  [  CHANNELS-1:0] enc_slot,
    // staging slot allocation
    output logic                            alloc_valid,
    input  logic                            alloc_ready,
    output logic           [   OWNER_W-1:0] alloc_owner,
    input  logic           [STG_SLOT_W-1:0] alloc_slot,
    // address table
    output logic                            table_valid,
    input  logic                            table_ready,
    output logic           [CMD_SLOT_W-1:0] table_index,
    input  logic           [   ADDR_W-13:0] table_data,
    // AXI read address and data
    output logic           [  AXI_ID_W-1:0] m_axi_arid,
    output logic           [    ADDR_W-1:0] m_axi_araddr,
    output logic           [           7:0] m_axi_arlen,
    output logic           [           2:0] m_axi_arsize,
    output logic           [           1:0] m_axi_arburst,
    output logic           [           3:0] m_axi_arcache,
    output logic           [           2:0] m_axi_arprot,
    output logic                            m_axi_arvalid,
    input  logic                            m_axi_arready,
    input  logic           [  AXI_ID_W-1:0] m_axi_rid,
    input  logic           [    DATA_W-1:0] m_axi_rdata,
    input  logic           [           1:0] m_axi_rresp,
    input  logic                            m_axi_rlast,
    input  logic                            m_axi_rvalid,
    output logic                            m_axi_rready,
    // staging rows
    output logic                            row_valid,
    input  logic                            row_ready,
    output logic           [    ROW_AW-1:0] row_addr,
    output logic           [     ROW_W-1:0] row_data,
    // failed fetches
    output logic                            fetch_err_valid,
    input  logic                            fetch_err_ready,
    output anf_fetch_err_t                  fetch_err,
    output logic                            fetch_err_refetch,
    output logic           [   BLOCK_W-1:0] fetch_err_block,
    output logic                            refetch_fail_valid,
    output anf_stream_e                     refetch_fail_stream,
    output logic                            refetch_fail_acc,
    output logic                            free_valid,
    output logic           [STG_SLOT_W-1:0] free_slot,
    output logic                            bus_error
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned CH_AW = (CHANNELS <= 1) ? 1 : $clog2(CHANNELS);
  localparam int unsigned OUTSTANDING = CHANNELS * DEPTH;
  localparam int unsigned BEATS_PER_SLOT = 4096 * 8 / DATA_W;
  localparam int unsigned BEAT_AW = $clog2(BEATS_PER_SLOT);
  localparam int unsigned BURST_BEATS = 32;
  localparam int unsigned BEATS_PER_ROW = ROW_W / DATA_W;
  localparam int unsigned ROWS_PER_SLOT = BEATS_PER_SLOT / BEATS_PER_ROW;

  typedef struct packed {
    logic [CH_AW-1:0] channel;
    logic             entry;
  } outstanding_t;

  // Per-channel queues of staged slots
  logic           [             CHANNELS-1:0][DEPTH-1:0]                 entry_valid;
  logic           [             CHANNELS-1:0][DEPTH-1:0]                 entry_done;
  logic           [             CHANNELS-1:0][DEPTH-1:0]                 entry_error;
  anf_fetch_req_t [             CHANNELS-1:0][DEPTH-1:0]                 entry_fetch;
  logic           [             CHANNELS-1:0][DEPTH-1:0][STG_SLOT_W-1:0] entry_slot;
  logic           [             CHANNELS-1:0]                            head;
  logic           [             CHANNELS-1:0]                            tail;
  logic           [             CHANNELS-1:0]                            queue_full;

  // Issue
  logic           [                CH_AW-1:0]                            pointer;
  logic           [                CH_AW-1:0]                            pick;
  logic                                                                  pick_valid;
  anf_fetch_req_t                                                        picked;
  logic                                                                  picked_host;
  logic                                                                  accept;
  logic                                                                  issue_busy;
  logic                                                                  lookup_pending;
  logic                                                                  address_valid;
  logic           [                      1:0]                            burst;
  logic           [               ADDR_W-1:0]                            address;

  // Outstanding reads in AXI order
  logic                                                                  outstanding_push;
  logic                                                                  outstanding_pop;
  logic                                                                  outstanding_valid;
  logic                                                                  outstanding_room;
  outstanding_t                                                          outstanding_head;
  outstanding_t                                                          outstanding_in;
  logic           [$clog2(OUTSTANDING+1)-1:0]                            outstanding_count;

  // Data
  logic           [              BEAT_AW-1:0]                            beat;
  logic           [                ROW_W-1:0]                            row_buffer;
  logic                                                                  row_pending;
  logic                                                                  row_last;
  logic                                                                  read_error;
  logic                                                                  beat_take;
  logic                                                                  final_row_written;
  logic           [                CH_AW-1:0]                            head_channel;
  logic                                                                  head_entry;
  logic           [           STG_SLOT_W-1:0]                            head_slot;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_full
    assign queue_full[channel] = entry_valid[channel][tail[channel]];
  end

  // Pick a channel round robin
  always_comb begin
    pick       = pointer;
    pick_valid = 1'b0;
    for (int offset = CHANNELS - 1; offset >= 0; offset--) begin
      logic [CH_AW-1:0] channel;
      channel = pointer + CH_AW'(offset);
      if (fetch_valid[channel] && !queue_full[channel]) begin
        pick       = channel;
        pick_valid = 1'b1;
      end
    end
  end

  assign picked      = fetch[pick];
  assign picked_host = picked.owner == OWN_HOST;

  // Host slots need a staging slot, a table read and a free issue stage
  assign alloc_valid = pick_valid && picked_host && table_ready && !issue_busy;
  assign alloc_owner = picked.id;
  assign table_valid = alloc_valid && alloc_ready;
  assign table_index = picked.id;
  assign accept      = pick_valid && (picked_host ? (alloc_valid && alloc_ready) : 1'b1);
  assign issue_busy  = lookup_pending || address_valid;

  always_comb begin
    fetch_ready = '0;
    if (accept) begin
      fetch_ready[pick] = 1'b1;
    end
  end

  assign outstanding_push = accept && picked_host;
  assign outstanding_in   = '{channel: pick, entry: tail[pick]};

  // Form the read address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer        <= '0;
      lookup_pending <= 1'b0;
      address_valid  <= 1'b0;
      address        <= '0;
      burst          <= '0;
    end else begin
      if (accept) begin
        pointer <= (pick == CH_AW'(CHANNELS - 1)) ? '0 : pick + 1'b1;
      end
      lookup_pending <= table_valid;
      // Read the slot as four codeword bursts
      if (lookup_pending) begin
        address_valid <= 1'b1;
        address       <= {table_data, 12'h000};
        burst         <= '0;
      end else if (m_axi_arvalid && m_axi_arready) begin
        burst          <= burst + 2'd1;
        address[11:10] <= burst + 2'd1;
        if (burst == 2'd3) begin
          address_valid <= 1'b0;
        end
      end
    end
  end

  assign m_axi_arid    = '0;
  assign m_axi_araddr  = address;
  assign m_axi_arlen   = 8'(BURST_BEATS - 1);
  assign m_axi_arsize  = 3'd5;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arvalid = address_valid;

  anf_fifo #(
      .T(outstanding_t),
      .DEPTH(OUTSTANDING)
  ) u_outstanding (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(outstanding_push),
      .in_ready(outstanding_room),
      .in_data(outstanding_in),
      .out_valid(outstanding_valid),
      .out_ready(outstanding_pop),
      .out_data(outstanding_head),
      .count(outstanding_count)
  );

  assign head_channel = outstanding_head.channel;
  assign head_entry = outstanding_head.entry;
  assign head_slot = entry_slot[head_channel][head_entry];

  // Collect beats into rows
  assign m_axi_rready = outstanding_valid && !row_pending
      && !(beat == BEAT_AW'(BEATS_PER_SLOT - 1) && fetch_err_valid);
  assign beat_take = m_axi_rvalid && m_axi_rready;
  assign row_valid = row_pending;
  assign row_data = row_buffer;
  assign final_row_written = row_valid && row_ready && row_last;
  assign outstanding_pop = final_row_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat        <= '0;
      row_pending <= 1'b0;
      row_last    <= 1'b0;
      row_addr    <= '0;
      read_error  <= 1'b0;
    end else begin
      if (row_valid && row_ready) begin
        row_pending <= 1'b0;
      end
      if (beat_take) begin
        beat <= beat + 1'b1;
        if (beat[1:0] == 2'(BEATS_PER_ROW - 1)) begin
          row_pending <= 1'b1;
          row_last    <= beat == BEAT_AW'(BEATS_PER_SLOT - 1);
          row_addr    <= {head_slot, beat[BEAT_AW-1:2]};
        end
        if (beat == '0) begin
          read_error <= m_axi_rresp != 2'b00;
        end else if (m_axi_rresp != 2'b00) begin
          read_error <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      row_buffer[beat[1:0]*DATA_W+:DATA_W] <= m_axi_rdata;
    end
  end

  // Report a failed fetch and free its slot
  assign free_valid = final_row_written && read_error;
  assign free_slot  = head_slot;
  assign bus_error  = free_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_err_valid   <= 1'b0;
      fetch_err         <= '0;
      fetch_err_refetch <= 1'b0;
      fetch_err_block   <= '0;
    end else begin
      if (fetch_err_valid && fetch_err_ready) begin
        fetch_err_valid <= 1'b0;
      end
      if (free_valid) begin
        fetch_err_valid <= 1'b1;
        fetch_err.slot    <= entry_fetch[head_channel][head_entry].id;
        fetch_err_refetch <= entry_fetch[head_channel][head_entry].xor_out;
        fetch_err_block   <= entry_fetch[head_channel][head_entry].ppa[PPA_W-1-:BLOCK_W];
      end
    end
  end

  // Report the stripe of a failed refetch without waiting for GC to take the error, so the
  // allocator marks it while its XOR-out pass still holds it open
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refetch_fail_valid  <= 1'b0;
      refetch_fail_stream <= STREAM_HOST;
      refetch_fail_acc    <= 1'b0;
    end else begin
      refetch_fail_valid  <= free_valid && entry_fetch[head_channel][head_entry].xor_out;
      refetch_fail_stream <= entry_fetch[head_channel][head_entry].stream;
      refetch_fail_acc    <= entry_fetch[head_channel][head_entry].acc;
    end
  end

  // Queue bookkeeping
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_queue
    logic push;
    logic pop;
    assign push = accept && pick == CH_AW'(channel);
    assign pop = enc_slot_valid[channel] && enc_slot_ready[channel];

    assign enc_slot_valid[channel] = entry_valid[channel][head[channel]]
        && entry_done[channel][head[channel]];
    assign enc_slot[channel] = '{
            fetch: entry_fetch[channel][head[channel]],
            stg_slot: entry_slot[channel][head[channel]],
            fetch_error: entry_error[channel][head[channel]]
        };

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid[channel] <= '0;
        entry_done[channel]  <= '0;
        entry_error[channel] <= '0;
        entry_fetch[channel] <= '0;
        entry_slot[channel]  <= '0;
        head[channel]        <= 1'b0;
        tail[channel]        <= 1'b0;
      end else begin
        if (pop) begin
          entry_valid[channel][head[channel]] <= 1'b0;
          head[channel] <= !head[channel];
        end
        if (push) begin
          entry_valid[channel][tail[channel]] <= 1'b1;
          entry_done[channel][tail[channel]] <= !picked_host;
          entry_error[channel][tail[channel]] <= 1'b0;
          entry_fetch[channel][tail[channel]] <= picked;
          entry_slot[channel][tail[channel]]  <= picked_host ? alloc_slot
              : ((picked.owner == OWN_GC) ? STG_SLOT_W'(picked.id) : '0);
          tail[channel] <= !tail[channel];
        end
        if (final_row_written && head_channel == CH_AW'(channel)) begin
          entry_done[channel][head_entry]  <= 1'b1;
          entry_error[channel][head_entry] <= read_error;
        end
      end
    end
  end

`ifndef SYNTHESIS
  in_order_ids :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> m_axi_rid == '0);
  data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> outstanding_valid);
  last_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_take |-> m_axi_rlast == (beat[4:0] == 5'(BURST_BEATS - 1)));
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ));
  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      m_axi_rdata
  ) && $stable(
      m_axi_rresp
  ) && $stable(
      m_axi_rlast
  ) && $stable(
      m_axi_rid
  ));
  slot_rows :
  assert property (@(posedge clk) disable iff (!rst_n) ROWS_PER_SLOT == 32);
  room_for_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_push |-> outstanding_room);
  count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(outstanding_count) <= OUTSTANDING);
`endif

endmodule
