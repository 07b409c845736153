// Command queue stall bench

module anf_cmdq_stall_tb
  import anf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    output logic req_ready,
    input logic [2:0] req_op,
    input logic [LPN_W-1:0] req_lpn,
    input logic [FE_TAG_W-1:0] req_tag,
    input logic [LPN_W-1:0] lpn_capacity,
    input logic addr_bind_ready,
    output logic addr_bind_valid,
    input logic alloc_req_ready,
    output logic alloc_req_valid,
    output logic [LPN_W-1:0] alloc_lpn,
    input logic map_req_ready,
    output logic map_req_valid,
    input logic rsp_ready,
    output logic rsp_valid
);

  anf_policy_t policy;
  anf_req_t    req;
  anf_alloc_req_t alloc_req;

  // Enable intake with every other field at zero
  always_comb begin
    policy               = '0;
    policy.intake_enable = 1'b1;
    policy.lpn_capacity  = lpn_capacity;
  end

  assign req.addr = '0;
  assign req.lpn  = req_lpn;
  assign req.tag  = req_tag;
  assign req.op   = req_op;
  assign alloc_lpn = alloc_req.lpn;

  anf_cmdq u_cmdq (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .block_ready(1'b1),
      .fatal(1'b0),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req(req),
      .rsp_valid(rsp_valid),
      .rsp_ready(rsp_ready),
      .rsp(),
      .map_req_valid(map_req_valid),
      .map_req_ready(map_req_ready),
      .map_req(),
      .map_rsp_valid(1'b0),
      .map_rsp_ready(),
      .map_rsp('0),
      .alloc_req_valid(alloc_req_valid),
      .alloc_req_ready(alloc_req_ready),
      .alloc_req(alloc_req),
      .flush_valid(),
      .flush_ready(1'b1),
      .flush(),
      .slot_done_valid(1'b0),
      .slot_done_ready(),
      .slot_done('0),
      .read_req_valid(),
      .read_req_ready(1'b1),
      .read_req(),
      .addr_bind_valid(addr_bind_valid),
      .addr_bind_ready(addr_bind_ready),
      .addr_bind(),
      .zero_valid(),
      .zero_ready(1'b1),
      .zero(),
      .read_done_valid(1'b0),
      .read_done_ready(),
      .read_done('0),
      .fetch_err_valid(1'b0),
      .fetch_err_ready(),
      .fetch_err('0),
      .epoch_busy()
  );

endmodule
