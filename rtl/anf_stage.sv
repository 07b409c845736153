// Staging buffer

module anf_stage
  import anf_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    // Each unit reads only its own policy fields
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_policy_t policy,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic init_done,
    input logic addr_bind_valid,
    output logic addr_bind_ready,
    input anf_stg_bind_t addr_bind,
    input logic zero_valid,
    output logic zero_ready,
    input anf_zero_req_t zero,
    output logic read_done_valid,
    input logic read_done_ready,
    output anf_read_done_t read_done,
    output logic fetch_err_valid,
    input logic fetch_err_ready,
    output anf_fetch_err_t fetch_err,
    output logic fetch_err_refetch,
    output logic [BLOCK_W-1:0] fetch_err_block,
    output logic refetch_fail_valid,
    output anf_stream_e refetch_fail_stream,
    output logic refetch_fail_acc,
    input logic stg_alloc_valid,
    output logic stg_alloc_ready,
    input anf_stg_alloc_req_t stg_alloc,
    output logic stg_grant_valid,
    input logic stg_grant_ready,
    output anf_stg_alloc_rsp_t stg_grant,
    input logic [CFG.channels-1:0] fetch_valid,
    output logic [CFG.channels-1:0] fetch_ready,
    input anf_fetch_req_t [CFG.channels-1:0] fetch,
    output logic [CFG.channels-1:0] enc_slot_valid,
    input logic [CFG.channels-1:0] enc_slot_ready,
    output anf_enc_slot_t [CFG.channels-1:0] enc_slot,
    input logic stg_rd_valid,
    output logic stg_rd_ready,
    input anf_stg_rd_req_t stg_rd,
    output logic stg_data_valid,
    input logic stg_data_ready,
    output anf_stg_rd_beat_t stg_data,
    input logic dec_wr_valid,
    output logic dec_wr_ready,
    input anf_stg_wr_t dec_wr,
    input logic dec_result_valid,
    output logic dec_result_ready,
    input anf_cw_result_t dec_result,
    output logic gc_result_valid,
    input logic gc_result_ready,
    output anf_cw_result_t gc_result,
    input logic gc_free_valid,
    input logic [STG_SLOT_W-1:0] gc_free_slot,
    input logic recov_move_valid,
    input logic [STG_SLOT_W-1:0] recov_move_slot,
    output logic exit_crc_error,
    output logic bus_error,
    output logic uncorrectable,
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [DATA_W-1:0] m_axi_wdata,
    output logic [DATA_W/8-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic [DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready
);

  localparam int unsigned ROWS = 2048;
  localparam int unsigned ROW_W = 1024;
  localparam int unsigned ROW_AW = $clog2(ROWS);
  localparam int unsigned SLOTS = CFG.stage_slots;
  localparam int unsigned GC_READS_IN_FLIGHT = 32;
  localparam int unsigned FREERS = 3;
  localparam int unsigned FREE_ENC = 0;
  localparam int unsigned FREE_FETCH = 1;
  localparam int unsigned FREE_OUT = 2;
  localparam int unsigned ROW_CW_AW = $clog2(STG_ROWS_PER_CW);
  localparam int unsigned CODEWORDS = ROWS / STG_ROWS_PER_CW;
  localparam int unsigned CW_AW = ROW_AW - ROW_CW_AW;

  logic                                  running;
  logic [    FREERS-1:0]                 free_valid;
  logic [    FREERS-1:0][STG_SLOT_W-1:0] free_slot;
  logic [     SLOTS-1:0][   OWNER_W-1:0] slot_owner;
  logic [     SLOTS-1:0]                 slot_gc;

  // Slot allocation from the fetch engine
  logic                                  fetch_alloc_valid;
  logic                                  fetch_alloc_ready;
  logic [   OWNER_W-1:0]                 fetch_alloc_owner;
  logic [STG_SLOT_W-1:0]                 fetch_alloc_slot;

  // Address table
  logic                                  fetch_table_valid;
  logic                                  fetch_table_ready;
  logic [CMD_SLOT_W-1:0]                 fetch_table_index;
  logic                                  out_table_valid;
  logic [CMD_SLOT_W-1:0]                 out_table_index;
  logic [   ADDR_W-13:0]                 table_data;

  // Array ports
  logic                                  fetch_row_valid;
  logic                                  fetch_row_ready;
  logic [    ROW_AW-1:0]                 fetch_row;
  logic [     ROW_W-1:0]                 fetch_row_data;
  logic                                  out_row_valid;
  logic                                  out_row_ready;
  logic [    ROW_AW-1:0]                 out_row;
  logic                                  out_rsp_valid;
  logic                                  enc_row_valid;
  logic                                  enc_row_ready;
  logic [    ROW_AW-1:0]                 enc_row;
  logic                                  enc_rsp_valid;
  logic                                  dec_row_valid;
  logic                                  dec_row_ready;
  logic [    ROW_AW-1:0]                 dec_row;
  logic [     ROW_W-1:0]                 dec_row_data;
  logic [     ROW_W-1:0]                 array_data;

  // Encoder reader
  logic                                  enc_start_ready;
  logic                                  enc_release;
  logic                                  enc_beat_valid;
  logic [           4:0]                 enc_beat_index;

  // Decoder rows
  logic                                  dec_wr_take;
  logic                                  dec_last_row;
  logic [     CW_AW-1:0]                 dec_cw_written;
  logic [     CW_AW-1:0]                 dec_cw_started;
  logic [     CW_AW-1:0]                 result_cw;
  logic [ CODEWORDS-1:0]                 cw_written;
  logic                                  result_data_used;
  logic                                  host_result_valid;
  logic                                  host_result_ready;
  logic                                  host_data_used;
  logic                                  result_gc;
  logic                                  gc_result_take;
  logic                                  fetch_bus_error;
  logic                                  out_bus_error;

  // Come out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign init_done = running;

  // ---------------------------------------------------------------------------
  // Buffer addresses of command slots
  // ---------------------------------------------------------------------------

  assign addr_bind_ready = running;
  assign fetch_table_ready = !out_table_valid;

  anf_ram_1r1w #(
      .WIDTH(ADDR_W - 12),
      .DEPTH(CFG.cmd_slots)
  ) u_address_table (
      .clk(clk),
      .write(addr_bind_valid && addr_bind_ready),
      .write_addr(addr_bind.slot),
      .write_data(addr_bind.page_addr),
      .read(out_table_valid || fetch_table_valid),
      .read_addr(out_table_valid ? out_table_index : fetch_table_index),
      .read_data(table_data)
  );

  // ---------------------------------------------------------------------------
  // Slots and array
  // ---------------------------------------------------------------------------

  // GC keeps at most 32 reads in flight, and a die waits for one host read
  // slot at a time
  anf_stage_slots #(
      .SLOTS(SLOTS),
      .FREERS(FREERS),
      .HOST_READ_WAIT(cfg_dies(CFG)),
      .GC_WAIT(GC_READS_IN_FLIGHT)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .ext_valid(stg_alloc_valid && running),
      .ext_ready(stg_alloc_ready),
      .ext_req(stg_alloc),
      .grant_valid(stg_grant_valid),
      .grant_ready(stg_grant_ready),
      .grant(stg_grant),
      .fetch_valid(fetch_alloc_valid),
      .fetch_ready(fetch_alloc_ready),
      .fetch_owner(fetch_alloc_owner),
      .fetch_slot(fetch_alloc_slot),
      .free_valid(free_valid),
      .free_slot(free_slot),
      .gc_free_valid(gc_free_valid),
      .gc_free_slot(gc_free_slot),
      .move_valid(recov_move_valid),
      .move_slot(recov_move_slot),
      .slot_owner(slot_owner),
      .slot_gc(slot_gc)
  );

  anf_stage_sram #(
      .ROWS (ROWS),
      .ROW_W(ROW_W)
  ) u_sram (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_valid(fetch_row_valid),
      .fetch_ready(fetch_row_ready),
      .fetch_row(fetch_row),
      .fetch_data(fetch_row_data),
      .out_valid(out_row_valid),
      .out_ready(out_row_ready),
      .out_row(out_row),
      .out_rsp_valid(out_rsp_valid),
      .enc_valid(enc_row_valid),
      .enc_ready(enc_row_ready),
      .enc_row(enc_row),
      .enc_rsp_valid(enc_rsp_valid),
      .dec_valid(dec_row_valid),
      .dec_ready(dec_row_ready),
      .dec_row(dec_row),
      .dec_data(dec_row_data),
      .read_data(array_data)
  );

  // ---------------------------------------------------------------------------
  // Write data in
  // ---------------------------------------------------------------------------

  anf_stage_fetch #(
      .CHANNELS(CFG.channels),
      .ROW_AW  (ROW_AW),
      .ROW_W   (ROW_W)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_valid(fetch_valid & {CFG.channels{running}}),
      .fetch_ready(fetch_ready),
      .fetch(fetch),
      .enc_slot_valid(enc_slot_valid),
      .enc_slot_ready(enc_slot_ready),
      .enc_slot(enc_slot),
      .alloc_valid(fetch_alloc_valid),
      .alloc_ready(fetch_alloc_ready),
      .alloc_owner(fetch_alloc_owner),
      .alloc_slot(fetch_alloc_slot),
      .table_valid(fetch_table_valid),
      .table_ready(fetch_table_ready),
      .table_index(fetch_table_index),
      .table_data(table_data),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .row_valid(fetch_row_valid),
      .row_ready(fetch_row_ready),
      .row_addr(fetch_row),
      .row_data(fetch_row_data),
      .fetch_err_valid(fetch_err_valid),
      .fetch_err_ready(fetch_err_ready),
      .fetch_err(fetch_err),
      .fetch_err_refetch(fetch_err_refetch),
      .fetch_err_block(fetch_err_block),
      .refetch_fail_valid(refetch_fail_valid),
      .refetch_fail_stream(refetch_fail_stream),
      .refetch_fail_acc(refetch_fail_acc),
      .free_valid(free_valid[FREE_FETCH]),
      .free_slot(free_slot[FREE_FETCH]),
      .bus_error(fetch_bus_error)
  );

  // ---------------------------------------------------------------------------
  // Encoder port
  // ---------------------------------------------------------------------------

  assign stg_rd_ready = enc_start_ready && running;

  // Keep a GC slot after encoding. A failed program allocates the slot again
  // and encodes it from the same staging slot, so GC releases it itself once
  // the program has passed.
  assign enc_release  = stg_rd.release_slot && !slot_gc[stg_rd.stg_slot];

  anf_stage_reader #(
      .ROW_AW(ROW_AW),
      .ROW_W (ROW_W)
  ) u_enc_reader (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(stg_rd_valid && running),
      .start_ready(enc_start_ready),
      .start_row({stg_rd.stg_slot, stg_rd.cw_index, 3'b000}),
      .start_release(enc_release),
      .row_valid(enc_row_valid),
      .row_ready(enc_row_ready),
      .row_addr(enc_row),
      .row_rsp_valid(enc_rsp_valid),
      .row_rsp_data(array_data),
      .beat_valid(enc_beat_valid),
      .beat_ready(stg_data_ready),
      .beat_data(stg_data.data),
      .beat_index(enc_beat_index),
      .beat_last(stg_data.last),
      .free_valid(free_valid[FREE_ENC]),
      .free_slot(free_slot[FREE_ENC])
  );

  assign stg_data_valid = enc_beat_valid;

  // ---------------------------------------------------------------------------
  // Decoder port
  // ---------------------------------------------------------------------------

  assign dec_wr_ready = running && (!dec_row_valid || dec_row_ready);
  assign dec_wr_take = dec_wr_valid && dec_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_row_valid <= 1'b0;
      dec_last_row  <= 1'b0;
      dec_row       <= '0;
    end else begin
      if (dec_row_valid && dec_row_ready) begin
        dec_row_valid <= 1'b0;
      end
      if (dec_wr_take) begin
        dec_row_valid <= 1'b1;
        dec_last_row  <= dec_wr.row == 3'(STG_ROWS_PER_CW - 1);
        dec_row       <= {dec_wr.stg_slot, dec_wr.cw_index, dec_wr.row};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dec_wr_take) begin
      dec_row_data <= dec_wr.data;
    end
  end

  // Mark codewords whose rows are all in the array. Row 0 clears the mark when
  // it is taken, which is before its result can leave the decoder. A mark left
  // behind by the rows of a failed result therefore never covers a later
  // codeword of the slot.
  assign dec_cw_written = dec_row[ROW_AW-1:ROW_CW_AW];
  assign dec_cw_started = {dec_wr.stg_slot, dec_wr.cw_index};
  assign result_cw = {dec_result.desc.stg_slot, dec_result.desc.cw_index};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_written <= '0;
    end else begin
      if (dec_wr_take && dec_wr.row == '0) begin
        cw_written[dec_cw_started] <= 1'b0;
      end
      if (dec_row_valid && dec_row_ready && dec_last_row) begin
        cw_written[dec_cw_written] <= 1'b1;
      end
      if (result_data_used) begin
        cw_written[result_cw] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // GC results
  // ---------------------------------------------------------------------------

  // Pass GC codewords to relocation once their rows are in the array
  assign result_gc = dec_result.desc.rclass == RC_GC;
  assign gc_result_valid = dec_result_valid && running && result_gc
      && (dec_result.status != DEC_OK || cw_written[result_cw]);
  assign gc_result = dec_result;
  assign gc_result_take = gc_result_valid && gc_result_ready;
  assign host_result_valid = dec_result_valid && running && !result_gc;
  assign dec_result_ready = result_gc ? gc_result_take : host_result_ready;
  assign result_data_used = host_data_used || (gc_result_take && dec_result.status == DEC_OK);

  // ---------------------------------------------------------------------------
  // Read return
  // ---------------------------------------------------------------------------

  anf_stage_out #(
      .SLOTS (SLOTS),
      .ROW_AW(ROW_AW)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .result_valid(host_result_valid),
      .result_ready(host_result_ready),
      .result(dec_result),
      .result_data_written(cw_written[result_cw]),
      .result_data_used(host_data_used),
      .zero_valid(zero_valid && running),
      .zero_ready(zero_ready),
      .zero(zero),
      .table_valid(out_table_valid),
      .table_index(out_table_index),
      .table_data(table_data),
      .row_valid(out_row_valid),
      .row_ready(out_row_ready),
      .row_addr(out_row),
      .row_rsp_valid(out_rsp_valid),
      .row_rsp_data(array_data),
      .slot_owner(slot_owner),
      .free_valid(free_valid[FREE_OUT]),
      .free_slot(free_slot[FREE_OUT]),
      .read_done_valid(read_done_valid),
      .read_done_ready(read_done_ready),
      .read_done(read_done),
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
      .m_axi_bready(m_axi_bready),
      .exit_crc_error(exit_crc_error),
      .bus_error(out_bus_error),
      .uncorrectable(uncorrectable)
  );

  assign bus_error = fetch_bus_error || out_bus_error;

`ifndef SYNTHESIS
  logic [2:0] dec_next_row;

  // Track the row expected next from the decoder port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_next_row <= '0;
    end else if (dec_wr_take) begin
      dec_next_row <= dec_wr.row + 3'd1;
    end
  end

  table_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_table_valid && fetch_table_valid));
  decoder_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) dec_wr_take |-> dec_wr.row == dec_next_row);
  decoder_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_wr_valid && !dec_wr_ready |=> dec_wr_valid && $stable(
      dec_wr
  ));
  result_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_result_valid && !dec_result_ready |=> dec_result_valid && $stable(
      dec_result
  ));
  good_result_written :
  assert property (@(posedge clk) disable iff (!rst_n) result_data_used |-> cw_written[result_cw]);
  enc_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_data_valid && !stg_data_ready |=> stg_data_valid && $stable(
      stg_data
  ));
  gc_result_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_result_valid && !gc_result_ready |=> gc_result_valid && $stable(
      gc_result
  ));
  enc_beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_beat_valid && stg_data_ready && stg_data.last |-> enc_beat_index == 5'd31);
`endif

endmodule
