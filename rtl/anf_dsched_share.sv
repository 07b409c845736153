// Host read staging share of one channel

module anf_dsched_share
  import anf_pkg::*;
  import anf_dsched_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL,
    parameter int unsigned OUTSTANDING_MAX = 2
) (
    input logic clk,
    input logic rst_n,
    // Only the staging minimums are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_policy_t policy,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CFG.ces-1:0] die_stg_valid,
    input logic [CFG.ces-1:0] die_stg_ready,
    // Only the staging class is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_dsched_stg_req_t [CFG.ces-1:0] die_stg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CFG.ces-1:0] die_stage_parked,
    input logic [CFG.ces-1:0] die_fail_valid,
    input logic [CFG.ces-1:0] die_fail_ready,
    // Only the class and codeword of a failure are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_cw_desc_t [CFG.ces-1:0] die_fail,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic host_sent,
    input logic long_sent,
    input logic long_done,
    input logic [$clog2(OUTSTANDING_MAX+1)-1:0] long_out,
    input logic out_owner_valid,
    input logic [((CFG.ces <= 1) ? 1 : $clog2(CFG.ces))-1:0] out_owner,
    output logic [CFG.ces-1:0] stg_in_valid
);

  localparam int unsigned CES = CFG.ces;
  localparam int unsigned IDX_W = (CES <= 1) ? 1 : $clog2(CES);
  localparam int unsigned OUTSTANDING_W = $clog2(OUTSTANDING_MAX + 1);
  localparam int unsigned HOST_INDEX_W = (OUTSTANDING_MAX <= 1) ? 1 : $clog2(OUTSTANDING_MAX);

  // Host read staging slots held per channel, from the request to the end of
  // the data out
  localparam int unsigned SHARE_W = STG_SLOT_W + 1;
  localparam int unsigned SHARE_SHIFT = (CFG.channels <= 1) ? 0 : $clog2(CFG.channels);
  localparam logic [SHARE_W-1:0] SHARE_MIN = SHARE_W'(2);

  typedef logic [CES-1:0] die_mask_t;

  logic                [        SHARE_W+1:0]           others_min;
  logic                [        SHARE_W-1:0]           host_slots;
  logic                [        SHARE_W-1:0]           share;
  logic                [        SHARE_W-1:0]           stage_held;
  logic                [        SHARE_W-1:0]           stage_busy;
  logic                [        SHARE_W-1:0]           stage_counted;
  logic                [        SHARE_W-1:0]           parked_next;
  logic                [        SHARE_W-1:0]           parked_count;
  logic                                                open_owner;
  logic                                                open_other;
  logic                [                1:0]           request_recent;
  logic                                                host_request_q;
  logic                                                host_sent_q;
  logic                                                host_failed_q;
  logic                                                host_done_q;
  logic                [OUTSTANDING_MAX-1:0]           out_host;
  logic                [  OUTSTANDING_W-1:0]           host_outs;
  die_mask_t                                           die_stg_host;
  die_mask_t                                           die_stg_open;
  logic                                                host_request;
  logic                                                host_failed;
  logic                                                host_done;

  // Split the host read slots evenly over the channels. Without the split, dies
  // that wait for the bus hold every slot, the die that streams a page waits
  // behind them for its next slot, and each slot then needs its own column change.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      others_min <= '0;
      host_slots <= '0;
      share      <= SHARE_MIN;
    end else begin
      others_min <= (SHARE_W + 2)'(policy.stg_min_host_write) + (SHARE_W + 2)'(policy.stg_min_gc)
          + (SHARE_W + 2)'(policy.stg_min_recov);
      host_slots <= (others_min < (SHARE_W + 2)'(CFG.stage_slots)) ?
          SHARE_W'((SHARE_W + 2)'(CFG.stage_slots) - others_min) : '0;
      share <= ((host_slots >> SHARE_SHIFT) > SHARE_MIN) ? host_slots >> SHARE_SHIFT : SHARE_MIN;
    end
  end

  // Count host slots from the request to the end of the data out, or to the
  // last codeword sent to recovery when the read failed
  always_comb begin
    for (int unsigned ce = 0; ce < CES; ce++) begin
      die_stg_host[ce] = die_stg[ce].req.sclass == SC_HOST_READ;
    end
  end
  assign host_request = (die_stg_valid & die_stg_ready & die_stg_host) != '0;
  always_comb begin
    host_failed = 1'b0;
    for (int unsigned ce = 0; ce < CES; ce++) begin
      if (die_fail_valid[ce] && die_fail_ready[ce] && die_fail[ce].rclass == RC_HOST
          && die_fail[ce].cw_index == 2'd3) begin
        host_failed = 1'b1;
      end
    end
  end
  assign host_done  = long_done && out_host[0];
  assign stage_busy = stage_held + SHARE_W'(host_outs);
  assign stage_counted = (stage_busy > parked_count) ? stage_busy - parked_count : '0;

  // Count the grants that dies keep across a give-way
  always_comb begin
    parked_next = '0;
    for (int unsigned ce = 0; ce < CES; ce++) begin
      parked_next = parked_next + SHARE_W'(die_stage_parked[ce]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_count <= '0;
    end else begin
      parked_count <= parked_next;
    end
  end

  // Count from registered events, off the command choice path. The counts and
  // the checks trail a request by two cycles, so no other request is taken in
  // those cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_request_q <= 1'b0;
      host_sent_q    <= 1'b0;
      host_failed_q  <= 1'b0;
      host_done_q    <= 1'b0;
      request_recent <= '0;
      stage_held     <= '0;
      host_outs      <= '0;
      out_host       <= '0;
      open_owner     <= 1'b1;
      open_other     <= 1'b1;
    end else begin
      host_request_q <= host_request;
      host_sent_q <= host_sent;
      host_failed_q <= host_failed;
      host_done_q <= host_done;
      request_recent <= {request_recent[0], host_request};
      stage_held     <= stage_held + SHARE_W'(host_request_q) - SHARE_W'(host_sent_q) - SHARE_W'(host_failed_q);
      host_outs <= host_outs + OUTSTANDING_W'(host_sent_q) - OUTSTANDING_W'(host_done_q);
      open_owner <= stage_counted < share;
      open_other <= stage_counted + SHARE_W'(1) < share;

      // Host flags of the transfers in flight, oldest first
      if (long_done) begin
        out_host <= out_host >> 1;
      end
      if (long_sent) begin
        out_host[HOST_INDEX_W'(long_out-OUTSTANDING_W'(long_done))] <= host_sent;
      end
    end
  end

  // The die that streams a page may take the last slot of the share
  always_comb begin
    for (int unsigned ce = 0; ce < CES; ce++) begin
      if (out_owner_valid && out_owner == IDX_W'(ce)) begin
        die_stg_open[ce] = !die_stg_host[ce] || (open_owner && request_recent == '0);
      end else begin
        die_stg_open[ce] = !die_stg_host[ce] || (open_other && request_recent == '0);
      end
    end
  end
  assign stg_in_valid = die_stg_valid & die_stg_open;

`ifndef SYNTHESIS
  stage_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_sent_q || host_failed_q |-> stage_held != '0 || host_request_q);
  parked_counted :
  assert property (@(posedge clk) disable iff (!rst_n) parked_count <= stage_held);
  host_out_done :
  assert property (@(posedge clk) disable iff (!rst_n) host_done_q |-> host_outs != '0);
`endif

endmodule
