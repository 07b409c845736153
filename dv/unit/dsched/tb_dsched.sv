// Die scheduler unit testbench top

module tb_dsched
  import anf_pkg::*;
#(
    parameter int unsigned CHANNELS = ANF_CFG_CI.channels
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [            TIMER_W-1:0] timeout_read,
    input  logic [            TIMER_W-1:0] timeout_prog,
    input  logic [            TIMER_W-1:0] timeout_erase,
    input  logic [            TIMER_W-1:0] timeout_reset,
    input  logic [            TIMER_W-1:0] age_limit,
    input  logic                           suspend_enable,
    input  logic [            TIMER_W-1:0] resume_window,
    input  logic [                    7:0] suspend_budget,
    input  logic [                    7:0] t_wb,
    output logic                           init_done,
    input  logic                           rd_valid,
    output logic                           rd_ready,
    input  logic [                    1:0] rd_rclass,
    input  logic [            OWNER_W-1:0] rd_owner,
    input  logic [              LPN_W-1:0] rd_lpn,
    input  logic [              PPA_W-1:0] rd_ppa,
    input  logic                           rr_valid,
    output logic                           rr_ready,
    input  logic [            OWNER_W-1:0] rr_owner,
    input  logic [              LPN_W-1:0] rr_lpn,
    input  logic [              PPA_W-1:0] rr_ppa,
    input  logic [         STG_SLOT_W-1:0] rr_stg,
    input  logic [                    1:0] rr_cw,
    input  logic                           rr_raw_only,
    input  logic                           rr_peer,
    input  logic                           rr_offset_valid,
    input  logic [                    3:0] rr_offset,
    input  logic                           job_valid,
    output logic                           job_ready,
    input  logic [              JOB_W-1:0] job_id,
    input  logic [                    1:0] job_kind,
    input  logic [              DIE_W-1:0] job_die,
    input  logic [            BLOCK_W-1:0] job_block,
    input  logic [               WL_W-1:0] job_wordline,
    input  logic                           job_is_ready,
    input  logic                           pgo_valid,
    output logic                           pgo_ready,
    input  logic [              JOB_W-1:0] pgo_job,
    input  logic                           pgo_drop,
    input  logic                           er_valid,
    output logic                           er_ready,
    input  logic [              DIE_W-1:0] er_die,
    input  logic [            BLOCK_W-1:0] er_block,
    output logic                           start_valid,
    input  logic                           start_ready,
    output logic [              JOB_W-1:0] start_job,
    output logic                           jd_valid,
    input  logic                           jd_ready,
    output logic [              JOB_W-1:0] jd_job,
    output logic                           jd_pass,
    output logic                           ed_valid,
    input  logic                           ed_ready,
    output logic [              DIE_W-1:0] ed_die,
    output logic [            BLOCK_W-1:0] ed_block,
    output logic                           ed_pass,
    input  logic [           CHANNELS-1:0] xor_folded,
    output logic                           sa_valid,
    input  logic                           sa_ready,
    output logic [                    1:0] sa_class,
    output logic [            OWNER_W-1:0] sa_owner,
    output logic [          STG_TAG_W-1:0] sa_tag,
    input  logic                           sg_valid,
    output logic                           sg_ready,
    input  logic [         STG_SLOT_W-1:0] sg_slot,
    input  logic [                    1:0] sg_class,
    input  logic [          STG_TAG_W-1:0] sg_tag,
    output logic                           rf_valid,
    input  logic                           rf_ready,
    output logic [                    1:0] rf_rclass,
    output logic [            OWNER_W-1:0] rf_owner,
    output logic [         STG_SLOT_W-1:0] rf_stg,
    output logic [                    1:0] rf_cw,
    output logic [              LPN_W-1:0] rf_lpn,
    output logic [              PPA_W-1:0] rf_ppa,
    output logic                           rf_peer,
    output logic                           rt_valid,
    input  logic                           rt_ready,
    output logic [            BLOCK_W-1:0] rt_block,
    output logic [              DIE_W-1:0] rt_die,
    output logic [           CHANNELS-1:0] cmd_valid,
    input  logic [           CHANNELS-1:0] cmd_ready,
    output logic [         CHANNELS*4-1:0] cmd_op,
    output logic [      CHANNELS*CE_W-1:0] cmd_ce,
    output logic [     CHANNELS*PPA_W-1:0] cmd_ppa,
    output logic [           CHANNELS-1:0] cmd_multi_plane,
    output logic [           CHANNELS-1:0] cmd_suspend_erase,
    output logic [           CHANNELS-1:0] cmd_cache,
    output logic [         CHANNELS*7-1:0] cmd_cw,
    output logic [      CHANNELS*OP_W-1:0] cmd_desc_op,
    output logic [CHANNELS*STG_SLOT_W-1:0] cmd_desc_stg,
    output logic [   CHANNELS*OWNER_W-1:0] cmd_desc_owner,
    output logic [         CHANNELS*2-1:0] cmd_desc_rclass,
    output logic [         CHANNELS*8-1:0] cmd_feat_addr,
    output logic [         CHANNELS*2-1:0] cmd_desc_cw,
    output logic [           CHANNELS-1:0] cmd_desc_raw_only,
    output logic [           CHANNELS-1:0] cmd_desc_peer,
    input  logic [           CHANNELS-1:0] done_valid,
    output logic [           CHANNELS-1:0] done_ready,
    input  logic [         CHANNELS*4-1:0] done_op,
    input  logic [      CHANNELS*CE_W-1:0] done_ce,
    input  logic [         CHANNELS*8-1:0] done_status,
    input  logic [         CHANNELS*8-1:0] rb_n,
    output logic                           die_timeout,
    output logic                           prog_fail,
    output logic                           erase_fail
);

  anf_policy_t                            policy;
  anf_read_req_t                          read_req;
  anf_recov_read_t                        recov_read;
  anf_prog_job_t                          job;
  anf_job_ref_t                           parity_go;
  anf_erase_job_t                         erase;
  anf_job_ref_t                           start;
  anf_job_done_t                          job_done;
  anf_erase_done_t                        erase_done;
  anf_stg_alloc_req_t                     stg_alloc;
  anf_stg_alloc_rsp_t                     stg_grant;
  anf_cw_desc_t                           read_fail;
  anf_chan_cmd_t      [CHANNELS-1:0]      chan_cmd;
  anf_chan_done_t     [CHANNELS-1:0]      chan_done;
  logic               [CHANNELS-1:0][7:0] phy_rb_n;

  // Map flat test ports onto the message structs
  always_comb begin
    policy                = '0;
    policy.timeout_read   = timeout_read;
    policy.timeout_prog   = timeout_prog;
    policy.timeout_erase  = timeout_erase;
    policy.timeout_reset  = timeout_reset;
    policy.age_limit      = age_limit;
    policy.suspend_enable = suspend_enable;
    policy.resume_window  = resume_window;
    policy.suspend_budget = suspend_budget;
    policy.onfi.t_wb      = t_wb;
  end

  assign read_req.rclass = anf_read_class_e'(rd_rclass);
  assign read_req.owner = rd_owner;
  assign read_req.lpn = rd_lpn;
  assign read_req.ppa = rd_ppa;
  always_comb begin
    recov_read               = '0;
    recov_read.desc.rclass   = RC_RECOV;
    recov_read.desc.owner    = rr_owner;
    recov_read.desc.lpn      = rr_lpn;
    recov_read.desc.ppa      = rr_ppa;
    recov_read.desc.stg_slot = rr_stg;
    recov_read.desc.cw_index = rr_cw;
    recov_read.desc.raw_only = rr_raw_only;
    recov_read.desc.peer     = rr_peer;
    recov_read.offset_valid  = rr_offset_valid;
    recov_read.offset        = rr_offset;
  end
  assign job.job = job_id;
  assign job.kind = anf_job_kind_e'(job_kind);
  assign job.stream = STREAM_HOST;
  assign job.die = job_die;
  assign job.block = job_block;
  assign job.wordline = job_wordline;
  assign job.ready = job_is_ready;
  assign parity_go.job = pgo_job;
  assign erase.die = er_die;
  assign erase.block = er_block;
  assign start_job = start.job;
  assign jd_job = job_done.job;
  assign jd_pass = job_done.pass;
  assign ed_die = erase_done.die;
  assign ed_block = erase_done.block;
  assign ed_pass = erase_done.pass;
  assign sa_class = stg_alloc.sclass;
  assign sa_owner = stg_alloc.owner;
  assign sa_tag = stg_alloc.tag;
  assign stg_grant.stg_slot = sg_slot;
  assign stg_grant.sclass = anf_stg_class_e'(sg_class);
  assign stg_grant.tag = sg_tag;
  assign rf_rclass = read_fail.rclass;
  assign rf_owner = read_fail.owner;
  assign rf_stg = read_fail.stg_slot;
  assign rf_cw = read_fail.cw_index;
  assign rf_lpn = read_fail.lpn;
  assign rf_ppa = read_fail.ppa;
  assign rf_peer = read_fail.peer;

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_chan
    assign cmd_op[ch*4+:4] = chan_cmd[ch].op;
    assign cmd_ce[ch*CE_W+:CE_W] = chan_cmd[ch].ce;
    assign cmd_ppa[ch*PPA_W+:PPA_W] = chan_cmd[ch].ppa;
    assign cmd_multi_plane[ch] = chan_cmd[ch].multi_plane;
    assign cmd_suspend_erase[ch] = chan_cmd[ch].suspend_erase;
    assign cmd_cache[ch] = chan_cmd[ch].cache;
    assign cmd_cw[ch*7+:7] = chan_cmd[ch].cw_index;
    assign cmd_desc_op[ch*OP_W+:OP_W] = chan_cmd[ch].desc.op;
    assign cmd_desc_stg[ch*STG_SLOT_W+:STG_SLOT_W] = chan_cmd[ch].desc.stg_slot;
    assign cmd_desc_owner[ch*OWNER_W+:OWNER_W] = chan_cmd[ch].desc.owner;
    assign cmd_desc_rclass[ch*2+:2] = chan_cmd[ch].desc.rclass;
    assign cmd_feat_addr[ch*8+:8] = chan_cmd[ch].feat_addr;
    assign cmd_desc_cw[ch*2+:2] = chan_cmd[ch].desc.cw_index;
    assign cmd_desc_raw_only[ch] = chan_cmd[ch].desc.raw_only;
    assign cmd_desc_peer[ch] = chan_cmd[ch].desc.peer;
    assign chan_done[ch].op = anf_chan_op_e'(done_op[ch*4+:4]);
    assign chan_done[ch].ce = done_ce[ch*CE_W+:CE_W];
    assign chan_done[ch].status = done_status[ch*8+:8];
    assign chan_done[ch].feat_data = '0;
    assign phy_rb_n[ch] = rb_n[ch*8+:8];
  end

  anf_dsched #(
      .CFG(ANF_CFG_CI)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .init_done(init_done),
      .read_req_valid(rd_valid),
      .read_req_ready(rd_ready),
      .read_req(read_req),
      .recov_read_valid(rr_valid),
      .recov_read_ready(rr_ready),
      .recov_read(recov_read),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job(job),
      .parity_go_valid(pgo_valid),
      .parity_go_ready(pgo_ready),
      .parity_go(parity_go),
      .parity_go_drop(pgo_drop),
      .erase_valid(er_valid),
      .erase_ready(er_ready),
      .erase(erase),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start(start),
      .job_done_valid(jd_valid),
      .job_done_ready(jd_ready),
      .job_done(job_done),
      .erase_done_valid(ed_valid),
      .erase_done_ready(ed_ready),
      .erase_done(erase_done),
      .xor_folded(xor_folded),
      .stg_alloc_valid(sa_valid),
      .stg_alloc_ready(sa_ready),
      .stg_alloc(stg_alloc),
      .stg_grant_valid(sg_valid),
      .stg_grant_ready(sg_ready),
      .stg_grant(stg_grant),
      .read_fail_valid(rf_valid),
      .read_fail_ready(rf_ready),
      .read_fail(read_fail),
      .read_timeout_valid(rt_valid),
      .read_timeout_ready(rt_ready),
      .read_timeout_block(rt_block),
      .read_timeout_die(rt_die),
      .chan_cmd_valid(cmd_valid),
      .chan_cmd_ready(cmd_ready),
      .chan_cmd(chan_cmd),
      .chan_done_valid(done_valid),
      .chan_done_ready(done_ready),
      .chan_done(chan_done),
      .phy_rb_n(phy_rb_n),
      .die_timeout(die_timeout),
      .prog_fail(prog_fail),
      .erase_fail(erase_fail)
  );

endmodule
