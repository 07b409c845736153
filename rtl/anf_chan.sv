// Channel sequencer

module anf_chan
  import anf_pkg::*;
  import anf_chan_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL,
    parameter int unsigned CHANNEL = 0
) (
    input logic clk,
    input logic rst_n,
    // Only the ONFI timing fields of the policy are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_policy_t policy,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic tbl_wr_valid,
    input anf_tbl_wr_t tbl_wr,
    input logic cmd_valid,
    output logic cmd_ready,
    input anf_chan_cmd_t cmd,
    output logic done_valid,
    input logic done_ready,
    output anf_chan_done_t done,
    input logic prog_valid,
    output logic prog_ready,
    input anf_cw_beat_t prog,
    output logic raw_desc_valid,
    input logic raw_desc_ready,
    output anf_cw_desc_t raw_desc,
    output logic raw_valid,
    input logic raw_ready,
    output anf_raw_beat_t raw,
    output logic phy_tx_valid,
    output anf_phy_tx_t phy_tx,
    input logic phy_rx_valid,
    input logic [PHY_W-1:0] phy_rx_data
);

  localparam int unsigned DONE_DEPTH = 2;
  localparam int unsigned DONE_COUNT_W = $clog2(DONE_DEPTH + 1);
  localparam int unsigned PENDING_W = 4;

  logic                                    suspend_valid;
  logic                                    suspend_ready;
  anf_chan_plan_t                          suspend_plan;
  logic                                    suspend_count;
  logic [CFG.ces-1:0][PENDING_W-1:0]       commands_pending;
  logic                 [     CFG.ces-1:0] busy_ces;
  logic                                    short_valid;
  logic                                    short_ready;
  anf_chan_plan_t                          short_plan;
  logic                 [LANE_COUNT_W-1:0] short_count;
  logic                                    long_valid;
  logic                                    long_ready;
  anf_chan_plan_t                          long_plan;
  logic                 [LANE_COUNT_W-1:0] long_count;
  logic [CFG.ces-1:0][PENDING_W-1:0]       transfers_pending;
  logic                 [     CFG.ces-1:0] transfer_ces;
  anf_chan_feat_table_t                    feat_table;
  logic                                    seq_done_valid;
  logic                                    seq_done_ready;
  anf_chan_done_t                          seq_done;
  logic                 [DONE_COUNT_W-1:0] done_count;
  logic                                    seq_busy;
  logic                                    seq_follow;
  logic                                    seq_parked;
  logic                                    credit_ok;
  logic                                    raw_issue;
  logic                                    capture_issue;
  logic                                    capture_valid;
  logic                                    capture_take;
  logic                 [       PHY_W-1:0] capture_data;

  // Decode commands and hold the opcode table
  anf_chan_decode #(
      .CFG(CFG)
  ) u_decode (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd(cmd),
      .transfer_ces(transfer_ces),
      .suspend_valid(suspend_valid),
      .suspend_ready(suspend_ready),
      .suspend_plan(suspend_plan),
      .suspend_count(suspend_count),
      .busy_ces(busy_ces),
      .short_valid(short_valid),
      .short_ready(short_ready),
      .short_plan(short_plan),
      .short_count(short_count),
      .long_valid(long_valid),
      .long_ready(long_ready),
      .long_plan(long_plan),
      .long_count(long_count),
      .feat_table(feat_table)
  );

  // Count the commands and the transfers of each die from intake to completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transfers_pending <= '0;
      commands_pending  <= '0;
    end else begin
      for (int ce = 0; ce < CFG.ces; ce++) begin
        transfers_pending[ce] <= transfers_pending[ce]
            + PENDING_W'(cmd_valid && cmd_ready && is_transfer(cmd.op) && cmd.ce == CE_W'(ce))
            - PENDING_W'(seq_done_valid && seq_done_ready && is_transfer(seq_done.op)
            && seq_done.ce == CE_W'(ce));
        commands_pending[ce] <= commands_pending[ce]
            + PENDING_W'(cmd_valid && cmd_ready && cmd.ce == CE_W'(ce))
            - PENDING_W'(seq_done_valid && seq_done_ready && seq_done.ce == CE_W'(ce));
      end
    end
  end

  always_comb begin
    for (int ce = 0; ce < CFG.ces; ce++) begin
      transfer_ces[ce] = transfers_pending[ce] != '0;
      busy_ces[ce]     = commands_pending[ce] != '0;
    end
  end

  // Sequence the bus
  anf_chan_seq #(
      .CHANNEL(CHANNEL)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .onfi(policy.onfi),
      .suspend_valid(suspend_valid),
      .suspend_ready(suspend_ready),
      .suspend_plan(suspend_plan),
      .short_valid(short_valid),
      .short_ready(short_ready),
      .short_plan(short_plan),
      .long_valid(long_valid),
      .long_ready(long_ready),
      .long_plan(long_plan),
      .feat_table(feat_table),
      .done_valid(seq_done_valid),
      .done_ready(seq_done_ready),
      .done(seq_done),
      .prog_valid(prog_valid),
      .prog_ready(prog_ready),
      .prog(prog),
      .raw_desc_valid(raw_desc_valid),
      .raw_desc_ready(raw_desc_ready),
      .raw_desc(raw_desc),
      .credit_ok(credit_ok),
      .raw_issue(raw_issue),
      .capture_issue(capture_issue),
      .capture_valid(capture_valid),
      .capture_take(capture_take),
      .capture_data(capture_data),
      .busy(seq_busy),
      .follow_held(seq_follow),
      .parked_held(seq_parked),
      .phy_tx_valid(phy_tx_valid),
      .phy_tx(phy_tx)
  );

  // Receive data out
  anf_chan_rx u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .raw_issue(raw_issue),
      .capture_issue(capture_issue),
      .credit_ok(credit_ok),
      .phy_rx_valid(phy_rx_valid),
      .phy_rx_data(phy_rx_data),
      .raw_valid(raw_valid),
      .raw_ready(raw_ready),
      .raw(raw),
      .capture_valid(capture_valid),
      .capture_take(capture_take),
      .capture_data(capture_data)
  );

  // Queue completions
  anf_fifo #(
      .T(anf_chan_done_t),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(seq_done_valid),
      .in_ready(seq_done_ready),
      .in_data(seq_done),
      .out_valid(done_valid),
      .out_ready(done_ready),
      .out_data(done),
      .count(done_count)
  );

`ifndef SYNTHESIS
  // Commands in the unit, counted at the ports
  logic [7:0] open_cmds;
  logic [(1<<CE_W)-1:0] ce_reset_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_cmds     <= '0;
      ce_reset_seen <= '0;
    end else begin
      open_cmds <= open_cmds + 8'(cmd_valid && cmd_ready) - 8'(done_valid && done_ready);
      if (cmd_valid && cmd_ready && cmd.op == CH_RESET) begin
        ce_reset_seen[cmd.ce] <= 1'b1;
      end
    end
  end

  one_done_per_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(open_cmds) == 32'(suspend_count) + 32'(short_count) + 32'(long_count) + 32'(seq_busy)
      + 32'(seq_follow)
      + 32'(seq_parked) + 32'(done_count));
  reset_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd.op != CH_RESET |-> ce_reset_seen[cmd.ce]);
  done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable(
      done
  ));

  // Bus gap checker, independent of the sequencer counters
  anf_phy_kind_e last_kind;
  logic [7:0] last_byte;
  logic [7:0] last_cmd;
  logic [15:0] idle;
  logic seen;
  logic feat_written;
  logic [15:0] feat_cycles;

  assign feat_cycles = 16'(policy.onfi.t_feat) << FEAT_UNIT_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_kind    <= PHY_CMD;
      last_byte    <= '0;
      last_cmd     <= '0;
      idle         <= '0;
      seen         <= 1'b0;
      feat_written <= 1'b0;
    end else if (phy_tx_valid) begin
      feat_written <= phy_tx.kind == PHY_DIN && last_kind == PHY_ADDR && last_cmd == OPC_SET_FEAT;
      last_kind <= phy_tx.kind;
      last_byte <= phy_tx.data[7:0];
      if (phy_tx.kind == PHY_CMD) begin
        last_cmd <= phy_tx.data[7:0];
      end
      idle <= '0;
      seen <= 1'b1;
    end else if (idle != '1) begin
      idle <= idle + 1'b1;
    end
  end

  gap_adl :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && phy_tx.kind == PHY_DIN && seen && last_kind == PHY_ADDR
      |-> idle >= 16'(policy.onfi.t_adl));
  gap_ccs :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && phy_tx.kind == PHY_DOUT && seen && last_kind == PHY_CMD
      && last_byte == OPC_COLUMN_END
      |-> idle >= 16'(policy.onfi.t_ccs) && idle >= 16'(policy.onfi.t_rr));
  gap_whr :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && phy_tx.kind == PHY_DOUT && seen && last_kind != PHY_DOUT
      && (last_cmd == OPC_STATUS || last_cmd == OPC_STATUS_ENH)
      |-> idle >= 16'(policy.onfi.t_whr));
  gap_get_feat :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && phy_tx.kind == PHY_DOUT && seen && last_kind == PHY_ADDR
      && last_cmd == OPC_GET_FEAT |-> idle >= feat_cycles + 16'(policy.onfi.t_whr));
  gap_set_feat :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && feat_written |-> idle >= feat_cycles);
  gap_rhw :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && phy_tx.kind != PHY_DOUT && seen && last_kind == PHY_DOUT
      |-> idle >= 16'(policy.onfi.t_rhw));
  // Prefix and suspend opcodes in the table must differ from these confirm bytes
  gap_wb :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && seen && last_kind == PHY_CMD && (last_byte == OPC_READ_START
      || last_byte == OPC_PROG_START || last_byte == OPC_ERASE_START || last_byte == OPC_RESET)
      |-> idle >= 16'(policy.onfi.t_wb));
`endif

endmodule
