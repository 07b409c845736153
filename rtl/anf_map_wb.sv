// Map write-back buffer

module anf_map_wb
  import anf_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned LINE_W  = 30
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [           ADDR_W-1:0] base,
    // Victims and clean-walk copies
    input  logic                         push_valid,
    input  logic [           LINE_W-1:0] push_line,
    input  logic [       MAP_DATA_W-1:0] push_data,
    // Misses look for their line here
    input  logic [           LINE_W-1:0] find_line,
    output logic                         find_hit,
    output logic [       MAP_DATA_W-1:0] find_data,
    output logic [$clog2(ENTRIES+1)-1:0] free_count,
    output logic                         busy,
    output logic                         error,
    // AXI write channels
    output logic [         AXI_ID_W-1:0] m_axi_awid,
    output logic [           ADDR_W-1:0] m_axi_awaddr,
    output logic [                  7:0] m_axi_awlen,
    output logic [                  2:0] m_axi_awsize,
    output logic [                  1:0] m_axi_awburst,
    output logic [                  3:0] m_axi_awcache,
    output logic [                  2:0] m_axi_awprot,
    output logic                         m_axi_awvalid,
    input  logic                         m_axi_awready,
    output logic [       MAP_DATA_W-1:0] m_axi_wdata,
    output logic [     MAP_DATA_W/8-1:0] m_axi_wstrb,
    output logic                         m_axi_wlast,
    output logic                         m_axi_wvalid,
    input  logic                         m_axi_wready,
    input  logic [         AXI_ID_W-1:0] m_axi_bid,
    input  logic [                  1:0] m_axi_bresp,
    input  logic                         m_axi_bvalid,
    output logic                         m_axi_bready
);

  localparam int unsigned PTR_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  logic [ENTRIES-1:0]                 valid;
  logic [ENTRIES-1:0]                 current;
  logic [ENTRIES-1:0][    LINE_W-1:0] line;
  logic [ENTRIES-1:0][MAP_DATA_W-1:0] data;
  logic [  PTR_W-1:0]                 tail;
  logic [  PTR_W-1:0]                 aw_ptr;
  logic [  PTR_W-1:0]                 w_ptr;
  logic [  PTR_W-1:0]                 head;
  logic [COUNT_W-1:0]                 used;
  logic [COUNT_W-1:0]                 aw_pending;
  logic [COUNT_W-1:0]                 w_pending;
  logic                               adder_ready;
  logic                               b_done;
  logic                               w_done;
  logic                               aw_start;
  logic                               running;
  logic [ENTRIES-1:0]                 find_match;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(ENTRIES - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Serve misses from the youngest copy of their line
  always_comb begin
    find_match = '0;
    find_data  = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      find_match[i] = valid[i] && current[i] && line[i] == find_line;
      if (find_match[i]) begin
        find_data = data[i];
      end
    end
  end
  assign find_hit     = |find_match;
  assign free_count   = COUNT_W'(ENTRIES) - used;
  assign busy         = used != '0;

  // Handshakes
  assign aw_start     = aw_pending != '0 && adder_ready;
  assign w_done       = m_axi_wvalid && m_axi_wready;
  assign b_done       = m_axi_bvalid && m_axi_bready;
  assign m_axi_bready = running;
  assign error        = b_done && m_axi_bresp != RESP_OKAY;

  // Track entries in allocation order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running    <= 1'b0;
      valid      <= '0;
      current    <= '0;
      tail       <= '0;
      aw_ptr     <= '0;
      w_ptr      <= '0;
      head       <= '0;
      used       <= '0;
      aw_pending <= '0;
      w_pending  <= '0;
    end else begin
      running    <= 1'b1;
      used       <= used + COUNT_W'(push_valid) - COUNT_W'(b_done);
      aw_pending <= aw_pending + COUNT_W'(push_valid) - COUNT_W'(aw_start);
      w_pending  <= w_pending + COUNT_W'(push_valid) - COUNT_W'(w_done);
      if (aw_start) begin
        aw_ptr <= next_ptr(aw_ptr);
      end
      if (w_done) begin
        w_ptr <= next_ptr(w_ptr);
      end
      if (b_done) begin
        valid[head] <= 1'b0;
        head        <= next_ptr(head);
      end
      if (push_valid) begin
        // A newer copy of a line hides the older one from misses
        for (int i = 0; i < ENTRIES; i++) begin
          if (line[i] == push_line) begin
            current[i] <= 1'b0;
          end
        end
        valid[tail]   <= 1'b1;
        current[tail] <= 1'b1;
        tail          <= next_ptr(tail);
      end
    end
  end

  // Store the line
  always_ff @(posedge clk) begin
    if (push_valid) begin
      line[tail] <= push_line;
      data[tail] <= push_data;
    end
  end

  // Form the line address
  anf_map_addr #(
      .LINE_W(LINE_W),
      .INFO_W(1)
  ) u_addr (
      .clk(clk),
      .rst_n(rst_n),
      .base(base),
      .in_valid(aw_pending != '0),
      .in_ready(adder_ready),
      .in_line(line[aw_ptr]),
      .in_info(1'b0),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_addr(m_axi_awaddr),
      .out_info()
  );

  // Write one beat per line on one ID, so DRAM sees the lines in order
  assign m_axi_awid    = '0;
  assign m_axi_awlen   = 8'd0;
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_wvalid  = w_pending != '0;
  assign m_axi_wdata   = data[w_ptr];
  assign m_axi_wstrb   = '1;
  assign m_axi_wlast   = 1'b1;

  logic unused_inputs;
  assign unused_inputs = ^m_axi_bid;

`ifndef SYNTHESIS
  push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> used < COUNT_W'(ENTRIES));
  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> valid[head]);
  one_current_copy :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(find_match));
  w_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ));
`endif

endmodule
