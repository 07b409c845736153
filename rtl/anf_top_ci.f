rtl/anf_pkg.sv
rtl/anf_crc_pkg.sv
rtl/anf_ldpc_pkg.sv
rtl/anf_alloc_pkg.sv
rtl/anf_chan_pkg.sv
rtl/anf_dsched_pkg.sv
rtl/anf_ms_pkg.sv
rtl/anf_ram_sp.sv
rtl/anf_ram_1r1w.sv
rtl/anf_fifo.sv
rtl/anf_slice.sv
rtl/anf_sync.sv
rtl/anf_rst_sync.sv
rtl/anf_regs_table.sv
rtl/anf_regs_events.sv
rtl/anf_regs.sv
rtl/anf_cmdq_cam.sv
rtl/anf_cmdq_commit.sv
rtl/anf_cmdq_ramq.sv
rtl/anf_cmdq_resp.sv
rtl/anf_cmdq_slots.sv
rtl/anf_cmdq_map.sv
rtl/anf_cmdq.sv
rtl/anf_map_addr.sv
rtl/anf_map_mshr.sv
rtl/anf_map_rd.sv
rtl/anf_map_wb.sv
rtl/anf_map_rows.sv
rtl/anf_map_set.sv
rtl/anf_map_out.sv
rtl/anf_map_walk.sv
rtl/anf_map.sv
rtl/anf_alloc_answer.sv
rtl/anf_alloc_count.sv
rtl/anf_alloc_count_order.sv
rtl/anf_alloc_done.sv
rtl/anf_alloc_erase.sv
rtl/anf_alloc_fetch.sv
rtl/anf_alloc_frozen.sv
rtl/anf_alloc_grown.sv
rtl/anf_alloc_ids.sv
rtl/anf_alloc_jobs.sv
rtl/anf_alloc_mark.sv
rtl/anf_alloc_pool.sv
rtl/anf_alloc_free.sv
rtl/anf_alloc_window.sv
rtl/anf_alloc_ops.sv
rtl/anf_alloc_realloc.sv
rtl/anf_alloc_rebuild.sv
rtl/anf_alloc_sb.sv
rtl/anf_alloc_slots.sv
rtl/anf_alloc_stream.sv
rtl/anf_alloc_streams.sv
rtl/anf_alloc_stripe.sv
rtl/anf_alloc.sv
rtl/anf_dsched_arb.sv
rtl/anf_dsched_chan.sv
rtl/anf_dsched_die.sv
rtl/anf_dsched_die_cmd.sv
rtl/anf_dsched_die_group.sv
rtl/anf_dsched_die_held.sv
rtl/anf_dsched_die_prog.sv
rtl/anf_dsched_die_read.sv
rtl/anf_dsched_die_timer.sv
rtl/anf_dsched_queues.sv
rtl/anf_dsched_share.sv
rtl/anf_dsched_free.sv
rtl/anf_dsched_join.sv
rtl/anf_dsched_pool_intake.sv
rtl/anf_dsched_pool.sv
rtl/anf_dsched.sv
rtl/anf_chan_decode.sv
rtl/anf_chan_rx.sv
rtl/anf_chan_timer.sv
rtl/anf_chan_seq.sv
rtl/anf_chan.sv
rtl/anf_crc.sv
rtl/anf_ldpc_rand.sv
rtl/anf_enc_core.sv
rtl/anf_enc_out.sv
rtl/anf_enc_src.sv
rtl/anf_enc_acc.sv
rtl/anf_enc.sv
rtl/anf_bf_fold.sv
rtl/anf_bf_dec.sv
rtl/anf_bf_out.sv
rtl/anf_bf_pool.sv
rtl/anf_bf.sv
rtl/anf_ms_read.sv
rtl/anf_ms_write.sv
rtl/anf_ms_unload.sv
rtl/anf_ms.sv
rtl/anf_recov_pkg.sv
rtl/anf_recov_queue.sv
rtl/anf_recov_sweep.sv
rtl/anf_recov_feed.sv
rtl/anf_recov_out.sv
rtl/anf_recov_merge.sv
rtl/anf_recov_intake.sv
rtl/anf_recov_issue.sv
rtl/anf_recov.sv
rtl/anf_recov_rebuild_start.sv
rtl/anf_recov_rebuild_finish.sv
rtl/anf_recov_rebuild.sv
rtl/anf_dec_arb.sv
rtl/anf_stage_crc.sv
rtl/anf_stage_fetch.sv
rtl/anf_stage_out.sv
rtl/anf_stage_outbuf.sv
rtl/anf_stage_reader.sv
rtl/anf_stage_slots.sv
rtl/anf_stage_sram.sv
rtl/anf_stage.sv
rtl/anf_gc_pkg.sv
rtl/anf_gc_flags.sv
rtl/anf_gc_tally.sv
rtl/anf_gc_reads.sv
rtl/anf_gc_errors.sv
rtl/anf_gc_tree.sv
rtl/anf_gc_counts.sv
rtl/anf_gc_events.sv
rtl/anf_gc_refresh.sv
rtl/anf_gc_ctrl.sv
rtl/anf_gc.sv
rtl/anf_gc_move.sv
rtl/anf_read_arb.sv
rtl/anf_top.sv
rtl/anf_top_ci.sv
