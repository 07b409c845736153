// Staging output buffers and AXI write

module anf_stage_outbuf
  import anf_pkg::*;
#(
    parameter int unsigned ROW_AW = 11
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // codewords to return
    input  logic                      read_valid,
    output logic                      read_ready,
    input  logic     [STG_SLOT_W-1:0] read_stg_slot,
    input  logic     [           1:0] read_cw_index,
    input  anf_tag_t                  read_tag,
    input  logic     [    ADDR_W-1:0] read_addr,
    // zero fills of whole pages
    input  logic                      zero_valid,
    output logic                      zero_ready,
    input  logic     [CMD_SLOT_W-1:0] zero_slot,
    input  logic     [    ADDR_W-1:0] zero_addr,
    // array reads
    output logic                      row_valid,
    input  logic                      row_ready,
    output logic     [    ROW_AW-1:0] row_addr,
    input  logic                      row_rsp_valid,
    input  logic     [ STG_ROW_W-1:0] row_rsp_data,
    // failed exit checks
    output logic                      crc_fail_valid,
    input  logic                      crc_fail_ready,
    output logic     [STG_SLOT_W-1:0] crc_fail_slot,
    output logic                      exit_crc_error,
    // write responses, one per codeword and one per zero fill
    output logic                      b_event_valid,
    input  logic                      b_event_ready,
    output logic                      b_event_zero,
    output logic     [   OWNER_W-1:0] b_event_id,
    output logic                      b_event_ok,
    output logic                      bus_error,
    // AXI write
    output logic     [  AXI_ID_W-1:0] m_axi_awid,
    output logic     [    ADDR_W-1:0] m_axi_awaddr,
    output logic     [           7:0] m_axi_awlen,
    output logic     [           2:0] m_axi_awsize,
    output logic     [           1:0] m_axi_awburst,
    output logic     [           3:0] m_axi_awcache,
    output logic     [           2:0] m_axi_awprot,
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    output logic     [    DATA_W-1:0] m_axi_wdata,
    output logic     [  DATA_W/8-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    input  logic     [  AXI_ID_W-1:0] m_axi_bid,
    input  logic     [           1:0] m_axi_bresp,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned BUFFER_W = $clog2(BUFFERS);
  localparam int unsigned ROWS_PER_CW = STG_ROWS_PER_CW;
  localparam int unsigned ROW_CW_AW = $clog2(ROWS_PER_CW);
  localparam int unsigned QUARTERS = STG_ROW_W / DATA_W;
  localparam int unsigned QUARTER_W = $clog2(QUARTERS);
  localparam int unsigned CW_BEATS = DATA_BEATS_PER_CW;
  localparam int unsigned BEAT_W = $clog2(CW_BEATS);
  localparam int unsigned ZERO_BURSTS = CW_PER_SLOT;
  localparam int unsigned TRACK_DEPTH = 4;

  typedef enum logic [2:0] {
    BUF_FREE    = 3'd0,
    BUF_FILLING = 3'd1,
    BUF_READY   = 3'd2,
    BUF_WRITING = 3'd3,
    BUF_FAILED  = 3'd4
  } buffer_state_e;

  typedef struct packed {
    logic [STG_SLOT_W-1:0] stg_slot;
    anf_tag_t              tag;
    logic [ADDR_W-1:0]     addr;
  } buffer_job_t;

  typedef struct packed {
    logic                zero;
    logic [BUFFER_W-1:0] buffer;
  } burst_t;

  typedef struct packed {
    logic               zero;
    logic               last;
    logic [OWNER_W-1:0] id;
  } write_track_t;

  buffer_state_e [   BUFFERS-1:0] buffer_state;
  buffer_job_t   [   BUFFERS-1:0] buffer_job;

  // ---------------------------------------------------------------------------
  // Read-back from the array, a row per grant
  // ---------------------------------------------------------------------------

  logic                           fill_active;
  logic          [  BUFFER_W-1:0] fill_buffer;
  logic          [STG_SLOT_W-1:0] fill_slot;
  logic          [           1:0] fill_cw;
  logic          [ ROW_CW_AW-1:0] fill_row;
  logic                           any_free;
  logic          [  BUFFER_W-1:0] free_pick;
  logic                           fill_start;
  logic                           row_issue;
  logic          [  BUFFER_W-1:0] rsp_buffer;
  logic          [ ROW_CW_AW-1:0] rsp_row;

  // Pick a free buffer
  always_comb begin
    any_free  = 1'b0;
    free_pick = '0;
    for (int buffer = BUFFERS - 1; buffer >= 0; buffer--) begin
      if (buffer_state[buffer] == BUF_FREE) begin
        any_free  = 1'b1;
        free_pick = BUFFER_W'(buffer);
      end
    end
  end

  // Read the eight rows of one codeword at a time
  assign read_ready = !fill_active && any_free;
  assign fill_start = read_valid && read_ready;
  assign row_valid  = fill_active;
  assign row_addr   = {fill_slot, fill_cw, fill_row};
  assign row_issue  = row_valid && row_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active <= 1'b0;
      fill_buffer <= '0;
      fill_slot   <= '0;
      fill_cw     <= '0;
      fill_row    <= '0;
      rsp_buffer  <= '0;
      rsp_row     <= '0;
    end else begin
      if (fill_start) begin
        fill_active <= 1'b1;
        fill_buffer <= free_pick;
        fill_slot   <= read_stg_slot;
        fill_cw     <= read_cw_index;
        fill_row    <= '0;
      end
      if (row_issue) begin
        fill_row   <= fill_row + 1'b1;
        rsp_buffer <= fill_buffer;
        rsp_row    <= fill_row;
        if (fill_row == ROW_CW_AW'(ROWS_PER_CW - 1)) begin
          fill_active <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer RAM and exit CRC
  // ---------------------------------------------------------------------------

  logic                          buffer_read;
  logic [BUFFER_W+ROW_CW_AW-1:0] buffer_read_addr;
  logic [         STG_ROW_W-1:0] buffer_read_data;
  logic [          BUFFER_W-1:0] tag_id;
  logic                          check_valid;
  logic [          BUFFER_W-1:0] check_id;
  logic                          check_match;
  logic                          ready_valid;
  logic [          BUFFER_W-1:0] ready_buffer;
  logic                          load_buffer;
  logic                          checked_valid;
  logic [          BUFFER_W-1:0] checked_buffer;
  logic                          failed_any;
  logic [          BUFFER_W-1:0] failed_pick;

  anf_ram_1r1w #(
      .WIDTH(STG_ROW_W),
      .DEPTH(BUFFERS * ROWS_PER_CW)
  ) u_buffers (
      .clk(clk),
      .write(row_rsp_valid),
      .write_addr({rsp_buffer, rsp_row}),
      .write_data(row_rsp_data),
      .read(buffer_read),
      .read_addr(buffer_read_addr),
      .read_data(buffer_read_data)
  );

  anf_stage_crc #(
      .ID_W(BUFFER_W)
  ) u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .row_valid(row_rsp_valid),
      .row_first(rsp_row == '0),
      .row_last(rsp_row == ROW_CW_AW'(ROWS_PER_CW - 1)),
      .row_id(rsp_buffer),
      .row_data(row_rsp_data),
      .tag_id(tag_id),
      .tag(buffer_job[tag_id].tag),
      .check_valid(check_valid),
      .check_id(check_id),
      .check_match(check_match)
  );

  // Queue checked buffers for AW in check order, or start the AW at once
  anf_fifo #(
      .T(logic [BUFFER_W-1:0]),
      .DEPTH(BUFFERS)
  ) u_ready (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(check_valid && check_match && !(load_buffer && !ready_valid)),
      .in_ready(),
      .in_data(check_id),
      .out_valid(ready_valid),
      .out_ready(load_buffer && ready_valid),
      .out_data(ready_buffer),
      .count()
  );

  assign checked_valid  = ready_valid || (check_valid && check_match);
  assign checked_buffer = ready_valid ? ready_buffer : check_id;

  assign exit_crc_error = check_valid && !check_match;

  // Report failed buffers, then free them
  always_comb begin
    failed_any  = 1'b0;
    failed_pick = '0;
    for (int buffer = BUFFERS - 1; buffer >= 0; buffer--) begin
      if (buffer_state[buffer] == BUF_FAILED) begin
        failed_any  = 1'b1;
        failed_pick = BUFFER_W'(buffer);
      end
    end
  end

  assign crc_fail_valid = failed_any;
  assign crc_fail_slot  = buffer_job[failed_pick].stg_slot;

  // ---------------------------------------------------------------------------
  // AW, one burst per codeword and four per zero fill
  // ---------------------------------------------------------------------------

  logic                        aw_zero;
  logic         [BUFFER_W-1:0] aw_buffer;
  logic                        aw_track_last;
  logic         [ OWNER_W-1:0] aw_id;
  logic                        zero_active;
  logic         [         1:0] zero_burst;
  logic         [ ADDR_W-13:0] zero_page;
  logic         [ OWNER_W-1:0] zero_id;
  logic                        track_room;
  logic                        track_valid;
  write_track_t                track_head;
  logic                        burst_room;
  logic                        aw_idle;
  logic                        zero_turn;
  logic                        aw_take;
  logic                        load_next_zero;
  logic                        load_first_zero;
  logic                        buffer_done;
  logic         [BUFFER_W-1:0] done_buffer;

  // Start the next AW, a codeword or a zero fill burst
  assign aw_idle = !m_axi_awvalid && track_room && burst_room;
  assign load_next_zero = aw_idle && zero_active;
  assign load_buffer = aw_idle && !zero_active && checked_valid && !(zero_turn && zero_valid);
  assign load_first_zero = aw_idle && !zero_active && zero_valid && (!checked_valid || zero_turn);
  assign zero_ready = load_first_zero;
  assign aw_take = m_axi_awvalid && m_axi_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_awaddr  <= '0;
      aw_zero       <= 1'b0;
      aw_buffer     <= '0;
      aw_track_last <= 1'b0;
      aw_id         <= '0;
      zero_active   <= 1'b0;
      zero_burst    <= '0;
      zero_page     <= '0;
      zero_id       <= '0;
      zero_turn     <= 1'b0;
    end else begin
      if (aw_take) begin
        m_axi_awvalid <= 1'b0;
      end

      // Let a waiting zero fill go after each codeword
      if (load_buffer && zero_valid) begin
        zero_turn <= 1'b1;
      end else if (load_first_zero) begin
        zero_turn <= 1'b0;
      end

      if (load_buffer) begin
        m_axi_awvalid <= 1'b1;
        m_axi_awaddr  <= buffer_job[checked_buffer].addr;
        aw_zero       <= 1'b0;
        aw_buffer     <= checked_buffer;
        aw_track_last <= 1'b1;
        aw_id         <= OWNER_W'(buffer_job[checked_buffer].stg_slot);
      end
      if (load_first_zero) begin
        m_axi_awvalid <= 1'b1;
        m_axi_awaddr  <= zero_addr;
        aw_zero       <= 1'b1;
        aw_track_last <= 1'b0;
        aw_id         <= OWNER_W'(zero_slot);
        zero_active   <= 1'b1;
        zero_burst    <= 2'd1;
        zero_page     <= zero_addr[ADDR_W-1:12];
        zero_id       <= OWNER_W'(zero_slot);
      end
      // Later zero bursts follow at the next codeword address
      if (load_next_zero) begin
        m_axi_awvalid <= 1'b1;
        m_axi_awaddr  <= {zero_page, zero_burst, 10'h000};
        aw_zero       <= 1'b1;
        aw_track_last <= zero_burst == 2'(ZERO_BURSTS - 1);
        aw_id         <= zero_id;
        zero_burst    <= zero_burst + 2'd1;
        if (zero_burst == 2'(ZERO_BURSTS - 1)) begin
          zero_active <= 1'b0;
        end
      end
    end
  end

  assign m_axi_awid    = '0;
  assign m_axi_awlen   = 8'(CW_BEATS - 1);
  assign m_axi_awsize  = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;

  // Buffer states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_state <= {BUFFERS{BUF_FREE}};
      buffer_job   <= '0;
    end else begin
      if (fill_start) begin
        buffer_state[free_pick] <= BUF_FILLING;
        buffer_job[free_pick]   <= '{stg_slot: read_stg_slot, tag: read_tag, addr: read_addr};
      end
      if (check_valid) begin
        buffer_state[check_id] <= check_match ? BUF_READY : BUF_FAILED;
      end
      if (crc_fail_valid && crc_fail_ready) begin
        buffer_state[failed_pick] <= BUF_FREE;
      end
      if (load_buffer) begin
        buffer_state[checked_buffer] <= BUF_WRITING;
      end
      if (buffer_done) begin
        buffer_state[done_buffer] <= BUF_FREE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // W, beats in AW order
  // ---------------------------------------------------------------------------

  // Bursts whose AW has gone, current and next
  logic                   current_valid;
  burst_t                 current;
  logic                   next_valid;
  burst_t                 next;
  burst_t                 burst_in;
  logic   [   BEAT_W-1:0] load_beat;
  logic   [QUARTER_W-1:0] load_quarter;
  logic   [ROW_CW_AW-1:0] load_row;
  logic                   held_valid;
  logic   [ BUFFER_W-1:0] held_buffer;
  logic   [ROW_CW_AW-1:0] held_row;
  logic                   row_here;
  logic                   load;
  logic                   load_end;
  logic                   prefetch_next;

  // Load a beat into the W register when it is empty or taken
  assign burst_in = '{zero: aw_zero, buffer: aw_buffer};
  assign burst_room = !next_valid;

  assign load_quarter = load_beat[QUARTER_W-1:0];
  assign load_row = load_beat[BEAT_W-1:QUARTER_W];

  // The RAM output keeps the row read last until the next read
  assign row_here = held_valid && held_buffer == current.buffer && held_row == load_row;
  assign load = current_valid && (current.zero || row_here) && (!m_axi_wvalid || m_axi_wready);
  assign load_end = load && load_beat == BEAT_W'(CW_BEATS - 1);
  assign prefetch_next = load_end && next_valid && !next.zero;
  assign buffer_done = load_end && !current.zero;
  assign done_buffer = current.buffer;

  // Read the next row as the last quarter of a row is loaded, else on demand
  always_comb begin
    buffer_read      = 1'b0;
    buffer_read_addr = {current.buffer, load_row};
    if (load && load_quarter == QUARTER_W'(QUARTERS - 1)) begin
      if (prefetch_next) begin
        buffer_read      = 1'b1;
        buffer_read_addr = {next.buffer, ROW_CW_AW'(0)};
      end else if (!load_end && !current.zero) begin
        buffer_read      = 1'b1;
        buffer_read_addr = {current.buffer, load_row + 1'b1};
      end
    end else if (current_valid && !current.zero && !row_here) begin
      buffer_read = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid <= 1'b0;
      current       <= '0;
      next_valid    <= 1'b0;
      next          <= '0;
      load_beat     <= '0;
      held_valid    <= 1'b0;
      held_buffer   <= '0;
      held_row      <= '0;
      m_axi_wvalid  <= 1'b0;
      m_axi_wlast   <= 1'b0;
    end else begin
      // Move bursts along
      if (load_end) begin
        current_valid <= next_valid || aw_take;
        current       <= next_valid ? next : burst_in;
        next_valid    <= next_valid && aw_take;
        next          <= burst_in;
      end else if (aw_take) begin
        if (current_valid) begin
          next_valid <= 1'b1;
          next       <= burst_in;
        end else begin
          current_valid <= 1'b1;
          current       <= burst_in;
        end
      end

      if (buffer_read) begin
        held_valid  <= 1'b1;
        held_buffer <= buffer_read_addr[BUFFER_W+ROW_CW_AW-1:ROW_CW_AW];
        held_row    <= buffer_read_addr[ROW_CW_AW-1:0];
      end else if (load_end) begin
        held_valid <= 1'b0;
      end

      if (load) begin
        load_beat    <= load_beat + 1'b1;
        m_axi_wvalid <= 1'b1;
        m_axi_wlast  <= load_end;
      end else if (m_axi_wready) begin
        m_axi_wvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      m_axi_wdata <= current.zero ? '0 : buffer_read_data[load_quarter*DATA_W+:DATA_W];
    end
  end

  assign m_axi_wstrb = '1;

  // ---------------------------------------------------------------------------
  // B, in AW order
  // ---------------------------------------------------------------------------

  logic zero_error;

  anf_fifo #(
      .T(write_track_t),
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_take),
      .in_ready(track_room),
      .in_data('{zero: aw_zero, last: aw_track_last, id: aw_id}),
      .out_valid(track_valid),
      .out_ready(m_axi_bvalid && m_axi_bready),
      .out_data(track_head),
      .count()
  );

  assign m_axi_bready = track_valid && !b_event_valid;
  assign bus_error = m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00;

  // Report a zero fill once, after its last burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_event_valid <= 1'b0;
      b_event_zero  <= 1'b0;
      b_event_id    <= '0;
      b_event_ok    <= 1'b0;
      zero_error    <= 1'b0;
    end else begin
      if (b_event_valid && b_event_ready) begin
        b_event_valid <= 1'b0;
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (track_head.zero && !track_head.last) begin
          zero_error <= zero_error || m_axi_bresp != 2'b00;
        end else begin
          zero_error    <= 1'b0;
          b_event_valid <= 1'b1;
          b_event_zero  <= track_head.zero;
          b_event_id    <= track_head.id;
          b_event_ok    <= m_axi_bresp == 2'b00 && !(track_head.zero && zero_error);
        end
      end
    end
  end

`ifndef SYNTHESIS
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ));
  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));
  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      m_axi_bresp
  ) && $stable(
      m_axi_bid
  ));
  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> track_valid);
  in_order_ids :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> m_axi_bid == '0);
  burst_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> !next_valid || load_end);
  ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> buffer_state[check_id] == BUF_FILLING);
  write_only_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_buffer |-> buffer_state[checked_buffer] == (ready_valid ? BUF_READY : BUF_FILLING));
  fill_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_rsp_valid |-> buffer_state[rsp_buffer] == BUF_FILLING);
  read_not_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_read |-> buffer_state[buffer_read_addr[BUFFER_W+ROW_CW_AW-1:ROW_CW_AW]] == BUF_WRITING);
`endif

endmodule
