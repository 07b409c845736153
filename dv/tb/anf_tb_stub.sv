// Plumbing stand-in for the design, for testbench self-tests

// The stand-in answers commands without a map or media, so most inputs go unused
/* verilator lint_off UNUSEDSIGNAL */

module anf_tb_stub
  import anf_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             cmd_req_valid,
    output logic                                             cmd_req_ready,
    input  anf_req_t                                         cmd_req,
    output logic                                             cmd_rsp_valid,
    input  logic                                             cmd_rsp_ready,
    output anf_rsp_t                                         cmd_rsp,
    output logic        [           AXI_ID_W-1:0]            m_axi_map_awid,
    output logic        [             ADDR_W-1:0]            m_axi_map_awaddr,
    output logic        [                    7:0]            m_axi_map_awlen,
    output logic        [                    2:0]            m_axi_map_awsize,
    output logic        [                    1:0]            m_axi_map_awburst,
    output logic        [                    3:0]            m_axi_map_awcache,
    output logic        [                    2:0]            m_axi_map_awprot,
    output logic                                             m_axi_map_awvalid,
    input  logic                                             m_axi_map_awready,
    output logic        [         MAP_DATA_W-1:0]            m_axi_map_wdata,
    output logic        [       MAP_DATA_W/8-1:0]            m_axi_map_wstrb,
    output logic                                             m_axi_map_wlast,
    output logic                                             m_axi_map_wvalid,
    input  logic                                             m_axi_map_wready,
    input  logic        [           AXI_ID_W-1:0]            m_axi_map_bid,
    input  logic        [                    1:0]            m_axi_map_bresp,
    input  logic                                             m_axi_map_bvalid,
    output logic                                             m_axi_map_bready,
    output logic        [           AXI_ID_W-1:0]            m_axi_map_arid,
    output logic        [             ADDR_W-1:0]            m_axi_map_araddr,
    output logic        [                    7:0]            m_axi_map_arlen,
    output logic        [                    2:0]            m_axi_map_arsize,
    output logic        [                    1:0]            m_axi_map_arburst,
    output logic        [                    3:0]            m_axi_map_arcache,
    output logic        [                    2:0]            m_axi_map_arprot,
    output logic                                             m_axi_map_arvalid,
    input  logic                                             m_axi_map_arready,
    input  logic        [           AXI_ID_W-1:0]            m_axi_map_rid,
    input  logic        [         MAP_DATA_W-1:0]            m_axi_map_rdata,
    input  logic        [                    1:0]            m_axi_map_rresp,
    input  logic                                             m_axi_map_rlast,
    input  logic                                             m_axi_map_rvalid,
    output logic                                             m_axi_map_rready,
    output logic        [           AXI_ID_W-1:0]            m_axi_dat_awid,
    output logic        [             ADDR_W-1:0]            m_axi_dat_awaddr,
    output logic        [                    7:0]            m_axi_dat_awlen,
    output logic        [                    2:0]            m_axi_dat_awsize,
    output logic        [                    1:0]            m_axi_dat_awburst,
    output logic        [                    3:0]            m_axi_dat_awcache,
    output logic        [                    2:0]            m_axi_dat_awprot,
    output logic                                             m_axi_dat_awvalid,
    input  logic                                             m_axi_dat_awready,
    output logic        [             DATA_W-1:0]            m_axi_dat_wdata,
    output logic        [           DATA_W/8-1:0]            m_axi_dat_wstrb,
    output logic                                             m_axi_dat_wlast,
    output logic                                             m_axi_dat_wvalid,
    input  logic                                             m_axi_dat_wready,
    input  logic        [           AXI_ID_W-1:0]            m_axi_dat_bid,
    input  logic        [                    1:0]            m_axi_dat_bresp,
    input  logic                                             m_axi_dat_bvalid,
    output logic                                             m_axi_dat_bready,
    output logic        [           AXI_ID_W-1:0]            m_axi_dat_arid,
    output logic        [             ADDR_W-1:0]            m_axi_dat_araddr,
    output logic        [                    7:0]            m_axi_dat_arlen,
    output logic        [                    2:0]            m_axi_dat_arsize,
    output logic        [                    1:0]            m_axi_dat_arburst,
    output logic        [                    3:0]            m_axi_dat_arcache,
    output logic        [                    2:0]            m_axi_dat_arprot,
    output logic                                             m_axi_dat_arvalid,
    input  logic                                             m_axi_dat_arready,
    input  logic        [           AXI_ID_W-1:0]            m_axi_dat_rid,
    input  logic        [             DATA_W-1:0]            m_axi_dat_rdata,
    input  logic        [                    1:0]            m_axi_dat_rresp,
    input  logic                                             m_axi_dat_rlast,
    input  logic                                             m_axi_dat_rvalid,
    output logic                                             m_axi_dat_rready,
    input  logic                                             s_apb_psel,
    input  logic                                             s_apb_penable,
    input  logic                                             s_apb_pwrite,
    input  logic        [         APB_ADDR_W-1:0]            s_apb_paddr,
    input  logic        [                   31:0]            s_apb_pwdata,
    input  logic        [                    3:0]            s_apb_pstrb,
    input  logic        [                    2:0]            s_apb_pprot,
    output logic        [                   31:0]            s_apb_prdata,
    output logic                                             s_apb_pready,
    output logic                                             s_apb_pslverr,
    output logic                                             irq,
    output logic        [ANF_CFG_CI.channels-1:0]            phy_tx_valid,
    output anf_phy_tx_t [ANF_CFG_CI.channels-1:0]            phy_tx,
    input  logic        [ANF_CFG_CI.channels-1:0]            phy_rx_valid,
    input  logic        [ANF_CFG_CI.channels-1:0][PHY_W-1:0] phy_rx_data,
    input  logic        [ANF_CFG_CI.channels-1:0][      7:0] phy_rb_n
);

  localparam int unsigned CHANNELS = ANF_CFG_CI.channels;
  localparam int unsigned CES = ANF_CFG_CI.ces;
  localparam int unsigned READY_CYCLES = 100;
  localparam int unsigned RESET_GAP = 63;
  localparam int unsigned BURSTS = 4;
  localparam int unsigned BEATS = 32;
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 16'h010;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 16'h014;
  localparam logic [APB_ADDR_W-1:0] REG_LPN_CAPACITY = 16'h040;
  localparam logic [APB_ADDR_W-1:0] REG_LAST = 16'h4FF;
  localparam logic [31:0] ID_VALUE = 32'h414E4601;
  localparam logic [31:0] CTRL_RESET = 32'h2;

  typedef enum logic [2:0] {
    IDLE,
    ZERO_ADDRESS,
    ZERO_DATA,
    ZERO_RESPONSE,
    FETCH_ADDRESS,
    FETCH_DATA,
    RESPOND
  } state_e;

  logic        [ 7:0] walk;
  logic               ready;
  logic        [31:0] ctrl;
  logic        [31:0] capacity;
  state_e             state;
  anf_req_t           request;
  logic        [ 2:0] burst;
  logic        [ 4:0] beat;
  anf_status_e        status;
  logic        [ 2:0] reset_ce;
  logic        [ 5:0] reset_gap;
  logic               apb_access;

  assign ready = walk == 8'(READY_CYCLES);
  assign irq = 1'b0;

  // Map port stays idle
  assign m_axi_map_awid = '0;
  assign m_axi_map_awaddr = '0;
  assign m_axi_map_awlen = '0;
  assign m_axi_map_awsize = '0;
  assign m_axi_map_awburst = '0;
  assign m_axi_map_awcache = '0;
  assign m_axi_map_awprot = '0;
  assign m_axi_map_awvalid = 1'b0;
  assign m_axi_map_wdata = '0;
  assign m_axi_map_wstrb = '0;
  assign m_axi_map_wlast = 1'b0;
  assign m_axi_map_wvalid = 1'b0;
  assign m_axi_map_bready = rst_n;
  assign m_axi_map_arid = '0;
  assign m_axi_map_araddr = '0;
  assign m_axi_map_arlen = '0;
  assign m_axi_map_arsize = '0;
  assign m_axi_map_arburst = '0;
  assign m_axi_map_arcache = '0;
  assign m_axi_map_arprot = '0;
  assign m_axi_map_arvalid = 1'b0;
  assign m_axi_map_rready = rst_n;

  // Data port: zeros for reads, fetches for writes
  assign m_axi_dat_awid = '0;
  assign m_axi_dat_awaddr = request.addr + ADDR_W'(burst) * ADDR_W'(USER_BYTES);
  assign m_axi_dat_awlen = 8'(BEATS - 1);
  assign m_axi_dat_awsize = 3'd5;
  assign m_axi_dat_awburst = 2'd1;
  assign m_axi_dat_awcache = 4'b0011;
  assign m_axi_dat_awprot = '0;
  assign m_axi_dat_awvalid = state == ZERO_ADDRESS;
  assign m_axi_dat_wdata = '0;
  assign m_axi_dat_wstrb = '1;
  assign m_axi_dat_wlast = beat == 5'(BEATS - 1);
  assign m_axi_dat_wvalid = state == ZERO_DATA;
  assign m_axi_dat_bready = rst_n;
  assign m_axi_dat_arid = '0;
  assign m_axi_dat_araddr = request.addr + ADDR_W'(burst) * ADDR_W'(USER_BYTES);
  assign m_axi_dat_arlen = 8'(BEATS - 1);
  assign m_axi_dat_arsize = 3'd5;
  assign m_axi_dat_arburst = 2'd1;
  assign m_axi_dat_arcache = 4'b0011;
  assign m_axi_dat_arprot = '0;
  assign m_axi_dat_arvalid = state == FETCH_ADDRESS;
  assign m_axi_dat_rready = rst_n;

  // Commands, one at a time
  assign cmd_req_ready = rst_n && ready && ctrl[0] && state == IDLE;
  assign cmd_rsp_valid = state == RESPOND;
  assign cmd_rsp = '{status: status, tag: request.tag};

  // Registers
  assign apb_access = rst_n && s_apb_psel && s_apb_penable;
  assign s_apb_pready = apb_access;
  assign s_apb_pslverr = apb_access && s_apb_paddr > REG_LAST;

  always_comb begin
    case (s_apb_paddr)
      REG_ID: s_apb_prdata = ID_VALUE;
      REG_CTRL: s_apb_prdata = ctrl;
      REG_STATUS: s_apb_prdata = {16'(ANF_CFG_CI.blocks), 15'd0, ready};
      REG_LPN_CAPACITY: s_apb_prdata = capacity;
      default: s_apb_prdata = '0;
    endcase
  end

  // Start-up die resets, one per chip enable on every channel
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_phy
    assign phy_tx_valid[channel] = rst_n && ready && 32'(reset_ce) < CES && reset_gap == '0;
    assign phy_tx[channel] = '{kind: PHY_CMD, ce: reset_ce, data: 32'hFF};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk <= '0;
      ctrl <= CTRL_RESET;
      capacity <= '0;
      state <= IDLE;
      request <= '0;
      burst <= '0;
      beat <= '0;
      status <= ST_OK;
      reset_ce <= '0;
      reset_gap <= '0;
    end else begin
      if (!ready) begin
        walk <= walk + 1'b1;
      end
      if (apb_access && s_apb_pwrite && s_apb_paddr == REG_CTRL) begin
        ctrl <= s_apb_pwdata;
      end
      if (apb_access && s_apb_pwrite && s_apb_paddr == REG_LPN_CAPACITY) begin
        capacity <= s_apb_pwdata;
      end

      if (phy_tx_valid[0]) begin
        reset_ce  <= reset_ce + 1'b1;
        reset_gap <= 6'(RESET_GAP);
      end else if (reset_gap != '0) begin
        reset_gap <= reset_gap - 1'b1;
      end

      case (state)
        IDLE: begin
          if (cmd_req_valid && cmd_req_ready) begin
            request <= cmd_req;
            burst <= '0;
            beat <= '0;
            status <= ST_OK;
            if (cmd_req.op > 3'(OP_FLUSH) || (cmd_req.op != 3'(OP_FLUSH) && cmd_req.lpn >= capacity))
            begin
              status <= ST_INVALID;
              state  <= RESPOND;
            end else if (cmd_req.op == 3'(OP_READ)) begin
              state <= ZERO_ADDRESS;
            end else if (cmd_req.op == 3'(OP_WRITE)) begin
              state <= FETCH_ADDRESS;
            end else begin
              state <= RESPOND;
            end
          end
        end
        ZERO_ADDRESS: begin
          if (m_axi_dat_awready) begin
            state <= ZERO_DATA;
          end
        end
        ZERO_DATA: begin
          if (m_axi_dat_wready) begin
            beat <= beat + 1'b1;
            if (m_axi_dat_wlast) begin
              state <= ZERO_RESPONSE;
            end
          end
        end
        ZERO_RESPONSE: begin
          if (m_axi_dat_bvalid) begin
            if (m_axi_dat_bresp != 2'b00) begin
              status <= ST_BUS_ERROR;
            end
            burst <= burst + 1'b1;
            state <= (32'(burst) == BURSTS - 1) ? RESPOND : ZERO_ADDRESS;
          end
        end
        FETCH_ADDRESS: begin
          if (m_axi_dat_arready) begin
            state <= FETCH_DATA;
          end
        end
        FETCH_DATA: begin
          if (m_axi_dat_rvalid) begin
            if (m_axi_dat_rresp != 2'b00) begin
              status <= ST_BUS_ERROR;
            end
            if (m_axi_dat_rlast) begin
              burst <= burst + 1'b1;
              state <= (32'(burst) == BURSTS - 1) ? RESPOND : FETCH_ADDRESS;
            end
          end
        end
        RESPOND: begin
          if (cmd_rsp_ready) begin
            state <= IDLE;
          end
        end
        default: state <= IDLE;
      endcase
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
