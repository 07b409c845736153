// Channel sequencer unit testbench top

module anf_chan_tb
  import anf_pkg::*;
#(
    parameter int unsigned CHANNEL = 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [        7:0] t_wb,
    input  logic [        7:0] t_whr,
    input  logic [        7:0] t_adl,
    input  logic [        7:0] t_ccs,
    input  logic [        7:0] t_rhw,
    input  logic [        7:0] t_rr,
    input  logic [        7:0] t_feat,
    input  logic               tbl_wr_valid,
    input  logic [       15:0] tbl_index,
    input  logic [       31:0] tbl_data,
    input  logic               cmd_valid,
    output logic               cmd_ready,
    input  logic [        3:0] cmd_op,
    input  logic [   CE_W-1:0] cmd_ce,
    input  logic [  PPA_W-1:0] cmd_ppa,
    input  logic               cmd_multi_plane,
    input  logic               cmd_cache,
    input  logic               cmd_suspend_erase,
    input  logic [        6:0] cmd_cw_index,
    input  logic [        7:0] cmd_feat_addr,
    input  logic [       31:0] cmd_feat_data,
    input  logic [OWNER_W-1:0] cmd_owner,
    input  logic               cmd_recov,
    input  logic [        1:0] cmd_desc_cw,
    output logic               done_valid,
    input  logic               done_ready,
    output logic [        3:0] done_op,
    output logic [   CE_W-1:0] done_ce,
    output logic [        7:0] done_status,
    output logic [       31:0] done_feat_data,
    input  logic               prog_valid,
    output logic               prog_ready,
    input  logic [  PHY_W-1:0] prog_data,
    input  logic               prog_last,
    output logic               raw_desc_valid,
    input  logic               raw_desc_ready,
    output logic [OWNER_W-1:0] raw_desc_owner,
    output logic [        1:0] raw_desc_cw_index,
    output logic               raw_valid,
    input  logic               raw_ready,
    output logic [  PHY_W-1:0] raw_data,
    output logic               raw_last,
    output logic               phy_tx_valid,
    output logic [        1:0] phy_tx_kind,
    output logic [   CE_W-1:0] phy_tx_ce,
    output logic [  PHY_W-1:0] phy_tx_data,
    input  logic               phy_rx_valid,
    input  logic [  PHY_W-1:0] phy_rx_data
);

  anf_policy_t    policy;
  anf_tbl_wr_t    tbl_wr;
  anf_chan_cmd_t  cmd;
  anf_chan_done_t done;
  anf_cw_beat_t   prog;
  // The test checks only the owner and codeword index of a descriptor
  /* verilator lint_off UNUSEDSIGNAL */
  anf_cw_desc_t   raw_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  anf_raw_beat_t  raw;
  anf_phy_tx_t    phy_tx;

  // Pack the flat test ports
  always_comb begin
    policy             = '0;
    policy.onfi.t_wb   = t_wb;
    policy.onfi.t_whr  = t_whr;
    policy.onfi.t_adl  = t_adl;
    policy.onfi.t_ccs  = t_ccs;
    policy.onfi.t_rhw  = t_rhw;
    policy.onfi.t_rr   = t_rr;
    policy.onfi.t_feat = t_feat;
    tbl_wr             = '0;
    tbl_wr.table_id    = TBL_CHAN_OP;
    tbl_wr.index       = tbl_index;
    tbl_wr.data        = 64'(tbl_data);
    cmd                = '0;
    cmd.op             = anf_chan_op_e'(cmd_op);
    cmd.ce             = cmd_ce;
    cmd.ppa            = cmd_ppa;
    cmd.multi_plane    = cmd_multi_plane;
    cmd.cache          = cmd_cache;
    cmd.suspend_erase  = cmd_suspend_erase;
    cmd.cw_index       = cmd_cw_index;
    cmd.feat_addr      = cmd_feat_addr;
    cmd.feat_data      = cmd_feat_data;
    cmd.desc.owner     = cmd_owner;
    cmd.desc.rclass    = cmd_recov ? RC_RECOV : RC_HOST;
    cmd.desc.cw_index  = cmd_desc_cw;
    cmd.desc.ppa       = cmd_ppa;
    prog.data          = prog_data;
    prog.last          = prog_last;
  end

  // Unpack the outputs
  assign done_op           = done.op;
  assign done_ce           = done.ce;
  assign done_status       = done.status;
  assign done_feat_data    = done.feat_data;
  assign raw_desc_owner    = raw_desc.owner;
  assign raw_desc_cw_index = raw_desc.cw_index;
  assign raw_data          = raw.data;
  assign raw_last          = raw.last;
  assign phy_tx_kind       = phy_tx.kind;
  assign phy_tx_ce         = phy_tx.ce;
  assign phy_tx_data       = phy_tx.data;

  anf_chan #(
      .CFG(ANF_CFG_FULL),
      .CHANNEL(CHANNEL)
  ) u_chan (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd(cmd),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done(done),
      .prog_valid(prog_valid),
      .prog_ready(prog_ready),
      .prog(prog),
      .raw_desc_valid(raw_desc_valid),
      .raw_desc_ready(raw_desc_ready),
      .raw_desc(raw_desc),
      .raw_valid(raw_valid),
      .raw_ready(raw_ready),
      .raw(raw),
      .phy_tx_valid(phy_tx_valid),
      .phy_tx(phy_tx),
      .phy_rx_valid(phy_rx_valid),
      .phy_rx_data(phy_rx_data)
  );

endmodule
