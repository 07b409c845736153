// Die scheduler bus arbitration for one channel

module anf_dsched_chan
  import anf_pkg::*;
  import anf_dsched_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL,
    parameter int unsigned CHANNEL = 0
) (
    input logic clk,
    input logic rst_n,
    input anf_policy_t policy,
    input anf_dsched_queue_t [CFG.ces-1:0] queues,
    input logic [CFG.ces-1:0] rb_n,
    output logic started,
    input logic xor_valid,
    output logic xor_ready,
    input logic [JOB_W-1:0] xor_job,
    input logic xor_folded,
    output logic svc_valid,
    input logic svc_ready,
    output anf_dsched_svc_req_t svc_req,
    input logic rsp_valid,
    input anf_dsched_svc_rsp_t rsp,
    output logic free_valid,
    input logic free_ready,
    output logic [OP_W-1:0] free_op,
    output logic requeue_valid,
    input logic requeue_ready,
    output anf_dsched_requeue_t requeue,
    output logic stg_valid,
    input logic stg_ready,
    output anf_dsched_stg_req_t stg_req,
    input logic grant_valid,
    input anf_dsched_grant_t grant,
    output logic fail_valid,
    input logic fail_ready,
    output anf_cw_desc_t fail,
    output logic start_valid,
    input logic start_ready,
    output anf_job_ref_t start,
    output logic job_done_valid,
    input logic job_done_ready,
    output anf_job_done_t job_done,
    output logic erase_done_valid,
    input logic erase_done_ready,
    output anf_erase_done_t erase_done,
    output logic cmd_valid,
    input logic cmd_ready,
    output anf_chan_cmd_t cmd,
    input logic done_valid,
    output logic done_ready,
    input anf_chan_done_t done,
    output anf_dsched_events_t events
);

  localparam int unsigned CES = CFG.ces;
  localparam int unsigned IDX_W = (CES <= 1) ? 1 : $clog2(CES);

  // anf_chan queues one suspend, two other short commands and two transfers
  // apart. Two transfers in flight let the next data out wait behind the
  // running one.
  localparam int unsigned OUTSTANDING_MAX = 2;
  localparam int unsigned OUTSTANDING_W = 2;

  typedef logic [CES-1:0] die_mask_t;

  function automatic logic [DIE_W-1:0] die_number(int unsigned ce);
    return DIE_W'(ce * CFG.channels + CHANNEL);
  endfunction

  function automatic die_mask_t rr_pick(die_mask_t request, logic [IDX_W-1:0] last);
    die_mask_t pick;
    logic found;
    pick  = '0;
    found = 1'b0;
    for (int unsigned step = 1; step <= CES; step++) begin
      int unsigned index;
      index = int'(last) + step;
      if (index >= CES) begin
        index = index - CES;
      end
      if (!found && request[index]) begin
        pick[index] = 1'b1;
        found = 1'b1;
      end
    end
    return pick;
  endfunction

  function automatic logic is_transfer(anf_chan_op_e op);
    return op == CH_DATA_OUT || op == CH_PROG_CW || op == CH_PROG_DROP;
  endfunction

  function automatic logic [IDX_W-1:0] mask_index(die_mask_t mask);
    logic [IDX_W-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < CES; i++) begin
      if (mask[i]) begin
        index = IDX_W'(i);
      end
    end
    return index;
  endfunction

  // Per-die signals
  die_mask_t                                           die_started;
  die_mask_t                                           want;
  die_mask_t                                           want_aged;
  die_mask_t                                           hold;
  die_mask_t                                           rush;
  die_mask_t                                           out_more;
  die_mask_t                                           out_rest;
  die_mask_t                                           prog_waiting;
  die_mask_t                                           prog_waiting_q;
  anf_dsched_queue_t   [            CES-1:0]           queues_q;
  die_mask_t                                           rush_q;
  die_mask_t                                           out_more_q;
  die_mask_t                                           out_rest_q;
  logic                                                owner_rest;
  die_mask_t                                           die_cmd_host;
  die_mask_t                                           die_cmd_out;
  logic                                                pick_host;
  die_mask_t                                           data_in_grant;
  logic                [          IDX_W-1:0]           data_in_last;
  die_mask_t                                           die_svc_valid;
  die_mask_t                                           die_svc_ready;
  anf_dsched_svc_req_t [            CES-1:0]           die_svc;
  die_mask_t                                           die_rsp_valid;
  die_mask_t                                           die_free_valid;
  die_mask_t                                           die_free_ready;
  logic                [            CES-1:0][OP_W-1:0] die_free_op;
  die_mask_t                                           die_requeue_valid;
  die_mask_t                                           die_requeue_ready;
  anf_dsched_requeue_t [            CES-1:0]           die_requeue;
  die_mask_t                                           die_stg_valid;
  die_mask_t                                           die_stg_ready;
  die_mask_t                                           die_stage_parked;
  anf_dsched_stg_req_t [            CES-1:0]           die_stg;
  die_mask_t                                           die_grant_valid;
  die_mask_t                                           die_fail_valid;
  die_mask_t                                           die_fail_ready;
  anf_cw_desc_t        [            CES-1:0]           die_fail;
  die_mask_t                                           die_start_valid;
  die_mask_t                                           die_start_ready;
  anf_job_ref_t        [            CES-1:0]           die_start;
  die_mask_t                                           die_job_done_valid;
  die_mask_t                                           die_job_done_ready;
  anf_job_done_t       [            CES-1:0]           die_job_done;
  die_mask_t                                           die_erase_done_valid;
  die_mask_t                                           die_erase_done_ready;
  anf_erase_done_t     [            CES-1:0]           die_erase_done;
  die_mask_t                                           die_cmd_valid;
  die_mask_t                                           die_cmd_ready;
  die_mask_t                                           die_cmd_offer;
  anf_chan_cmd_t       [            CES-1:0]           die_cmd;
  die_mask_t                                           die_cmd_long;
  die_mask_t                                           die_done_valid;
  anf_dsched_events_t  [            CES-1:0]           die_events;

  // Command choice
  die_mask_t                                           short_request;
  die_mask_t                                           long_request;
  die_mask_t                                           eligible;
  die_mask_t                                           cmd_pick;
  logic                [          IDX_W-1:0]           cmd_last;
  logic                [  OUTSTANDING_W-1:0]           short_out;
  logic                                                suspend_out;
  logic                                                cmd_is_suspend;
  logic                                                done_suspend;
  die_mask_t                                           die_cmd_suspend;
  die_mask_t                                           suspend_request;
  logic                [  OUTSTANDING_W-1:0]           long_out;
  logic                                                short_room;
  logic                                                long_room;
  logic                                                cmd_take;
  logic                                                pick_valid;
  logic                                                pick_ready;
  anf_chan_cmd_t                                       pick;
  logic                                                cmd_is_long;
  logic                                                done_long;
  logic                                                done_short;
  die_mask_t                                           long_allowed;
  logic                                                cmd_wait;
  die_mask_t                                           cmd_wait_pick;
  logic                                                out_owner_valid;
  logic                [          IDX_W-1:0]           out_owner;
  logic                                                out_lock;

  // Host read staging share
  logic                                                host_sent;
  die_mask_t                                           stg_in_valid;

  // XOR-out job, which takes the data-in turn of the channel
  typedef enum logic [1:0] {
    XOR_IDLE  = 2'd0,
    XOR_START = 2'd1,
    XOR_FOLD  = 2'd2,
    XOR_DONE  = 2'd3
  } xor_state_e;

  xor_state_e                     xor_state;
  logic                           xor_folded_q;
  logic                           xor_start_valid;
  logic                           xor_start_ready;
  logic                           xor_done_valid;
  logic                           xor_done_ready;
  anf_job_ref_t        [   CES:0] start_in;
  logic                [   CES:0] start_in_valid;
  logic                [   CES:0] start_in_ready;
  anf_job_done_t       [   CES:0] job_done_in;
  logic                [   CES:0] job_done_in_valid;
  logic                [   CES:0] job_done_in_ready;

  // Merged requests ahead of the slices
  logic                           svc_arb_valid;
  logic                           svc_arb_ready;
  anf_dsched_svc_req_t            svc_arb;
  logic                           free_arb_valid;
  logic                           free_arb_ready;
  logic                [OP_W-1:0] free_arb;
  logic                           requeue_arb_valid;
  logic                           requeue_arb_ready;
  anf_dsched_requeue_t            requeue_arb;
  logic                           stg_arb_valid;
  logic                           stg_arb_ready;
  anf_dsched_stg_req_t            stg_arb;
  logic                           fail_arb_valid;
  logic                           fail_arb_ready;
  anf_cw_desc_t                   fail_arb;
  logic                           start_arb_valid;
  logic                           start_arb_ready;
  anf_job_ref_t                   start_arb;
  logic                           job_done_arb_valid;
  logic                           job_done_arb_ready;
  anf_job_done_t                  job_done_arb;
  logic                           erase_done_arb_valid;
  logic                           erase_done_arb_ready;
  anf_erase_done_t                erase_done_arb;

  // ---------------------------------------------------------------------------
  // Die contexts
  // ---------------------------------------------------------------------------

  for (genvar ce = 0; ce < CES; ce++) begin : g_die
    assign die_rsp_valid[ce]   = rsp_valid && rsp.die == die_number(ce);
    assign die_grant_valid[ce] = grant_valid && grant.die == die_number(ce);
    assign die_done_valid[ce]  = done_valid && done.ce == CE_W'(ce);

    anf_dsched_die #(
        .CFG(CFG)
    ) u_die (
        .clk(clk),
        .rst_n(rst_n),
        .die_id(die_number(ce)),
        .policy(policy),
        .waiting(queues_q[ce]),
        .rb(rb_n[ce]),
        .started(die_started[ce]),
        .data_in_want(want[ce]),
        .data_in_grant(data_in_grant[ce]),
        .data_in_hold(hold[ce]),
        .data_in_waiting((prog_waiting_q & ~(die_mask_t'(1) << ce)) != '0),
        .rush(rush[ce]),
        .out_more(out_more[ce]),
        .out_rest(out_rest[ce]),
        .svc_valid(die_svc_valid[ce]),
        .svc_ready(die_svc_ready[ce]),
        .svc_req(die_svc[ce]),
        .rsp_valid(die_rsp_valid[ce]),
        .rsp(rsp),
        .free_valid(die_free_valid[ce]),
        .free_ready(die_free_ready[ce]),
        .free_op(die_free_op[ce]),
        .requeue_valid(die_requeue_valid[ce]),
        .requeue_ready(die_requeue_ready[ce]),
        .requeue(die_requeue[ce]),
        .stg_valid(die_stg_valid[ce]),
        .stg_ready(die_stg_ready[ce]),
        .stg_req(die_stg[ce]),
        .stage_parked(die_stage_parked[ce]),
        .grant_valid(die_grant_valid[ce]),
        .grant_gc(grant.gc),
        .grant_slot(grant.stg_slot),
        .fail_valid(die_fail_valid[ce]),
        .fail_ready(die_fail_ready[ce]),
        .fail(die_fail[ce]),
        .start_valid(die_start_valid[ce]),
        .start_ready(die_start_ready[ce]),
        .start(die_start[ce]),
        .job_done_valid(die_job_done_valid[ce]),
        .job_done_ready(die_job_done_ready[ce]),
        .job_done(die_job_done[ce]),
        .erase_done_valid(die_erase_done_valid[ce]),
        .erase_done_ready(die_erase_done_ready[ce]),
        .erase_done(die_erase_done[ce]),
        .cmd_valid(die_cmd_valid[ce]),
        .cmd_ready(die_cmd_ready[ce]),
        .cmd(die_cmd[ce]),
        .cmd_long(die_cmd_long[ce]),
        .done_valid(die_done_valid[ce]),
        .done(done),
        .events(die_events[ce])
    );
  end

  assign started = &die_started;

  // Register the queue state at the port. A die pops its own queues many
  // cycles before it is idle again, so it never acts on a stale entry, and
  // other changes reach it a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queues_q <= '0;
    end else begin
      queues_q <= queues;
    end
  end

  // Aged programs that wait for the data-in turn
  always_comb begin
    for (int unsigned ce = 0; ce < CES; ce++) begin
      prog_waiting[ce] = queues_q[ce].prog && queues_q[ce].aged_prog;
    end
  end

  // Register the rush, the waiting programs and the group flags ahead of the
  // command choice. They only order transfers, so a cycle of delay is harmless.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_waiting_q <= '0;
      rush_q         <= '0;
      out_more_q     <= '0;
      out_rest_q     <= '0;
    end else begin
      prog_waiting_q <= prog_waiting;
      rush_q         <= rush;
      out_more_q     <= out_more;
      out_rest_q     <= out_rest;
    end
  end
  assign done_ready = 1'b1;

  always_comb begin
    events = '0;
    for (int unsigned ce = 0; ce < CES; ce++) begin
      events = events | die_events[ce];
    end
  end

  // ---------------------------------------------------------------------------
  // Program data in, one job per channel
  // ---------------------------------------------------------------------------

  // Aged programs take the data-in turn ahead of the others
  assign want_aged = want & prog_waiting_q;
  assign data_in_grant = (hold == '0 && xor_state != XOR_START) ? rr_pick(
      (want_aged != '0) ? want_aged : want, data_in_last
  ) : '0;

  // Send the start of an XOR-out job between data ins. Its passing job_done
  // waits for anf_enc to fold the last codeword of the pass into the
  // accumulator, because that report can release the stripe's parity job.
  // Data ins may go on meanwhile, as their slots reach anf_enc behind the pass.
  assign xor_start_valid = xor_state == XOR_START;
  assign xor_done_valid = xor_state == XOR_DONE;
  assign xor_ready = xor_done_valid && xor_done_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xor_state    <= XOR_IDLE;
      xor_folded_q <= 1'b0;
    end else begin
      xor_folded_q <= xor_folded;
      unique case (xor_state)
        XOR_IDLE: begin
          if (xor_valid && hold == '0 && data_in_grant == '0) begin
            xor_state <= XOR_START;
          end
        end
        XOR_START: begin
          if (xor_start_ready) begin
            xor_state <= XOR_FOLD;
          end
        end
        XOR_FOLD: begin
          if (xor_folded_q) begin
            xor_state <= XOR_DONE;
          end
        end
        XOR_DONE: begin
          if (xor_done_ready) begin
            xor_state <= XOR_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_in_last <= IDX_W'(CES - 1);
    end else if (data_in_grant != '0) begin
      data_in_last <= mask_index(data_in_grant);
    end
  end

  // ---------------------------------------------------------------------------
  // Bus commands
  // ---------------------------------------------------------------------------

  // Short commands go first, and anf_chan sends them ahead of its queued
  // transfers. A die holding data in with a read waiting keeps its codewords
  // back to back, so no other die may start a transfer meanwhile, except a die
  // whose aged program waits for the data-in turn and still has slots of its
  // last read to move, and the die that sent the last data out, which finishes
  // its group. A die moving a group keeps the transfers between its data outs,
  // so they reach the channel in a row and stream without a frame wait.
  assign short_room = short_out != OUTSTANDING_W'(OUTSTANDING_MAX);
  assign long_room = long_out != OUTSTANDING_W'(OUTSTANDING_MAX);
  assign out_lock = out_owner_valid && out_more_q[out_owner];
  assign owner_rest = out_owner_valid && out_rest_q[out_owner];
  assign long_allowed = out_lock ? die_mask_t'(1) << out_owner :
      (rush_q != '0) ? rush_q | prog_waiting_q | (owner_rest ? die_mask_t'(1) << out_owner : '0) : '1;
  always_comb begin
    for (int unsigned ce = 0; ce < CES; ce++) begin
      die_cmd_suspend[ce] = die_cmd[ce].op == CH_SUSPEND;
      die_cmd_out[ce]     = die_cmd[ce].op == CH_DATA_OUT;
      die_cmd_host[ce]    = die_cmd_out[ce] && die_cmd[ce].desc.rclass == RC_HOST;
    end
  end
  assign pick_host = (die_cmd_host & cmd_pick) != '0;

  // A die sees its grant a cycle after the pick, so that no die's next state
  // waits on the other dies' requests. It still offers the command it was
  // granted in that cycle, which must not be picked again.
  assign die_cmd_offer = die_cmd_valid & ~die_cmd_ready;

  assign suspend_request = suspend_out ? '0 : die_cmd_offer & die_cmd_suspend;
  assign short_request = short_room ? die_cmd_offer & ~die_cmd_long & ~die_cmd_suspend : '0;
  assign long_request = long_room ? die_cmd_offer & die_cmd_long & long_allowed : '0;
  assign eligible = (suspend_request != '0) ? suspend_request :
      (short_request != '0) ? short_request : long_request;
  assign cmd_pick = cmd_wait ? cmd_wait_pick : rr_pick(eligible, cmd_last);
  assign pick_valid = cmd_wait || eligible != '0;
  assign pick = die_cmd[mask_index(cmd_pick)];
  assign cmd_take = pick_valid && pick_ready;

  // Register the command toward anf_chan, off the choice path
  anf_slice #(
      .T(anf_chan_cmd_t)
  ) u_cmd_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pick_valid),
      .in_ready(pick_ready),
      .in_data(pick),
      .out_valid(cmd_valid),
      .out_ready(cmd_ready),
      .out_data(cmd)
  );
  assign cmd_is_long = (die_cmd_long & cmd_pick) != '0;
  assign cmd_is_suspend = (die_cmd_suspend & cmd_pick) != '0;

  // Suspends, other short commands and transfers each complete in order
  assign done_long = done_valid && is_transfer(done.op);
  assign done_suspend = done_valid && done.op == CH_SUSPEND;
  assign done_short = done_valid && !is_transfer(done.op) && done.op != CH_SUSPEND;

  // Keep an offered command until it is taken
  always_ff @(posedge clk) begin
    cmd_wait_pick <= cmd_pick;
  end

  // Grant the picked die in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      die_cmd_ready <= '0;
    end else begin
      die_cmd_ready <= cmd_take ? cmd_pick : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_last        <= IDX_W'(CES - 1);
      short_out       <= '0;
      suspend_out     <= 1'b0;
      long_out        <= '0;
      cmd_wait        <= 1'b0;
      out_owner_valid <= 1'b0;
      out_owner       <= '0;
    end else begin
      cmd_wait <= pick_valid && !pick_ready;
      if (cmd_take) begin
        cmd_last <= mask_index(cmd_pick);
      end
      // Program codewords of another die leave the owner of a streaming page alone
      if (cmd_take && (die_cmd_out & cmd_pick) != '0) begin
        out_owner       <= mask_index(cmd_pick);
        out_owner_valid <= 1'b1;
      end
      short_out <= short_out + OUTSTANDING_W'(cmd_take && !cmd_is_long && !cmd_is_suspend)
          - OUTSTANDING_W'(done_short);
      if (cmd_take && cmd_is_suspend) begin
        suspend_out <= 1'b1;
      end else if (done_suspend) begin
        suspend_out <= 1'b0;
      end
      long_out  <= long_out + OUTSTANDING_W'(cmd_take && cmd_is_long) - OUTSTANDING_W'(done_long);
    end
  end

  // ---------------------------------------------------------------------------
  // Requests toward the shared ports
  // ---------------------------------------------------------------------------

  anf_dsched_arb #(
      .T(anf_dsched_svc_req_t),
      .N(CES)
  ) u_svc_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(die_svc_valid),
      .in_ready(die_svc_ready),
      .in_data(die_svc),
      .out_valid(svc_arb_valid),
      .out_ready(svc_arb_ready),
      .out_data(svc_arb)
  );

  anf_slice #(
      .T(anf_dsched_svc_req_t)
  ) u_svc_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(svc_arb_valid),
      .in_ready(svc_arb_ready),
      .in_data(svc_arb),
      .out_valid(svc_valid),
      .out_ready(svc_ready),
      .out_data(svc_req)
  );

  anf_dsched_arb #(
      .T(logic [OP_W-1:0]),
      .N(CES)
  ) u_free_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(die_free_valid),
      .in_ready(die_free_ready),
      .in_data(die_free_op),
      .out_valid(free_arb_valid),
      .out_ready(free_arb_ready),
      .out_data(free_arb)
  );

  anf_slice #(
      .T(logic [OP_W-1:0])
  ) u_free_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(free_arb_valid),
      .in_ready(free_arb_ready),
      .in_data(free_arb),
      .out_valid(free_valid),
      .out_ready(free_ready),
      .out_data(free_op)
  );

  anf_dsched_arb #(
      .T(anf_dsched_requeue_t),
      .N(CES)
  ) u_requeue_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(die_requeue_valid),
      .in_ready(die_requeue_ready),
      .in_data(die_requeue),
      .out_valid(requeue_arb_valid),
      .out_ready(requeue_arb_ready),
      .out_data(requeue_arb)
  );

  anf_slice #(
      .T(anf_dsched_requeue_t)
  ) u_requeue_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(requeue_arb_valid),
      .in_ready(requeue_arb_ready),
      .in_data(requeue_arb),
      .out_valid(requeue_valid),
      .out_ready(requeue_ready),
      .out_data(requeue)
  );

  // ---------------------------------------------------------------------------
  // Host read staging share
  // ---------------------------------------------------------------------------

  assign host_sent = cmd_take && pick_host;

  anf_dsched_share #(
      .CFG(CFG),
      .OUTSTANDING_MAX(OUTSTANDING_MAX)
  ) u_share (
      .clk(clk),
      .rst_n(rst_n),
      .policy(policy),
      .die_stg_valid(die_stg_valid),
      .die_stg_ready(die_stg_ready),
      .die_stg(die_stg),
      .die_stage_parked(die_stage_parked),
      .die_fail_valid(die_fail_valid),
      .die_fail_ready(die_fail_ready),
      .die_fail(die_fail),
      .host_sent(host_sent),
      .long_sent(cmd_take && cmd_is_long),
      .long_done(done_long),
      .long_out(long_out),
      .out_owner_valid(out_owner_valid),
      .out_owner(out_owner),
      .stg_in_valid(stg_in_valid)
  );

  // A host op waiting for its slot may be displaced and withdraw its request.
  // The slice behind takes a request whenever it has room.
  anf_dsched_arb #(
      .T(anf_dsched_stg_req_t),
      .N(CES),
      .HOLD(1'b0)
  ) u_stg_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stg_in_valid),
      .in_ready(die_stg_ready),
      .in_data(die_stg),
      .out_valid(stg_arb_valid),
      .out_ready(stg_arb_ready),
      .out_data(stg_arb)
  );

  anf_slice #(
      .T(anf_dsched_stg_req_t)
  ) u_stg_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stg_arb_valid),
      .in_ready(stg_arb_ready),
      .in_data(stg_arb),
      .out_valid(stg_valid),
      .out_ready(stg_ready),
      .out_data(stg_req)
  );

  anf_dsched_arb #(
      .T(anf_cw_desc_t),
      .N(CES)
  ) u_fail_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(die_fail_valid),
      .in_ready(die_fail_ready),
      .in_data(die_fail),
      .out_valid(fail_arb_valid),
      .out_ready(fail_arb_ready),
      .out_data(fail_arb)
  );

  anf_slice #(
      .T(anf_cw_desc_t)
  ) u_fail_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fail_arb_valid),
      .in_ready(fail_arb_ready),
      .in_data(fail_arb),
      .out_valid(fail_valid),
      .out_ready(fail_ready),
      .out_data(fail)
  );

  assign start_in_valid = {xor_start_valid, die_start_valid};
  assign start_in = {xor_job, die_start};
  assign die_start_ready = start_in_ready[CES-1:0];
  assign xor_start_ready = start_in_ready[CES];

  anf_dsched_arb #(
      .T(anf_job_ref_t),
      .N(CES + 1)
  ) u_start_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(start_in_valid),
      .in_ready(start_in_ready),
      .in_data(start_in),
      .out_valid(start_arb_valid),
      .out_ready(start_arb_ready),
      .out_data(start_arb)
  );

  anf_slice #(
      .T(anf_job_ref_t)
  ) u_start_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(start_arb_valid),
      .in_ready(start_arb_ready),
      .in_data(start_arb),
      .out_valid(start_valid),
      .out_ready(start_ready),
      .out_data(start)
  );

  assign job_done_in_valid = {xor_done_valid, die_job_done_valid};
  assign job_done_in = {{xor_job, 1'b1, 1'b0}, die_job_done};
  assign die_job_done_ready = job_done_in_ready[CES-1:0];
  assign xor_done_ready = job_done_in_ready[CES];

  anf_dsched_arb #(
      .T(anf_job_done_t),
      .N(CES + 1)
  ) u_job_done_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(job_done_in_valid),
      .in_ready(job_done_in_ready),
      .in_data(job_done_in),
      .out_valid(job_done_arb_valid),
      .out_ready(job_done_arb_ready),
      .out_data(job_done_arb)
  );

  anf_slice #(
      .T(anf_job_done_t)
  ) u_job_done_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(job_done_arb_valid),
      .in_ready(job_done_arb_ready),
      .in_data(job_done_arb),
      .out_valid(job_done_valid),
      .out_ready(job_done_ready),
      .out_data(job_done)
  );

  anf_dsched_arb #(
      .T(anf_erase_done_t),
      .N(CES)
  ) u_erase_done_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(die_erase_done_valid),
      .in_ready(die_erase_done_ready),
      .in_data(die_erase_done),
      .out_valid(erase_done_arb_valid),
      .out_ready(erase_done_arb_ready),
      .out_data(erase_done_arb)
  );

  anf_slice #(
      .T(anf_erase_done_t)
  ) u_erase_done_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(erase_done_arb_valid),
      .in_ready(erase_done_arb_ready),
      .in_data(erase_done_arb),
      .out_valid(erase_done_valid),
      .out_ready(erase_done_ready),
      .out_data(erase_done)
  );

`ifndef SYNTHESIS
  one_data_in :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hold));
  grant_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) data_in_grant != '0 |-> hold == '0);
  done_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_long |-> long_out != '0) and (done_short |-> short_out != '0)
      and (done_suspend |-> suspend_out));
  long_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid |-> cmd_is_long == is_transfer(pick.op));
  hold_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid && !pick_ready |=> pick_valid);
  granted_still_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take |=> (die_cmd_valid & die_cmd_ready) == die_cmd_ready
      && die_cmd[mask_index(die_cmd_ready)] == $past(pick));
  fold_of_own_pass :
  assert property (@(posedge clk) disable iff (!rst_n) xor_folded_q |-> xor_state == XOR_FOLD);
  one_host_failure :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(die_fail_valid & die_fail_ready));
`endif

endmodule
