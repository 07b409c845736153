// Arezzo-NFC top level

module anf_top
  import anf_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL,
    parameter type req_t = anf_req_t,
    parameter type rsp_t = anf_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_req_valid,
    output logic cmd_req_ready,
    input req_t cmd_req,
    output logic cmd_rsp_valid,
    input logic cmd_rsp_ready,
    output rsp_t cmd_rsp,
    output logic [AXI_ID_W-1:0] m_axi_map_awid,
    output logic [ADDR_W-1:0] m_axi_map_awaddr,
    output logic [7:0] m_axi_map_awlen,
    output logic [2:0] m_axi_map_awsize,
    output logic [1:0] m_axi_map_awburst,
    output logic [3:0] m_axi_map_awcache,
    output logic [2:0] m_axi_map_awprot,
    output logic m_axi_map_awvalid,
    input logic m_axi_map_awready,
    output logic [MAP_DATA_W-1:0] m_axi_map_wdata,
    output logic [MAP_DATA_W/8-1:0] m_axi_map_wstrb,
    output logic m_axi_map_wlast,
    output logic m_axi_map_wvalid,
    input logic m_axi_map_wready,
    input logic [AXI_ID_W-1:0] m_axi_map_bid,
    input logic [1:0] m_axi_map_bresp,
    input logic m_axi_map_bvalid,
    output logic m_axi_map_bready,
    output logic [AXI_ID_W-1:0] m_axi_map_arid,
    output logic [ADDR_W-1:0] m_axi_map_araddr,
    output logic [7:0] m_axi_map_arlen,
    output logic [2:0] m_axi_map_arsize,
    output logic [1:0] m_axi_map_arburst,
    output logic [3:0] m_axi_map_arcache,
    output logic [2:0] m_axi_map_arprot,
    output logic m_axi_map_arvalid,
    input logic m_axi_map_arready,
    input logic [AXI_ID_W-1:0] m_axi_map_rid,
    input logic [MAP_DATA_W-1:0] m_axi_map_rdata,
    input logic [1:0] m_axi_map_rresp,
    input logic m_axi_map_rlast,
    input logic m_axi_map_rvalid,
    output logic m_axi_map_rready,
    output logic [AXI_ID_W-1:0] m_axi_dat_awid,
    output logic [ADDR_W-1:0] m_axi_dat_awaddr,
    output logic [7:0] m_axi_dat_awlen,
    output logic [2:0] m_axi_dat_awsize,
    output logic [1:0] m_axi_dat_awburst,
    output logic [3:0] m_axi_dat_awcache,
    output logic [2:0] m_axi_dat_awprot,
    output logic m_axi_dat_awvalid,
    input logic m_axi_dat_awready,
    output logic [DATA_W-1:0] m_axi_dat_wdata,
    output logic [DATA_W/8-1:0] m_axi_dat_wstrb,
    output logic m_axi_dat_wlast,
    output logic m_axi_dat_wvalid,
    input logic m_axi_dat_wready,
    input logic [AXI_ID_W-1:0] m_axi_dat_bid,
    input logic [1:0] m_axi_dat_bresp,
    input logic m_axi_dat_bvalid,
    output logic m_axi_dat_bready,
    output logic [AXI_ID_W-1:0] m_axi_dat_arid,
    output logic [ADDR_W-1:0] m_axi_dat_araddr,
    output logic [7:0] m_axi_dat_arlen,
    output logic [2:0] m_axi_dat_arsize,
    output logic [1:0] m_axi_dat_arburst,
    output logic [3:0] m_axi_dat_arcache,
    output logic [2:0] m_axi_dat_arprot,
    output logic m_axi_dat_arvalid,
    input logic m_axi_dat_arready,
    input logic [AXI_ID_W-1:0] m_axi_dat_rid,
    input logic [DATA_W-1:0] m_axi_dat_rdata,
    input logic [1:0] m_axi_dat_rresp,
    input logic m_axi_dat_rlast,
    input logic m_axi_dat_rvalid,
    output logic m_axi_dat_rready,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [APB_ADDR_W-1:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [3:0] s_apb_pstrb,
    input logic [2:0] s_apb_pprot,
    output logic [31:0] s_apb_prdata,
    output logic s_apb_pready,
    output logic s_apb_pslverr,
    output logic irq,
    output logic [CFG.channels-1:0] phy_tx_valid,
    output anf_phy_tx_t [CFG.channels-1:0] phy_tx,
    input logic [CFG.channels-1:0] phy_rx_valid,
    input logic [CFG.channels-1:0][PHY_W-1:0] phy_rx_data,
    input logic [CFG.channels-1:0][7:0] phy_rb_n
);

  logic                                        core_rst_n;
  anf_policy_t                                 policy;
  logic                                        block_ready;
  logic                                        map_init_done;
  logic                                        alloc_init_done;
  logic                                        stage_init_done;
  logic                                        gc_init_done;
  logic                                        map_fatal;
  logic                                        map_clean_busy;
  logic                                        die_timeout;
  logic                                        prog_fail;
  logic                                        erase_fail;
  logic                                        exit_crc_error;
  logic                                        bus_error;
  logic                                        uncorrectable;
  logic                                        gc_uncorrectable;
  anf_events_t                                 events;
  logic               [       BLOCK_W:0]       free_count;
  logic               [CFG.channels-1:0][ 7:0] rb_n_sync;
  logic                                        tbl_wr_valid;
  anf_tbl_wr_t                                 tbl_wr;
  logic                                        tbl_rd_valid;
  anf_tbl_rd_t                                 tbl_rd;
  logic               [ TBL_SOURCES-1:0]       tbl_rsp_valid;
  logic               [ TBL_SOURCES-1:0][63:0] tbl_rsp_data;

  // Garbage collection
  logic               [      EPOCHS-1:0]       epoch_busy;
  logic                                        gc_map_req_valid;
  logic                                        gc_map_req_ready;
  anf_map_req_t                                gc_map_req;
  logic                                        gc_map_rsp_valid;
  logic                                        gc_map_rsp_ready;
  anf_map_rsp_t                                gc_map_rsp;
  logic                                        gc_release_valid;
  logic                                        gc_release_ready;
  logic               [         BLOCK_W-1:0]   gc_release_block;
  logic                                        sb_erased_valid;
  logic               [         BLOCK_W-1:0]   sb_erased_block;
  anf_gc_status_t                              gc_status;
  logic                                        refresh_flag_valid;
  logic               [         BLOCK_W-1:0]   refresh_flag;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                        vc_valid;
  anf_vc_update_t                              vc;
  logic                                        gc_alloc_req_ready;
  logic                                        gc_done_valid;
  anf_slot_done_t                              gc_done;
  /* verilator lint_on UNUSEDSIGNAL */

  // Victim hand-over to relocation
  logic                                        gc_move_start_valid;
  logic                                        gc_move_start_ready;
  logic               [         BLOCK_W-1:0]   gc_move_start_block;
  logic                                        gc_move_done_valid;
  logic                                        gc_move_done_ready;
  logic               [         EPOCH_W-1:0]   gc_move_done_epoch;
  logic                                        gc_move_done_resolved;
  logic               [                15:0]   gc_move_done_failed;
  logic                                        gc_move_map_req_valid;
  logic                                        gc_move_map_req_ready;
  anf_map_req_t                                gc_move_map_req;
  logic                                        gc_move_map_rsp_valid;
  logic                                        gc_move_map_rsp_ready;
  anf_map_rsp_t                                gc_move_map_rsp;

  // Allocator state changes that make a GC candidate, and the lowest-score
  // candidate, which anf_gc uses inside and leaves here for debug
  localparam int unsigned GC_SCORE_W = 25;
  logic                                        vc_ready;
  logic                                        sb_closed_valid;
  logic               [         BLOCK_W-1:0]   sb_closed_block;
  logic                                        sb_closed;
  logic                                        sb_idle_valid;
  logic               [         BLOCK_W-1:0]   sb_idle_block;
  logic                                        sb_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                        gc_victim_valid;
  logic               [         BLOCK_W-1:0]   gc_victim_block;
  logic               [      GC_SCORE_W-1:0]   gc_victim_score;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                        map_lookup_up_valid;
  logic                                        map_lookup_up_ready;
  anf_map_req_t                                map_lookup_up;
  logic                                        map_lookup_dn_valid;
  logic                                        map_lookup_dn_ready;
  anf_map_req_t                                map_lookup_dn;
  logic                                        map_result_up_valid;
  logic                                        map_result_up_ready;
  anf_map_rsp_t                                map_result_up;
  logic                                        map_result_dn_valid;
  logic                                        map_result_dn_ready;
  anf_map_rsp_t                                map_result_dn;
  logic                                        alloc_host_up_valid;
  logic                                        alloc_host_up_ready;
  anf_alloc_req_t                              alloc_host_up;
  logic                                        alloc_host_dn_valid;
  logic                                        alloc_host_dn_ready;
  anf_alloc_req_t                              alloc_host_dn;
  logic                                        flush_up_valid;
  logic                                        flush_up_ready;
  anf_flush_t                                  flush_up;
  logic                                        flush_dn_valid;
  logic                                        flush_dn_ready;
  anf_flush_t                                  flush_dn;
  logic                                        host_done_up_valid;
  logic                                        host_done_up_ready;
  anf_slot_done_t                              host_done_up;
  logic                                        host_done_dn_valid;
  logic                                        host_done_dn_ready;
  anf_slot_done_t                              host_done_dn;
  logic                                        read_req_up_valid;
  logic                                        read_req_up_ready;
  anf_read_req_t                               read_req_up;
  logic                                        read_req_dn_valid;
  logic                                        read_req_dn_ready;
  anf_read_req_t                               read_req_dn;
  logic                                        addr_bind_up_valid;
  logic                                        addr_bind_up_ready;
  anf_stg_bind_t                               addr_bind_up;
  logic                                        addr_bind_dn_valid;
  logic                                        addr_bind_dn_ready;
  anf_stg_bind_t                               addr_bind_dn;
  logic                                        zero_up_valid;
  logic                                        zero_up_ready;
  anf_zero_req_t                               zero_up;
  logic                                        zero_dn_valid;
  logic                                        zero_dn_ready;
  anf_zero_req_t                               zero_dn;
  logic                                        read_done_up_valid;
  logic                                        read_done_up_ready;
  anf_read_done_t                              read_done_up;
  logic                                        read_done_dn_valid;
  logic                                        read_done_dn_ready;
  anf_read_done_t                              read_done_dn;
  logic                                        fetch_err_up_valid;
  logic                                        fetch_err_up_ready;
  anf_fetch_err_t                              fetch_err_up;
  logic                                        fetch_err_refetch;
  logic               [             BLOCK_W-1:0]   fetch_err_block;
  logic                                        fetch_err_slice_ready;
  logic                                        refetch_fail_room;
  logic                                        stage_refetch_fail_valid;
  anf_stream_e                                 stage_refetch_fail_stream;
  logic                                        stage_refetch_fail_acc;
  logic                                        grown_full_event;
  logic                                        fetch_err_dn_valid;
  logic                                        fetch_err_dn_ready;
  anf_fetch_err_t                              fetch_err_dn;
  logic                                        job_up_valid;
  logic                                        job_up_ready;
  anf_prog_job_t                               job_up;
  logic                                        job_dn_valid;
  logic                                        job_dn_ready;
  anf_prog_job_t                               job_dn;
  logic                                        parity_go_up_valid;
  logic                                        parity_go_up_ready;
  anf_job_ref_t                                parity_go_up;
  logic                                        parity_go_up_drop;
  logic                                        parity_go_dn_valid;
  logic                                        parity_go_dn_ready;
  anf_job_ref_t                                parity_go_dn;
  logic                                        parity_go_dn_drop;
  logic                                        read_timeout_valid;
  logic                                        read_timeout_ready;
  logic [BLOCK_W-1:0]                          read_timeout_block;
  logic [DIE_W-1:0]                            read_timeout_die;
  logic                                        erase_up_valid;
  logic                                        erase_up_ready;
  anf_erase_job_t                              erase_up;
  logic                                        erase_dn_valid;
  logic                                        erase_dn_ready;
  anf_erase_job_t                              erase_dn;
  logic                                        start_up_valid;
  logic                                        start_up_ready;
  anf_job_ref_t                                start_up;
  logic                                        start_dn_valid;
  logic                                        start_dn_ready;
  anf_job_ref_t                                start_dn;
  logic                                        job_done_up_valid;
  logic                                        job_done_up_ready;
  anf_job_done_t                               job_done_up;
  logic                                        job_done_dn_valid;
  logic                                        job_done_dn_ready;
  anf_job_done_t                               job_done_dn;
  logic                                        erase_done_up_valid;
  logic                                        erase_done_up_ready;
  anf_erase_done_t                             erase_done_up;
  logic                                        erase_done_dn_valid;
  logic                                        erase_done_dn_ready;
  anf_erase_done_t                             erase_done_dn;
  logic                                        stg_alloc_up_valid;
  logic                                        stg_alloc_up_ready;
  anf_stg_alloc_req_t                          stg_alloc_up;
  logic                                        stg_alloc_dn_valid;
  logic                                        stg_alloc_dn_ready;
  anf_stg_alloc_req_t                          stg_alloc_dn;
  logic                                        stg_grant_up_valid;
  logic                                        stg_grant_up_ready;
  anf_stg_alloc_rsp_t                          stg_grant_up;
  logic                                        stg_grant_dn_valid;
  logic                                        stg_grant_dn_ready;
  anf_stg_alloc_rsp_t                          stg_grant_dn;
  logic                                        stg_rd_up_valid;
  logic                                        stg_rd_up_ready;
  anf_stg_rd_req_t                             stg_rd_up;
  logic                                        stg_rd_dn_valid;
  logic                                        stg_rd_dn_ready;
  anf_stg_rd_req_t                             stg_rd_dn;
  logic                                        stg_data_up_valid;
  logic                                        stg_data_up_ready;
  anf_stg_rd_beat_t                            stg_data_up;
  logic                                        stg_data_dn_valid;
  logic                                        stg_data_dn_ready;
  anf_stg_rd_beat_t                            stg_data_dn;
  logic                                        dec_wr_up_valid;
  logic                                        dec_wr_up_ready;
  anf_stg_wr_t                                 dec_wr_up;
  logic                                        dec_wr_dn_valid;
  logic                                        dec_wr_dn_ready;
  anf_stg_wr_t                                 dec_wr_dn;
  logic                                        dec_result_up_valid;
  logic                                        dec_result_up_ready;
  anf_cw_result_t                              dec_result_up;
  logic                                        dec_result_dn_valid;
  logic                                        dec_result_dn_ready;
  anf_cw_result_t                              dec_result_dn;
  logic               [CFG.channels-1:0]       chan_cmd_up_valid;
  logic               [CFG.channels-1:0]       chan_cmd_up_ready;
  anf_chan_cmd_t      [CFG.channels-1:0]       chan_cmd_up;
  logic               [CFG.channels-1:0]       chan_cmd_dn_valid;
  logic               [CFG.channels-1:0]       chan_cmd_dn_ready;
  anf_chan_cmd_t      [CFG.channels-1:0]       chan_cmd_dn;
  logic               [CFG.channels-1:0]       chan_done_up_valid;
  logic               [CFG.channels-1:0]       chan_done_up_ready;
  anf_chan_done_t     [CFG.channels-1:0]       chan_done_up;
  logic               [CFG.channels-1:0]       chan_done_dn_valid;
  logic               [CFG.channels-1:0]       chan_done_dn_ready;
  anf_chan_done_t     [CFG.channels-1:0]       chan_done_dn;
  logic               [CFG.channels-1:0]       fetch_up_valid;
  logic               [CFG.channels-1:0]       fetch_up_ready;
  anf_fetch_req_t     [CFG.channels-1:0]       fetch_up;
  logic               [CFG.channels-1:0]       fetch_dn_valid;
  logic               [CFG.channels-1:0]       fetch_dn_ready;
  anf_fetch_req_t     [CFG.channels-1:0]       fetch_dn;
  logic               [CFG.channels-1:0]       enc_slot_up_valid;
  logic               [CFG.channels-1:0]       enc_slot_up_ready;
  anf_enc_slot_t      [CFG.channels-1:0]       enc_slot_up;
  logic               [CFG.channels-1:0]       enc_slot_dn_valid;
  logic               [CFG.channels-1:0]       enc_slot_dn_ready;
  anf_enc_slot_t      [CFG.channels-1:0]       enc_slot_dn;
  logic               [CFG.channels-1:0]       prog_up_valid;
  logic               [CFG.channels-1:0]       prog_up_ready;
  anf_cw_beat_t       [CFG.channels-1:0]       prog_up;
  logic               [CFG.channels-1:0]       prog_dn_valid;
  logic               [CFG.channels-1:0]       prog_dn_ready;
  anf_cw_beat_t       [CFG.channels-1:0]       prog_dn;
  logic               [CFG.channels-1:0]       raw_desc_up_valid;
  logic               [CFG.channels-1:0]       raw_desc_up_ready;
  anf_cw_desc_t       [CFG.channels-1:0]       raw_desc_up;
  logic               [CFG.channels-1:0]       raw_desc_dn_valid;
  logic               [CFG.channels-1:0]       raw_desc_dn_ready;
  anf_cw_desc_t       [CFG.channels-1:0]       raw_desc_dn;
  logic               [CFG.channels-1:0]       raw_up_valid;
  logic               [CFG.channels-1:0]       raw_up_ready;
  anf_raw_beat_t      [CFG.channels-1:0]       raw_up;
  logic               [CFG.channels-1:0]       raw_dn_valid;
  logic               [CFG.channels-1:0]       raw_dn_ready;
  anf_raw_beat_t      [CFG.channels-1:0]       raw_dn;

  logic                                        level2_attempt;
  logic                                        sweep_attempt;
  logic                                        sweep_success;
  logic                                        soft_attempt;
  logic                                        soft_success;
  logic                                        level2_success;
  logic               [                 2:0]   dec_arb_wr_valid;
  logic               [                 2:0]   dec_arb_wr_ready;
  anf_stg_wr_t        [                 2:0]   dec_arb_wr;
  logic               [                 2:0]   dec_arb_result_valid;
  logic               [                 2:0]   dec_arb_result_ready;
  anf_cw_result_t     [                 2:0]   dec_arb_result;

  // Stripe rebuild
  logic                                        recov_rebuild_valid;
  logic                                        recov_rebuild_ready;
  logic               [           RECOV_W-1:0] recov_rebuild_context;
  anf_cw_desc_t                                recov_rebuild_desc;
  logic                                        recov_rebuild_end_valid;
  logic                                        recov_rebuild_end_ready;
  logic               [           RECOV_W-1:0] recov_rebuild_end_context;
  logic                                        recov_peer_fail_valid;
  logic                                        recov_peer_fail_ready;
  anf_cw_desc_t                                recov_peer_fail;
  logic               [                 1:0]   stripe_query_valid;
  anf_stripe_query_t  [                 1:0]   stripe_query;
  logic               [                 1:0]   stripe_query_ready;
  logic               [                 1:0]   stripe_info_valid;
  anf_stripe_info_t   [                 1:0]   stripe_info;
  logic               [CFG.recov_contexts-1:0] rebuild_claim_valid;
  logic               [CFG.recov_contexts-1:0][STG_SLOT_W+1:0] rebuild_claim_key;
  logic                                        peer_wr_valid;
  logic                                        peer_wr_ready;
  anf_stg_wr_t                                 peer_wr;
  logic               [           RECOV_W-1:0] peer_wr_context;
  logic                                        peer_result_valid;
  logic                                        peer_result_ready;
  anf_cw_result_t                              peer_result;
  logic                                        recov_read_merged_valid;
  logic                                        recov_read_merged_ready;
  logic                                        recov_read_slice_ready;
  logic                                        gc_recov_read_room;
  anf_recov_read_t                             recov_read_merged;
  logic                                        rebuild_attempt;
  logic                                        rebuild_success;
  logic                                        dec_merged_wr_valid;
  logic                                        dec_merged_wr_ready;
  anf_stg_wr_t                                 dec_merged_wr;
  logic                                        dec_merged_result_valid;
  logic                                        dec_merged_result_ready;
  anf_cw_result_t                              dec_merged_result;
  logic                                        recov_wr_up_valid;
  logic                                        recov_wr_up_ready;
  anf_stg_wr_t                                 recov_wr_up;
  logic                                        recov_result_up_valid;
  logic                                        recov_result_up_ready;
  anf_cw_result_t                              recov_result_up;
  logic                                        l1_fail_dn_valid;
  logic                                        l1_fail_dn_ready;
  anf_l1_fail_t                                l1_fail_dn;
  logic                                        l1_row_dn_valid;
  logic                                        l1_row_dn_ready;
  anf_raw_row_t                                l1_row_dn;
  logic                                        recov_read_up_valid;
  logic                                        recov_read_up_ready;
  anf_recov_read_t                             recov_read_up;

  // Synchronize reset release
  anf_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(core_rst_n)
  );

  // Synchronize ready/busy lines
  anf_sync #(
      .WIDTH(CFG.channels * 8)
  ) u_rb_sync (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_async(phy_rb_n),
      .out_sync(rb_n_sync)
  );

  // Gather status
  // READY leaves out the die scheduler, whose start-up die resets outlast the
  // walk. It keeps its own inputs not ready until every die has reset.
  assign block_ready = map_init_done && alloc_init_done && stage_init_done && gc_init_done;
  assign events = '{
          map_fatal: map_fatal,
          prog_fail: prog_fail,
          erase_fail: erase_fail,
          die_timeout: die_timeout,
          uncorrectable: uncorrectable || gc_uncorrectable,
          exit_crc: exit_crc_error,
          bus_error: bus_error
      };

  // Unit boundary slices
  anf_slice #(
      .T(anf_map_req_t)
  ) u_map_lookup_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(map_lookup_up_valid),
      .in_ready(map_lookup_up_ready),
      .in_data(map_lookup_up),
      .out_valid(map_lookup_dn_valid),
      .out_ready(map_lookup_dn_ready),
      .out_data(map_lookup_dn)
  );

  anf_slice #(
      .T(anf_map_rsp_t)
  ) u_map_result_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(map_result_up_valid),
      .in_ready(map_result_up_ready),
      .in_data(map_result_up),
      .out_valid(map_result_dn_valid),
      .out_ready(map_result_dn_ready),
      .out_data(map_result_dn)
  );

  anf_slice #(
      .T(anf_alloc_req_t)
  ) u_alloc_host_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(alloc_host_up_valid),
      .in_ready(alloc_host_up_ready),
      .in_data(alloc_host_up),
      .out_valid(alloc_host_dn_valid),
      .out_ready(alloc_host_dn_ready),
      .out_data(alloc_host_dn)
  );

  anf_slice #(
      .T(anf_flush_t)
  ) u_flush_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(flush_up_valid),
      .in_ready(flush_up_ready),
      .in_data(flush_up),
      .out_valid(flush_dn_valid),
      .out_ready(flush_dn_ready),
      .out_data(flush_dn)
  );

  anf_slice #(
      .T(anf_slot_done_t)
  ) u_host_done_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(host_done_up_valid),
      .in_ready(host_done_up_ready),
      .in_data(host_done_up),
      .out_valid(host_done_dn_valid),
      .out_ready(host_done_dn_ready),
      .out_data(host_done_dn)
  );

  anf_slice #(
      .T(anf_read_req_t)
  ) u_read_req_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(read_req_up_valid),
      .in_ready(read_req_up_ready),
      .in_data(read_req_up),
      .out_valid(read_req_dn_valid),
      .out_ready(read_req_dn_ready),
      .out_data(read_req_dn)
  );

  // Relocation of GC victims
  logic                                        gc_alloc_req_valid;
  logic                                        gc_flush_valid;
  logic                                        gc_flush_ready;
  logic                                        gc_realloc_done;
  anf_alloc_req_t                              gc_alloc_req;
  logic                                        gc_done_ready;
  logic                                        gc_result_valid;
  logic                                        gc_result_ready;
  anf_cw_result_t                              gc_result;
  logic                                        gc_stg_free_valid;
  logic               [      STG_SLOT_W-1:0]   gc_stg_free_slot;

  // Merge GC reads with host reads
  logic                                        gc_read_valid;
  logic                                        gc_read_ready;
  anf_read_req_t                               gc_read;
  logic                                        sched_read_valid;
  logic                                        sched_read_ready;
  anf_read_req_t                               sched_read;
  logic                                        dsched_read_ready;
  logic                                        gc_read_room;

  anf_read_arb u_read_arb (
      .clk(clk),
      .rst_n(core_rst_n),
      .host_valid(read_req_dn_valid),
      .host_ready(read_req_dn_ready),
      .host_req(read_req_dn),
      .gc_valid(gc_read_valid),
      .gc_ready(gc_read_ready),
      .gc_req(gc_read),
      .out_valid(sched_read_valid),
      .out_ready(sched_read_ready),
      .out_req(sched_read)
  );

  anf_slice #(
      .T(anf_stg_bind_t)
  ) u_addr_bind_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(addr_bind_up_valid),
      .in_ready(addr_bind_up_ready),
      .in_data(addr_bind_up),
      .out_valid(addr_bind_dn_valid),
      .out_ready(addr_bind_dn_ready),
      .out_data(addr_bind_dn)
  );

  anf_slice #(
      .T(anf_zero_req_t)
  ) u_zero_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(zero_up_valid),
      .in_ready(zero_up_ready),
      .in_data(zero_up),
      .out_valid(zero_dn_valid),
      .out_ready(zero_dn_ready),
      .out_data(zero_dn)
  );

  anf_slice #(
      .T(anf_read_done_t)
  ) u_read_done_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(read_done_up_valid),
      .in_ready(read_done_up_ready),
      .in_data(read_done_up),
      .out_valid(read_done_dn_valid),
      .out_ready(read_done_dn_ready),
      .out_data(read_done_dn)
  );

  // Hold fetch errors while a failed XOR-out refetch waits for GC to flag its superblock
  assign fetch_err_up_ready = fetch_err_slice_ready && refetch_fail_room;

  anf_slice #(
      .T(anf_fetch_err_t)
  ) u_fetch_err_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(fetch_err_up_valid && refetch_fail_room),
      .in_ready(fetch_err_slice_ready),
      .in_data(fetch_err_up),
      .out_valid(fetch_err_dn_valid),
      .out_ready(fetch_err_dn_ready),
      .out_data(fetch_err_dn)
  );

  anf_slice #(
      .T(anf_prog_job_t)
  ) u_job_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(job_up_valid),
      .in_ready(job_up_ready),
      .in_data(job_up),
      .out_valid(job_dn_valid),
      .out_ready(job_dn_ready),
      .out_data(job_dn)
  );

  anf_slice #(
      .T(logic [$bits(anf_job_ref_t):0])
  ) u_parity_go_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(parity_go_up_valid),
      .in_ready(parity_go_up_ready),
      .in_data({parity_go_up_drop, parity_go_up}),
      .out_valid(parity_go_dn_valid),
      .out_ready(parity_go_dn_ready),
      .out_data({parity_go_dn_drop, parity_go_dn})
  );

  anf_slice #(
      .T(anf_erase_job_t)
  ) u_erase_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(erase_up_valid),
      .in_ready(erase_up_ready),
      .in_data(erase_up),
      .out_valid(erase_dn_valid),
      .out_ready(erase_dn_ready),
      .out_data(erase_dn)
  );

  anf_slice #(
      .T(anf_job_ref_t)
  ) u_start_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(start_up_valid),
      .in_ready(start_up_ready),
      .in_data(start_up),
      .out_valid(start_dn_valid),
      .out_ready(start_dn_ready),
      .out_data(start_dn)
  );

  anf_slice #(
      .T(anf_job_done_t)
  ) u_job_done_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(job_done_up_valid),
      .in_ready(job_done_up_ready),
      .in_data(job_done_up),
      .out_valid(job_done_dn_valid),
      .out_ready(job_done_dn_ready),
      .out_data(job_done_dn)
  );

  anf_slice #(
      .T(anf_erase_done_t)
  ) u_erase_done_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(erase_done_up_valid),
      .in_ready(erase_done_up_ready),
      .in_data(erase_done_up),
      .out_valid(erase_done_dn_valid),
      .out_ready(erase_done_dn_ready),
      .out_data(erase_done_dn)
  );

  anf_slice #(
      .T(anf_stg_alloc_req_t)
  ) u_stg_alloc_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(stg_alloc_up_valid),
      .in_ready(stg_alloc_up_ready),
      .in_data(stg_alloc_up),
      .out_valid(stg_alloc_dn_valid),
      .out_ready(stg_alloc_dn_ready),
      .out_data(stg_alloc_dn)
  );

  anf_slice #(
      .T(anf_stg_alloc_rsp_t)
  ) u_stg_grant_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(stg_grant_up_valid),
      .in_ready(stg_grant_up_ready),
      .in_data(stg_grant_up),
      .out_valid(stg_grant_dn_valid),
      .out_ready(stg_grant_dn_ready),
      .out_data(stg_grant_dn)
  );

  anf_slice #(
      .T(anf_stg_rd_req_t)
  ) u_stg_rd_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(stg_rd_up_valid),
      .in_ready(stg_rd_up_ready),
      .in_data(stg_rd_up),
      .out_valid(stg_rd_dn_valid),
      .out_ready(stg_rd_dn_ready),
      .out_data(stg_rd_dn)
  );

  anf_slice #(
      .T(anf_stg_rd_beat_t)
  ) u_stg_data_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(stg_data_up_valid),
      .in_ready(stg_data_up_ready),
      .in_data(stg_data_up),
      .out_valid(stg_data_dn_valid),
      .out_ready(stg_data_dn_ready),
      .out_data(stg_data_dn)
  );

  anf_slice #(
      .T(anf_stg_wr_t)
  ) u_dec_wr_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(dec_wr_up_valid),
      .in_ready(dec_wr_up_ready),
      .in_data(dec_wr_up),
      .out_valid(dec_arb_wr_valid[0]),
      .out_ready(dec_arb_wr_ready[0]),
      .out_data(dec_arb_wr[0])
  );

  anf_slice #(
      .T(anf_cw_result_t)
  ) u_dec_result_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(dec_result_up_valid),
      .in_ready(dec_result_up_ready),
      .in_data(dec_result_up),
      .out_valid(dec_arb_result_valid[0]),
      .out_ready(dec_arb_result_ready[0]),
      .out_data(dec_arb_result[0])
  );

  anf_slice #(
      .T(anf_stg_wr_t)
  ) u_recov_wr_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(recov_wr_up_valid),
      .in_ready(recov_wr_up_ready),
      .in_data(recov_wr_up),
      .out_valid(dec_arb_wr_valid[1]),
      .out_ready(dec_arb_wr_ready[1]),
      .out_data(dec_arb_wr[1])
  );

  anf_slice #(
      .T(anf_cw_result_t)
  ) u_recov_result_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(recov_result_up_valid),
      .in_ready(recov_result_up_ready),
      .in_data(recov_result_up),
      .out_valid(dec_arb_result_valid[1]),
      .out_ready(dec_arb_result_ready[1]),
      .out_data(dec_arb_result[1])
  );

  // Merge level 1, recovery and the rebuild a codeword at a time, and send
  // the peers of a rebuild back to it
  anf_dec_arb #(
      .SOURCES(3),
      .CLAIMS(CFG.recov_contexts),
      .PEER_SOURCES(3'b011)
  ) u_dec_arb (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_wr_valid(dec_arb_wr_valid),
      .in_wr_ready(dec_arb_wr_ready),
      .in_wr(dec_arb_wr),
      .in_result_valid(dec_arb_result_valid),
      .in_result_ready(dec_arb_result_ready),
      .in_result(dec_arb_result),
      .out_wr_valid(dec_merged_wr_valid),
      .out_wr_ready(dec_merged_wr_ready),
      .out_wr(dec_merged_wr),
      .out_result_valid(dec_merged_result_valid),
      .out_result_ready(dec_merged_result_ready),
      .out_result(dec_merged_result),
      .claim_valid(rebuild_claim_valid),
      .claim_key(rebuild_claim_key),
      .peer_wr_valid(peer_wr_valid),
      .peer_wr_ready(peer_wr_ready),
      .peer_wr(peer_wr),
      .peer_wr_context(peer_wr_context),
      .peer_result_valid(peer_result_valid),
      .peer_result_ready(peer_result_ready),
      .peer_result(peer_result)
  );

  // Peer timeouts, and accumulator reads for open stripes
  logic recov_peer_fail_timeout;
  logic acc_rd_valid;
  logic acc_rd_ready;
  anf_acc_rd_t acc_rd;
  logic acc_beat_valid;
  logic [4:0] acc_beat_index;
  logic [DATA_W-1:0] acc_beat_data;
  logic acc_rsp_valid;
  anf_acc_rsp_t acc_rsp;
  logic [CFG.recov_contexts-1:0] acc_hold_valid;
  logic [CFG.recov_contexts-1:0][1+CW_POS_W:0] acc_hold_key;
  logic acc_hold_wait;

  // XOR-out passes folded into the accumulators, one pulse per pass
  logic [CFG.channels-1:0] xor_folded;

  anf_recov_rebuild #(
      .CFG(CFG)
  ) u_rebuild (
      .clk(clk),
      .rst_n(core_rst_n),
      .wait_limit(policy.rebuild_wait_limit),
      .rebuild_valid(recov_rebuild_valid),
      .rebuild_ready(recov_rebuild_ready),
      .rebuild_context(recov_rebuild_context),
      .rebuild_desc(recov_rebuild_desc),
      .rebuild_end_valid(recov_rebuild_end_valid),
      .rebuild_end_ready(recov_rebuild_end_ready),
      .rebuild_end_context(recov_rebuild_end_context),
      .peer_fail_valid(recov_peer_fail_valid),
      .peer_fail_ready(recov_peer_fail_ready),
      .peer_fail(recov_peer_fail),
      .peer_fail_timeout(recov_peer_fail_timeout),
      .stripe_query_valid(stripe_query_valid[0]),
      .stripe_query_ready(stripe_query_ready[0]),
      .stripe_query(stripe_query[0]),
      .stripe_info_valid(stripe_info_valid[0]),
      .stripe_info(stripe_info[0]),
      .acc_rd_valid(acc_rd_valid),
      .acc_rd_ready(acc_rd_ready),
      .acc_rd(acc_rd),
      .acc_beat_valid(acc_beat_valid),
      .acc_beat_index(acc_beat_index),
      .acc_beat_data(acc_beat_data),
      .acc_rsp_valid(acc_rsp_valid),
      .acc_rsp(acc_rsp),
      .acc_hold_valid(acc_hold_valid),
      .acc_hold_key(acc_hold_key),
      .acc_hold_wait(acc_hold_wait),
      .other_read_valid(recov_read_up_valid),
      .other_read_ready(recov_read_up_ready),
      .other_read(recov_read_up),
      .read_valid(recov_read_merged_valid),
      .read_ready(recov_read_merged_ready),
      .read(recov_read_merged),
      .claim_valid(rebuild_claim_valid),
      .claim_key(rebuild_claim_key),
      .peer_wr_valid(peer_wr_valid),
      .peer_wr_ready(peer_wr_ready),
      .peer_wr(peer_wr),
      .peer_wr_context(peer_wr_context),
      .peer_result_valid(peer_result_valid),
      .peer_result_ready(peer_result_ready),
      .peer_result(peer_result),
      .stg_wr_valid(dec_arb_wr_valid[2]),
      .stg_wr_ready(dec_arb_wr_ready[2]),
      .stg_wr(dec_arb_wr[2]),
      .result_valid(dec_arb_result_valid[2]),
      .result_ready(dec_arb_result_ready[2]),
      .result(dec_arb_result[2]),
      .rebuild_attempt(rebuild_attempt),
      .rebuild_success(rebuild_success)
  );

  anf_slice #(
      .T(anf_stg_wr_t)
  ) u_dec_merged_wr_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(dec_merged_wr_valid),
      .in_ready(dec_merged_wr_ready),
      .in_data(dec_merged_wr),
      .out_valid(dec_wr_dn_valid),
      .out_ready(dec_wr_dn_ready),
      .out_data(dec_wr_dn)
  );

  anf_slice #(
      .T(anf_cw_result_t)
  ) u_dec_merged_result_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(dec_merged_result_valid),
      .in_ready(dec_merged_result_ready),
      .in_data(dec_merged_result),
      .out_valid(dec_result_dn_valid),
      .out_ready(dec_result_dn_ready),
      .out_data(dec_result_dn)
  );

  // Units
  anf_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk(clk),
      .rst_n(core_rst_n),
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
      .policy(policy),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .tbl_rd_valid(tbl_rd_valid),
      .tbl_rd(tbl_rd),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp_data(tbl_rsp_data),
      .events(events),
      .level2_attempt(level2_attempt),
      .level2_success(level2_success),
      .sweep_attempt(sweep_attempt),
      .sweep_success(sweep_success),
      .soft_attempt(soft_attempt),
      .soft_success(soft_success),
      .rebuild_attempt(rebuild_attempt),
      .rebuild_success(rebuild_success),
      .block_ready(block_ready),
      .map_clean_busy(map_clean_busy),
      .grown_full_event(grown_full_event),
      .free_count(free_count),
      .gc_status(gc_status),
      .irq(irq)
  );

  anf_cmdq #(
      .CFG  (CFG),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_cmdq (
      .clk(clk),
      .rst_n(core_rst_n),
      .policy(policy),
      .block_ready(block_ready),
      .fatal(map_fatal),
      .req_valid(cmd_req_valid),
      .req_ready(cmd_req_ready),
      .req(cmd_req),
      .rsp_valid(cmd_rsp_valid),
      .rsp_ready(cmd_rsp_ready),
      .rsp(cmd_rsp),
      .map_req_valid(map_lookup_up_valid),
      .map_req_ready(map_lookup_up_ready),
      .map_req(map_lookup_up),
      .map_rsp_valid(map_result_dn_valid),
      .map_rsp_ready(map_result_dn_ready),
      .map_rsp(map_result_dn),
      .alloc_req_valid(alloc_host_up_valid),
      .alloc_req_ready(alloc_host_up_ready),
      .alloc_req(alloc_host_up),
      .flush_valid(flush_up_valid),
      .flush_ready(flush_up_ready),
      .flush(flush_up),
      .slot_done_valid(host_done_dn_valid),
      .slot_done_ready(host_done_dn_ready),
      .slot_done(host_done_dn),
      .read_req_valid(read_req_up_valid),
      .read_req_ready(read_req_up_ready),
      .read_req(read_req_up),
      .addr_bind_valid(addr_bind_up_valid),
      .addr_bind_ready(addr_bind_up_ready),
      .addr_bind(addr_bind_up),
      .zero_valid(zero_up_valid),
      .zero_ready(zero_up_ready),
      .zero(zero_up),
      .read_done_valid(read_done_dn_valid),
      .read_done_ready(read_done_dn_ready),
      .read_done(read_done_dn),
      .fetch_err_valid(fetch_err_dn_valid),
      .fetch_err_ready(fetch_err_dn_ready),
      .fetch_err(fetch_err_dn),
      .epoch_busy(epoch_busy)
  );

  anf_map #(
      .CFG(CFG)
  ) u_map (
      .clk(clk),
      .rst_n(core_rst_n),
      .policy(policy),
      .init_done(map_init_done),
      .fatal(map_fatal),
      .clean_busy(map_clean_busy),
      .host_req_valid(map_lookup_dn_valid),
      .host_req_ready(map_lookup_dn_ready),
      .host_req(map_lookup_dn),
      .host_rsp_valid(map_result_up_valid),
      .host_rsp_ready(map_result_up_ready),
      .host_rsp(map_result_up),
      .gc_req_valid(gc_map_req_valid),
      .gc_req_ready(gc_map_req_ready),
      .gc_req(gc_map_req),
      .gc_rsp_valid(gc_map_rsp_valid),
      .gc_rsp_ready(gc_map_rsp_ready),
      .gc_rsp(gc_map_rsp),
      .vc_valid(vc_valid),
      .vc_ready(vc_ready),
      .vc(vc),
      .m_axi_awid(m_axi_map_awid),
      .m_axi_awaddr(m_axi_map_awaddr),
      .m_axi_awlen(m_axi_map_awlen),
      .m_axi_awsize(m_axi_map_awsize),
      .m_axi_awburst(m_axi_map_awburst),
      .m_axi_awcache(m_axi_map_awcache),
      .m_axi_awprot(m_axi_map_awprot),
      .m_axi_awvalid(m_axi_map_awvalid),
      .m_axi_awready(m_axi_map_awready),
      .m_axi_wdata(m_axi_map_wdata),
      .m_axi_wstrb(m_axi_map_wstrb),
      .m_axi_wlast(m_axi_map_wlast),
      .m_axi_wvalid(m_axi_map_wvalid),
      .m_axi_wready(m_axi_map_wready),
      .m_axi_bid(m_axi_map_bid),
      .m_axi_bresp(m_axi_map_bresp),
      .m_axi_bvalid(m_axi_map_bvalid),
      .m_axi_bready(m_axi_map_bready),
      .m_axi_arid(m_axi_map_arid),
      .m_axi_araddr(m_axi_map_araddr),
      .m_axi_arlen(m_axi_map_arlen),
      .m_axi_arsize(m_axi_map_arsize),
      .m_axi_arburst(m_axi_map_arburst),
      .m_axi_arcache(m_axi_map_arcache),
      .m_axi_arprot(m_axi_map_arprot),
      .m_axi_arvalid(m_axi_map_arvalid),
      .m_axi_arready(m_axi_map_arready),
      .m_axi_rid(m_axi_map_rid),
      .m_axi_rdata(m_axi_map_rdata),
      .m_axi_rresp(m_axi_map_rresp),
      .m_axi_rlast(m_axi_map_rlast),
      .m_axi_rvalid(m_axi_map_rvalid),
      .m_axi_rready(m_axi_map_rready)
  );

  // Superblocks left without parity
  logic                 sb_no_parity_valid;
  logic [BLOCK_W-1:0]   sb_no_parity_block;
  logic                 sb_no_parity_ready;

  anf_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk(clk),
      .rst_n(core_rst_n),
      .policy(policy),
      .init_done(alloc_init_done),
      .host_req_valid(alloc_host_dn_valid),
      .host_req_ready(alloc_host_dn_ready),
      .host_req(alloc_host_dn),
      .gc_req_valid(gc_alloc_req_valid),
      .gc_req_ready(gc_alloc_req_ready),
      .gc_req(gc_alloc_req),
      .flush_valid(flush_dn_valid),
      .flush_ready(flush_dn_ready),
      .flush(flush_dn),
      .gc_flush_valid(gc_flush_valid),
      .gc_flush_ready(gc_flush_ready),
      .host_done_valid(host_done_up_valid),
      .host_done_ready(host_done_up_ready),
      .host_done(host_done_up),
      .gc_done_valid(gc_done_valid),
      .gc_done_ready(gc_done_ready),
      .gc_done(gc_done),
      .gc_realloc_done(gc_realloc_done),
      .job_valid(job_up_valid),
      .job_ready(job_up_ready),
      .job(job_up),
      .parity_go_valid(parity_go_up_valid),
      .parity_go_ready(parity_go_up_ready),
      .parity_go(parity_go_up),
      .parity_go_drop(parity_go_up_drop),
      .erase_valid(erase_up_valid),
      .erase_ready(erase_up_ready),
      .erase(erase_up),
      .start_valid(start_dn_valid),
      .start_ready(start_dn_ready),
      .start(start_dn),
      .job_done_valid(job_done_dn_valid),
      .job_done_ready(job_done_dn_ready),
      .job_done(job_done_dn),
      .erase_done_valid(erase_done_dn_valid),
      .erase_done_ready(erase_done_dn_ready),
      .erase_done(erase_done_dn),
      .read_timeout_valid(read_timeout_valid),
      .read_timeout_ready(read_timeout_ready),
      .read_timeout_block(read_timeout_block),
      .read_timeout_die(read_timeout_die),
      .fetch_valid(fetch_up_valid),
      .fetch_ready(fetch_up_ready),
      .fetch(fetch_up),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .tbl_rd_valid(tbl_rd_valid),
      .tbl_rd(tbl_rd),
      .tbl_rsp_valid(tbl_rsp_valid[TS_ALLOC]),
      .tbl_rsp_data(tbl_rsp_data[TS_ALLOC]),
      .free_count(free_count),
      .closed_valid(sb_closed_valid),
      .closed_block(sb_closed_block),
      .closed(sb_closed),
      .idle_valid(sb_idle_valid),
      .idle_block(sb_idle_block),
      .idle(sb_idle),
      .victim_valid(gc_release_valid),
      .victim_ready(gc_release_ready),
      .victim_block(gc_release_block),
      .erased_valid(sb_erased_valid),
      .erased_block(sb_erased_block),
      .no_parity_valid(sb_no_parity_valid),
      .no_parity_ready(sb_no_parity_ready),
      .no_parity_block(sb_no_parity_block),
      .grown_full_event(grown_full_event),
      .refetch_fail_valid(stage_refetch_fail_valid),
      .refetch_fail_stream(stage_refetch_fail_stream),
      .refetch_fail_acc(stage_refetch_fail_acc),
      .stripe_query_valid(stripe_query_valid),
      .stripe_query_ready(stripe_query_ready),
      .stripe_query(stripe_query),
      .stripe_info_valid(stripe_info_valid),
      .stripe_info(stripe_info)
  );

  // Level-1 results, held while GC cannot queue another refresh flag
  logic l1_result_valid;
  logic l1_result_ready;
  logic gc_l1_result_ready;

  assign dec_result_up_valid = l1_result_valid && gc_l1_result_ready;
  assign l1_result_ready = dec_result_up_ready && gc_l1_result_ready;

  // Valid, erase and read counts, and the GC victim
  anf_gc #(
      .CFG(CFG),
      .SCORE_W(GC_SCORE_W)
  ) u_gc (
      .clk(clk),
      .rst_n(core_rst_n),
      .policy(policy),
      .init_done(gc_init_done),
      .vc_valid(vc_valid),
      .vc_ready(vc_ready),
      .vc(vc),
      .read_valid(sched_read_valid && sched_read_ready),
      .read_req(sched_read),
      .recov_read_valid(recov_read_merged_valid && recov_read_merged_ready),
      .recov_read_ppa(recov_read_merged.desc.ppa),
      .read_ready(gc_read_room),
      .recov_read_ready(gc_recov_read_room),
      .refetch_fail_valid(fetch_err_up_valid && fetch_err_up_ready && fetch_err_refetch),
      .refetch_fail_room(refetch_fail_room),
      .refetch_fail_block(fetch_err_block),
      .closed_valid(sb_closed_valid),
      .closed_block(sb_closed_block),
      .closed(sb_closed),
      .idle_valid(sb_idle_valid),
      .idle_block(sb_idle_block),
      .idle(sb_idle),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .tbl_rd_valid(tbl_rd_valid),
      .tbl_rd(tbl_rd),
      .tbl_rsp_valid(tbl_rsp_valid[TS_GC]),
      .tbl_rsp_data(tbl_rsp_data[TS_GC]),
      .victim_valid(gc_victim_valid),
      .victim_block(gc_victim_block),
      .victim_score(gc_victim_score),
      .free_count(free_count),
      .refresh_flag_valid(refresh_flag_valid),
      .refresh_flag(refresh_flag),
      .no_parity_valid(sb_no_parity_valid),
      .no_parity_ready(sb_no_parity_ready),
      .no_parity_block(sb_no_parity_block),
      .l1_result_valid(l1_result_valid && dec_result_up_ready),
      .l1_result_ready(gc_l1_result_ready),
      .l1_result_ppa(dec_result_up.desc.ppa),
      .l1_result_errors(dec_result_up.errors),
      .move_start_valid(gc_move_start_valid),
      .move_start_ready(gc_move_start_ready),
      .move_start_block(gc_move_start_block),
      .move_done_valid(gc_move_done_valid),
      .move_done_ready(gc_move_done_ready),
      .move_done_epoch(gc_move_done_epoch),
      .move_done_resolved(gc_move_done_resolved),
      .move_done_failed(gc_move_done_failed),
      .move_map_req_valid(gc_move_map_req_valid),
      .move_map_req_ready(gc_move_map_req_ready),
      .move_map_req(gc_move_map_req),
      .move_map_rsp_valid(gc_move_map_rsp_valid),
      .move_map_rsp_ready(gc_move_map_rsp_ready),
      .move_map_rsp(gc_move_map_rsp),
      .map_req_valid(gc_map_req_valid),
      .map_req_ready(gc_map_req_ready),
      .map_req(gc_map_req),
      .map_rsp_valid(gc_map_rsp_valid),
      .map_rsp_ready(gc_map_rsp_ready),
      .map_rsp(gc_map_rsp),
      .epoch_busy(epoch_busy),
      .lookup_valid(map_result_dn_valid && map_result_dn.kind == MAP_LOOKUP),
      .lookup_epoch(map_result_dn.epoch),
      .release_valid(gc_release_valid),
      .release_ready(gc_release_ready),
      .release_block(gc_release_block),
      .erased_valid(sb_erased_valid),
      .erased_block(sb_erased_block),
      .status(gc_status)
  );

  // Relocation of the victim's live slots
  anf_gc_move #(
      .CFG(CFG)
  ) u_gc_move (
      .clk(clk),
      .rst_n(core_rst_n),
      .policy(policy),
      .move_start_valid(gc_move_start_valid),
      .move_start_ready(gc_move_start_ready),
      .move_start_block(gc_move_start_block),
      .move_done_valid(gc_move_done_valid),
      .move_done_ready(gc_move_done_ready),
      .move_done_epoch(gc_move_done_epoch),
      .move_done_resolved(gc_move_done_resolved),
      .move_done_failed(gc_move_done_failed),
      .stripe_query_valid(stripe_query_valid[1]),
      .stripe_query_ready(stripe_query_ready[1]),
      .stripe_query(stripe_query[1]),
      .stripe_info_valid(stripe_info_valid[1]),
      .stripe_info(stripe_info[1]),
      .read_req_valid(gc_read_valid),
      .read_req_ready(gc_read_ready),
      .read_req(gc_read),
      .result_valid(gc_result_valid),
      .result_ready(gc_result_ready),
      .result(gc_result),
      .map_req_valid(gc_move_map_req_valid),
      .map_req_ready(gc_move_map_req_ready),
      .map_req(gc_move_map_req),
      .map_rsp_valid(gc_move_map_rsp_valid),
      .map_rsp_ready(gc_move_map_rsp_ready),
      .map_rsp(gc_move_map_rsp),
      .alloc_req_valid(gc_alloc_req_valid),
      .alloc_req_ready(gc_alloc_req_ready),
      .alloc_req(gc_alloc_req),
      .slot_done_valid(gc_done_valid),
      .slot_done_ready(gc_done_ready),
      .slot_done(gc_done),
      .flush_valid(gc_flush_valid),
      .flush_ready(gc_flush_ready),
      .realloc_done(gc_realloc_done),
      .stg_free_valid(gc_stg_free_valid),
      .stg_free_slot(gc_stg_free_slot),
      .event_busy(uncorrectable),
      .uncorrectable(gc_uncorrectable)
  );

  // Recovery reads
  logic            recov_read_valid;
  logic            recov_read_ready;
  anf_recov_read_t recov_read;

  // Codewords of reads failed by a die timeout
  logic            dsched_fail_valid;
  logic            dsched_fail_ready;
  anf_cw_desc_t    dsched_fail;

  anf_dsched #(
      .CFG(CFG)
  ) u_dsched (
      .clk(clk),
      .rst_n(core_rst_n),
      .policy(policy),
      .init_done(),
      .read_req_valid(sched_read_valid && gc_read_room),
      .read_req_ready(dsched_read_ready),
      .read_req(sched_read),
      .recov_read_valid(recov_read_valid),
      .recov_read_ready(recov_read_ready),
      .recov_read(recov_read),
      .job_valid(job_dn_valid),
      .job_ready(job_dn_ready),
      .job(job_dn),
      .parity_go_valid(parity_go_dn_valid),
      .parity_go_ready(parity_go_dn_ready),
      .parity_go(parity_go_dn),
      .parity_go_drop(parity_go_dn_drop),
      .erase_valid(erase_dn_valid),
      .erase_ready(erase_dn_ready),
      .erase(erase_dn),
      .start_valid(start_up_valid),
      .start_ready(start_up_ready),
      .start(start_up),
      .job_done_valid(job_done_up_valid),
      .job_done_ready(job_done_up_ready),
      .job_done(job_done_up),
      .erase_done_valid(erase_done_up_valid),
      .erase_done_ready(erase_done_up_ready),
      .erase_done(erase_done_up),
      .xor_folded(xor_folded),
      .stg_alloc_valid(stg_alloc_up_valid),
      .stg_alloc_ready(stg_alloc_up_ready),
      .stg_alloc(stg_alloc_up),
      .stg_grant_valid(stg_grant_dn_valid),
      .stg_grant_ready(stg_grant_dn_ready),
      .stg_grant(stg_grant_dn),
      .read_fail_valid(dsched_fail_valid),
      .read_fail_ready(dsched_fail_ready),
      .read_fail(dsched_fail),
      .read_timeout_valid(read_timeout_valid),
      .read_timeout_ready(read_timeout_ready),
      .read_timeout_block(read_timeout_block),
      .read_timeout_die(read_timeout_die),
      .chan_cmd_valid(chan_cmd_up_valid),
      .chan_cmd_ready(chan_cmd_up_ready),
      .chan_cmd(chan_cmd_up),
      .chan_done_valid(chan_done_dn_valid),
      .chan_done_ready(chan_done_dn_ready),
      .chan_done(chan_done_dn),
      .phy_rb_n(rb_n_sync),
      .die_timeout(die_timeout),
      .prog_fail(prog_fail),
      .erase_fail(erase_fail)
  );

  anf_enc #(
      .CFG(CFG)
  ) u_enc (
      .clk(clk),
      .rst_n(core_rst_n),
      .policy(policy),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .tbl_rd_valid(tbl_rd_valid),
      .tbl_rd(tbl_rd),
      .tbl_rsp_valid(tbl_rsp_valid[TS_ENC]),
      .tbl_rsp_data(tbl_rsp_data[TS_ENC]),
      .slot_valid(enc_slot_dn_valid),
      .slot_ready(enc_slot_dn_ready),
      .slot(enc_slot_dn),
      .stg_rd_valid(stg_rd_up_valid),
      .stg_rd_ready(stg_rd_up_ready),
      .stg_rd(stg_rd_up),
      .stg_data_valid(stg_data_dn_valid),
      .stg_data_ready(stg_data_dn_ready),
      .stg_data(stg_data_dn),
      .cw_valid(prog_up_valid),
      .cw_ready(prog_up_ready),
      .cw(prog_up),
      .acc_rd_valid(acc_rd_valid),
      .acc_rd_ready(acc_rd_ready),
      .acc_rd(acc_rd),
      .acc_beat_valid(acc_beat_valid),
      .acc_beat_index(acc_beat_index),
      .acc_beat_data(acc_beat_data),
      .acc_rsp_valid(acc_rsp_valid),
      .acc_rsp(acc_rsp),
      .acc_hold_valid(acc_hold_valid),
      .acc_hold_key(acc_hold_key),
      .acc_hold_wait(acc_hold_wait),
      .xor_folded(xor_folded)
  );

  logic l1_fail_valid;
  logic l1_fail_ready;
  anf_l1_fail_t l1_fail;
  logic l1_row_valid;
  logic l1_row_ready;
  anf_raw_row_t l1_row;

  anf_bf #(
      .CFG(CFG)
  ) u_bf (
      .clk(clk),
      .rst_n(core_rst_n),
      .policy(policy),
      .raw_desc_valid(raw_desc_dn_valid),
      .raw_desc_ready(raw_desc_dn_ready),
      .raw_desc(raw_desc_dn),
      .raw_valid(raw_dn_valid),
      .raw_ready(raw_dn_ready),
      .raw(raw_dn),
      .stg_wr_valid(dec_wr_up_valid),
      .stg_wr_ready(dec_wr_up_ready),
      .stg_wr(dec_wr_up),
      .result_valid(l1_result_valid),
      .result_ready(l1_result_ready),
      .result(dec_result_up),
      .fail_valid(l1_fail_valid),
      .fail_ready(l1_fail_ready),
      .fail(l1_fail),
      .fail_row_valid(l1_row_valid),
      .fail_row_ready(l1_row_ready),
      .fail_row(l1_row)
  );

  anf_slice #(
      .T(anf_l1_fail_t)
  ) u_l1_fail_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(l1_fail_valid),
      .in_ready(l1_fail_ready),
      .in_data(l1_fail),
      .out_valid(l1_fail_dn_valid),
      .out_ready(l1_fail_dn_ready),
      .out_data(l1_fail_dn)
  );

  anf_slice #(
      .T(anf_raw_row_t)
  ) u_l1_row_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(l1_row_valid),
      .in_ready(l1_row_ready),
      .in_data(l1_row),
      .out_valid(l1_row_dn_valid),
      .out_ready(l1_row_dn_ready),
      .out_data(l1_row_dn)
  );

  // Hold reads back while the read-count merge of GC is full
  assign sched_read_ready = dsched_read_ready && gc_read_room;
  assign recov_read_merged_ready = recov_read_slice_ready && gc_recov_read_room;

  anf_slice #(
      .T(anf_recov_read_t)
  ) u_recov_read_slice (
      .clk(clk),
      .rst_n(core_rst_n),
      .in_valid(recov_read_merged_valid && gc_recov_read_room),
      .in_ready(recov_read_slice_ready),
      .in_data(recov_read_merged),
      .out_valid(recov_read_valid),
      .out_ready(recov_read_ready),
      .out_data(recov_read)
  );

  logic recov_move_valid;
  logic [STG_SLOT_W-1:0] recov_move_slot;

  anf_recov #(
      .CFG(CFG),
      .REBUILD(1'b1)
  ) u_recov (
      .clk(clk),
      .rst_n(core_rst_n),
      .policy(policy),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .tbl_rd_valid(tbl_rd_valid),
      .tbl_rd(tbl_rd),
      .tbl_rsp_valid(tbl_rsp_valid[TS_RECOV]),
      .tbl_rsp_data(tbl_rsp_data[TS_RECOV]),
      .fail_valid(l1_fail_dn_valid),
      .fail_ready(l1_fail_dn_ready),
      .fail(l1_fail_dn),
      .fail_row_valid(l1_row_dn_valid),
      .fail_row_ready(l1_row_dn_ready),
      .fail_row(l1_row_dn),
      .read_fail_valid(dsched_fail_valid),
      .read_fail_ready(dsched_fail_ready),
      .read_fail(dsched_fail),
      .read_valid(recov_read_up_valid),
      .read_ready(recov_read_up_ready),
      .read(recov_read_up),
      .stg_wr_valid(recov_wr_up_valid),
      .stg_wr_ready(recov_wr_up_ready),
      .stg_wr(recov_wr_up),
      .result_valid(recov_result_up_valid),
      .result_ready(recov_result_up_ready),
      .result(recov_result_up),
      .rebuild_valid(recov_rebuild_valid),
      .rebuild_ready(recov_rebuild_ready),
      .rebuild_context(recov_rebuild_context),
      .rebuild_desc(recov_rebuild_desc),
      .rebuild_end_valid(recov_rebuild_end_valid),
      .rebuild_end_ready(recov_rebuild_end_ready),
      .rebuild_end_context(recov_rebuild_end_context),
      .peer_fail_valid(recov_peer_fail_valid),
      .peer_fail_ready(recov_peer_fail_ready),
      .peer_fail(recov_peer_fail),
      .peer_fail_timeout(recov_peer_fail_timeout),
      .level2_attempt(level2_attempt),
      .level2_success(level2_success),
      .sweep_attempt(sweep_attempt),
      .sweep_success(sweep_success),
      .soft_attempt(soft_attempt),
      .soft_success(soft_success),
      .refresh_flag_valid(refresh_flag_valid),
      .refresh_flag(refresh_flag),
      .stage_move_valid(recov_move_valid),
      .stage_move_slot(recov_move_slot)
  );

  anf_stage #(
      .CFG(CFG)
  ) u_stage (
      .clk(clk),
      .rst_n(core_rst_n),
      .policy(policy),
      .init_done(stage_init_done),
      .addr_bind_valid(addr_bind_dn_valid),
      .addr_bind_ready(addr_bind_dn_ready),
      .addr_bind(addr_bind_dn),
      .zero_valid(zero_dn_valid),
      .zero_ready(zero_dn_ready),
      .zero(zero_dn),
      .read_done_valid(read_done_up_valid),
      .read_done_ready(read_done_up_ready),
      .read_done(read_done_up),
      .fetch_err_valid(fetch_err_up_valid),
      .fetch_err_ready(fetch_err_up_ready),
      .fetch_err(fetch_err_up),
      .fetch_err_refetch(fetch_err_refetch),
      .fetch_err_block(fetch_err_block),
      .refetch_fail_valid(stage_refetch_fail_valid),
      .refetch_fail_stream(stage_refetch_fail_stream),
      .refetch_fail_acc(stage_refetch_fail_acc),
      .stg_alloc_valid(stg_alloc_dn_valid),
      .stg_alloc_ready(stg_alloc_dn_ready),
      .stg_alloc(stg_alloc_dn),
      .stg_grant_valid(stg_grant_up_valid),
      .stg_grant_ready(stg_grant_up_ready),
      .stg_grant(stg_grant_up),
      .fetch_valid(fetch_dn_valid),
      .fetch_ready(fetch_dn_ready),
      .fetch(fetch_dn),
      .enc_slot_valid(enc_slot_up_valid),
      .enc_slot_ready(enc_slot_up_ready),
      .enc_slot(enc_slot_up),
      .stg_rd_valid(stg_rd_dn_valid),
      .stg_rd_ready(stg_rd_dn_ready),
      .stg_rd(stg_rd_dn),
      .stg_data_valid(stg_data_up_valid),
      .stg_data_ready(stg_data_up_ready),
      .stg_data(stg_data_up),
      .dec_wr_valid(dec_wr_dn_valid),
      .dec_wr_ready(dec_wr_dn_ready),
      .dec_wr(dec_wr_dn),
      .dec_result_valid(dec_result_dn_valid),
      .dec_result_ready(dec_result_dn_ready),
      .dec_result(dec_result_dn),
      .gc_result_valid(gc_result_valid),
      .gc_result_ready(gc_result_ready),
      .gc_result(gc_result),
      .gc_free_valid(gc_stg_free_valid),
      .gc_free_slot(gc_stg_free_slot),
      .recov_move_valid(recov_move_valid),
      .recov_move_slot(recov_move_slot),
      .exit_crc_error(exit_crc_error),
      .bus_error(bus_error),
      .uncorrectable(uncorrectable),
      .m_axi_awid(m_axi_dat_awid),
      .m_axi_awaddr(m_axi_dat_awaddr),
      .m_axi_awlen(m_axi_dat_awlen),
      .m_axi_awsize(m_axi_dat_awsize),
      .m_axi_awburst(m_axi_dat_awburst),
      .m_axi_awcache(m_axi_dat_awcache),
      .m_axi_awprot(m_axi_dat_awprot),
      .m_axi_awvalid(m_axi_dat_awvalid),
      .m_axi_awready(m_axi_dat_awready),
      .m_axi_wdata(m_axi_dat_wdata),
      .m_axi_wstrb(m_axi_dat_wstrb),
      .m_axi_wlast(m_axi_dat_wlast),
      .m_axi_wvalid(m_axi_dat_wvalid),
      .m_axi_wready(m_axi_dat_wready),
      .m_axi_bid(m_axi_dat_bid),
      .m_axi_bresp(m_axi_dat_bresp),
      .m_axi_bvalid(m_axi_dat_bvalid),
      .m_axi_bready(m_axi_dat_bready),
      .m_axi_arid(m_axi_dat_arid),
      .m_axi_araddr(m_axi_dat_araddr),
      .m_axi_arlen(m_axi_dat_arlen),
      .m_axi_arsize(m_axi_dat_arsize),
      .m_axi_arburst(m_axi_dat_arburst),
      .m_axi_arcache(m_axi_dat_arcache),
      .m_axi_arprot(m_axi_dat_arprot),
      .m_axi_arvalid(m_axi_dat_arvalid),
      .m_axi_arready(m_axi_dat_arready),
      .m_axi_rid(m_axi_dat_rid),
      .m_axi_rdata(m_axi_dat_rdata),
      .m_axi_rresp(m_axi_dat_rresp),
      .m_axi_rlast(m_axi_dat_rlast),
      .m_axi_rvalid(m_axi_dat_rvalid),
      .m_axi_rready(m_axi_dat_rready)
  );

  // Channels
  for (genvar channel = 0; channel < CFG.channels; channel++) begin : g_channel
    anf_slice #(
        .T(anf_chan_cmd_t)
    ) u_chan_cmd_slice (
        .clk(clk),
        .rst_n(core_rst_n),
        .in_valid(chan_cmd_up_valid[channel]),
        .in_ready(chan_cmd_up_ready[channel]),
        .in_data(chan_cmd_up[channel]),
        .out_valid(chan_cmd_dn_valid[channel]),
        .out_ready(chan_cmd_dn_ready[channel]),
        .out_data(chan_cmd_dn[channel])
    );

    anf_slice #(
        .T(anf_chan_done_t)
    ) u_chan_done_slice (
        .clk(clk),
        .rst_n(core_rst_n),
        .in_valid(chan_done_up_valid[channel]),
        .in_ready(chan_done_up_ready[channel]),
        .in_data(chan_done_up[channel]),
        .out_valid(chan_done_dn_valid[channel]),
        .out_ready(chan_done_dn_ready[channel]),
        .out_data(chan_done_dn[channel])
    );

    anf_slice #(
        .T(anf_fetch_req_t)
    ) u_fetch_slice (
        .clk(clk),
        .rst_n(core_rst_n),
        .in_valid(fetch_up_valid[channel]),
        .in_ready(fetch_up_ready[channel]),
        .in_data(fetch_up[channel]),
        .out_valid(fetch_dn_valid[channel]),
        .out_ready(fetch_dn_ready[channel]),
        .out_data(fetch_dn[channel])
    );

    anf_slice #(
        .T(anf_enc_slot_t)
    ) u_enc_slot_slice (
        .clk(clk),
        .rst_n(core_rst_n),
        .in_valid(enc_slot_up_valid[channel]),
        .in_ready(enc_slot_up_ready[channel]),
        .in_data(enc_slot_up[channel]),
        .out_valid(enc_slot_dn_valid[channel]),
        .out_ready(enc_slot_dn_ready[channel]),
        .out_data(enc_slot_dn[channel])
    );

    anf_slice #(
        .T(anf_cw_beat_t)
    ) u_prog_slice (
        .clk(clk),
        .rst_n(core_rst_n),
        .in_valid(prog_up_valid[channel]),
        .in_ready(prog_up_ready[channel]),
        .in_data(prog_up[channel]),
        .out_valid(prog_dn_valid[channel]),
        .out_ready(prog_dn_ready[channel]),
        .out_data(prog_dn[channel])
    );

    anf_slice #(
        .T(anf_cw_desc_t)
    ) u_raw_desc_slice (
        .clk(clk),
        .rst_n(core_rst_n),
        .in_valid(raw_desc_up_valid[channel]),
        .in_ready(raw_desc_up_ready[channel]),
        .in_data(raw_desc_up[channel]),
        .out_valid(raw_desc_dn_valid[channel]),
        .out_ready(raw_desc_dn_ready[channel]),
        .out_data(raw_desc_dn[channel])
    );

    anf_slice #(
        .T(anf_raw_beat_t)
    ) u_raw_slice (
        .clk(clk),
        .rst_n(core_rst_n),
        .in_valid(raw_up_valid[channel]),
        .in_ready(raw_up_ready[channel]),
        .in_data(raw_up[channel]),
        .out_valid(raw_dn_valid[channel]),
        .out_ready(raw_dn_ready[channel]),
        .out_data(raw_dn[channel])
    );

    anf_chan #(
        .CFG(CFG),
        .CHANNEL(channel)
    ) u_chan (
        .clk(clk),
        .rst_n(core_rst_n),
        .policy(policy),
        .tbl_wr_valid(tbl_wr_valid),
        .tbl_wr(tbl_wr),
        .cmd_valid(chan_cmd_dn_valid[channel]),
        .cmd_ready(chan_cmd_dn_ready[channel]),
        .cmd(chan_cmd_dn[channel]),
        .done_valid(chan_done_up_valid[channel]),
        .done_ready(chan_done_up_ready[channel]),
        .done(chan_done_up[channel]),
        .prog_valid(prog_dn_valid[channel]),
        .prog_ready(prog_dn_ready[channel]),
        .prog(prog_dn[channel]),
        .raw_desc_valid(raw_desc_up_valid[channel]),
        .raw_desc_ready(raw_desc_up_ready[channel]),
        .raw_desc(raw_desc_up[channel]),
        .raw_valid(raw_up_valid[channel]),
        .raw_ready(raw_up_ready[channel]),
        .raw(raw_up[channel]),
        .phy_tx_valid(phy_tx_valid[channel]),
        .phy_tx(phy_tx[channel]),
        .phy_rx_valid(phy_rx_valid[channel]),
        .phy_rx_data(phy_rx_data[channel])
    );
  end

endmodule
