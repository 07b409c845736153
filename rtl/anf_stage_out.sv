// Staging read return with exit CRC check

module anf_stage_out
  import anf_pkg::*;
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
    // array reads
    output logic                                         row_valid,
    input  logic                                         row_ready,
    output logic           [    ROW_AW-1:0]              row_addr,
    input  logic                                         row_rsp_valid,
    input  logic           [ STG_ROW_W-1:0]              row_rsp_data,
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
  logic                             job_valid;
  logic                             job_ready;
  read_job_t                        job;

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
      .in_valid(read_push && !(job_ready && !read_valid)),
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
  // Output buffers, exit CRC and AXI write
  // ---------------------------------------------------------------------------

  logic                  crc_valid;
  logic                  crc_take;
  logic [STG_SLOT_W-1:0] crc_slot;
  logic                  b_valid;
  logic                  b_take;
  logic                  b_zero;
  logic [   OWNER_W-1:0] b_id;
  logic                  b_ok;

  // Pass a looked-up codeword straight on when no job is queued
  assign job_valid = read_valid || read_push;
  assign job       = read_valid ? read_head : read_in;
  assign read_pop  = job_ready && read_valid;

  anf_stage_outbuf #(
      .ROW_AW(ROW_AW)
  ) u_outbuf (
      .clk(clk),
      .rst_n(rst_n),
      .read_valid(job_valid),
      .read_ready(job_ready),
      .read_stg_slot(job.stg_slot),
      .read_cw_index(job.cw_index),
      .read_tag(job.tag),
      .read_addr(job.addr),
      .zero_valid(zero_job_valid),
      .zero_ready(zero_pop),
      .zero_slot(zero_head.slot),
      .zero_addr(zero_head.addr),
      .row_valid(row_valid),
      .row_ready(row_ready),
      .row_addr(row_addr),
      .row_rsp_valid(row_rsp_valid),
      .row_rsp_data(row_rsp_data),
      .crc_fail_valid(crc_valid),
      .crc_fail_ready(crc_take),
      .crc_fail_slot(crc_slot),
      .exit_crc_error(exit_crc_error),
      .b_event_valid(b_valid),
      .b_event_ready(b_take),
      .b_event_zero(b_zero),
      .b_event_id(b_id),
      .b_event_ok(b_ok),
      .bus_error(bus_error),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready)
  );

  assign crc_take = resolve_take == RESOLVE_CRC;
  assign b_take   = resolve_take == RESOLVE_B;

  // ---------------------------------------------------------------------------
  // Write responses and completion
  // ---------------------------------------------------------------------------

  resolve_t                             resolve_event;
  logic           [     SLOTS-1:0][2:0] resolved;
  anf_status_e    [     SLOTS-1:0]      slot_status;
  logic           [STG_SLOT_W-1:0]      event_slot;
  anf_status_e                          merged;
  logic                                 done_push;
  logic                                 done_room;
  anf_read_done_t                       done_in;
  logic                                 slot_complete;

  // Hold a failed result until it is resolved
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_valid <= 1'b0;
      fail_event <= '0;
    end else begin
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

  // Take one event a cycle
  always_comb begin
    resolve_take  = RESOLVE_NONE;
    resolve_event = '{direct: b_zero, id: b_id, status: b_ok ? ST_OK : ST_BUS_ERROR};
    if (done_room) begin
      if (b_valid) begin
        resolve_take = RESOLVE_B;
      end else if (crc_valid) begin
        resolve_take  = RESOLVE_CRC;
        resolve_event = '{direct: 1'b0, id: OWNER_W'(crc_slot), status: ST_DATA_INTEGRITY};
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
  one_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) read_push |-> read_room);
  zero_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) zero_push |-> zero_room);
  resolve_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      resolve_take != RESOLVE_NONE && !resolve_event.direct |-> resolved[event_slot] != 3'd4);
`endif

endmodule
