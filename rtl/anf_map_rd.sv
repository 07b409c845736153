// Map line reads

module anf_map_rd
  import anf_pkg::*;
#(
    parameter int unsigned MSHRS  = 32,
    parameter int unsigned LINE_W = 30
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [       ADDR_W-1:0] base,
    // Misses from the pipeline
    input  logic                     miss_valid,
    input  logic [$clog2(MSHRS)-1:0] miss_mshr,
    input  logic [       LINE_W-1:0] miss_line,
    // Returned lines
    output logic                     line_valid,
    output logic [$clog2(MSHRS)-1:0] line_mshr,
    output logic [   MAP_DATA_W-1:0] line_data,
    output logic                     error,
    // AXI read channels
    output logic [     AXI_ID_W-1:0] m_axi_arid,
    output logic [       ADDR_W-1:0] m_axi_araddr,
    output logic [              7:0] m_axi_arlen,
    output logic [              2:0] m_axi_arsize,
    output logic [              1:0] m_axi_arburst,
    output logic [              3:0] m_axi_arcache,
    output logic [              2:0] m_axi_arprot,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    input  logic [     AXI_ID_W-1:0] m_axi_rid,
    input  logic [   MAP_DATA_W-1:0] m_axi_rdata,
    input  logic [              1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready
);

  localparam int unsigned MSHR_W = $clog2(MSHRS);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct packed {
    logic [MSHR_W-1:0] mshr;
    logic [LINE_W-1:0] line;
  } miss_t;

  miss_t              queue_in;
  miss_t              queue_out;
  logic               queue_ready;
  logic               queue_valid;
  logic               adder_ready;
  logic               issue_valid;
  logic               issue_ready;
  logic  [MSHR_W-1:0] issue_mshr;
  logic               wait_ready;
  logic               wait_valid;
  logic  [MSHR_W-1:0] wait_mshr;
  logic               running;

  // Queue misses, one per MSHR at most
  assign queue_in.mshr = miss_mshr;
  assign queue_in.line = miss_line;

  anf_fifo #(
      .T(miss_t),
      .DEPTH(MSHRS)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(miss_valid),
      .in_ready(queue_ready),
      .in_data(queue_in),
      .out_valid(queue_valid),
      .out_ready(adder_ready),
      .out_data(queue_out),
      .count()
  );

  // Form the line address
  anf_map_addr #(
      .LINE_W(LINE_W),
      .INFO_W(MSHR_W)
  ) u_addr (
      .clk(clk),
      .rst_n(rst_n),
      .base(base),
      .in_valid(queue_valid),
      .in_ready(adder_ready),
      .in_line(queue_out.line),
      .in_info(queue_out.mshr),
      .out_valid(issue_valid),
      .out_ready(issue_ready),
      .out_addr(m_axi_araddr),
      .out_info(issue_mshr)
  );

  // Issue one beat per line on one ID, so lines return in order
  assign m_axi_arid    = '0;
  assign m_axi_arlen   = 8'd0;
  assign m_axi_arsize  = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arvalid = issue_valid && wait_ready;
  assign issue_ready   = m_axi_arready && wait_ready;

  // Remember the MSHR of every read in flight
  anf_fifo #(
      .T(logic [MSHR_W-1:0]),
      .DEPTH(MSHRS)
  ) u_wait (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(m_axi_arvalid && m_axi_arready),
      .in_ready(wait_ready),
      .in_data(issue_mshr),
      .out_valid(wait_valid),
      .out_ready(m_axi_rvalid && m_axi_rready),
      .out_data(wait_mshr),
      .count()
  );

  // Hand each line to its MSHR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign m_axi_rready = running;
  assign line_valid   = m_axi_rvalid && m_axi_rready && wait_valid && !error;
  assign line_mshr    = wait_mshr;
  assign line_data    = m_axi_rdata;
  assign error        = m_axi_rvalid && m_axi_rready && m_axi_rresp != RESP_OKAY;

  logic unused_inputs;
  assign unused_inputs = ^{m_axi_rid, m_axi_rlast};

`ifndef SYNTHESIS
  miss_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) miss_valid |-> queue_ready);
  data_has_read :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> wait_valid);
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ));
`endif

endmodule
