// GC count tables unit testbench

module anf_gc_tb
  import anf_pkg::*;
#(
    parameter bit FULL = 1'b0
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [         7:0] wear_weight,
    input  logic [ TIMER_W-1:0] read_disturb_limit,
    output logic                init_done,
    input  logic                vc_valid,
    output logic                vc_ready,
    input  logic [   PPA_W-1:0] vc_old,
    input  logic [   PPA_W-1:0] vc_new,
    input  logic                read_valid,
    output logic                read_ready,
    input  logic [   PPA_W-1:0] read_ppa,
    input  logic                recov_read_valid,
    output logic                recov_read_ready,
    input  logic [   PPA_W-1:0] recov_read_ppa,
    input  logic                closed_valid,
    input  logic [ BLOCK_W-1:0] closed_block,
    input  logic                closed,
    input  logic                idle_valid,
    input  logic [ BLOCK_W-1:0] idle_block,
    input  logic                idle,
    input  logic                tbl_wr_valid,
    input  logic [         3:0] tbl_wr_table,
    input  logic [        15:0] tbl_wr_index,
    input  logic [        63:0] tbl_wr_data,
    input  logic                tbl_rd_valid,
    input  logic [         3:0] tbl_rd_table,
    input  logic [        15:0] tbl_rd_index,
    output logic                tbl_rsp_valid,
    output logic [        63:0] tbl_rsp_data,
    output logic                victim_valid,
    output logic [ BLOCK_W-1:0] victim_block,
    output logic [        24:0] victim_score,
    input  logic                gc_on,
    input  logic [   BLOCK_W:0] free_count,
    input  logic [ BLOCK_W-1:0] gc_start,
    input  logic [ BLOCK_W-1:0] gc_stop,
    input  logic                refresh_flag_valid,
    input  logic [ BLOCK_W-1:0] refresh_flag,
    input  logic                no_parity_valid,
    output logic                no_parity_ready,
    input  logic [ BLOCK_W-1:0] no_parity_block,
    input  logic                refetch_fail_valid,
    output logic                refetch_fail_room,
    input  logic [ BLOCK_W-1:0] refetch_fail_block,
    input  logic [ERRCNT_W-1:0] refresh_errors,
    input  logic                l1_result_valid,
    output logic                l1_result_ready,
    input  logic [   PPA_W-1:0] l1_result_ppa,
    input  logic [ERRCNT_W-1:0] l1_result_errors,
    output logic                move_start_valid,
    input  logic                move_start_ready,
    output logic [ BLOCK_W-1:0] move_start_block,
    input  logic                move_done_valid,
    output logic                move_done_ready,
    input  logic [ EPOCH_W-1:0] move_done_epoch,
    input  logic                move_done_resolved,
    output logic                map_req_valid,
    input  logic                map_req_ready,
    output logic [         1:0] map_req_kind,
    input  logic                map_rsp_valid,
    output logic                map_rsp_ready,
    input  logic [         1:0] map_rsp_kind,
    input  logic [ EPOCH_W-1:0] map_rsp_epoch,
    input  logic [  EPOCHS-1:0] epoch_busy,
    input  logic                lookup_valid,
    input  logic [ EPOCH_W-1:0] lookup_epoch,
    output logic                release_valid,
    input  logic                release_ready,
    output logic [ BLOCK_W-1:0] release_block,
    input  logic                erased_valid,
    input  logic [ BLOCK_W-1:0] erased_block,
    output logic                gc_running,
    output logic [         2:0] gc_state,
    output logic [ BLOCK_W-1:0] gc_victim,
    output logic [        15:0] gc_erased,
    output logic [        15:0] gc_parked
);

  localparam anf_cfg_t CFG = FULL ? ANF_CFG_FULL : ANF_CFG_CI;

  anf_policy_t    policy;
  anf_vc_update_t vc;
  anf_read_req_t  read_req;
  anf_tbl_wr_t    tbl_wr;
  anf_tbl_rd_t    tbl_rd;
  anf_map_req_t   map_req;
  anf_map_rsp_t   map_rsp;
  anf_gc_status_t status;

  // Drive the policy fields the unit reads
  always_comb begin
    policy                     = '0;
    policy.gc_wear_weight      = wear_weight;
    policy.read_disturb_limit  = read_disturb_limit;
    policy.refresh_error_limit = refresh_errors;
    policy.gc_start_free       = gc_start;
    policy.gc_stop_free        = gc_stop;
    policy.intake_enable       = gc_on;
  end

  // Relocation and the map answer from the test
  always_comb begin
    map_rsp       = '0;
    map_rsp.kind  = anf_map_kind_e'(map_rsp_kind);
    map_rsp.epoch = map_rsp_epoch;
  end

  assign map_req_kind    = map_req.kind;
  assign gc_running      = status.running;
  assign gc_state        = status.state;
  assign gc_victim       = status.victim;
  assign gc_erased       = status.erased;
  assign gc_parked       = status.parked;

  assign vc.old_ppa      = vc_old;
  assign vc.new_ppa      = vc_new;
  assign read_req        = '{rclass: RC_HOST, owner: '0, lpn: '0, ppa: read_ppa};
  assign tbl_wr.table_id = anf_table_e'(tbl_wr_table);
  assign tbl_wr.index    = tbl_wr_index;
  assign tbl_wr.data     = tbl_wr_data;
  assign tbl_rd.table_id = anf_table_e'(tbl_rd_table);
  assign tbl_rd.index    = tbl_rd_index;

  anf_gc #(
      .CFG(CFG)
  ) u_gc (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .init_done(init_done),
      .vc_valid(vc_valid),
      .vc_ready(vc_ready),
      .vc(vc),
      .read_valid(read_valid && read_ready),
      .read_req(read_req),
      .recov_read_valid(recov_read_valid && recov_read_ready),
      .recov_read_ppa(recov_read_ppa),
      .read_ready(read_ready),
      .recov_read_ready(recov_read_ready),
      .refetch_fail_valid(refetch_fail_valid && refetch_fail_room),
      .refetch_fail_room(refetch_fail_room),
      .refetch_fail_block(refetch_fail_block),
      .closed_valid(closed_valid),
      .closed_block(closed_block),
      .closed(closed),
      .idle_valid(idle_valid),
      .idle_block(idle_block),
      .idle(idle),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .tbl_rd_valid(tbl_rd_valid),
      .tbl_rd(tbl_rd),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp_data(tbl_rsp_data),
      .victim_valid(victim_valid),
      .victim_block(victim_block),
      .victim_score(victim_score),
      .free_count(gc_on ? free_count : '1),
      .refresh_flag_valid(refresh_flag_valid),
      .refresh_flag(refresh_flag),
      .no_parity_valid(no_parity_valid),
      .no_parity_ready(no_parity_ready),
      .no_parity_block(no_parity_block),
      .l1_result_valid(l1_result_valid),
      .l1_result_ready(l1_result_ready),
      .l1_result_ppa(l1_result_ppa),
      .l1_result_errors(l1_result_errors),
      .move_start_valid(move_start_valid),
      .move_start_ready(move_start_ready),
      .move_start_block(move_start_block),
      .move_done_valid(move_done_valid),
      .move_done_ready(move_done_ready),
      .move_done_epoch(move_done_epoch),
      .move_done_resolved(move_done_resolved),
      .move_done_failed('0),
      .move_map_req_valid(1'b0),
      .move_map_req_ready(),
      .move_map_req('0),
      .move_map_rsp_valid(),
      .move_map_rsp_ready(1'b1),
      .move_map_rsp(),
      .map_req_valid(map_req_valid),
      .map_req_ready(map_req_ready),
      .map_req(map_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp_ready(map_rsp_ready),
      .map_rsp(map_rsp),
      .epoch_busy(epoch_busy),
      .lookup_valid(lookup_valid),
      .lookup_epoch(lookup_epoch),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_block(release_block),
      .erased_valid(erased_valid),
      .erased_block(erased_block),
      .status(status)
  );

endmodule
