// Staging slot allocator testbench top

module tb_stage_slots
  import anf_pkg::*;
#(
    parameter int unsigned SLOTS          = 64,
    parameter int unsigned FREERS         = 3,
    parameter int unsigned HOST_READ_WAIT = cfg_dies(ANF_CFG_CI),
    parameter int unsigned GC_WAIT        = 32
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [         STG_SLOT_W:0] min_host_read,
    input  logic [         STG_SLOT_W:0] min_host_write,
    input  logic [         STG_SLOT_W:0] min_gc,
    input  logic [         STG_SLOT_W:0] min_recov,
    input  logic                         ext_valid,
    output logic                         ext_ready,
    input  logic [                  1:0] ext_class,
    input  logic [          OWNER_W-1:0] ext_owner,
    input  logic [        STG_TAG_W-1:0] ext_tag,
    output logic                         grant_valid,
    input  logic                         grant_ready,
    output logic [       STG_SLOT_W-1:0] grant_slot,
    output logic [        STG_TAG_W-1:0] grant_tag,
    input  logic                         fetch_valid,
    output logic                         fetch_ready,
    input  logic [          OWNER_W-1:0] fetch_owner,
    output logic [       STG_SLOT_W-1:0] fetch_slot,
    input  logic [           FREERS-1:0] free_valid,
    input  logic [FREERS*STG_SLOT_W-1:0] free_slot,
    input  logic                         gc_free_valid,
    input  logic [       STG_SLOT_W-1:0] gc_free_slot,
    input  logic                         move_valid,
    input  logic [       STG_SLOT_W-1:0] move_slot,
    output logic [                SLOTS-1:0] slot_gc
);

  anf_policy_t policy;
  anf_stg_alloc_req_t ext_req;
  anf_stg_alloc_rsp_t grant;
  logic [FREERS-1:0][STG_SLOT_W-1:0] free_slots;
  // Owners are checked through the grants
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOTS-1:0][OWNER_W-1:0] slot_owner;
  /* verilator lint_on UNUSEDSIGNAL */

  // Map flat test ports onto the structs
  always_comb begin
    policy                    = '0;
    policy.stg_min_host_read  = min_host_read;
    policy.stg_min_host_write = min_host_write;
    policy.stg_min_gc         = min_gc;
    policy.stg_min_recov      = min_recov;
  end

  assign ext_req.sclass = anf_stg_class_e'(ext_class);
  assign ext_req.owner = ext_owner;
  assign ext_req.tag = ext_tag;
  assign grant_slot = grant.stg_slot;
  assign grant_tag = grant.tag;
  assign free_slots = free_slot;

  anf_stage_slots #(
      .SLOTS(SLOTS),
      .FREERS(FREERS),
      .HOST_READ_WAIT(HOST_READ_WAIT),
      .GC_WAIT(GC_WAIT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .ext_valid(ext_valid),
      .ext_ready(ext_ready),
      .ext_req(ext_req),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant(grant),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_owner(fetch_owner),
      .fetch_slot(fetch_slot),
      .free_valid(free_valid),
      .free_slot(free_slots),
      .gc_free_valid(gc_free_valid),
      .gc_free_slot(gc_free_slot),
      .move_valid(move_valid),
      .move_slot(move_slot),
      .slot_owner(slot_owner),
      .slot_gc(slot_gc)
  );

endmodule
