// Program data fetch

module anf_alloc_fetch
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic start_valid,
    output logic start_ready,
    input anf_job_ref_t start,
    output logic rec_read,
    output logic [$clog2(CFG.prog_jobs)-1:0] rec_addr,
    input anf_alloc_job_rec_t rec_data,
    input logic [CFG.prog_jobs-1:0] xor_out,
    input logic [STREAMS-1:0] acc_open_valid,
    input logic [STREAMS-1:0] acc_open_index,
    output logic slot_rd_valid,
    input logic slot_rd_grant,
    output logic [$clog2(CFG.prog_jobs*SLOTS_PER_DIE_WL)-1:0] slot_rd_addr,
    input anf_alloc_req_t slot_rd_data,
    output logic [CFG.channels-1:0] fetch_valid,
    input logic [CFG.channels-1:0] fetch_ready,
    output anf_fetch_req_t [CFG.channels-1:0] fetch
);

  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned CH_IDX_W = cfg_channel_bits(CFG);
  localparam int unsigned JOB_IDX_W = $clog2(CFG.prog_jobs);
  localparam int unsigned SLOT_ADDR_W = $clog2(CFG.prog_jobs * SLOTS_PER_DIE_WL);
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef enum logic [1:0] {
    HOLD_EMPTY,
    HOLD_READ,
    HOLD_WAIT
  } hold_state_e;

  // Start waiting for its channel
  hold_state_e                                        hold_state;
  logic               [   JOB_W-1:0]                  hold_job;
  anf_alloc_job_rec_t                                 hold_rec;
  logic               [CH_IDX_W-1:0]                  hold_channel;
  logic                                               hold_load;
  logic                                               hold_first;

  // Accumulator written since its stripe opened
  logic               [ STREAMS-1:0][       ACCS-1:0] written;

  // Channel contexts
  logic               [CHANNELS-1:0]                  ctx_active;
  logic               [CHANNELS-1:0][      JOB_W-1:0] ctx_job;
  anf_alloc_job_rec_t [CHANNELS-1:0]                  ctx_rec;
  logic               [CHANNELS-1:0][    INDEX_W-1:0] ctx_index;
  logic               [CHANNELS-1:0]                  ctx_first;
  logic               [CHANNELS-1:0]                  ctx_xor;
  logic               [CHANNELS-1:0]                  ctx_parity;
  logic               [CHANNELS-1:0]                  ctx_room;
  logic               [CHANNELS-1:0]                  ctx_want;
  logic               [CHANNELS-1:0]                  ctx_make;
  logic               [CHANNELS-1:0]                  ctx_finish;

  // Slot reads
  logic               [CH_IDX_W-1:0]                  turn;
  logic               [CH_IDX_W-1:0]                  pick;
  logic                                               pick_valid;
  logic                                               rd_back;
  logic               [CH_IDX_W-1:0]                  rd_channel;
  logic               [ INDEX_W-1:0]                  rd_index;

  // Per-channel queues
  logic               [CHANNELS-1:0]                  queue_push;
  anf_fetch_req_t     [CHANNELS-1:0]                  queue_data;
  logic               [CHANNELS-1:0][QUEUE_CNT_W-1:0] queue_count;
  logic               [CHANNELS-1:0]                  queue_ready;

  function automatic anf_fetch_req_t make_fetch(
      logic [JOB_W-1:0] job_id, logic [BLOCK_W-1:0] block, logic [WL_W-1:0] wordline,
      logic [DIE_W-1:0] die, anf_stream_e stream, logic acc, logic [INDEX_W-1:0] index,
      anf_alloc_req_t desc, logic first, logic xor_pass, logic parity);
    anf_fetch_req_t f;
    f.job       = job_id;
    f.index     = index;
    f.owner     = parity ? OWN_PARITY : desc.owner;
    f.id        = parity ? '0 : desc.id;
    f.lpn       = parity ? LPN_PAD : desc.lpn;
    f.ppa       = slot_ppa(block, wordline, die, index);
    f.stream    = stream;
    f.acc       = acc;
    f.acc_first = first;
    f.xor_out   = xor_pass;
    return f;
  endfunction

  // Take a start and read its job record
  assign start_ready = enable && hold_state == HOLD_EMPTY;
  assign rec_read = start_valid && start_ready;
  assign rec_addr = JOB_IDX_W'(start.job);
  assign hold_channel = die_channel(CFG, hold_rec.die) [CH_IDX_W-1:0];
  assign hold_load = hold_state == HOLD_WAIT && !ctx_active[hold_channel];
  assign hold_first = hold_rec.kind == JOB_DATA && !xor_out[JOB_IDX_W'(hold_job)]
      && !written[hold_rec.stream][hold_rec.acc];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_state <= HOLD_EMPTY;
      hold_job   <= '0;
      hold_rec   <= '0;
    end else begin
      case (hold_state)
        HOLD_EMPTY: begin
          if (rec_read) begin
            hold_job   <= start.job;
            hold_state <= HOLD_READ;
          end
        end
        HOLD_READ: begin
          hold_rec   <= rec_data;
          hold_state <= HOLD_WAIT;
        end
        HOLD_WAIT: begin
          if (hold_load) begin
            hold_state <= HOLD_EMPTY;
          end
        end
        default: hold_state <= HOLD_EMPTY;
      endcase
    end
  end

  // Let the first data job of a stripe to start overwrite the accumulator. The die scheduler may
  // start members out of die order, so this is decided here and not at allocation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      if (hold_load && hold_rec.kind == JOB_DATA) begin
        written[hold_rec.stream][hold_rec.acc] <= 1'b1;
      end
      for (int s = 0; s < STREAMS; s++) begin
        if (acc_open_valid[s]) begin
          written[s][acc_open_index[s]] <= 1'b0;
        end
      end
    end
  end

  // Pick a channel that has queue room for one more slot
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      ctx_room[c] = QUEUE_CNT_W'(queue_count[c]) + QUEUE_CNT_W'(rd_back && rd_channel == CH_IDX_W'(c))
          < QUEUE_CNT_W'(QUEUE_DEPTH);
      ctx_want[c] = ctx_active[c] && ctx_index[c] != INDEX_W'(SLOTS_PER_DIE_WL) && ctx_room[c]
          && !ctx_parity[c];
      ctx_make[c] = ctx_active[c] && ctx_index[c] != INDEX_W'(SLOTS_PER_DIE_WL) && ctx_room[c]
          && ctx_parity[c];
      ctx_finish[c] = ctx_active[c] && ctx_index[c] == INDEX_W'(SLOTS_PER_DIE_WL)
          && !(rd_back && rd_channel == CH_IDX_W'(c));
    end
    pick_valid = 1'b0;
    pick = turn;
    for (int k = CHANNELS - 1; k >= 0; k--) begin
      if (ctx_want[CH_IDX_W'(turn+CH_IDX_W'(k))]) begin
        pick_valid = 1'b1;
        pick = CH_IDX_W'(turn + CH_IDX_W'(k));
      end
    end
  end

  assign slot_rd_valid = pick_valid;
  assign slot_rd_addr = (SLOT_ADDR_W'(JOB_IDX_W'(ctx_job[pick])) << 4)
      + (SLOT_ADDR_W'(JOB_IDX_W'(ctx_job[pick])) << 3) + SLOT_ADDR_W'(ctx_index[pick]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn       <= '0;
      rd_back    <= 1'b0;
      rd_channel <= '0;
      rd_index   <= '0;
      ctx_active <= '0;
      ctx_job    <= '0;
      ctx_rec    <= '0;
      ctx_index  <= '0;
      ctx_first  <= '0;
      ctx_xor    <= '0;
      ctx_parity <= '0;
    end else begin
      rd_back <= slot_rd_valid && slot_rd_grant;
      if (slot_rd_valid && slot_rd_grant) begin
        turn       <= pick + 1'b1;
        rd_channel <= pick;
        rd_index   <= ctx_index[pick];
      end
      for (int c = 0; c < CHANNELS; c++) begin
        if ((slot_rd_valid && slot_rd_grant && pick == CH_IDX_W'(c)) || ctx_make[c]) begin
          ctx_index[c] <= ctx_index[c] + 1'b1;
        end
        if (ctx_finish[c]) begin
          ctx_active[c] <= 1'b0;
        end
        if (hold_load && hold_channel == CH_IDX_W'(c)) begin
          ctx_active[c] <= 1'b1;
          ctx_job[c]    <= hold_job;
          ctx_rec[c]    <= hold_rec;
          ctx_index[c]  <= '0;
          ctx_first[c]  <= hold_first;
          ctx_xor[c]    <= xor_out[JOB_IDX_W'(hold_job)];
          ctx_parity[c] <= hold_rec.kind == JOB_PARITY;
        end
      end
    end
  end

  // Queue slots per channel
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      queue_push[c] = ctx_make[c] || (rd_back && rd_channel == CH_IDX_W'(c));
      queue_data[c] = make_fetch(
        ctx_job[c],
        ctx_rec[c].block,
        ctx_rec[c].wordline,
        ctx_rec[c].die,
        ctx_rec[c].stream,
        ctx_rec[c].acc,
        ctx_make[c] ? ctx_index[c] : rd_index,
        slot_rd_data,
        ctx_first[c],
        ctx_xor[c],
        ctx_parity[c]
      );
    end
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_queue
    anf_fifo #(
        .T(anf_fetch_req_t),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(queue_push[c]),
        .in_ready(queue_ready[c]),
        .in_data(queue_data[c]),
        .out_valid(fetch_valid[c]),
        .out_ready(fetch_ready[c]),
        .out_data(fetch[c]),
        .count(queue_count[c])
    );
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < CHANNELS; c++) begin : g_check
    fetch_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        fetch_valid[c] && !fetch_ready[c] |=> fetch_valid[c] && $stable(
        fetch[c]
    ));
    queue_room :
    assert property (@(posedge clk) disable iff (!rst_n) queue_push[c] |-> queue_ready[c]);
    fetch_on_own_channel :
    assert property (@(posedge clk) disable iff (!rst_n) fetch_valid[c] |-> die_channel(
        CFG, fetch[c].ppa[DIE_W-1:0]
    ) == CH_W'(c));
  end
  start_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !start_ready |=> start_valid && $stable(
      start
  ));
`endif

endmodule
