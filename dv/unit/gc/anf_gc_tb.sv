// GC count tables unit testbench

module anf_gc_tb
  import anf_pkg::*;
#(
    parameter bit FULL = 1'b0
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [        7:0] wear_weight,
    input  logic [TIMER_W-1:0] read_disturb_limit,
    output logic               init_done,
    input  logic               vc_valid,
    output logic               vc_ready,
    input  logic [  PPA_W-1:0] vc_old,
    input  logic [  PPA_W-1:0] vc_new,
    input  logic               read_valid,
    input  logic [  PPA_W-1:0] read_ppa,
    input  logic               closed_valid,
    input  logic [BLOCK_W-1:0] closed_block,
    input  logic               closed,
    input  logic               idle_valid,
    input  logic [BLOCK_W-1:0] idle_block,
    input  logic               idle,
    input  logic               tbl_wr_valid,
    input  logic [        3:0] tbl_wr_table,
    input  logic [       15:0] tbl_wr_index,
    input  logic [       63:0] tbl_wr_data,
    input  logic               tbl_rd_valid,
    input  logic [        3:0] tbl_rd_table,
    input  logic [       15:0] tbl_rd_index,
    output logic               tbl_rsp_valid,
    output logic [       63:0] tbl_rsp_data,
    output logic               victim_valid,
    output logic [BLOCK_W-1:0] victim_block,
    output logic [       24:0] victim_score
);

  localparam anf_cfg_t CFG = FULL ? ANF_CFG_FULL : ANF_CFG_CI;

  anf_policy_t    policy;
  anf_vc_update_t vc;
  anf_read_req_t  read_req;
  anf_tbl_wr_t    tbl_wr;
  anf_tbl_rd_t    tbl_rd;

  // Drive the policy fields the unit reads
  always_comb begin
    policy                    = '0;
    policy.gc_wear_weight     = wear_weight;
    policy.read_disturb_limit = read_disturb_limit;
  end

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
      .read_valid(read_valid),
      .read_req(read_req),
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
      .victim_score(victim_score)
  );

endmodule
