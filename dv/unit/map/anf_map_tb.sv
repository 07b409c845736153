// Map cache unit testbench

module anf_map_tb
  import anf_pkg::*;
#(
    parameter bit FULL = 1'b0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [      ADDR_W-1:0] map_base,
    input  logic                    clean_start,
    input  logic                    read_error,
    input  logic                    write_error,
    output logic                    init_done,
    output logic                    fatal,
    output logic                    clean_busy,
    input  logic                    host_req_valid,
    output logic                    host_req_ready,
    input  logic [             1:0] host_req_kind,
    input  logic [     OWNER_W-1:0] host_req_id,
    input  logic [       LPN_W-1:0] host_req_lpn,
    input  logic                    host_req_match_any,
    input  logic [       PPA_W-1:0] host_req_expect,
    input  logic [       PPA_W-1:0] host_req_new,
    output logic                    host_rsp_valid,
    input  logic                    host_rsp_ready,
    output logic [             1:0] host_rsp_kind,
    output logic [     OWNER_W-1:0] host_rsp_id,
    output logic                    host_rsp_swapped,
    output logic [       PPA_W-1:0] host_rsp_ppa,
    output logic [     EPOCH_W-1:0] host_rsp_epoch,
    input  logic                    gc_req_valid,
    output logic                    gc_req_ready,
    input  logic [             1:0] gc_req_kind,
    input  logic [     OWNER_W-1:0] gc_req_id,
    input  logic [       LPN_W-1:0] gc_req_lpn,
    input  logic                    gc_req_match_any,
    input  logic [       PPA_W-1:0] gc_req_expect,
    input  logic [       PPA_W-1:0] gc_req_new,
    output logic                    gc_rsp_valid,
    input  logic                    gc_rsp_ready,
    output logic [             1:0] gc_rsp_kind,
    output logic [     OWNER_W-1:0] gc_rsp_id,
    output logic                    gc_rsp_swapped,
    output logic [       PPA_W-1:0] gc_rsp_ppa,
    output logic [     EPOCH_W-1:0] gc_rsp_epoch,
    output logic                    vc_valid,
    input  logic                    vc_ready,
    output logic [       PPA_W-1:0] vc_old,
    output logic [       PPA_W-1:0] vc_new,
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [      ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  MAP_DATA_W-1:0] m_axi_wdata,
    output logic [MAP_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    output logic [    AXI_ID_W-1:0] m_axi_arid,
    output logic [      ADDR_W-1:0] m_axi_araddr,
    output logic [             7:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic [             3:0] m_axi_arcache,
    output logic [             2:0] m_axi_arprot,
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    input  logic [    AXI_ID_W-1:0] m_axi_rid,
    input  logic [  MAP_DATA_W-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready
);

  localparam anf_cfg_t CFG = FULL ? ANF_CFG_FULL : ANF_CFG_CI;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  anf_policy_t    policy;
  anf_map_req_t   host_req;
  anf_map_req_t   gc_req;
  anf_map_rsp_t   host_rsp;
  anf_map_rsp_t   gc_rsp;
  anf_vc_update_t vc;

  // Drive the fields the map reads
  always_comb begin
    policy                 = '0;
    policy.map_base        = map_base;
    policy.map_clean_start = clean_start;
  end

  // Flatten the request and response structs
  assign host_req.kind       = anf_map_kind_e'(host_req_kind);
  assign host_req.id         = host_req_id;
  assign host_req.lpn        = host_req_lpn;
  assign host_req.match_any  = host_req_match_any;
  assign host_req.expect_ppa = host_req_expect;
  assign host_req.new_ppa    = host_req_new;
  assign gc_req.kind         = anf_map_kind_e'(gc_req_kind);
  assign gc_req.id           = gc_req_id;
  assign gc_req.lpn          = gc_req_lpn;
  assign gc_req.match_any    = gc_req_match_any;
  assign gc_req.expect_ppa   = gc_req_expect;
  assign gc_req.new_ppa      = gc_req_new;
  assign host_rsp_kind       = host_rsp.kind;
  assign host_rsp_id         = host_rsp.id;
  assign host_rsp_swapped    = host_rsp.swapped;
  assign host_rsp_ppa        = host_rsp.ppa;
  assign host_rsp_epoch      = host_rsp.epoch;
  assign gc_rsp_kind         = gc_rsp.kind;
  assign gc_rsp_id           = gc_rsp.id;
  assign gc_rsp_swapped      = gc_rsp.swapped;
  assign gc_rsp_ppa          = gc_rsp.ppa;
  assign gc_rsp_epoch        = gc_rsp.epoch;
  assign vc_old              = vc.old_ppa;
  assign vc_new              = vc.new_ppa;

  // Turn responses into errors on request of the test
  logic [1:0] map_rresp;
  logic [1:0] map_bresp;
  assign map_rresp = read_error ? RESP_SLVERR : m_axi_rresp;
  assign map_bresp = write_error ? RESP_SLVERR : m_axi_bresp;

  anf_map #(
      .CFG(CFG)
  ) u_map (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .init_done(init_done),
      .fatal(fatal),
      .clean_busy(clean_busy),
      .host_req_valid(host_req_valid),
      .host_req_ready(host_req_ready),
      .host_req(host_req),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_ready(host_rsp_ready),
      .host_rsp(host_rsp),
      .gc_req_valid(gc_req_valid),
      .gc_req_ready(gc_req_ready),
      .gc_req(gc_req),
      .gc_rsp_valid(gc_rsp_valid),
      .gc_rsp_ready(gc_rsp_ready),
      .gc_rsp(gc_rsp),
      .vc_valid(vc_valid),
      .vc_ready(vc_ready),
      .vc(vc),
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
      .m_axi_bresp(map_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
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
      .m_axi_rresp(map_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

endmodule
