// Verification plan cover points

module anf_tb_cover
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_CI,
    localparam int unsigned CHANNELS = CFG.channels,
    localparam int unsigned CES = CFG.ces,
    localparam int unsigned DIES = CHANNELS * CES
) (
    input logic clk,
    input logic rst_n
);

  // Command port
  logic rsp_take;
  logic req_take;

  assign rsp_take = anf_top.cmd_rsp_valid && anf_top.cmd_rsp_ready;
  assign req_take = anf_top.cmd_req_valid && anf_top.cmd_req_ready;

  // Cycles since reset, and the state held over a reset
  logic [1:0] cycles_since_reset;
  logic       released = 1'b0;
  logic       commands_outstanding = 1'b0;
  logic       recovery_busy = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_since_reset <= '0;
    end else if (cycles_since_reset != '1) begin
      cycles_since_reset <= cycles_since_reset + 2'd1;
    end
  end

  // Sample without reset, so that the value from before a reset can be seen during it.
  // Sample only after the first reset has ended, because the random start-up state would count as busy.
  always_ff @(posedge clk) begin
    released             <= released || rst_n;
    commands_outstanding <= rst_n ? released && anf_top.u_cmdq.outstanding != '0 : commands_outstanding;
    recovery_busy        <= rst_n ? released && anf_top.u_recov.u_intake.free_mask != '1 : recovery_busy;
  end

  // Channel commands
  logic [CHANNELS-1:0] read_multi_plane;
  logic [CHANNELS-1:0] read_cache;
  logic [CHANNELS-1:0] die_reset;
  logic [CHANNELS-1:0] program_suspend;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    logic       take;
    anf_chan_cmd_t command;

    assign take = anf_top.chan_cmd_dn_valid[channel] && anf_top.chan_cmd_dn_ready[channel];
    assign command = anf_top.chan_cmd_dn[channel];
    assign read_multi_plane[channel] = take && command.op == CH_READ && command.multi_plane;
    assign read_cache[channel] = take && command.op == CH_READ && command.cache;
    assign die_reset[channel] = take && command.op == CH_RESET;
    assign program_suspend[channel] = take && command.op == CH_SUSPEND && !command.suspend_erase;
  end

  // Die queues and die contexts
  logic [DIES-1:0] age_promote;
  logic [DIES-1:0] budget_spent;
  logic [DIES-1:0] host_displaced;

  for (genvar die = 0; die < DIES; die++) begin : g_queue
    assign age_promote[die] = anf_top.u_dsched.queues[die].read
        && (anf_top.u_dsched.queues[die].aged_prog || anf_top.u_dsched.queues[die].aged_gc
            || anf_top.u_dsched.queues[die].aged_erase);
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_context
    for (genvar ce = 0; ce < CES; ce++) begin : g_die
      assign budget_spent[channel*CES+ce] = anf_top.policy.suspend_budget != '0
          && anf_top.u_dsched.g_chan[channel].u_chan.g_die[ce].u_die.u_timer.suspends_used
             == 8'(anf_top.policy.suspend_budget);
      assign host_displaced[channel*CES+ce] =
          anf_top.u_dsched.g_chan[channel].u_chan.g_die[ce].u_die.u_read.displace;
    end
  end

  // Allocation streams
  logic [STREAMS-1:0] flush_pad;
  logic [STREAMS-1:0] fill_timeout;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    assign flush_pad[stream] = anf_top.u_alloc.u_streams.g_stream[stream].u_stream.pad_active;
    assign fill_timeout[stream] = anf_top.u_alloc.u_streams.g_stream[stream].u_stream.fill_timeout != '0
        && anf_top.u_alloc.u_streams.g_stream[stream].u_stream.fill_timer
           == anf_top.u_alloc.u_streams.g_stream[stream].u_stream.fill_timeout;
  end

  // Commands, ordering and reset
  cov_apb_first_cycle: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_regs.s_apb_psel && cycles_since_reset == '0);
  cov_read_hit: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_cmdq.result_go && !anf_top.u_cmdq.result_unmapped);
  cov_read_unmapped: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_cmdq.result_go && anf_top.u_cmdq.result_unmapped);
  cov_status_invalid: cover property (@(posedge clk) disable iff (!rst_n)
      rsp_take && anf_top.cmd_rsp.status == ST_INVALID);
  cov_cam_commit_wait: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_cmdq.apply_go && anf_top.u_cmdq.apply_read && anf_top.u_cmdq.linked);
  cov_fetch_error: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.fetch_err_dn_valid && anf_top.fetch_err_dn_ready);
  cov_cam_trim_hit: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_cmdq.apply_go && anf_top.u_cmdq.apply_trim && anf_top.u_cmdq.cam_hit);
  cov_flush_pad: cover property (@(posedge clk) disable iff (!rst_n) |flush_pad);
  cov_cam_full: cover property (@(posedge clk) disable iff (!rst_n)
      &anf_top.u_cmdq.u_cam.entry_valid);
  cov_slots_full: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.cmd_req_valid && !anf_top.u_cmdq.slot_avail);
  cov_reset_busy: cover property (@(posedge clk) !rst_n && commands_outstanding);
  cov_die_reset_init: cover property (@(posedge clk) disable iff (!rst_n) |die_reset);

  // Map
  // A request that finds its line's MSHR joins its list and is never a miss
  cov_mshr_merge: cover property (@(posedge clk) disable iff (!rst_n) anf_top.u_map.u_set.join_list);
  cov_mshr_full: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_map.free_mshrs == '0);
  cov_wb_hit: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_map.miss && anf_top.u_map.wb_hit);
  cov_clean_walk: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_map.walk_active && anf_top.u_map.walk_ready);
  cov_map_fatal: cover property (@(posedge clk) disable iff (!rst_n) anf_top.map_fatal);

  // Allocation, programs and scheduling
  cov_parity_placeholder: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.parity_go_dn_valid && anf_top.parity_go_dn_ready);
  cov_pending_bad: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_alloc.u_sb.mark_valid && anf_top.u_alloc.u_sb.mark_ready);
  cov_fill_timeout: cover property (@(posedge clk) disable iff (!rst_n) |fill_timeout);
  cov_host_stall: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_alloc.u_sb.pool_head_valid && !anf_top.u_alloc.u_sb.open_allowed[STREAM_HOST]);
  cov_xor_out: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_alloc.u_done.xor_job_valid && anf_top.u_alloc.u_done.xor_job_ready);
  cov_stripe_no_parity: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_alloc.no_parity_valid && anf_top.u_alloc.no_parity_ready);
  cov_erase_fail: cover property (@(posedge clk) disable iff (!rst_n) anf_top.erase_fail);
  cov_die_timeout: cover property (@(posedge clk) disable iff (!rst_n) anf_top.die_timeout);
  cov_multi_plane: cover property (@(posedge clk) disable iff (!rst_n) |read_multi_plane);
  cov_cache_read: cover property (@(posedge clk) disable iff (!rst_n) |read_cache);
  cov_budget_spent: cover property (@(posedge clk) disable iff (!rst_n) |budget_spent);
  cov_age_promote: cover property (@(posedge clk) disable iff (!rst_n) |age_promote);

  // Data path errors
  cov_return_error: cover property (@(posedge clk) disable iff (!rst_n) anf_top.bus_error);
  cov_exit_crc: cover property (@(posedge clk) disable iff (!rst_n) anf_top.exit_crc_error);

  // Recovery
  cov_recov_step: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.level2_success || anf_top.sweep_success || anf_top.soft_success || anf_top.rebuild_success);
  cov_recov_step_level2: cover property (@(posedge clk) disable iff (!rst_n) anf_top.level2_success);
  cov_recov_step_sweep: cover property (@(posedge clk) disable iff (!rst_n) anf_top.sweep_success);
  cov_recov_step_soft: cover property (@(posedge clk) disable iff (!rst_n) anf_top.soft_success);
  cov_recov_step_rebuild: cover property (@(posedge clk) disable iff (!rst_n) anf_top.rebuild_success);
  cov_fresh_read: cover property (@(posedge clk) disable iff (!rst_n) anf_top.u_recov.u_intake.queue_push);
  cov_uncorrectable: cover property (@(posedge clk) disable iff (!rst_n)
      rsp_take && anf_top.cmd_rsp.status == ST_UNCORRECTABLE);
  cov_reset_recov: cover property (@(posedge clk) !rst_n && recovery_busy);
  cov_peer_level2: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.recov_peer_fail_valid && anf_top.recov_peer_fail_ready);
  cov_rebuild_suspend: cover property (@(posedge clk) disable iff (!rst_n)
      |program_suspend && anf_top.u_rebuild.active != '0);
  cov_rebuild_open: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_rebuild.decide_valid && anf_top.u_rebuild.decide_open);
  cov_rebuild_open_wait: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_rebuild.u_start.waiting != '0);
  cov_peer_timeout: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_rebuild.peer_fail_valid && anf_top.u_rebuild.peer_fail_ready
      && anf_top.u_rebuild.peer_fail_timeout);
  cov_host_displaced: cover property (@(posedge clk) disable iff (!rst_n) |host_displaced);

  // Garbage collection
  cov_gc_erase: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_gc.u_ctrl.erased_valid);
  cov_cas_lost: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_gc_move.map_rsp_valid && anf_top.u_gc_move.map_rsp_ready
      && anf_top.u_gc_move.map_rsp.kind == MAP_UPDATE && !anf_top.u_gc_move.map_rsp.swapped);
  cov_pending_commits: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_gc.u_ctrl.vc_pending && anf_top.gc_status.state == GC_SELECT);
  cov_epoch_wait: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.epoch_busy != '0 && anf_top.gc_status.state == GC_GUARD);
  cov_parity_skip: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_gc_move.stripe_info_valid && 32'(anf_top.u_gc_move.stripe_info.parity_die) < DIES);
  cov_victim_parked: cover property (@(posedge clk) disable iff (!rst_n) anf_top.gc_status.parked != '0);
  cov_guard_stale: cover property (@(posedge clk) disable iff (!rst_n) anf_top.u_gc.u_ctrl.lookup_old_q);
  cov_refresh: cover property (@(posedge clk) disable iff (!rst_n) anf_top.refresh_flag_valid);
  cov_gc_turn: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_gc.u_ctrl.erased_valid && 32'(anf_top.gc_status.erased) >= 32'(anf_top.policy.gc_start_free));
  cov_gc_mix: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.gc_status.state == GC_MOVE && req_take && anf_top.cmd_req.op == OP_TRIM);
  cov_gc_written: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_gc_move.stripe_info_valid && !anf_top.u_gc_move.stripe_info.written);
  cov_gc_read_timeout: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.read_timeout_valid && anf_top.gc_status.state == GC_MOVE);

  // Registers
  cov_pslverr: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_regs.s_apb_pready && anf_top.u_regs.s_apb_pslverr);
  cov_window_busy: cover property (@(posedge clk) disable iff (!rst_n)
      anf_top.u_regs.s_apb_psel && anf_top.u_regs.tbl_busy);
  cov_log_overflow: cover property (@(posedge clk) disable iff (!rst_n) anf_top.u_regs.u_events.log_overflow);

endmodule

bind anf_top anf_tb_cover #(
    .CFG(CFG)
) u_cover (
    .clk(clk),
    .rst_n(rst_n)
);
