// Staging read return with exit CRC check

module anf_stage_out
  import anf_pkg::*;
  import anf_crc_pkg::*;
#(
    parameter int unsigned SLOTS  = 64,
    parameter int unsigned ROW_AW = 11
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // decode results
    input  logic                                         result_valid,
    output logic                                         result_ready,
    // Error and iteration counts are for the statistics counters
    /* verilator lint_off UNUSEDSIGNAL */
    input  anf_cw_result_t                               result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                         result_data_written,
    output logic                                         result_data_used,
    // unmapped reads
    input  logic                                         zero_valid,
    output logic                                         zero_ready,
    input  anf_zero_req_t                                zero,
    // address table
    output logic                                         table_valid,
    output logic           [CMD_SLOT_W-1:0]              table_index,
    input  logic           [   ADDR_W-13:0]              table_data,
    // codeword reader
    output logic                                         reader_start_valid,
    input  logic                                         reader_start_ready,
    output logic           [    ROW_AW-1:0]              reader_start_row,
    input  logic                                         beat_valid,
    output logic                                         beat_ready,
    input  logic           [    DATA_W-1:0]              beat_data,
    input  logic           [           4:0]              beat_index,
    input  logic                                         beat_last,
    // slot owners and release
    input  logic           [     SLOTS-1:0][OWNER_W-1:0] slot_owner,
    output logic                                         free_valid,
    output logic           [STG_SLOT_W-1:0]              free_slot,
    // completions
    output logic                                         read_done_valid,
    input  logic                                         read_done_ready,
    output anf_read_done_t                               read_done,
    // AXI write
    output logic           [  AXI_ID_W-1:0]              m_axi_awid,
    output logic           [    ADDR_W-1:0]              m_axi_awaddr,
    output logic           [           7:0]              m_axi_awlen,
    output logic           [           2:0]              m_axi_awsize,
    output logic           [           1:0]              m_axi_awburst,
    output logic           [           3:0]              m_axi_awcache,
    output logic           [           2:0]              m_axi_awprot,
    output logic                                         m_axi_awvalid,
    input  logic                                         m_axi_awready,
    output logic           [    DATA_W-1:0]              m_axi_wdata,
    output logic           [  DATA_W/8-1:0]              m_axi_wstrb,
    output logic                                         m_axi_wlast,
    output logic                                         m_axi_wvalid,
    input  logic                                         m_axi_wready,
    input  logic           [  AXI_ID_W-1:0]              m_axi_bid,
    input  logic           [           1:0]              m_axi_bresp,
    input  logic                                         m_axi_bvalid,
    output logic                                         m_axi_bready,
    // events
    output logic                                         exit_crc_error,
    output logic                                         bus_error,
    output logic                                         uncorrectable
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned CW_BEATS = 32;


  typedef enum logic [1:0] {
    BUF_FREE    = 2'd0,
    BUF_FILLING = 2'd1,
    BUF_READY   = 2'd2,
    BUF_WRITING = 2'd3
  } buffer_state_e;

  typedef struct packed {
    logic [STG_SLOT_W-1:0] stg_slot;
    logic [1:0]            cw_index;
    anf_tag_t              tag;
    logic [ADDR_W-1:0]     addr;
  } read_job_t;

  typedef struct packed {
    logic [CMD_SLOT_W-1:0] slot;
    logic [ADDR_W-1:0]     addr;
  } zero_job_t;

  typedef struct packed {
    logic               zero;
    logic               last;
    logic [OWNER_W-1:0] id;
  } write_track_t;

  typedef struct packed {
    logic               direct;
    logic [OWNER_W-1:0] id;
    anf_status_e        status;
  } resolve_t;

  // ---------------------------------------------------------------------------
  // Intake and address lookup
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    RESOLVE_NONE = 2'd0,
    RESOLVE_B    = 2'd1,
    RESOLVE_CRC  = 2'd2,
    RESOLVE_FAIL = 2'd3
  } resolve_source_e;

  resolve_source_e                  resolve_take;
  logic                             write_start_buffer;
  logic                             write_done_buffer;
  logic                             write_index;
  logic                             write_pick;
  logic                             result_ok;
  logic                             lookup_valid;
  logic                             lookup_zero;
  anf_tag_t                         lookup_tag;
  logic            [STG_SLOT_W-1:0] lookup_stg_slot;
  logic            [           1:0] lookup_cw;
  logic            [CMD_SLOT_W-1:0] lookup_slot;
  logic                             take_result;
  logic                             take_zero;
  logic                             read_push;
  logic                             read_room;
  logic                             read_valid;
  logic                             read_pop;
  read_job_t                        read_head;
  read_job_t                        read_in;
  logic                             zero_push;
  logic                             zero_room;
  logic                             zero_job_valid;
  logic                             zero_pop;
  zero_job_t                        zero_head;
  zero_job_t                        zero_in;
  logic                             fail_valid;
  resolve_t                         fail_event;

  assign result_ok = result.status == DEC_OK;

  // Take a failed result, or look up the buffer address of a good one or a zero fill
  always_comb begin
    take_result = 1'b0;
    take_zero   = 1'b0;
    if (result_valid && !result_ok) begin
      take_result = !fail_valid;
    end else if (result_valid && result_data_written && !lookup_valid && read_room) begin
      take_result = 1'b1;
    end else if (zero_valid && !lookup_valid && zero_room && !result_valid) begin
      take_zero = 1'b1;
    end
  end

  assign result_ready     = take_result;
  assign zero_ready       = take_zero;
  assign result_data_used = take_result && result_ok;
  assign table_valid      = (take_result && result_ok) || take_zero;
  assign table_index      = take_zero ? zero.slot : result.desc.owner;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid    <= 1'b0;
      lookup_zero     <= 1'b0;
      lookup_tag      <= '0;
      lookup_stg_slot <= '0;
      lookup_cw       <= '0;
      lookup_slot     <= '0;
    end else begin
      lookup_valid <= table_valid;
      if (table_valid) begin
        lookup_zero     <= take_zero;
        lookup_tag      <= result.tag;
        lookup_stg_slot <= result.desc.stg_slot;
        lookup_cw       <= result.desc.cw_index;
        lookup_slot     <= zero.slot;
      end
    end
  end

  assign read_push = lookup_valid && !lookup_zero;
  assign zero_push = lookup_valid && lookup_zero;
  assign read_in = '{
          stg_slot: lookup_stg_slot,
          cw_index: lookup_cw,
          tag: lookup_tag,
          addr: {table_data, lookup_cw, 10'h000}
      };
  assign zero_in = '{slot: lookup_slot, addr: {table_data, 12'h000}};

  anf_fifo #(
      .T(read_job_t),
      .DEPTH(2)
  ) u_read_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_push),
      .in_ready(read_room),
      .in_data(read_in),
      .out_valid(read_valid),
      .out_ready(read_pop),
      .out_data(read_head),
      .count()
  );

  anf_fifo #(
      .T(zero_job_t),
      .DEPTH(2)
  ) u_zero_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(zero_push),
      .in_ready(zero_room),
      .in_data(zero_in),
      .out_valid(zero_job_valid),
      .out_ready(zero_pop),
      .out_data(zero_head),
      .count()
  );

  // ---------------------------------------------------------------------------
  // Output buffers with the exit CRC
  // ---------------------------------------------------------------------------

  buffer_state_e [BUFFERS-1:0]                           buffer_state;
  read_job_t     [BUFFERS-1:0]                           buffer_job;
  logic          [BUFFERS-1:0][CW_BEATS-1:0][DATA_W-1:0] buffer_data;
  logic                                                  fill_index;
  logic          [       31:0]                           crc;
  logic                                                  check_pending;
  logic          [       31:0]                           crc_final;
  logic                                                  crc_match;
  logic                                                  crc_valid;
  resolve_t                                              crc_event;

  assign reader_start_valid = read_valid && buffer_state[fill_index] == BUF_FREE && !check_pending;
  assign reader_start_row   = {read_head.stg_slot, read_head.cw_index, 3'b000};
  assign read_pop           = reader_start_valid && reader_start_ready;
  assign beat_ready         = !check_pending;

  assign crc_final          = ~crc32_step96(crc, buffer_job[fill_index].tag[95:0]);
  assign crc_match          = crc_final == buffer_job[fill_index].tag.crc;

  // Fill one buffer while the other drains
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_state  <= {BUFFERS{BUF_FREE}};
      buffer_job    <= '0;
      fill_index    <= 1'b0;
      crc           <= CRC_INIT;
      check_pending <= 1'b0;
      crc_valid     <= 1'b0;
      crc_event     <= '0;
    end else begin
      if (read_pop) begin
        buffer_state[fill_index] <= BUF_FILLING;
        buffer_job[fill_index]   <= read_head;
        crc                      <= CRC_INIT;
      end

      if (beat_valid && beat_ready) begin
        crc <= crc32_step256(crc, beat_data);
        if (beat_last) begin
          check_pending <= 1'b1;
        end
      end

      if (crc_valid && resolve_take == RESOLVE_CRC) begin
        crc_valid <= 1'b0;
      end

      // Release only a codeword whose CRC matches
      if (check_pending && !crc_valid) begin
        check_pending <= 1'b0;
        fill_index    <= !fill_index;
        if (crc_match) begin
          buffer_state[fill_index] <= BUF_READY;
        end else begin
          buffer_state[fill_index] <= BUF_FREE;
          crc_valid <= 1'b1;
          crc_event <= '{
              direct: 1'b0,
              id: OWNER_W'(buffer_job[fill_index].stg_slot),
              status: ST_DATA_INTEGRITY
          };
        end
      end

      if (write_done_buffer) begin
        buffer_state[write_index] <= BUF_FREE;
      end
      if (write_start_buffer) begin
        buffer_state[write_pick] <= BUF_WRITING;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && beat_ready) begin
      buffer_data[fill_index][beat_index] <= beat_data;
    end
  end

  assign exit_crc_error = check_pending && !crc_valid && !crc_match;

  // ---------------------------------------------------------------------------
  // AXI write engine
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    WR_IDLE = 2'd0,
    WR_ADDR = 2'd1,
    WR_DATA = 2'd2
  } write_state_e;

  write_state_e       write_state;
  logic               write_zero;
  logic         [6:0] write_beat;
  logic         [6:0] write_beats;
  write_track_t       write_track;
  logic               write_start_zero;
  logic               track_room;
  logic               track_valid;
  write_track_t       track_head;
  logic               track_push;
  logic               last_beat;
  logic         [1:0] write_burst;
  logic               zero_error;

  // Prefer the older buffer, a failed CRC check can leave the younger one ready first
  assign write_pick = (buffer_state[write_index] == BUF_READY) ? write_index : !write_index;
  assign write_start_buffer = write_state == WR_IDLE && buffer_state[write_pick] == BUF_READY
      && track_room;
  assign write_start_zero = write_state == WR_IDLE && !write_start_buffer && zero_job_valid
      && track_room;
  assign last_beat = write_beat == write_beats - 7'd1;
  assign write_done_buffer = !write_zero && m_axi_wvalid && m_axi_wready && last_beat;
  assign zero_pop = write_start_zero;
  assign track_push = m_axi_wvalid && m_axi_wready && last_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_state  <= WR_IDLE;
      write_zero   <= 1'b0;
      write_beat   <= '0;
      write_beats  <= '0;
      write_burst  <= '0;
      write_index  <= 1'b0;
      write_track  <= '0;
      m_axi_awaddr <= '0;
      m_axi_awlen  <= '0;
    end else begin
      unique case (write_state)
        WR_IDLE: begin
          if (write_start_buffer) begin
            write_state <= WR_ADDR;
            write_zero <= 1'b0;
            write_beats <= 7'(CW_BEATS);
            write_index <= write_pick;
            write_burst <= 2'd3;
            write_track <= '{
                zero: 1'b0,
                last: 1'b1,
                id: OWNER_W'(buffer_job[write_pick].stg_slot)
            };
            m_axi_awaddr <= buffer_job[write_pick].addr;
            m_axi_awlen <= 8'(CW_BEATS - 1);
          end else if (write_start_zero) begin
            write_state  <= WR_ADDR;
            write_zero   <= 1'b1;
            write_beats  <= 7'(CW_BEATS);
            write_burst  <= 2'd0;
            write_track  <= '{zero: 1'b1, last: 1'b0, id: OWNER_W'(zero_head.slot)};
            m_axi_awaddr <= zero_head.addr;
            m_axi_awlen  <= 8'(CW_BEATS - 1);
          end
          write_beat <= '0;
        end
        WR_ADDR: begin
          if (m_axi_awready) begin
            write_state <= WR_DATA;
          end
        end
        WR_DATA: begin
          if (m_axi_wready) begin
            write_beat <= write_beat + 7'd1;
            if (last_beat) begin
              write_beat <= '0;
              if (write_burst == 2'd3) begin
                write_state <= WR_IDLE;
                if (!write_zero) begin
                  write_index <= !write_index;
                end
              end else begin
                // Zero fills go out as four codeword bursts
                write_state         <= WR_ADDR;
                write_burst         <= write_burst + 2'd1;
                write_track.last    <= write_burst == 2'd2;
                m_axi_awaddr[11:10] <= write_burst + 2'd1;
              end
            end
          end
        end
        default: write_state <= WR_IDLE;
      endcase
    end
  end

  assign m_axi_awid    = '0;
  assign m_axi_awsize  = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awvalid = write_state == WR_ADDR;
  assign m_axi_wvalid  = write_state == WR_DATA;
  assign m_axi_wdata   = write_zero ? '0 : buffer_data[write_index][write_beat[4:0]];
  assign m_axi_wstrb   = '1;
  assign m_axi_wlast   = last_beat;

  anf_fifo #(
      .T(write_track_t),
      .DEPTH(4)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(track_push),
      .in_ready(track_room),
      .in_data(write_track),
      .out_valid(track_valid),
      .out_ready(m_axi_bvalid && m_axi_bready),
      .out_data(track_head),
      .count()
  );

  // ---------------------------------------------------------------------------
  // Write responses and completion
  // ---------------------------------------------------------------------------

  logic                                 b_valid;
  resolve_t                             b_event;
  resolve_t                             resolve_event;
  logic           [     SLOTS-1:0][2:0] resolved;
  anf_status_e    [     SLOTS-1:0]      slot_status;
  logic           [STG_SLOT_W-1:0]      event_slot;
  anf_status_e                          merged;
  logic                                 done_push;
  logic                                 done_room;
  anf_read_done_t                       done_in;
  logic                                 slot_complete;

  assign m_axi_bready = track_valid && !b_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid    <= 1'b0;
      b_event    <= '0;
      zero_error <= 1'b0;
      fail_valid <= 1'b0;
      fail_event <= '0;
    end else begin
      if (resolve_take == RESOLVE_B) begin
        b_valid <= 1'b0;
      end
      // Report a zero fill once, after its fourth burst
      if (m_axi_bvalid && m_axi_bready) begin
        if (track_head.zero && !track_head.last) begin
          zero_error <= zero_error || m_axi_bresp != 2'b00;
        end else begin
          zero_error <= 1'b0;
          b_valid <= 1'b1;
          b_event <= '{
              direct: track_head.zero,
              id: track_head.id,
              status:
              (
              m_axi_bresp == 2'b00 && !(track_head.zero && zero_error)
              ) ?
              ST_OK
              :
              ST_BUS_ERROR
          };
        end
      end

      if (resolve_take == RESOLVE_FAIL) begin
        fail_valid <= 1'b0;
      end
      if (take_result && !result_ok) begin
        fail_valid <= 1'b1;
        fail_event <= '{
            direct: 1'b0,
            id: OWNER_W'(result.desc.stg_slot),
            status: ST_UNCORRECTABLE
        };
      end
    end
  end

  assign bus_error = m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00;

  // Take one event a cycle
  always_comb begin
    resolve_take  = RESOLVE_NONE;
    resolve_event = b_event;
    if (done_room) begin
      if (b_valid) begin
        resolve_take = RESOLVE_B;
      end else if (crc_valid) begin
        resolve_take  = RESOLVE_CRC;
        resolve_event = crc_event;
      end else if (fail_valid) begin
        resolve_take  = RESOLVE_FAIL;
        resolve_event = fail_event;
      end
    end
  end

  // Keep the most severe status of the four codewords
  function automatic logic [1:0] severity(anf_status_e status);
    unique case (status)
      ST_UNCORRECTABLE: return 2'd3;
      ST_DATA_INTEGRITY: return 2'd2;
      ST_BUS_ERROR: return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  assign event_slot = resolve_event.id[STG_SLOT_W-1:0];
  assign merged = (severity(
      resolve_event.status
  ) > severity(
      slot_status[event_slot]
  )) ? resolve_event.status : slot_status[event_slot];
  assign slot_complete = resolve_take != RESOLVE_NONE && !resolve_event.direct
      && resolved[event_slot] == 3'd3;

  assign done_push = resolve_take != RESOLVE_NONE && (resolve_event.direct || slot_complete);
  assign done_in = resolve_event.direct ?
      '{slot: CMD_SLOT_W'(resolve_event.id), status: resolve_event.status} :
      '{slot: CMD_SLOT_W'(slot_owner[event_slot]), status: merged};
  assign free_valid = slot_complete;
  assign free_slot = event_slot;
  assign uncorrectable = done_push && done_in.status == ST_UNCORRECTABLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolved    <= '0;
      slot_status <= {SLOTS{ST_OK}};
    end else if (resolve_take != RESOLVE_NONE && !resolve_event.direct) begin
      if (slot_complete) begin
        resolved[event_slot]    <= '0;
        slot_status[event_slot] <= ST_OK;
      end else begin
        resolved[event_slot]    <= resolved[event_slot] + 3'd1;
        slot_status[event_slot] <= merged;
      end
    end
  end

  anf_fifo #(
      .T(anf_read_done_t),
      .DEPTH(4)
  ) u_done (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(done_push),
      .in_ready(done_room),
      .in_data(done_in),
      .out_valid(read_done_valid),
      .out_ready(read_done_ready),
      .out_data(read_done),
      .count()
  );

`ifndef SYNTHESIS
  host_reads_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> result.desc.rclass == RC_HOST);
  aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid);
  w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid);
  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> track_valid);
  in_order_ids :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> m_axi_bid == '0);
  no_write_of_bad_crc :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_start_buffer |-> buffer_state[write_pick] == BUF_READY);
`endif

endmodule
