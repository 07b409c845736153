// Top-level testbench at the CI size

`ifdef ANF_TB_STUB
`define ANF_TB_DESIGN anf_tb_stub
`else
`define ANF_TB_DESIGN anf_top_ci
`endif

// Leave out the scheduler stamp where no test may look inside the design
`ifdef ANF_TB_STUB
`define ANF_TB_PORTS_ONLY
`endif

// rst_n is also sampled as data, to ignore handshakes while the design is in reset
/* verilator lint_off SYNCASYNCNET */

module anf_tb
  import anf_pkg::*;
#(
    parameter int unsigned RX_LATENCY = 4,
    parameter int unsigned CMD_FIFO_DEPTH = 64
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  tb_rst_n,
    input  logic                  s_apb_psel,
    input  logic                  s_apb_penable,
    input  logic                  s_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] s_apb_paddr,
    input  logic [          31:0] s_apb_pwdata,
    input  logic [           3:0] s_apb_pstrb,
    input  logic [           2:0] s_apb_pprot,
    output logic [          31:0] s_apb_prdata,
    output logic                  s_apb_pready,
    output logic                  s_apb_pslverr,
    output logic                  irq
);

  localparam anf_cfg_t CFG = ANF_CFG_CI;
  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned FIFO_INDEX_W = $clog2(CMD_FIFO_DEPTH);
  localparam int unsigned LFSR_W = 16;
  localparam longint unsigned MAP_MEM_BYTES = 64'h20_0000;
  localparam longint unsigned DATA_MEM_BYTES = 64'h200_0000;

  // AXI ports of the design, after the random stalls, and the memories behind them.
  // The memories ignore cache and protection attributes.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXI_ID_W-1:0] m_axi_map_awid;
  logic [ADDR_W-1:0] m_axi_map_awaddr;
  logic [7:0] m_axi_map_awlen;
  logic [2:0] m_axi_map_awsize;
  logic [1:0] m_axi_map_awburst;
  logic [3:0] m_axi_map_awcache;
  logic [2:0] m_axi_map_awprot;
  logic m_axi_map_awvalid;
  logic m_axi_map_awready;
  logic [MAP_DATA_W-1:0] m_axi_map_wdata;
  logic [MAP_DATA_W/8-1:0] m_axi_map_wstrb;
  logic m_axi_map_wlast;
  logic m_axi_map_wvalid;
  logic m_axi_map_wready;
  logic [AXI_ID_W-1:0] m_axi_map_bid;
  logic [1:0] m_axi_map_bresp;
  logic m_axi_map_bvalid;
  logic m_axi_map_bready;
  logic [AXI_ID_W-1:0] m_axi_map_arid;
  logic [ADDR_W-1:0] m_axi_map_araddr;
  logic [7:0] m_axi_map_arlen;
  logic [2:0] m_axi_map_arsize;
  logic [1:0] m_axi_map_arburst;
  logic [3:0] m_axi_map_arcache;
  logic [2:0] m_axi_map_arprot;
  logic m_axi_map_arvalid;
  logic m_axi_map_arready;
  logic [AXI_ID_W-1:0] m_axi_map_rid;
  logic [MAP_DATA_W-1:0] m_axi_map_rdata;
  logic [1:0] m_axi_map_rresp;
  logic m_axi_map_rlast;
  logic m_axi_map_rvalid;
  logic m_axi_map_rready;
  logic [AXI_ID_W-1:0] m_axi_dat_awid;
  logic [ADDR_W-1:0] m_axi_dat_awaddr;
  logic [7:0] m_axi_dat_awlen;
  logic [2:0] m_axi_dat_awsize;
  logic [1:0] m_axi_dat_awburst;
  logic [3:0] m_axi_dat_awcache;
  logic [2:0] m_axi_dat_awprot;
  logic m_axi_dat_awvalid;
  logic m_axi_dat_awready;
  logic [DATA_W-1:0] m_axi_dat_wdata;
  logic [DATA_W/8-1:0] m_axi_dat_wstrb;
  logic m_axi_dat_wlast;
  logic m_axi_dat_wvalid;
  logic m_axi_dat_wready;
  logic [AXI_ID_W-1:0] m_axi_dat_bid;
  logic [1:0] m_axi_dat_bresp;
  logic m_axi_dat_bvalid;
  logic m_axi_dat_bready;
  logic [AXI_ID_W-1:0] m_axi_dat_arid;
  logic [ADDR_W-1:0] m_axi_dat_araddr;
  logic [7:0] m_axi_dat_arlen;
  logic [2:0] m_axi_dat_arsize;
  logic [1:0] m_axi_dat_arburst;
  logic [3:0] m_axi_dat_arcache;
  logic [2:0] m_axi_dat_arprot;
  logic m_axi_dat_arvalid;
  logic m_axi_dat_arready;
  logic [AXI_ID_W-1:0] m_axi_dat_rid;
  logic [DATA_W-1:0] m_axi_dat_rdata;
  logic [1:0] m_axi_dat_rresp;
  logic m_axi_dat_rlast;
  logic m_axi_dat_rvalid;
  logic m_axi_dat_rready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Channels held by Python: bits aw, w, b, ar, r
  /* verilator lint_off UNDRIVEN */
  logic [4:0] map_mem_pause;
  logic [4:0] dat_mem_pause;
  /* verilator lint_on UNDRIVEN */

  // Free-running cycle stamp, cleared only by the testbench reset
  logic [63:0] cycle;

  always_ff @(posedge clk or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
    end
  end

  // Front-end settings and pushes, written by Python through VPI
  /* verilator lint_off UNDRIVEN */
  logic        [             7:0]            cfg_req_gap;
  logic        [             7:0]            cfg_rsp_stall;
  logic        [             7:0]            cfg_axi_stall;
  logic        [            31:0]            push_seq;
  logic                                      push_flush;
  logic        [             2:0]            push_op;
  logic        [    FE_TAG_W-1:0]            push_tag;
  logic        [       LPN_W-1:0]            push_lpn;
  logic        [      ADDR_W-1:0]            push_addr;
  /* verilator lint_on UNDRIVEN */

  // Accepted commands and responses, read by Python through VPI
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [            31:0]            acc_seq;
  logic        [    FE_TAG_W-1:0]            acc_tag;
  logic        [            63:0]            acc_cycle;
  logic        [            31:0]            rsp_seq;
  logic        [    FE_TAG_W-1:0]            rsp_tag;
  logic        [             2:0]            rsp_status;
  logic        [            63:0]            rsp_cycle;
  logic        [             7:0]            fifo_count;
  logic        [            63:0]            first_ready_cycle;
  logic                                      ready_seen;

  // First cycle of every data-port write address, for the latency figures
  logic        [            31:0]            dat_aw_seq;
  logic        [      ADDR_W-1:0]            dat_aw_addr;
  logic        [            63:0]            dat_aw_cycle;
  logic                                      dat_aw_waiting;

  // Reads entering the die scheduler, for the read-wait figure
  logic        [            31:0]            dsched_read_seq;
  logic        [            63:0]            dsched_read_cycle;
  logic        [             1:0]            dsched_read_class;
  logic        [       PPA_W-1:0]            dsched_read_ppa;

  // Free pool watch since the last reset, while intake is enabled
  logic        [       BLOCK_W:0]            pool_free_lowest;
  logic        [            31:0]            pool_host_takes;
  logic        [            31:0]            pool_gc_takes;
  logic        [            31:0]            pool_early_takes;
  logic        [       BLOCK_W:0]            pool_early_free;
  /* verilator lint_on UNUSEDSIGNAL */

  // AXI handshakes between the design and the memories, through random stalls
  logic                                      dut_axi_map_awvalid;
  logic                                      dut_axi_map_awready;
  logic                                      dut_axi_map_wvalid;
  logic                                      dut_axi_map_wready;
  logic                                      dut_axi_map_bvalid;
  logic                                      dut_axi_map_bready;
  logic                                      dut_axi_map_arvalid;
  logic                                      dut_axi_map_arready;
  logic                                      dut_axi_map_rvalid;
  logic                                      dut_axi_map_rready;
  logic                                      dut_axi_dat_awvalid;
  logic                                      dut_axi_dat_awready;
  logic                                      dut_axi_dat_wvalid;
  logic                                      dut_axi_dat_wready;
  logic                                      dut_axi_dat_bvalid;
  logic                                      dut_axi_dat_bready;
  logic                                      dut_axi_dat_arvalid;
  logic                                      dut_axi_dat_arready;
  logic                                      dut_axi_dat_rvalid;
  logic                                      dut_axi_dat_rready;

  // Command port
  logic                                      cmd_req_valid;
  logic                                      cmd_req_ready;
  anf_req_t                                  cmd_req;
  logic                                      cmd_rsp_valid;
  logic                                      cmd_rsp_ready;
  anf_rsp_t                                  cmd_rsp;

  // PHY
  logic        [    CHANNELS-1:0]            phy_tx_valid;
  anf_phy_tx_t [    CHANNELS-1:0]            phy_tx;
  logic        [    CHANNELS-1:0]            phy_rx_valid;
  logic        [    CHANNELS-1:0][PHY_W-1:0] phy_rx_data;
  logic        [    CHANNELS-1:0][      7:0] phy_rb_n;

  // Command FIFO with random valid gaps. A chance of 255 holds the port completely.
  anf_req_t                                  fifo_mem            [CMD_FIFO_DEPTH];
  logic        [FIFO_INDEX_W-1:0]            fifo_head;
  logic        [FIFO_INDEX_W-1:0]            fifo_tail;
  logic        [            31:0]            push_seen;
  logic        [      LFSR_W-1:0]            lfsr;
  logic                                      gap_now;
  logic                                      stall_now;
  logic                                      offer_held;

  // Settings from Python take effect one cycle later. Only flops may read a signal
  // that Python writes, because Verilator evaluates all logic behind such a signal
  // on every half cycle.
  logic        [             7:0]            req_gap;
  logic        [             7:0]            rsp_stall;
  logic        [             7:0]            axi_stall;

  always_ff @(posedge clk or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      req_gap   <= '0;
      rsp_stall <= '0;
      axi_stall <= '0;
    end else begin
      req_gap   <= cfg_req_gap;
      rsp_stall <= cfg_rsp_stall;
      axi_stall <= cfg_axi_stall;
    end
  end

  assign gap_now = req_gap == 8'hFF || lfsr[7:0] < req_gap;
  assign stall_now = rsp_stall == 8'hFF || lfsr[15:8] < rsp_stall;
  // Keep an offered command until it is taken, as the handshake requires
  assign cmd_req_valid = (fifo_count != '0) && (!gap_now || offer_held);
  assign cmd_req = fifo_mem[fifo_head];
  assign cmd_rsp_ready = !stall_now;

  always_ff @(posedge clk or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      offer_held <= 1'b0;
    end else begin
      offer_held <= cmd_req_valid && !cmd_req_ready && !(push_seq != push_seen && push_flush);
    end
  end

  always_ff @(posedge clk or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      lfsr <= 16'hACE1;
      fifo_head <= '0;
      fifo_tail <= '0;
      fifo_count <= '0;
      push_seen <= '0;
      acc_seq <= '0;
      acc_tag <= '0;
      acc_cycle <= '0;
      rsp_seq <= '0;
      rsp_tag <= '0;
      rsp_status <= '0;
      rsp_cycle <= '0;
      first_ready_cycle <= '0;
      ready_seen <= 1'b0;
      dat_aw_seq <= '0;
      dat_aw_addr <= '0;
      dat_aw_cycle <= '0;
      dat_aw_waiting <= 1'b0;
      for (int index = 0; index < CMD_FIFO_DEPTH; index++) begin
        fifo_mem[index] <= '0;
      end
    end else begin : run
      logic pop;
      logic push;

      lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      pop  = cmd_req_valid && cmd_req_ready && rst_n;
      push = push_seq != push_seen && !push_flush;

      if (push_seq != push_seen) begin
        push_seen <= push_seq;
      end

      // Drop queued commands on request
      if (push_seq != push_seen && push_flush) begin
        fifo_head  <= '0;
        fifo_tail  <= '0;
        fifo_count <= '0;
      end else begin
        if (push) begin
          fifo_mem[fifo_tail] <= '{addr: push_addr, lpn: push_lpn, tag: push_tag, op: push_op};
          fifo_tail <= fifo_tail + 1'b1;
        end
        if (pop) begin
          fifo_head <= fifo_head + 1'b1;
        end
        fifo_count <= fifo_count + (push ? 8'd1 : 8'd0) - (pop ? 8'd1 : 8'd0);
      end

      if (pop) begin
        acc_seq   <= acc_seq + 1'b1;
        acc_tag   <= cmd_req.tag;
        acc_cycle <= cycle;
      end

      if (cmd_rsp_valid && cmd_rsp_ready && rst_n) begin
        rsp_seq <= rsp_seq + 1'b1;
        rsp_tag <= cmd_rsp.tag;
        rsp_status <= cmd_rsp.status;
        rsp_cycle <= cycle;
      end

      if (dut_axi_dat_awvalid && !dat_aw_waiting) begin
        dat_aw_seq   <= dat_aw_seq + 1'b1;
        dat_aw_addr  <= m_axi_dat_awaddr;
        dat_aw_cycle <= cycle;
      end
      dat_aw_waiting <= dut_axi_dat_awvalid && !dut_axi_dat_awready;

      // Cycle at which the command port first reports ready after a reset
      if (!rst_n) begin
        ready_seen <= 1'b0;
      end else if (cmd_req_ready && !ready_seen) begin
        ready_seen <= 1'b1;
        first_ready_cycle <= cycle;
      end
    end
  end

  // Design under test, or the plumbing stand-in for self-tests
  `ANF_TB_DESIGN u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_req_valid(cmd_req_valid),
      .cmd_req_ready(cmd_req_ready),
      .cmd_req(cmd_req),
      .cmd_rsp_valid(cmd_rsp_valid),
      .cmd_rsp_ready(cmd_rsp_ready),
      .cmd_rsp(cmd_rsp),
      .m_axi_map_awid(m_axi_map_awid),
      .m_axi_map_awaddr(m_axi_map_awaddr),
      .m_axi_map_awlen(m_axi_map_awlen),
      .m_axi_map_awsize(m_axi_map_awsize),
      .m_axi_map_awburst(m_axi_map_awburst),
      .m_axi_map_awcache(m_axi_map_awcache),
      .m_axi_map_awprot(m_axi_map_awprot),
      .m_axi_map_awvalid(dut_axi_map_awvalid),
      .m_axi_map_awready(dut_axi_map_awready),
      .m_axi_map_wdata(m_axi_map_wdata),
      .m_axi_map_wstrb(m_axi_map_wstrb),
      .m_axi_map_wlast(m_axi_map_wlast),
      .m_axi_map_wvalid(dut_axi_map_wvalid),
      .m_axi_map_wready(dut_axi_map_wready),
      .m_axi_map_bid(m_axi_map_bid),
      .m_axi_map_bresp(m_axi_map_bresp),
      .m_axi_map_bvalid(dut_axi_map_bvalid),
      .m_axi_map_bready(dut_axi_map_bready),
      .m_axi_map_arid(m_axi_map_arid),
      .m_axi_map_araddr(m_axi_map_araddr),
      .m_axi_map_arlen(m_axi_map_arlen),
      .m_axi_map_arsize(m_axi_map_arsize),
      .m_axi_map_arburst(m_axi_map_arburst),
      .m_axi_map_arcache(m_axi_map_arcache),
      .m_axi_map_arprot(m_axi_map_arprot),
      .m_axi_map_arvalid(dut_axi_map_arvalid),
      .m_axi_map_arready(dut_axi_map_arready),
      .m_axi_map_rid(m_axi_map_rid),
      .m_axi_map_rdata(m_axi_map_rdata),
      .m_axi_map_rresp(m_axi_map_rresp),
      .m_axi_map_rlast(m_axi_map_rlast),
      .m_axi_map_rvalid(dut_axi_map_rvalid),
      .m_axi_map_rready(dut_axi_map_rready),
      .m_axi_dat_awid(m_axi_dat_awid),
      .m_axi_dat_awaddr(m_axi_dat_awaddr),
      .m_axi_dat_awlen(m_axi_dat_awlen),
      .m_axi_dat_awsize(m_axi_dat_awsize),
      .m_axi_dat_awburst(m_axi_dat_awburst),
      .m_axi_dat_awcache(m_axi_dat_awcache),
      .m_axi_dat_awprot(m_axi_dat_awprot),
      .m_axi_dat_awvalid(dut_axi_dat_awvalid),
      .m_axi_dat_awready(dut_axi_dat_awready),
      .m_axi_dat_wdata(m_axi_dat_wdata),
      .m_axi_dat_wstrb(m_axi_dat_wstrb),
      .m_axi_dat_wlast(m_axi_dat_wlast),
      .m_axi_dat_wvalid(dut_axi_dat_wvalid),
      .m_axi_dat_wready(dut_axi_dat_wready),
      .m_axi_dat_bid(m_axi_dat_bid),
      .m_axi_dat_bresp(m_axi_dat_bresp),
      .m_axi_dat_bvalid(dut_axi_dat_bvalid),
      .m_axi_dat_bready(dut_axi_dat_bready),
      .m_axi_dat_arid(m_axi_dat_arid),
      .m_axi_dat_araddr(m_axi_dat_araddr),
      .m_axi_dat_arlen(m_axi_dat_arlen),
      .m_axi_dat_arsize(m_axi_dat_arsize),
      .m_axi_dat_arburst(m_axi_dat_arburst),
      .m_axi_dat_arcache(m_axi_dat_arcache),
      .m_axi_dat_arprot(m_axi_dat_arprot),
      .m_axi_dat_arvalid(dut_axi_dat_arvalid),
      .m_axi_dat_arready(dut_axi_dat_arready),
      .m_axi_dat_rid(m_axi_dat_rid),
      .m_axi_dat_rdata(m_axi_dat_rdata),
      .m_axi_dat_rresp(m_axi_dat_rresp),
      .m_axi_dat_rlast(m_axi_dat_rlast),
      .m_axi_dat_rvalid(dut_axi_dat_rvalid),
      .m_axi_dat_rready(dut_axi_dat_rready),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .phy_tx_valid(phy_tx_valid),
      .phy_tx(phy_tx),
      .phy_rx_valid(phy_rx_valid),
      .phy_rx_data(phy_rx_data),
      .phy_rb_n(phy_rb_n)
  );

  anf_tb_stall #(
      .SEED(16'h572D)
  ) u_stall_map_aw (
      .clk(clk),
      .tb_rst_n(tb_rst_n),
      .stall_chance(axi_stall),
      .source_valid(dut_axi_map_awvalid),
      .source_ready(dut_axi_map_awready),
      .sink_valid(m_axi_map_awvalid),
      .sink_ready(m_axi_map_awready)
  );

  anf_tb_stall #(
      .SEED(16'h77E1)
  ) u_stall_map_w (
      .clk(clk),
      .tb_rst_n(tb_rst_n),
      .stall_chance(axi_stall),
      .source_valid(dut_axi_map_wvalid),
      .source_ready(dut_axi_map_wready),
      .sink_valid(m_axi_map_wvalid),
      .sink_ready(m_axi_map_wready)
  );

  anf_tb_stall #(
      .SEED(16'h9895)
  ) u_stall_map_b (
      .clk(clk),
      .tb_rst_n(tb_rst_n),
      .stall_chance(axi_stall),
      .source_valid(m_axi_map_bvalid),
      .source_ready(m_axi_map_bready),
      .sink_valid(dut_axi_map_bvalid),
      .sink_ready(dut_axi_map_bready)
  );

  anf_tb_stall #(
      .SEED(16'hB949)
  ) u_stall_map_ar (
      .clk(clk),
      .tb_rst_n(tb_rst_n),
      .stall_chance(axi_stall),
      .source_valid(dut_axi_map_arvalid),
      .source_ready(dut_axi_map_arready),
      .sink_valid(m_axi_map_arvalid),
      .sink_ready(m_axi_map_arready)
  );

  anf_tb_stall #(
      .SEED(16'hD9FD)
  ) u_stall_map_r (
      .clk(clk),
      .tb_rst_n(tb_rst_n),
      .stall_chance(axi_stall),
      .source_valid(m_axi_map_rvalid),
      .source_ready(m_axi_map_rready),
      .sink_valid(dut_axi_map_rvalid),
      .sink_ready(dut_axi_map_rready)
  );

  anf_tb_stall #(
      .SEED(16'hFAB1)
  ) u_stall_dat_aw (
      .clk(clk),
      .tb_rst_n(tb_rst_n),
      .stall_chance(axi_stall),
      .source_valid(dut_axi_dat_awvalid),
      .source_ready(dut_axi_dat_awready),
      .sink_valid(m_axi_dat_awvalid),
      .sink_ready(m_axi_dat_awready)
  );

  anf_tb_stall #(
      .SEED(16'h1B65)
  ) u_stall_dat_w (
      .clk(clk),
      .tb_rst_n(tb_rst_n),
      .stall_chance(axi_stall),
      .source_valid(dut_axi_dat_wvalid),
      .source_ready(dut_axi_dat_wready),
      .sink_valid(m_axi_dat_wvalid),
      .sink_ready(m_axi_dat_wready)
  );

  anf_tb_stall #(
      .SEED(16'h3C19)
  ) u_stall_dat_b (
      .clk(clk),
      .tb_rst_n(tb_rst_n),
      .stall_chance(axi_stall),
      .source_valid(m_axi_dat_bvalid),
      .source_ready(m_axi_dat_bready),
      .sink_valid(dut_axi_dat_bvalid),
      .sink_ready(dut_axi_dat_bready)
  );

  anf_tb_stall #(
      .SEED(16'h5CCD)
  ) u_stall_dat_ar (
      .clk(clk),
      .tb_rst_n(tb_rst_n),
      .stall_chance(axi_stall),
      .source_valid(dut_axi_dat_arvalid),
      .source_ready(dut_axi_dat_arready),
      .sink_valid(m_axi_dat_arvalid),
      .sink_ready(m_axi_dat_arready)
  );

  anf_tb_stall #(
      .SEED(16'h7D81)
  ) u_stall_dat_r (
      .clk(clk),
      .tb_rst_n(tb_rst_n),
      .stall_chance(axi_stall),
      .source_valid(m_axi_dat_rvalid),
      .source_ready(m_axi_dat_rready),
      .sink_valid(dut_axi_dat_rvalid),
      .sink_ready(dut_axi_dat_rready)
  );

  // Map and data memories
  anf_tb_axi_mem #(
      .DATA_W(MAP_DATA_W),
      .ID_W  (AXI_ID_W),
      .ADDR_W(ADDR_W),
      .BYTES (MAP_MEM_BYTES)
  ) u_map_mem (
      .clk(clk),
      .tb_rst_n(tb_rst_n),
      .rst_n(rst_n),
      .pause(map_mem_pause),
      .awid(m_axi_map_awid),
      .awaddr(m_axi_map_awaddr),
      .awlen(m_axi_map_awlen),
      .awsize(m_axi_map_awsize),
      .awburst(m_axi_map_awburst),
      .awvalid(m_axi_map_awvalid),
      .awready(m_axi_map_awready),
      .wdata(m_axi_map_wdata),
      .wstrb(m_axi_map_wstrb),
      .wlast(m_axi_map_wlast),
      .wvalid(m_axi_map_wvalid),
      .wready(m_axi_map_wready),
      .bid(m_axi_map_bid),
      .bresp(m_axi_map_bresp),
      .bvalid(m_axi_map_bvalid),
      .bready(m_axi_map_bready),
      .arid(m_axi_map_arid),
      .araddr(m_axi_map_araddr),
      .arlen(m_axi_map_arlen),
      .arsize(m_axi_map_arsize),
      .arburst(m_axi_map_arburst),
      .arvalid(m_axi_map_arvalid),
      .arready(m_axi_map_arready),
      .rid(m_axi_map_rid),
      .rdata(m_axi_map_rdata),
      .rresp(m_axi_map_rresp),
      .rlast(m_axi_map_rlast),
      .rvalid(m_axi_map_rvalid),
      .rready(m_axi_map_rready)
  );

  anf_tb_axi_mem #(
      .DATA_W(DATA_W),
      .ID_W  (AXI_ID_W),
      .ADDR_W(ADDR_W),
      .BYTES (DATA_MEM_BYTES)
  ) u_dat_mem (
      .clk(clk),
      .tb_rst_n(tb_rst_n),
      .rst_n(rst_n),
      .pause(dat_mem_pause),
      .awid(m_axi_dat_awid),
      .awaddr(m_axi_dat_awaddr),
      .awlen(m_axi_dat_awlen),
      .awsize(m_axi_dat_awsize),
      .awburst(m_axi_dat_awburst),
      .awvalid(m_axi_dat_awvalid),
      .awready(m_axi_dat_awready),
      .wdata(m_axi_dat_wdata),
      .wstrb(m_axi_dat_wstrb),
      .wlast(m_axi_dat_wlast),
      .wvalid(m_axi_dat_wvalid),
      .wready(m_axi_dat_wready),
      .bid(m_axi_dat_bid),
      .bresp(m_axi_dat_bresp),
      .bvalid(m_axi_dat_bvalid),
      .bready(m_axi_dat_bready),
      .arid(m_axi_dat_arid),
      .araddr(m_axi_dat_araddr),
      .arlen(m_axi_dat_arlen),
      .arsize(m_axi_dat_arsize),
      .arburst(m_axi_dat_arburst),
      .arvalid(m_axi_dat_arvalid),
      .arready(m_axi_dat_arready),
      .rid(m_axi_dat_rid),
      .rdata(m_axi_dat_rdata),
      .rresp(m_axi_dat_rresp),
      .rlast(m_axi_dat_rlast),
      .rvalid(m_axi_dat_rvalid),
      .rready(m_axi_dat_rready)
  );

  // Data writes held back at the design's AXI port, for the bus time meters
  logic axi_write_held;

  assign axi_write_held = (dut_axi_dat_awvalid && !dut_axi_dat_awready)
      || (dut_axi_dat_wvalid && !dut_axi_dat_wready);

  // One die-bus model per channel
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_phy
    anf_tb_phy #(
        .CES(CFG.ces),
        .PLANES(CFG.planes),
        .RX_LATENCY(RX_LATENCY)
    ) u_phy (
        .clk(clk),
        .tb_rst_n(tb_rst_n),
        .dut_rst_n(rst_n),
        .cycle(cycle),
        .phy_tx_valid(phy_tx_valid[channel]),
        .phy_tx(phy_tx[channel]),
        .axi_write_held(axi_write_held),
        .phy_rx_valid(phy_rx_valid[channel]),
        .phy_rx_data(phy_rx_data[channel]),
        .phy_rb_n(phy_rb_n[channel])
    );
  end

  // Stamp each read transfer into anf_dsched by hierarchical reference
`ifdef ANF_TB_PORTS_ONLY
  assign dsched_read_seq   = '0;
  assign dsched_read_cycle = '0;
  assign dsched_read_class = '0;
  assign dsched_read_ppa   = '0;
`else
  always_ff @(posedge clk or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      dsched_read_seq   <= '0;
      dsched_read_cycle <= '0;
      dsched_read_class <= '0;
      dsched_read_ppa   <= '0;
    end else if (rst_n && u_dut.u_top.u_dsched.read_req_valid && u_dut.u_top.u_dsched.read_req_ready) begin
      dsched_read_seq   <= dsched_read_seq + 1'b1;
      dsched_read_cycle <= cycle;
      dsched_read_class <= u_dut.u_top.u_dsched.read_req.rclass;
      dsched_read_ppa   <= u_dut.u_top.u_dsched.read_req.ppa;
    end
  end
`endif

  // Watch the free count in every cycle and judge each superblock take by its stream
`ifdef ANF_TB_STUB
  assign pool_free_lowest = '0;
  assign pool_host_takes  = '0;
  assign pool_gc_takes    = '0;
  assign pool_early_takes = '0;
  assign pool_early_free  = '0;
`else
  logic [BLOCK_W:0] pool_free;
  logic [BLOCK_W:0] pool_host_floor;
  logic             pool_host_take;
  logic             pool_gc_take;

  assign pool_free = u_dut.u_top.free_count;
  assign pool_host_take = u_dut.u_top.u_alloc.u_sb.open_ready[0];
  assign pool_gc_take = u_dut.u_top.u_alloc.u_sb.open_ready[1];
  assign pool_host_floor = (u_dut.u_top.policy.host_stall_free > u_dut.u_top.policy.gc_reserved)
      ? (BLOCK_W + 1)'(u_dut.u_top.policy.host_stall_free) : (BLOCK_W + 1)'(u_dut.u_top.policy.gc_reserved);

  always_ff @(posedge clk or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      pool_free_lowest <= '1;
      pool_host_takes  <= '0;
      pool_gc_takes    <= '0;
      pool_early_takes <= '0;
      pool_early_free  <= '0;
    end else if (!rst_n) begin
      pool_free_lowest <= '1;
      pool_host_takes  <= '0;
      pool_gc_takes    <= '0;
      pool_early_takes <= '0;
      pool_early_free  <= '0;
    end else if (u_dut.u_top.alloc_init_done && u_dut.u_top.policy.intake_enable) begin
      if (pool_free < pool_free_lowest) begin
        pool_free_lowest <= pool_free;
      end
      pool_host_takes <= pool_host_takes + 32'(pool_host_take);
      pool_gc_takes   <= pool_gc_takes + 32'(pool_gc_take);
      if (pool_host_take && pool_free <= pool_host_floor) begin
        pool_early_takes <= pool_early_takes + 1'b1;
        if (pool_early_takes == '0) begin
          pool_early_free <= pool_free;
        end
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // No command is offered while the FIFO is empty
  assert property (@(posedge clk) disable iff (!tb_rst_n) cmd_req_valid |-> fifo_count != '0);
  // The FIFO never overflows
  assert property (@(posedge clk) disable iff (!tb_rst_n) fifo_count <= 8'(CMD_FIFO_DEPTH));
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
