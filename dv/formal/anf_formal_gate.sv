// Exit CRC gate proof

module anf_formal_gate
  import anf_pkg::*;
#(
    parameter int unsigned ROW_AW = 11
) (
    input logic                  clk,
    input logic                  read_valid,
    input logic [STG_SLOT_W-1:0] read_stg_slot,
    input logic [           1:0] read_cw_index,
    input anf_tag_t              read_tag,
    input logic [    ADDR_W-1:0] read_addr,
    input logic                  zero_valid,
    input logic [CMD_SLOT_W-1:0] zero_slot,
    input logic [    ADDR_W-1:0] zero_addr,
    input logic                  row_ready,
    input logic [ STG_ROW_W-1:0] row_rsp_data,
    input logic                  crc_fail_ready,
    input logic                  b_event_ready,
    input logic                  m_axi_awready,
    input logic                  m_axi_wready,
    input logic [  AXI_ID_W-1:0] m_axi_bid,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_bvalid
);

  localparam int unsigned BUFFERS = 2;

  // Buffer states of anf_stage_outbuf
  localparam logic [2:0] BUF_FILLING = 3'd1;
  localparam logic [2:0] BUF_READY = 3'd2;
  localparam logic [2:0] BUF_WRITING = 3'd3;

  logic                  rst_n = 1'b0;
  logic                  read_ready;
  logic                  zero_ready;
  logic                  row_valid;
  logic [    ROW_AW-1:0] row_addr;
  logic                  row_rsp_valid;
  logic                  crc_fail_valid;
  logic [STG_SLOT_W-1:0] crc_fail_slot;
  logic                  exit_crc_error;
  logic                  b_event_valid;
  logic                  b_event_zero;
  logic [   OWNER_W-1:0] b_event_id;
  logic                  b_event_ok;
  logic                  bus_error;
  logic [  AXI_ID_W-1:0] m_axi_awid;
  logic [    ADDR_W-1:0] m_axi_awaddr;
  logic [           7:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic [           3:0] m_axi_awcache;
  logic [           2:0] m_axi_awprot;
  logic                  m_axi_awvalid;
  logic [    DATA_W-1:0] m_axi_wdata;
  logic [  DATA_W/8-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_bready;

  // Shadow of the buffers whose current codeword passed its check
  logic [   BUFFERS-1:0] passed;
  logic [   BUFFERS-1:0] passed_now;

  // Hold reset for the first cycle
  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Answer each row read on the next cycle, as the array does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_rsp_valid <= 1'b0;
    end else begin
      row_rsp_valid <= row_valid && row_ready;
    end
  end

  anf_stage_outbuf #(
      .ROW_AW(ROW_AW)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .read_valid(read_valid),
      .read_ready(read_ready),
      .read_stg_slot(read_stg_slot),
      .read_cw_index(read_cw_index),
      .read_tag(read_tag),
      .read_addr(read_addr),
      .zero_valid(zero_valid),
      .zero_ready(zero_ready),
      .zero_slot(zero_slot),
      .zero_addr(zero_addr),
      .row_valid(row_valid),
      .row_ready(row_ready),
      .row_addr(row_addr),
      .row_rsp_valid(row_rsp_valid),
      .row_rsp_data(row_rsp_data),
      .crc_fail_valid(crc_fail_valid),
      .crc_fail_ready(crc_fail_ready),
      .crc_fail_slot(crc_fail_slot),
      .exit_crc_error(exit_crc_error),
      .b_event_valid(b_event_valid),
      .b_event_ready(b_event_ready),
      .b_event_zero(b_event_zero),
      .b_event_id(b_event_id),
      .b_event_ok(b_event_ok),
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

  // Record each check result until the buffer is filled again
  always_comb begin
    passed_now = passed;
    if (dut.check_valid) begin
      passed_now[dut.check_id] = dut.check_match;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed <= '0;
    end else begin
      passed <= passed_now;
      if (dut.fill_start) begin
        passed[dut.free_pick] <= 1'b0;
      end
    end
  end

  // Let codeword beats out only from a buffer that passed
  always_comb begin
    if (rst_n) begin
      burst_has_pass :
      assert (!dut.load_buffer || passed_now[dut.checked_buffer]);
      beat_has_pass :
      assert (!(dut.load && !dut.current.zero) || passed[dut.current.buffer]);
    end
  end

  // Tie the buffer states to the shadow
  always_comb begin
    if (rst_n) begin
      ready_passed_0 :
      assert (!(dut.buffer_state[0] == BUF_READY || dut.buffer_state[0] == BUF_WRITING) || passed[0]);
      ready_passed_1 :
      assert (!(dut.buffer_state[1] == BUF_READY || dut.buffer_state[1] == BUF_WRITING) || passed[1]);
      current_writing :
      assert (!(dut.current_valid && !dut.current.zero)
          || dut.buffer_state[dut.current.buffer] == BUF_WRITING);
      next_writing :
      assert (!(dut.next_valid && !dut.next.zero) || dut.buffer_state[dut.next.buffer] == BUF_WRITING);
      aw_writing :
      assert (!(m_axi_awvalid && !dut.aw_zero) || dut.buffer_state[dut.aw_buffer] == BUF_WRITING);
      bursts_apart :
      assert (!(dut.current_valid && dut.next_valid && !dut.current.zero && !dut.next.zero)
          || dut.current.buffer != dut.next.buffer);
      aw_apart_current :
      assert (!(m_axi_awvalid && !dut.aw_zero && dut.current_valid && !dut.current.zero)
          || dut.aw_buffer != dut.current.buffer);
      aw_apart_next :
      assert (!(m_axi_awvalid && !dut.aw_zero && dut.next_valid && !dut.next.zero)
          || dut.aw_buffer != dut.next.buffer);
      filling_fetch :
      assert (!dut.fill_active || dut.buffer_state[dut.fill_buffer] == BUF_FILLING);
      filling_answer :
      assert (!row_rsp_valid || dut.buffer_state[dut.rsp_buffer] == BUF_FILLING);
      filling_fold :
      assert (!dut.u_crc.fold_valid || dut.buffer_state[dut.u_crc.fold_id] == BUF_FILLING);
      filling_done :
      assert (!dut.u_crc.state_done || dut.buffer_state[dut.u_crc.tag_id] == BUF_FILLING);
      filling_check :
      assert (!dut.check_valid || dut.buffer_state[dut.check_id] == BUF_FILLING);
      queue_pointers :
      assert (dut.u_ready.write_ptr == dut.u_ready.read_ptr + dut.u_ready.count[0]);
      queue_second_ready :
      assert (dut.u_ready.count != 2'd2
          || (dut.buffer_state[dut.u_ready.entries[!dut.u_ready.read_ptr]] == BUF_READY
              && dut.u_ready.entries[0] != dut.u_ready.entries[1]));
      queue_not_full_when_both :
      assert (dut.u_ready.count != 2'd3);
      queued_ready :
      assert (!dut.ready_valid || dut.buffer_state[dut.ready_buffer] == BUF_READY);
    end
  end

endmodule
